#!/usr/bin/env python3
"""Gerlach-DPRS four-state RTL check."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import run_tests

SUMMARY = re.compile(r"^\s*(?:[\w ]+:\s*)?(\d+) passed, (\d+) failed\s*$", re.M)
TESTBENCH = "dv/xstate/tb_xstate.sv"
FILE_LIST = "rtl/gdp.f"


def say(text):
    print("xstate: " + text, flush=True)


def fail(text):
    say(text)
    say("0 passed, 1 failed")
    say("FAIL")
    return 1


def sources():
    """Return the RTL files of the simulation build, or None."""
    path = os.path.join(ROOT, FILE_LIST)
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        names = [line.split("//")[0].strip() for line in handle]
    files = [os.path.join(ROOT, name) for name in names if name]
    missing = [name for name in files if not os.path.exists(name)]
    return None if missing or not files else files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build-xstate")
    parser.add_argument("--timeout", type=int, default=600)
    options = parser.parse_args()
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    start = time.time()

    # Find the tools and files
    for tool in ("iverilog", "vvp"):
        if not shutil.which(tool):
            return fail("%s not found on PATH" % tool)
    files = sources()
    if files is None:
        return fail("%s missing or names a missing file" % FILE_LIST)

    # Compile the RTL and the testbench
    # SYNTHESIS leaves out the assertion sections at the end of each module, because Icarus
    # cannot parse their concurrent properties. It changes nothing else in the RTL.
    binary = os.path.join(build, "tb_xstate.vvp")
    log = os.path.join(build, "build.log")
    command = ["iverilog", "-g2012", "-DSYNTHESIS", "-o", binary, "-s", "tb_xstate"] + files + [
        os.path.join(ROOT, TESTBENCH)]
    say("compiling %d RTL files and %s with Icarus" % (len(files), TESTBENCH))
    try:
        done = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                              timeout=options.timeout)
        output, status = done.stdout + done.stderr, done.returncode
    except subprocess.TimeoutExpired:
        output, status = "time-out after %d s\n" % options.timeout, -1
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(command) + "\n" + output)
    if status != 0:
        for line in output.splitlines()[:40]:
            print("  " + line, flush=True)
        return fail("Icarus cannot compile the RTL (status %d), log %s" % (status, log))

    # Run the simulation and show its progress
    say("running %s" % os.path.relpath(binary, ROOT))
    log = os.path.join(build, "run.log")
    lines = []
    timed_out = []
    with open(log, "w") as handle:
        process = subprocess.Popen(["vvp", "-n", binary], cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)

        # Kill a run that outlives the time limit, even when it prints nothing
        def stop():
            timed_out.append(True)
            process.kill()

        timer = threading.Timer(options.timeout, stop)
        timer.start()
        try:
            for line in process.stdout:
                handle.write(line)
                lines.append(line)
                print("  " + line.rstrip(), flush=True)
            status = process.wait()
        finally:
            timer.cancel()
    if timed_out:
        say("time-out after %d s" % options.timeout)
        status = status or -1
    ok, summary = run_tests.verdict(status, "".join(lines), SUMMARY)
    figure = ("%s passed, %s failed" % summary) if summary else "no summary line"
    say("%s, status %d, %.1f s" % (figure, status, time.time() - start))
    say("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

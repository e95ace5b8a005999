#!/usr/bin/env python3
"""Gerlach-DPRS gate-level checks."""

import argparse
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import run_tests

# Summary lines here may carry a prefix of several words, such as "gls reset:"
SUMMARY = re.compile(r"^\s*(?:[\w ]+:\s*)?(\d+) passed, (\d+) failed\s*$", re.M)
MODULE = re.compile(r"^\s*module\s+(\w+)\b.*?^\s*endmodule\b", re.M | re.S)

# Cells that the project models itself, so the platform's copies are left out
OWN_MODELS = {
    "ICGx1_ASAP7_75t_R": "dv/gls/ICGx1_ASAP7_75t_R.v",
    "fakeregfile_32x46": "dv/gls/fakeregfile_32x46.v",
}
TB_FILES = [
    "dv/top/gdp_tb_types_pkg.sv",
    "dv/top/gdp_ma_pkg.sv",
    "dv/top/gdp_tb_pkg.sv",
    "dv/top/tb_top.sv",
]


def say(text):
    print("gls: " + text, flush=True)


def run(command, log, timeout, cwd=ROOT):
    """Run one command into its log, return (status, output)."""
    say("running %s" % " ".join(os.path.relpath(word, ROOT) if word.startswith(ROOT) else word
                                for word in command[:3]) + (" ..." if len(command) > 3 else ""))
    try:
        done = subprocess.run(command, cwd=cwd, capture_output=True, text=True, timeout=timeout)
        output = done.stdout + done.stderr
        status = done.returncode
    except subprocess.TimeoutExpired:
        output = "gls: time-out after %d s\n" % timeout
        status = -1
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(command) + "\n" + output)
    return status, output


def prepare_cells(cell_dir, build):
    """Write the platform's RVT models without the cells that have project models."""
    sources = sorted(glob.glob(os.path.join(cell_dir, "*RVT*.v")))
    empty = os.path.join(cell_dir, "empty.v")
    if not sources or not os.path.exists(empty):
        say("no RVT models or empty.v in %s" % cell_dir)
        return None
    out_dir = os.path.join(build, "cells")
    os.makedirs(out_dir, exist_ok=True)
    files = []
    for source in sources:
        with open(source) as handle:
            text = handle.read()
        dropped = []

        # Blank each module that the project models
        def drop(found):
            if found.group(1) in OWN_MODELS:
                dropped.append(found.group(1))
                return ""
            return found.group(0)

        text = MODULE.sub(drop, text)
        target = os.path.join(out_dir, os.path.basename(source))
        with open(target, "w") as handle:
            handle.write(text)
        files.append(target)
        if dropped:
            say("%s: project models used for %s" % (os.path.basename(source), ", ".join(dropped)))
    return files + [empty]


def check_netlist(netlist):
    """Return the module names the netlist defines, or None."""
    if not os.path.exists(netlist):
        say("netlist %s not found" % netlist)
        return None
    with open(netlist) as handle:
        names = set(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    if "gdp_top" not in names:
        say("netlist %s has no gdp_top" % netlist)
        return None
    return names


def reset_check(build, models, netlist, timeout):
    """Run the reset check from X in Icarus."""
    binary = os.path.join(build, "tb_gls_reset.vvp")
    log = os.path.join(build, "reset-build.log")
    command = ["iverilog", "-g2012", "-o", binary, "-s", "tb_gls_reset"] + models + [
        netlist, os.path.join(ROOT, "dv/gls/tb_gls_reset.sv")]
    status, output = run(command, log, timeout)
    if status != 0:
        say("Icarus build failed, log %s" % log)
        print(output[-3000:])
        return False
    status, output = run(["vvp", "-n", binary], os.path.join(build, "reset.log"), timeout)
    for line in output.splitlines():
        if line.startswith("gls reset:"):
            print("  " + line, flush=True)
    ok, _ = run_tests.verdict(status, output, SUMMARY)
    return ok


def top_test(build, models, netlist, tests, jobs, timeout):
    """Build tb_top on the netlist in Verilator and run the given tests."""
    obj = os.path.join(build, "top")
    log = os.path.join(build, "top-build.log")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-Wno-SPECIFYIGN", "--x-initial", "unique", "--x-assign", "unique",
               "--build-jobs", str(jobs), "--top-module", "tb_top", "-Mdir", obj, "-o", "Vtb_top"]
    command += models + [netlist] + [os.path.join(ROOT, name) for name in TB_FILES]
    start = time.time()
    status, output = run(command, log, timeout)
    if status != 0:
        say("Verilator build failed, log %s" % log)
        print(output[-3000:])
        return False
    say("testbench built in %.0f s" % (time.time() - start))
    ok = True
    for name in tests:
        command = [os.path.join(obj, "Vtb_top"), "+verilator+rand+reset+2", "+verilator+seed+1",
                   "+TEST=" + name, "+SEED=1"]
        status, output = run(command, os.path.join(build, "top-%s.log" % name), timeout)
        passed, summary = run_tests.verdict(status, output, SUMMARY)
        figure = ("%s passed, %s failed" % summary) if summary else "no summary line"
        print("  %-4s top/%s  %s" % ("PASS" if passed else "FAIL", name, figure), flush=True)
        ok = ok and passed
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="synthesized gdp_top netlist")
    parser.add_argument("--build", default="build-gls")
    parser.add_argument("--cells", required=True, help="the platform's verilog/stdcell folder")
    parser.add_argument("--extra", nargs="*", default=[], help="more cell models")
    parser.add_argument("--tests", nargs="+", default=["smoke", "kat"])
    parser.add_argument("--checks", nargs="+", choices=["reset", "top"], default=["reset", "top"])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200)
    options = parser.parse_args()
    build = os.path.abspath(options.build)
    netlist = os.path.abspath(options.netlist)
    os.makedirs(build, exist_ok=True)

    # Collect the netlist and the cell models
    say("netlist %s" % netlist)
    if check_netlist(netlist) is None:
        print("gls: 0 passed, 1 failed")
        return 1
    cells = prepare_cells(options.cells, build)
    if cells is None:
        print("gls: 0 passed, 1 failed")
        return 1
    models = [os.path.join(ROOT, path) for path in OWN_MODELS.values()] + cells
    models += [os.path.abspath(path) for path in options.extra]

    # Run both checks
    results = []
    if "reset" in options.checks:
        say("reset check from X (Icarus)")
        results.append(("reset from X", reset_check(build, models, netlist, options.timeout)))
    if "top" in options.checks:
        say("top-level tests %s (Verilator)" % " ".join(options.tests))
        results.append(("top-level tests", top_test(build, models, netlist, options.tests,
                                                    options.jobs, options.timeout)))

    for label, ok in results:
        say("%-16s %s" % (label, "PASS" if ok else "FAIL"))
    passed = sum(1 for _, ok in results if ok)
    print("gls: %d passed, %d failed" % (passed, len(results) - passed))
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())

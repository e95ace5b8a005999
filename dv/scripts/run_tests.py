#!/usr/bin/env python3
"""Gerlach-DPRS test runner."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\s*$", re.M)
SIM_ARGS = ["+verilator+rand+reset+2"]
EXTRA_ARGS = []


def read_list(path):
    """Return (name, args, expect) for each line of a test list.

    A line may end with the word xfail and a regular expression, the rest of the line, that
    every failed check of the run must match. expect is that expression, or None."""
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            expect = None
            if "xfail" in words:
                at = words.index("xfail")
                expect = " ".join(words[at + 1:])
                words = words[:at]
                if not expect or not words:
                    raise SystemExit("runner: %s line %d: xfail must be followed by the failure "
                                     "it expects" % (path, number))
                try:
                    re.compile(expect)
                except re.error as error:
                    raise SystemExit("runner: %s line %d: bad xfail pattern: %s"
                                     % (path, number, error))
            tests.append((words[0], words[1:], expect))
    return tests


def run(command, log, timeout):
    """Run one command, append its output to the log, return (status, output)."""
    try:
        done = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                              timeout=timeout)
        output = done.stdout + done.stderr
        status = done.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        output += "\nrunner: wall-clock time-out after %d s\n" % timeout
        status = -1
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n" + output + "\n")
    return status, output


def verdict(status, output, summary=SUMMARY):
    """A step passes only with status 0 and a summary line with no failure."""
    found = summary.findall(output)
    if status != 0 or not found:
        return False, found[-1] if found else None
    passed, failed = (int(value) for value in found[-1])
    return failed == 0 and passed > 0, found[-1]


FAILURE_LINE = re.compile(r"^(FAIL\b.*|.*%(?:Error|Fatal)\b.*)$", re.M)
FINISH_LINE = re.compile(r"%Fatal\b.*: test \S+ failed\s*$|%Error: .*Verilog \$stop\s*$")


def expected_failure(status, output, expect):
    """Return None when a simulation failed only in the way its xfail line names, else why not."""
    found = SUMMARY.findall(output)
    if status == -1:
        return "wall-clock time-out"
    if status < 0:
        return "crashed on signal %d" % -status
    if not found:
        return "no summary line"
    failed = int(found[-1][1])
    lines = [line.strip() for line in FAILURE_LINE.findall(output)
             if not FINISH_LINE.search(line)]
    checks = [line for line in lines if line.startswith("FAIL")]
    other = [line for line in lines if not re.search(expect, line)]
    if other:
        return "unexpected failure: " + other[0]
    if failed == 0 or len(checks) < failed:
        return "expected failure absent (%d failed, %d matching lines)" % (failed, len(checks))
    return None


def run_case(job, suite, timeout, number=0, expect=None):
    kind, name, args, seed = job
    build = suite["build"]
    coverage = suite["coverage"]
    label = "%s/%s%s" % (kind, name, (" seed " + seed) if seed else "")
    # Name the log and the case folder by the run's number too, because two lines of a list
    # can share a name, a suite and a seed and run at the same time
    stem = "%03d_%s" % (number, label.replace("/", "_").replace(" ", "_"))
    log = os.path.join(build, "logs", stem + ".log")
    if os.path.exists(log):
        os.remove(log)
    start = time.time()
    steps = []

    # Prepare a pcap case directory
    cases = [arg for arg in args if arg.startswith("+CASES=@")]
    sim_args = list(args)
    if cases:
        cases_suite = cases[0][len("+CASES=@"):]
        case_dir = os.path.join(build, "cases", "%s_%s" % (stem, cases_suite))
        os.makedirs(case_dir, exist_ok=True)
        steps.append([sys.executable, suite["scapy"], "gen", "--suite", cases_suite,
                      "--out", case_dir])
        sim_args = [("+CASES=" + case_dir) if arg == cases[0] else arg for arg in args]

    if kind == "unit":
        binary = os.path.join(build, "unit", name, "Vtb_" + name)
    else:
        binary = os.path.join(build, "top", "Vtb_" + suite["top"])
        sim_args = ["+TEST=" + name] + sim_args
    seed_args = ["+verilator+seed+" + seed, "+SEED=" + seed] if seed else []
    # Give each run its own coverage file so that parallel runs never share one
    cover_args = []
    if coverage:
        data = os.path.join(coverage, os.path.basename(log)[:-4] + ".dat")
        if os.path.exists(data):
            os.remove(data)
        cover_args = ["+verilator+coverage+file+" + data]
    steps.append([binary] + SIM_ARGS + EXTRA_ARGS + seed_args + sim_args + cover_args)
    if cases and suite["check"]:
        steps.append([sys.executable, suite["scapy"], "check", "--dir", case_dir])

    # Run the steps, and let an xfail run go on to its check step only if it failed as named
    result = "pass"
    summary = figure = None
    for command in steps:
        status, output = run(command, log, timeout)
        ok, summary = verdict(status, output)
        if status == -1:
            summary = "wall-clock time-out"
        elif status < 0:
            summary = "crashed on signal %d" % -status
        if ok and cover_args and command[0] == binary and not os.path.exists(data):
            ok = False
            summary = "no coverage data written"
        if not ok and expect is not None and command[0] == binary:
            reason = expected_failure(status, output, expect)
            if reason is None:
                result = "xfail"
                figure = summary
                continue
            summary = reason
        if not ok:
            result = "fail"
            break
    if result == "xfail":
        summary = figure
    return label, result, summary, time.time() - start, log


def suite_parser(parser):
    """Add the options that describe one block's testbenches."""
    parser.add_argument("--name", default="", help="block name shown beside each run")
    parser.add_argument("--build", default="build")
    parser.add_argument("--dv", default="dv", help="testbench folder of the block")
    parser.add_argument("--top", default="top", help="name of the top-level testbench binary")
    parser.add_argument("--scapy", default="dv/scripts/gdp_scapy.py",
                        help="case generator for +CASES=@suite runs")
    parser.add_argument("--no-check", action="store_true",
                        help="the testbench checks the cases itself, with no check step after it")
    parser.add_argument("--coverage", default="",
                        help="folder for one coverage data file per run")
    return parser


def read_suite(options):
    """Return the settings and the runs of one block."""
    build = os.path.abspath(options.build)
    suite = {"name": options.name, "build": build, "top": options.top, "scapy": options.scapy,
             "check": not options.no_check,
             "coverage": os.path.abspath(options.coverage) if options.coverage else None}
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)
    if suite["coverage"]:
        os.makedirs(suite["coverage"], exist_ok=True)

    # Collect the unit and top-level runs
    jobs = []
    expects = []
    unit_dir = os.path.join(ROOT, options.dv, "unit")
    for unit in sorted(os.listdir(unit_dir)) if os.path.isdir(unit_dir) else []:
        listing = os.path.join(unit_dir, unit, "tests.txt")
        if os.path.exists(listing):
            for name, args, expect in read_list(listing):
                seed = next((a.split("=", 1)[1] for a in args if a.startswith("+SEED=")), "1")
                rest = [a for a in args if not a.startswith("+SEED=")]
                jobs.append(("unit", unit, tuple(rest + ["+NAME=" + name]), seed))
                expects.append(expect)
        elif os.path.exists(os.path.join(unit_dir, unit, "tb.f")):
            jobs.append(("unit", unit, (), "1"))
            expects.append(None)
    for name, args, expect in read_list(os.path.join(ROOT, options.dv, "top", "tests.txt")):
        seed = next((a.split("=", 1)[1] for a in args if a.startswith("+SEED=")), "1")
        rest = [a for a in args if not a.startswith("+SEED=")]
        jobs.append(("top", name, tuple(rest), seed))
        expects.append(expect)
    return suite, jobs, expects


def main():
    parser = suite_parser(argparse.ArgumentParser())
    parser.add_argument("--suite", action="append", default=[],
                        help="options of one block, quoted, in place of the ones above; "
                             "give it once per block to run several blocks on one pool")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="", help="run tests whose label contains this")
    parser.add_argument("--plusargs", nargs="*", default=[],
                        help="extra plusargs for every simulation, such as +STOP_AT_FAIL")
    options = parser.parse_args()
    EXTRA_ARGS.extend(options.plusargs)
    suites = [options]
    if options.suite:
        words = suite_parser(argparse.ArgumentParser(prog="--suite"))
        suites = [words.parse_args(shlex.split(text)) for text in options.suite]

    # Number the runs of each block in list order
    runs = []
    for suite_options in suites:
        suite, jobs, expects = read_suite(suite_options)
        for number, job in enumerate(jobs):
            label = "%s/%s" % (job[0], job[1])
            if options.only and options.only not in label:
                continue
            runs.append((suite, number, job, expects[number]))
    if not runs:
        print("runner: no test found")
        print("0 passed, 1 failed")
        return 1

    print("runner: %d runs on %d jobs" % (len(runs), options.jobs), flush=True)
    passed = failed = expected = unexpected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(run_case, job, suite, options.timeout, number, expect):
                   (suite, expect) for suite, number, job, expect in runs}
        for future in concurrent.futures.as_completed(futures):
            suite, expect = futures[future]
            label, result, summary, seconds, log = future.result()
            if suite["name"]:
                label = suite["name"] + " " + label
            if isinstance(summary, str):
                figure = summary
            else:
                figure = ("%s passed, %s failed" % summary) if summary else "no summary line"
            if result == "xfail":
                word = "XFAIL"
                expected += 1
            elif result == "pass" and expect is not None:
                word = "XPASS"
                unexpected += 1
            elif result == "pass":
                word = "PASS"
                passed += 1
            else:
                word = "FAIL"
                failed += 1
            print("%-5s %-44s %6.1f s  %s" % (word, label, seconds, figure), flush=True)
            if word in ("FAIL", "XPASS"):
                print("      log: %s" % os.path.relpath(log, ROOT), flush=True)

    print("runner: %d known failures (doc/known_issues.rst), %d unexpected passes"
          % (expected, unexpected))
    failed += unexpected
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

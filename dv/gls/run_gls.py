#!/usr/bin/env python3
"""Gerlach-DPRS gate-level checks."""

import argparse
import glob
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

# Summary lines here may carry a prefix of several words, such as "gls reset:"
SUMMARY = re.compile(r"^\s*(?:[\w ]+:\s*)?(\d+) passed, (\d+) failed\s*$", re.M)
MODULE = re.compile(r"^\s*module\s+(\w+)\b.*?^\s*endmodule\b", re.M | re.S)
NOTIFIER = re.compile(r"^(\s*)reg notifier;", re.M)
FLOP_OUTPUT = re.compile(r"^(\s*)buf \((QN?), (int_fwire_IQN?)\);", re.M)
REPORT = re.compile(r"Walltime [\d.]+ s .*?allocated ([\d.]+) MB")

# Cells that the project models itself, so the platform's copies are left out
OWN_MODELS = {
    "ICGx1_ASAP7_75t_R": "dv/gls/ICGx1_ASAP7_75t_R.v",
    "fakeregfile_32x46": "dv/gls/fakeregfile_32x46.v",
}
# Icarus checks: name, label, top, testbench, prefix of its progress lines
ICARUS_CHECKS = [
    ("reset", "reset from X", "tb_gls_reset", "dv/gls/tb_gls_reset.sv", "gls reset:"),
    ("traffic", "traffic from X", "tb_gls_traffic", "dv/gls/tb_gls_traffic.sv", "gls traffic:"),
]
TB_FILES = [
    "dv/top/gdp_tb_types_pkg.sv",
    "dv/top/gdp_tb_ma_pkg.sv",
    "dv/top/gdp_tb_pkg.sv",
    "dv/top/tb_top.sv",
]
PRS_ICARUS_CHECKS = [
    ("reset", "reset from X", "prs_gls_reset", "dv/gls/prs_gls_reset.sv", "gls reset:"),
    ("traffic", "traffic from X", "prs_gls_traffic", "dv/gls/prs_gls_traffic.sv", "gls traffic:"),
]
PRS_TB_FILES = [
    "+incdir+dv/parser/top",
    "rtl/gdp_pkg.sv",
    "rtl/gdp_prs_pkg.sv",
    "dv/parser/top/prs_model_pkg.sv",
    "dv/parser/top/prs_tb_pkg.sv",
    "dv/parser/top/tb_parser.sv",
]
MA_ICARUS_CHECKS = [
    ("regfile", "RAM wrappers", "ma_gls_regfile", "dv/gls/ma_gls_regfile.sv", "gls regfile:"),
    ("reset", "reset from X", "ma_gls_reset", "dv/gls/ma_gls_reset.sv", "gls reset:"),
    ("traffic", "traffic from X", "ma_gls_traffic", "dv/gls/ma_gls_traffic.sv", "gls traffic:"),
]
# The stage's bench without its bound assertions and cover points, which reach inside the RTL
MA_TB_FILES = [
    "+incdir+dv/ma/top",
    "rtl/gdp_pkg.sv",
    "rtl/gdp_ma_pkg.sv",
    "rtl/gdp_prs_pkg.sv",
    "dv/parser/top/prs_model_pkg.sv",
    "dv/ma/top/ma_model_pkg.sv",
    "dv/ma/top/ma_tb_pkg.sv",
    "dv/ma/top/tb_ma.sv",
]
# The stage's bench has no smoke or kat test, so it runs its known-answer group
# The hash test is left out, because its 110,000 cycles would take about 2 hours on the netlist
# at 16 cycles a second. Name it in --tests to run it.
MA_TESTS = ["flow_counter", "counter64", "count_min", "bloom", "max", "routing"]

# Blocks: netlist top, Icarus checks, top-level testbench, its files and tests, more macro models
BLOCKS = {
    "deparser": {"top": "gdp_top", "checks": ICARUS_CHECKS, "bench": "tb_top",
                 "files": TB_FILES, "scapy": None, "tests": ["smoke", "kat"], "macros": []},
    "parser": {"top": "gdp_parser_top", "checks": PRS_ICARUS_CHECKS, "bench": "tb_parser",
               "files": PRS_TB_FILES, "scapy": "dv/parser/scripts/prs_scapy.py",
               "tests": ["smoke", "kat"], "macros": []},
    "ma": {"top": "gdp_ma_top", "checks": MA_ICARUS_CHECKS, "bench": "tb_ma",
           "files": MA_TB_FILES, "scapy": None, "tests": MA_TESTS,
           "macros": ["dv/gls/fakeregfile_128x64.v"]},
}


def say(text):
    print("gls: " + text, flush=True)


def run(command, log, timeout, prefix=None):
    """Run one command into its log, echo the lines that start with prefix, return (status,
    output)."""
    say("running %s" % " ".join(os.path.relpath(word, ROOT) if word.startswith(ROOT) else word
                                for word in command[:3]) + (" ..." if len(command) > 3 else ""))
    lines = []
    timed_out = []
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)

        # Kill a run that outlives the time limit, even when it prints nothing
        def stop():
            timed_out.append(True)
            process.kill()

        timer = threading.Timer(timeout, stop)
        timer.start()
        try:
            for line in process.stdout:
                handle.write(line)
                handle.flush()
                lines.append(line)
                if prefix and line.startswith(prefix):
                    print("  " + line.rstrip(), flush=True)
            status = process.wait()
        finally:
            timer.cancel()
        if timed_out:
            handle.write("gls: time-out after %d s\n" % timeout)
    if timed_out:
        say("time-out after %d s" % timeout)
        status = status or -1
    return status, "".join(lines)


def prepare_cells(cell_dir, build, folder="cells", for_verilator=False):
    """Write the platform's RVT models without the cells that have project models."""
    sources = sorted(glob.glob(os.path.join(cell_dir, "*RVT*.v")))
    empty = os.path.join(cell_dir, "empty.v")
    if not sources or not os.path.exists(empty):
        say("no RVT models or empty.v in %s" % cell_dir)
        return None
    out_dir = os.path.join(build, folder)
    os.makedirs(out_dir, exist_ok=True)
    files = []
    tied = 0
    delayed = 0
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

        # Adapt the sequential cells to Verilator
        # Verilator ignores the timing checks that drive the notifier, yet gives every flop its
        # own trigger on the free notifier reg, which doubles the generated C++. Tie it to 0.
        # Verilator also updates UDP flops like blocking assignments, so a flop on a gated clock
        # can see a new value from a flop on the ungated clock in the same edge, or the reverse.
        # A 10 ps clock-to-Q delay lets every flop sample before any output moves.
        if for_verilator:
            text, count = NOTIFIER.subn(r"\1wire notifier = 1'b0;", text)
            tied += count
            text, count = FLOP_OUTPUT.subn(r"\1buf #0.01 (\2, \3);", text)
            delayed += count

        target = os.path.join(out_dir, os.path.basename(source))
        with open(target, "w") as handle:
            handle.write(text)
        files.append(target)
        if dropped:
            say("%s: project models used for %s" % (os.path.basename(source), ", ".join(dropped)))
    if for_verilator:
        if not tied or not delayed:
            say("no notifier or flop output found in %s" % cell_dir)
            return None
        say("%s: %d notifiers tied to 0, %d flop outputs given 10 ps" % (folder, tied, delayed))
    return files + [empty]


def check_netlist(netlist, top="gdp_top"):
    """Return the module names the netlist defines, or None."""
    if not os.path.exists(netlist):
        say("netlist %s not found" % netlist)
        return None
    with open(netlist) as handle:
        names = set(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    if top not in names:
        say("netlist %s has no %s" % (netlist, top))
        return None
    return names


def icarus_check(build, models, netlist, name, top, testbench, prefix, timeout):
    """Compile one testbench on the netlist in Icarus and run it."""
    binary = os.path.join(build, top + ".vvp")
    log = os.path.join(build, name + "-build.log")
    command = ["iverilog", "-g2012", "-I", os.path.join(ROOT, "dv/gls"), "-o", binary, "-s",
               top] + models + [netlist, os.path.join(ROOT, testbench)]
    start = time.time()
    status, output = run(command, log, timeout)
    if status != 0:
        say("Icarus build failed, log %s" % log)
        print(output[-3000:])
        return False
    say("compiled in %.0f s" % (time.time() - start))
    start = time.time()
    status, output = run(["vvp", "-n", binary], os.path.join(build, name + ".log"), timeout,
                         prefix)
    ok, summary = run_tests.verdict(status, output, SUMMARY)
    figure = ("%s passed, %s failed" % summary) if summary else "no summary line"
    say("%s: %s, status %d, %.0f s" % (name, figure, status, time.time() - start))
    return ok


def find_clang():
    """Return clang++ from PATH, plain or the newest versioned name, or None."""
    if shutil.which("clang++"):
        return "clang++"
    versions = []
    for folder in os.environ.get("PATH", "").split(os.pathsep):
        for path in glob.glob(os.path.join(folder, "clang++-[0-9]*")):
            number = os.path.basename(path).split("-")[1]
            if number.isdigit():
                versions.append((int(number), os.path.basename(path)))
    return max(versions)[1] if versions else None


def bench_file(name):
    """Return a testbench file or +incdir+ option with its path made absolute."""
    if name.startswith("+incdir+"):
        return "+incdir+" + os.path.join(ROOT, name[len("+incdir+"):])
    return os.path.join(ROOT, name)


def test_args(block, build, name, timeout):
    """Return the plusargs of one top-level test, or None when its cases cannot be made."""
    if not block["scapy"] or name != "kat":
        return []

    # Generate the parser's known-answer cases
    cases = os.path.join(build, "cases-kat")
    os.makedirs(cases, exist_ok=True)
    command = [sys.executable, os.path.join(ROOT, block["scapy"]), "gen", "--suite", "std",
               "--out", cases]
    status, _ = run(command, os.path.join(build, "cases-kat.log"), timeout)
    if status != 0:
        say("known-answer cases not made, log %s" % os.path.join(build, "cases-kat.log"))
        return None
    return ["+CASES=" + cases]


def top_test(build, models, netlist, tests, jobs, cxx, opt, timeout, block=BLOCKS["deparser"]):
    """Build the block's top-level testbench on the netlist in Verilator and run the tests."""
    obj = os.path.join(build, "top")
    bench = block["bench"]
    command = ["verilator", "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-Wno-SPECIFYIGN", "--x-initial", "unique", "--x-assign", "unique",
               "--top-module", bench, "-Mdir", obj, "-o", "V" + bench]
    command += models + [netlist] + [bench_file(name) for name in block["files"]]

    # Verilate
    log = os.path.join(build, "top-verilate.log")
    start = time.time()
    status, output = run(command, log, timeout)
    if status != 0:
        say("verilation failed, log %s" % log)
        print(output[-3000:])
        return False
    found = REPORT.search(output)
    say("verilated in %.0f s%s" % (time.time() - start,
                                   ", %s MB allocated" % found.group(1) if found else ""))

    # Compile the C++
    # Use clang for the netlist. Its wide OR trees come out as expressions about 120
    # parentheses deep, and gcc 12 needs over 10 GB for such a file where clang needs 0.3 GB.
    flags = ["CXX=" + cxx, "LINK=" + cxx, "OPT_FAST=" + opt, "OPT_SLOW=" + opt, "OPT_GLOBAL=" + opt]
    if "clang" in os.path.basename(cxx):
        flags += ["CFG_CXXFLAGS_STD=-std=gnu++20", "CFG_CXXFLAGS_COROUTINES=",
                  "CFG_CXXFLAGS_PCH_I=-include-pch", "CFG_GCH_IF_CLANG=.gch",
                  "USER_CPPFLAGS=-Wno-unknown-warning-option"]
    command = ["make", "-j", str(jobs), "-C", obj, "-f", "V%s.mk" % bench] + flags
    log = os.path.join(build, "top-compile.log")
    start = time.time()
    status, output = run(command, log, timeout)
    if status != 0:
        say("C++ compile failed, log %s" % log)
        print(output[-3000:])
        return False
    say("compiled in %.0f s with %s %s" % (time.time() - start, cxx, opt))

    # Run each test
    ok = True
    for name in tests:
        extra = test_args(block, build, name, timeout)
        if extra is None:
            print("  FAIL top/%s  no cases" % name, flush=True)
            ok = False
            continue
        command = [os.path.join(obj, "V" + bench), "+verilator+rand+reset+2", "+verilator+seed+1",
                   "+TEST=" + name, "+SEED=1"] + extra
        start = time.time()
        status, output = run(command, os.path.join(build, "top-%s.log" % name), timeout)
        passed, summary = run_tests.verdict(status, output, SUMMARY)
        figure = ("%s passed, %s failed" % summary) if summary else "no summary line"
        print("  %-4s top/%s  %s  (%.0f s)" % ("PASS" if passed else "FAIL", name, figure,
                                              time.time() - start), flush=True)
        ok = ok and passed
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="deparser")
    parser.add_argument("--netlist", required=True, help="synthesized netlist of the block")
    parser.add_argument("--build", default="build-gls")
    parser.add_argument("--cells", required=True, help="the platform's verilog/stdcell folder")
    parser.add_argument("--extra", nargs="*", default=[], help="more cell models")
    parser.add_argument("--tests", nargs="+", help="top-level tests, the block's own by default")
    parser.add_argument("--checks", nargs="+", choices=["regfile", "reset", "traffic", "top"],
                        help="checks to run, every check of the block by default")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cxx", help="C++ compiler of the top build, clang++ by default")
    parser.add_argument("--opt", default="-O0", help="its optimisation level")
    parser.add_argument("--timeout", type=int, default=7200)
    options = parser.parse_args()
    block = BLOCKS[options.block]
    build = os.path.abspath(options.build)
    netlist = os.path.abspath(options.netlist)
    os.makedirs(build, exist_ok=True)

    # Collect the netlist and the cell models
    if options.block != "deparser":
        say("block %s, top %s" % (options.block, block["top"]))
    say("netlist %s" % netlist)
    if check_netlist(netlist, block["top"]) is None:
        print("gls: 0 passed, 1 failed")
        return 1
    own = [os.path.join(ROOT, path) for path in list(OWN_MODELS.values()) + block["macros"]]
    missing = [path for path in own if not os.path.exists(path)]
    if missing:
        say("cell model %s not found" % ", ".join(os.path.relpath(path, ROOT) for path in missing))
        print("gls: 0 passed, 1 failed")
        return 1
    tests = options.tests or block["tests"]
    checks = options.checks or [check[0] for check in block["checks"]] + ["top"]
    unknown = [name for name in checks
               if name != "top" and name not in [check[0] for check in block["checks"]]]
    if unknown:
        say("no %s check for the %s" % (" or ".join(unknown), options.block))
        print("gls: 0 passed, 1 failed")
        return 1
    extra = [os.path.abspath(path) for path in options.extra]

    # Run the chosen checks
    results = []
    icarus = [check for check in block["checks"] if check[0] in checks]
    icarus_cells = None
    missing = [tool for tool in ("iverilog", "vvp") if not shutil.which(tool)]
    if icarus and missing:
        say("%s not found on PATH" % " and ".join(missing))
    elif icarus:
        version = subprocess.run(["iverilog", "-V"], capture_output=True, text=True).stdout
        say((version.splitlines() or ["iverilog -V printed nothing"])[0])
        icarus_cells = prepare_cells(options.cells, build)
    for name, label, top, testbench, prefix in icarus:
        say("%s (Icarus)" % label)
        ok = icarus_cells is not None and icarus_check(build, own + icarus_cells + extra, netlist,
                                                       name, top, testbench, prefix,
                                                       options.timeout)
        results.append((label, ok))
    if "top" in checks:
        say("top-level tests %s (Verilator)" % " ".join(tests))
        cxx = options.cxx or find_clang()
        if not cxx or not shutil.which(cxx):
            say("C++ compiler %s not found" % (cxx or "clang++"))
            cells = None
        else:
            cells = prepare_cells(options.cells, build, "cells-verilator", for_verilator=True)
        ok = cells is not None and top_test(build, own + cells + extra, netlist, tests,
                                            options.jobs, cxx, options.opt, options.timeout, block)
        results.append(("top-level tests", ok))

    for label, ok in results:
        say("%-16s %s" % (label, "PASS" if ok else "FAIL"))
    passed = sum(1 for _, ok in results if ok)
    print("gls: %d passed, %d failed" % (passed, len(results) - passed))
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())

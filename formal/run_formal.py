#!/usr/bin/env python3
"""Gerlach-DPRS proof runner."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

FORMAL = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(FORMAL)
DONE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
MARGIN = 60

# Proof lists of the blocks, and the known issues that each list's expected failures refer to
BLOCKS = {"deparser": "proofs.txt", "parser": os.path.join("parser", "proofs.txt"),
          "ma": os.path.join("ma", "proofs.txt")}
ISSUES = {".": "doc/known_issues.rst", "parser": "doc/parser/known_issues.rst",
          "ma": "doc/ma/known_issues.rst"}


def read_list(path):
    """Return (name, sby file, task, xfail) for each line of the proof list."""
    proofs = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            xfail = words[-1] == "xfail"
            if xfail:
                words = words[:-1]
            if len(words) != 3:
                raise SystemExit("formal: bad line in %s: %s" % (path, line.strip()))
            proofs.append((words[0], words[1], words[2], xfail))
    return proofs


def describe(sby, task, folder=FORMAL):
    """Read the engine, kind, depth and time limit of one task from its sby file."""
    done = subprocess.run(["sby", "--dumpcfg", sby, task], cwd=folder, capture_output=True,
                          text=True, check=True)
    section = None
    options = {}
    engines = []
    structural = False
    for line in done.stdout.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
        elif line and section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif line and section == "engines":
            engines.append(line)
        elif section == "script" and line.startswith("select -assert"):
            structural = True
    mode = options.get("mode", "")
    engine = " ".join(engines)
    depth = options.get("depth", "20")
    if structural:
        kind, depth = "structural (yosys)", "-"
    elif mode == "prove" and "pdr" in engine:
        kind, depth = "unbounded (pdr)", "-"
    elif mode == "prove":
        kind = "unbounded (k-induction)"
    elif mode == "bmc":
        kind = "bounded"
    else:
        kind = mode
    return engine, kind, depth, int(options.get("timeout", "0"))


def run_proof(proof, build, folder=FORMAL):
    """Run one task and return its result word, seconds and log."""
    name, sby, task, _ = proof
    engine, kind, depth, limit = describe(sby, task, folder)
    workdir = os.path.join(build, name)
    log = os.path.join(build, name + ".log")
    command = ["sby", "-f", "-d", workdir, sby, task]
    start = time.time()
    if limit <= 0:
        result = "ERROR"
        output = "formal: no timeout option in %s task %s\n" % (sby, task)
    else:
        try:
            done = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                  timeout=limit + MARGIN)
            output = done.stdout + done.stderr
            found = DONE.findall(output)
            result = found[-1][0] if found else "ERROR"
            if result == "PASS" and (done.returncode != 0 or found[-1][1] != "0"):
                result = "ERROR"
        except subprocess.TimeoutExpired as expired:
            output = expired.stdout or ""
            if isinstance(output, bytes):
                output = output.decode(errors="replace")
            output += "\nformal: wall-clock time-out after %d s\n" % (limit + MARGIN)
            result = "TIMEOUT"
    with open(log, "w") as handle:
        handle.write("$ (cd %s && " % os.path.relpath(folder, ROOT) + " ".join(command) + ")\n"
                     + output)
    return name, engine, kind, depth, result, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="run proofs whose name contains this")
    parser.add_argument("--block", choices=sorted(BLOCKS), nargs="+", default=["deparser"],
                        help="run the proof lists of these blocks, all on one pool")
    parser.add_argument("--proofs", default="",
                        help="proof list to run instead, with its sby files beside it")
    options = parser.parse_args()
    root_build = os.path.join(os.path.abspath(options.build), "formal")

    # Collect the proof lists
    lists = []
    if options.proofs:
        listing = os.path.abspath(options.proofs)
        lists.append((os.path.splitext(os.path.basename(listing))[0], listing,
                      os.path.join(root_build, os.path.splitext(os.path.basename(listing))[0])))
    else:
        for block in options.block:
            lists.append((block, os.path.join(FORMAL, BLOCKS[block]),
                          root_build if block == "deparser" else os.path.join(root_build, block)))
    jobs = []
    for block, listing, build in lists:
        if not os.path.isfile(listing):
            print("formal: no proof list %s" % listing)
            print("0 passed, 1 failed")
            return 1
        folder = os.path.dirname(listing)
        os.makedirs(build, exist_ok=True)
        proofs = read_list(listing)
        if not proofs:
            print("formal: %s lists no proof" % listing)
            print("0 passed, 1 failed")
            return 1
        if options.only:
            proofs = [proof for proof in proofs if options.only in proof[0]]
        for proof in proofs:
            limit = describe(proof[1], proof[2], folder)[3]
            jobs.append((block, proof, build, folder, limit))
    if not jobs:
        print("formal: no proof found")
        print("0 passed, 1 failed")
        return 1

    # Start the proofs with the longest time limits first, so that none starts last
    jobs.sort(key=lambda job: -job[4])
    print("formal: %d proofs of %s on %d jobs" % (len(jobs), ", ".join(name for name, _, _ in lists),
                                                  options.jobs), flush=True)
    print("%-6s %-8s %-20s %-18s %-24s %5s %8s" % ("result", "block", "proof", "engine", "kind",
                                                    "depth", "time"), flush=True)
    counts = {block: [0, 0, 0, 0] for block, _, _ in lists}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(run_proof, proof, build, folder): (block, proof)
                   for block, proof, build, folder, _ in jobs}
        for future in concurrent.futures.as_completed(futures):
            block, proof = futures[future]
            name, engine, kind, depth, result, seconds, log = future.result()
            word = result
            count = counts[block]
            if proof[3]:
                if result == "FAIL":
                    word = "XFAIL"
                    count[2] += 1
                elif result == "PASS":
                    word = "XPASS"
                    count[3] += 1
                else:
                    count[1] += 1
            elif result == "PASS":
                count[0] += 1
            else:
                count[1] += 1
            print("%-6s %-8s %-20s %-18s %-24s %5s %6.1f s" % (word, block, name, engine, kind,
                                                              depth, seconds), flush=True)
            if word not in ("PASS", "XFAIL"):
                print("       log: %s" % os.path.relpath(log, ROOT), flush=True)

    # Report each list against its own known issues
    passed = failed = 0
    for block, listing, _ in lists:
        issues = ISSUES.get(os.path.relpath(os.path.dirname(listing), FORMAL),
                            "doc/known_issues.rst")
        count = counts[block]
        print("formal: %s, %d passed, %d failed, %d known failures (%s), %d unexpected passes"
              % (block, count[0], count[1], count[2], issues, count[3]))
        passed += count[0]
        failed += count[1] + count[3]
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

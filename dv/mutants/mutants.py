#!/usr/bin/env python3
"""Gerlach-DPRS planted-fault runner."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
# Each block's table, its testbench folder, its build targets and its slowest tests to start
BLOCKS = {
    "deparser": {"table": "mutants.tsv", "dv": "dv", "top": "top", "unit_target": "unit-bin-",
                 "top_target": "top-bin", "scapy": "dv/scripts/gdp_scapy.py",
                 "slow": ["top/", "unit/decoder", "unit/apb", "unit/framer"], "quick": True},
    "parser": {"table": "parser_mutants.tsv", "dv": "dv/parser", "top": "parser",
               "unit_target": "parser-unit-bin-", "top_target": "parser-top-bin",
               "scapy": "dv/parser/scripts/prs_scapy.py",
               "slow": ["top/", "unit/stage", "unit/apb", "unit/ingress"], "quick": False},
    "ma": {"table": "ma_mutants.tsv", "dv": "dv/ma", "top": "ma", "unit_target": "ma-unit-bin-",
           "top_target": "ma-top-bin", "scapy": "dv/parser/scripts/prs_scapy.py",
           "slow": ["top/", "unit/salu", "unit/match"], "quick": True},
}
BLOCK = BLOCKS["deparser"]
TABLE = os.path.join(ROOT, "dv", "mutants", BLOCK["table"])
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]
SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\s*$", re.M)

# Fault operators, tried in this order from a rotating start
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"(?<![&|])&&(?![&|])", "||"),
    ("or-to-and", r"(?<![&|])\|\|(?![&|])", "&&"),
    ("bitand-to-bitor", r"(?<=[\w\)\]] )&(?= [\w~!\(\{])", "|"),
    ("bitor-to-bitand", r"(?<=[\w\)\]] )\|(?= [\w~!\(\{])", "&"),
    ("plus-to-minus", r"(?<=[\w\)\]] )\+(?= [\w\(\{'])", "-"),
    ("minus-to-plus", r"(?<=[\w\)\]] )-(?= [\w\(\{'])", "+"),
    ("lt-to-le", r"(?<=[\w\)\]] )<(?= [\w\(\{'])", "<="),
    ("ge-to-gt", r"(?<=[\w\)\]] )>=(?= [\w\(\{'])", ">"),
    ("drop-invert", r"(?<![\w\)\]])~(?=[\w\(\{])", ""),
    ("drop-not", r"(?<![\w\)\]=!])!(?=[\w\(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("negate-if", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|take|fire|advance|rst|state|count|last|first|full|empty|hold|en\b|_en|"
    r"push|pop|drop|trunc|start|done|busy|idle|pending|bank|wr_|rd_|rb_|err")


def candidate_lines(path):
    """Yield (number, text) for logic lines outside the assertion section."""
    skipping = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                skipping = True
            if skipping:
                if stripped.startswith("`endif"):
                    skipping = False
                continue
            if not stripped or stripped.startswith("//") or stripped.startswith("localparam"):
                continue
            if re.match(r"^(input|output|logic|wire|typedef|parameter|import|module|"
                        r"endmodule|function|endfunction|return|genvar|for)\b", stripped):
                continue
            if any(re.search(pattern, stripped) for _, pattern, _ in OPERATORS):
                yield number, text.rstrip("\n")


def mutate(text, start):
    """Apply the first operator that matches, from a rotating start."""
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, text


def shuffled(items, seed):
    """Order items with shuf and a fixed random source."""
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((("%d\n" % seed) * 200000).encode())
    try:
        done = subprocess.run(["shuf", "--random-source=" + source.name],
                              input="\n".join(items) + "\n", capture_output=True,
                              text=True, check=True)
    finally:
        os.remove(source.name)
    return [line for line in done.stdout.split("\n") if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE) as handle:
        header = [line for line in handle if line.startswith("#")]
    with open(TABLE, "w", newline="") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(options):
    """Add rows for one unit: half control lines, half data lines."""
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    control, data = [], []
    for path in options.files:
        for number, text in candidate_lines(os.path.join(ROOT, path)):
            if (path, text) in taken:
                continue
            key = "%s:%d" % (path, number)
            (control if CONTROL_WORDS.search(text) else data).append(key)
    control_count = {"control": options.count, "data": 0}.get(options.kind, (options.count + 1) // 2)
    picks = []
    for pool, count in ((control, control_count), (data, options.count - control_count)):
        picks += [(key, pool is control) for key in shuffled(pool, options.seed)[:count]]
    for key, is_control in picks:
        path, number = key.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().split("\n")[int(number) - 1]
        operator, new = mutate(text, next_id)
        rows.append({"id": "M%02d" % next_id, "unit": options.unit, "file": path,
                     "line": number, "kind": "control" if is_control else "data",
                     "operator": operator, "old": text.strip(), "new": new.strip(),
                     "test": options.test, "waiver": ""})
        print("draw: M%02d %s:%s %s" % (next_id, path, number, operator))
        next_id += 1
    write_table(rows)
    return 0


def apply(row, tree):
    """Apply a row to a copy; return False when its line is gone."""
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [number - 1 for number, text in candidate_lines(path) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda found: abs(found + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, build, timeout):
    tree = os.path.join(build, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    for folder in ("rtl", "dv", "syn"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(tree, folder))
    shutil.copy(os.path.join(ROOT, "Makefile"), tree)
    if not apply(row, tree):
        return row, "line gone"
    kind, name = row["test"].split("/", 1)
    name = name.split()[0]
    target = BLOCK["unit_target"] + name if kind == "unit" else BLOCK["top_target"]
    build_dir = "build" if BLOCK is BLOCKS["deparser"] else "build/" + BLOCK["top"]
    # Build without C++ optimization where each test is short, because one run follows each
    # build. The parser's unit tests run for minutes, and unoptimized they pass the time limit.
    done = subprocess.run(["make", "-C", tree, "--no-print-directory", target, "BUILD=build",
                           "BUILD_JOBS=1", "QUICK=%d" % BLOCK["quick"]], capture_output=True,
                          text=True)
    if done.returncode != 0:
        return row, "no build"

    # Stop the run at its first failing check
    runner = [sys.executable, "dv/scripts/run_tests.py", "--build", build_dir, "--dv",
              BLOCK["dv"], "--top", BLOCK["top"], "--scapy", BLOCK["scapy"], "--jobs", "1",
              "--only", row["test"], "--timeout", str(timeout), "--plusargs", "+STOP_AT_FAIL"]
    if BLOCK is not BLOCKS["deparser"]:
        runner.append("--no-check")
    done = subprocess.run(runner, cwd=tree, capture_output=True, text=True)
    if done.returncode != 0 and "time-out" in done.stdout:
        return row, "time-out"
    if done.returncode != 0 and "crashed" in done.stdout:
        return row, "crash"
    return row, "killed" if done.returncode != 0 else "survived"


def first_to_start(row):
    """Rank the rows so that the slowest builds and runs start first."""
    slow = BLOCK["slow"]
    return next((rank for rank, prefix in enumerate(slow) if row["test"].startswith(prefix)),
                len(slow))


def run(options):
    rows = read_table()
    if options.only:
        rows = [row for row in rows if row["id"] in options.only]
    if not rows:
        print("mutants: table is empty")
        print("0 passed, 1 failed")
        return 1
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    results = {}
    order = sorted(rows, key=first_to_start)
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, row, build, options.timeout) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, status = future.result()
            results[row["id"]] = status
            print("%-4s %-9s %-28s %-16s %s" % (row["id"], status, row["file"], row["operator"],
                                                row["test"]), flush=True)
    survivors = [row for row in rows if results[row["id"]] == "survived"]
    waived = [row for row in survivors if row["waiver"]]
    broken = [row for row in rows
              if results[row["id"]] in ("no build", "line gone", "time-out", "crash")]
    killed = sum(1 for status in results.values() if status == "killed")
    print("mutants: %d killed, %d survived (%d waived), %d not run" %
          (killed, len(survivors), len(waived), len(broken)))
    failed = len(survivors) - len(waived) + len(broken) + max(0, len(waived) - 2)
    print("%d passed, %d failed" % (killed + len(waived), failed))
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["both", "control", "data"], default="both")
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--only", nargs="*", default=[], help="run only these rows")
    for command in (draw_parser, run_parser):
        command.add_argument("--block", choices=sorted(BLOCKS), default="deparser")
    options = parser.parse_args()
    global BLOCK, TABLE
    BLOCK = BLOCKS[options.block]
    TABLE = os.path.join(ROOT, "dv", "mutants", BLOCK["table"])
    return draw(options) if options.command == "draw" else run(options)


if __name__ == "__main__":
    sys.exit(main())

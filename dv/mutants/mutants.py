#!/usr/bin/env python3
"""Gerlach-DPRS planted-fault runner."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import queue
import tempfile
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
# Each block's table, its testbench folder and its build targets
BLOCKS = {
    "deparser": {"table": "mutants.tsv", "dv": "dv", "top": "top", "unit_target": "unit-bin-",
                 "top_target": "top-bin", "scapy": "dv/scripts/gdp_scapy.py", "quick": True},
    "parser": {"table": "parser_mutants.tsv", "dv": "dv/parser", "top": "parser",
               "unit_target": "parser-unit-bin-", "top_target": "parser-top-bin",
               "scapy": "dv/parser/scripts/prs_scapy.py", "quick": False},
    "ma": {"table": "ma_mutants.tsv", "dv": "dv/ma", "top": "ma", "unit_target": "ma-unit-bin-",
           "top_target": "ma-top-bin", "scapy": "dv/parser/scripts/prs_scapy.py", "quick": True},
}
BLOCK = BLOCKS["deparser"]

# Rows to start first, by the build and run time of their testbench, the longest first
SLOW = [("parser", "unit/ingress"), ("parser", "unit/apb"), ("parser", "top/"),
        ("parser", "unit/extract"), ("ma", "top/"), ("deparser", "top/"),
        ("parser", "unit/stage"), ("deparser", "unit/apb"), ("deparser", "unit/decoder"),
        ("deparser", "unit/updater"), ("ma", "unit/salu"), ("ma", "unit/match")]

# Testbenches whose design Verilator inlines into the model root, so that a planted line
# changes the root header and every C++ file with it. They keep the grouped build, which
# compiles them in about half the time when the cache cannot serve them.
GROUPED = [("deparser", "unit/apb"), ("ma", "top/")]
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


def read_table(table=None):
    table = table or TABLE
    if not os.path.exists(table):
        return []
    with open(table) as handle:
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
            if (path, text.strip()) in taken:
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


def run_one(row, block, build, timeout, built_event):
    """Plant one row in its own copy, build its testbench and run its test."""
    settings = BLOCKS[block]
    tree = os.path.join(build, "mutants-" + block, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    for folder in ("rtl", "dv", "syn"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(tree, folder))
    shutil.copy(os.path.join(ROOT, "Makefile"), tree)
    if not apply(row, tree):
        built_event()
        return row, "line gone", 0.0, 0.0
    kind, name = row["test"].split("/", 1)
    name = name.split()[0]
    target = settings["unit_target"] + name if kind == "unit" else settings["top_target"]
    build_dir = "build" if block == "deparser" else "build/" + settings["top"]

    # Build without C++ optimization where each test is short, because one run follows each
    # build. The parser's unit tests run for minutes, and unoptimized they pass the time limit.
    # Keep one C++ file per Verilator output file, so that the compiler cache in the outer
    # build folder serves every file that the planted line leaves unchanged.
    command = ["make", "-C", tree, "--no-print-directory", target, "BUILD=build",
               "BUILD_JOBS=1", "QUICK=%d" % settings["quick"]]
    if not is_grouped(block, row):
        command.append("OUTPUT_GROUPS=0")
    start = time.time()
    done = subprocess.run(command, capture_output=True, text=True, env=cache_env(build))
    built = time.time() - start
    built_event()
    with open(os.path.join(tree, "build.log"), "w") as handle:
        handle.write("$ " + " ".join(command) + "\n" + done.stdout + done.stderr)
    if done.returncode != 0:
        return row, "no build", built, 0.0

    # Stop the run at its first failing check
    runner = [sys.executable, "dv/scripts/run_tests.py", "--build", build_dir, "--dv",
              settings["dv"], "--top", settings["top"], "--scapy", settings["scapy"], "--jobs",
              "1", "--only", row["test"], "--timeout", str(timeout), "--plusargs",
              "+STOP_AT_FAIL"]
    if block != "deparser":
        runner.append("--no-check")
    start = time.time()
    done = subprocess.run(runner, cwd=tree, capture_output=True, text=True)
    ran = time.time() - start
    if done.returncode != 0 and "time-out" in done.stdout:
        return row, "time-out", built, ran
    if done.returncode != 0 and "crashed" in done.stdout:
        return row, "crash", built, ran
    return row, "killed" if done.returncode != 0 else "survived", built, ran


def cache_env(build):
    """Point the testbench builds at one compiler cache in the outer build folder."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
        env.setdefault("CCACHE_BASEDIR", ROOT)
    return env


def is_grouped(block, row):
    return any(name == block and row["test"].startswith(prefix) for name, prefix in GROUPED)


def cost(row, block):
    """Rank a row by the usual build and run time of its testbench."""
    return next((len(SLOW) - rank for rank, (name, prefix) in enumerate(SLOW)
                 if name == block and row["test"].startswith(prefix)), 0)


def schedule(rows, build, jobs, timeout):
    """Run the rows on a pool, longest first, and yield each result as it ends.

    The first row of each testbench builds alone, and the others of that testbench wait
    for it, because they then find all but the planted file's C++ in the compiler cache.
    """
    groups = {}
    for block, row in rows:
        kind, name = row["test"].split()[0].split("/", 1)
        groups.setdefault((block, "top" if kind == "top" else name), []).append((block, row))
    order = {id(row): number for number, (_, row) in enumerate(rows)}

    def rank(item):
        return -cost(item[1], item[0]), order[id(item[1])]

    ready = []
    waiting = {}
    for key, members in groups.items():
        members.sort(key=rank)
        if is_grouped(*members[0]):
            ready.extend((key, item) for item in members)
        else:
            ready.append((key, members[0]))
            waiting[key] = members[1:]
    ready.sort(key=lambda entry: rank(entry[1]))
    lock = threading.Condition()
    results = queue.Queue()
    left = [len(rows)]

    def release(key):
        with lock:
            ready.extend((key, item) for item in waiting.pop(key, []))
            ready.sort(key=lambda entry: rank(entry[1]))
            lock.notify_all()

    def worker():
        while True:
            with lock:
                while not ready and left[0] > 0:
                    lock.wait()
                if not ready:
                    return
                key, (block, row) = ready.pop(0)
                left[0] -= 1
                if left[0] == 0:
                    lock.notify_all()
            try:
                results.put((block,) + run_one(row, block, build, timeout,
                                               lambda key=key: release(key)))
            except Exception as error:
                results.put((block, row, "crash (%s)" % error, 0.0, 0.0))
            release(key)

    for _ in range(jobs):
        threading.Thread(target=worker, daemon=True).start()
    for _ in range(len(rows)):
        yield results.get()


def run(options):
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    rows = []
    for block in options.block:
        table = os.path.join(ROOT, "dv", "mutants", BLOCKS[block]["table"])
        block_rows = read_table(table)
        if not block_rows:
            print("mutants: %s table is empty" % block)
            print("0 passed, 1 failed")
            return 1
        if options.only:
            block_rows = [row for row in block_rows if row["id"] in options.only]
        rows += [(block, row) for row in block_rows]
    if not rows:
        print("mutants: no row matches %s" % " ".join(options.only))
        print("0 passed, 1 failed")
        return 1
    blocks = [block for block in options.block if any(name == block for name, _ in rows)]
    print("mutants: %d rows of %s on %d jobs" % (len(rows), ", ".join(blocks),
                                                 options.jobs), flush=True)
    results = {}
    for block, row, status, built, ran in schedule(rows, build, options.jobs, options.timeout):
        results[(block, row["id"])] = status
        print("%-8s %-4s %-9s %-28s %-16s %-18s build %4.0f s, run %4.0f s"
              % (block, row["id"], status, row["file"], row["operator"], row["test"], built,
                 ran), flush=True)

    # Judge each table on its own
    passed = failed = 0
    for block in blocks:
        block_rows = [row for name, row in rows if name == block]
        status = {row["id"]: results[(block, row["id"])] for row in block_rows}
        survivors = [row for row in block_rows if status[row["id"]] == "survived"]
        waived = [row for row in survivors if row["waiver"]]
        broken = [row for row in block_rows if status[row["id"]] not in ("killed", "survived")]
        killed = sum(1 for word in status.values() if word == "killed")
        print("mutants: %s, %d killed, %d survived (%d waived), %d not run" %
              (block, killed, len(survivors), len(waived), len(broken)))
        passed += killed + len(waived)
        failed += len(survivors) - len(waived) + len(broken) + max(0, len(waived) - 2)
    print("%d passed, %d failed" % (passed, failed))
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
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--only", nargs="*", default=[], help="run only these rows")
    draw_parser.add_argument("--block", choices=sorted(BLOCKS), default="deparser")
    run_parser.add_argument("--block", choices=sorted(BLOCKS), nargs="+", default=["deparser"],
                            help="tables to run, all on one pool")
    options = parser.parse_args()
    if options.command == "run":
        return run(options)
    global BLOCK, TABLE
    BLOCK = BLOCKS[options.block]
    TABLE = os.path.join(ROOT, "dv", "mutants", BLOCK["table"])
    return draw(options)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Gerlach-DPRS coverage check."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TARGET = 90.0
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")
BINS = ("covergroup", "user")
ASSERTIONS = "assertion section"
PLAN_ROW = re.compile(r"^\s*\* - ``(\w+\.\w+)``\s*$")


class Point:
    def __init__(self, fields):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.kind = fields.get("o", "")
        self.type = fields["t"]
        self.lines = set()
        for part in fields.get("S", "").split(","):
            if "-" in part:
                first, last = part.split("-")
                self.lines.update(range(int(first), int(last) + 1))
            elif part:
                self.lines.add(int(part))
        self.count = 0
        self.reason = None


def parse_data(path):
    """Return the points of a coverage data file, keyed without the instance."""
    points = {}
    with open(path, errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("\x01")[1:])
            if fields["t"] in BINS:
                ident = (fields["t"], fields.get("h", ""))
            else:
                ident = (fields["f"], fields["l"], fields.get("n", ""), fields["t"],
                         fields.get("o", ""))
            point = points.setdefault(ident, Point(fields))
            if fields["t"] in BINS:
                point.name = fields.get("h", "")
            point.count += int(count)
    return points


def normal(text):
    return " ".join(text.split())


def assertion_lines(lines):
    """Line numbers inside every `ifndef SYNTHESIS section."""
    inside = set()
    depth = 0
    start = None
    for number, text in enumerate(lines, 1):
        word = text.strip().split()[0] if text.strip() else ""
        if word in ("`ifdef", "`ifndef"):
            depth += 1
            if start is None and text.split()[1:2] == ["SYNTHESIS"] and word == "`ifndef":
                start = depth
        elif word == "`endif":
            if start == depth:
                start = None
            depth -= 1
        if start is not None:
            inside.add(number)
    return inside


def function_end(lines, first):
    """Line number of the endfunction that closes the function on line first."""
    for number in range(first, len(lines) + 1):
        if lines[number - 1].strip().startswith("endfunction"):
            return number
    return first


def read_exclusions(path):
    """Each line holds file | source text | kind | reason."""
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in text.rstrip("\n").split(" | ")]
            if len(parts) != 4 or not all(parts):
                sys.exit("coverage: %s:%d is not 'file | text | kind | reason'" % (path, number))
            kinds = ("all", "function") + ARMS
            if parts[2] not in kinds:
                sys.exit("coverage: %s:%d kind %s is not one of %s" % (path, number, parts[2],
                                                                       ", ".join(kinds)))
            rules.append({"number": number, "file": parts[0], "text": normal(parts[1]),
                          "kind": parts[2], "reason": parts[3], "matched": 0, "hit": []})
    return rules


def figures(points):
    """Line and branch figures of a set of points as (hit, total) pairs."""
    arms = [point for point in points if point.kind in ARMS]
    lines = collections.defaultdict(bool)
    for point in points:
        for number in point.lines:
            lines[number] |= point.count > 0
    return ((sum(lines.values()), len(lines)),
            (sum(1 for point in arms if point.count > 0), len(arms)))


def figures_block(rtl):
    """Block figures, with the lines of each file kept apart."""
    lines_hit = lines_all = arms_hit = arms_all = 0
    for name in rtl:
        line_pair, arm_pair = figures([point for point in rtl[name] if point.reason is None])
        lines_hit += line_pair[0]
        lines_all += line_pair[1]
        arms_hit += arm_pair[0]
        arms_all += arm_pair[1]
    return (lines_hit, lines_all), (arms_hit, arms_all)


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def plan_points(path):
    """Names in the first column of the tables under the Cover points heading."""
    names = []
    inside = False
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines):
        underline = lines[number + 1] if number + 1 < len(lines) else ""
        if text.strip() and underline and set(underline) <= set("-~=") and len(underline) >= 3:
            inside = text.strip() == "Cover points"
            continue
        found = PLAN_ROW.match(text)
        if inside and found:
            names.append(found.group(1))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of coverage data files")
    parser.add_argument("--out", required=True, help="folder for the merged data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan that names the cover points")
    parser.add_argument("--rtl", nargs="+", default=["rtl/*"],
                        help="source files of the block, as patterns from the repository root")
    parser.add_argument("--cover-dir", default="dv/top/",
                        help="testbench folder whose covergroups hold the cover points")
    options = parser.parse_args()
    failures = []

    # Merge the runs
    files = sorted(glob.glob(os.path.join(options.data, "*.dat")))
    if not files:
        print("coverage: no coverage data in %s" % options.data)
        print("0 passed, 1 failed")
        return 1
    merged = os.path.join(os.path.abspath(options.out), "merged.dat")
    annotated = os.path.join(os.path.abspath(options.out), "annotated")
    print("coverage: merging %d data files" % len(files), flush=True)
    done = subprocess.run(["verilator_coverage", "--write", merged] + files,
                          capture_output=True, text=True)
    if done.returncode != 0 or not os.path.exists(merged):
        print(done.stdout + done.stderr)
        print("coverage: verilator_coverage --write failed")
        print("0 passed, 1 failed")
        return 1
    done = subprocess.run(["verilator_coverage", "--annotate-points", "--annotate", annotated,
                           merged], cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0:
        print(done.stdout + done.stderr)
        failures.append("verilator_coverage --annotate failed")
    points = parse_data(merged)

    # Keep the RTL points and drop the assertion sections
    rtl = collections.defaultdict(list)
    sources = {}
    for point in points.values():
        if point.type in BINS or not any(fnmatch.fnmatchcase(point.file, pattern)
                                         for pattern in options.rtl):
            continue
        if point.file not in sources:
            with open(os.path.join(ROOT, point.file)) as handle:
                lines = handle.read().split("\n")
            sources[point.file] = (lines, assertion_lines(lines))
        lines, asserts = sources[point.file]
        if point.line in asserts:
            point.reason = ASSERTIONS
        rtl[point.file].append(point)

    if not rtl:
        failures.append("no RTL point in the data")

    # Apply the exclusion file
    rules = read_exclusions(options.exclusions)
    for rule in rules:
        if rule["file"] not in rtl:
            continue
        lines = sources[rule["file"]][0]
        starts = [number for number, text in enumerate(lines, 1) if rule["text"] in normal(text)]
        if rule["kind"] == "function":
            spans = [range(first, function_end(lines, first) + 1) for first in starts]
        else:
            spans = [range(first, first + 1) for first in starts]
        for point in rtl[rule["file"]]:
            if point.reason == ASSERTIONS or not any(point.line in span for span in spans):
                continue
            if rule["kind"] not in ("all", "function", point.kind):
                continue
            rule["matched"] += 1
            point.reason = rule["reason"]
            if point.count > 0:
                rule["hit"].append(point)
    for rule in rules:
        where = "%s:%d" % (options.exclusions, rule["number"])
        if rule["matched"] == 0:
            failures.append("exclusion %s matches no point (%s, '%s')" % (where, rule["file"],
                                                                         rule["text"]))
        for point in rule["hit"]:
            failures.append("exclusion %s matches %s:%d %s, which was hit %d times" % (
                where, point.file, point.line, point.kind, point.count))

    # Print the figures of each unit and of the block
    print("%-24s %19s %19s %8s %8s" % ("unit", "lines", "branches", "asserts", "excluded"))
    missed = []
    for name in sorted(rtl):
        kept = [point for point in rtl[name] if point.reason is None]
        asserts = sum(1 for point in rtl[name] if point.reason == ASSERTIONS)
        line_pair, arm_pair = figures(kept)
        print("%-24s %7.1f %% %4d/%-5d %7.1f %% %4d/%-5d %8d %8d" % (
            os.path.basename(name), percent(line_pair), line_pair[0], line_pair[1],
            percent(arm_pair), arm_pair[0], arm_pair[1], asserts,
            len(rtl[name]) - len(kept) - asserts))
        missed += [point for point in kept if point.count == 0]
    line_pair, arm_pair = figures_block(rtl)
    print("%-24s %7.1f %% %4d/%-5d %7.1f %% %4d/%-5d" % (
        "block", percent(line_pair), line_pair[0], line_pair[1], percent(arm_pair), arm_pair[0],
        arm_pair[1]))
    for point in sorted(missed, key=lambda point: (point.file, point.line))[:40]:
        print("coverage: not hit %s:%d %s" % (point.file, point.line, point.kind))
    for rule in rules:
        print("coverage: exclusion %s:%d matches %d points" % (options.exclusions, rule["number"],
                                                              rule["matched"]))
    if percent(line_pair) < TARGET:
        failures.append("block lines %.1f %% below %.0f %%" % (percent(line_pair), TARGET))
    if percent(arm_pair) < TARGET:
        failures.append("block branches %.1f %% below %.0f %%" % (percent(arm_pair), TARGET))

    # Check the cover points against the plan
    bins = collections.defaultdict(list)
    for point in points.values():
        if point.type in BINS and point.file.startswith(options.cover_dir):
            parts = point.name.replace("__vlAnonCG_", "").split(".")
            bins[".".join(parts[:2])].append((".".join(parts[2:]), point.count))
    planned = plan_points(os.path.join(ROOT, options.plan))
    if not planned:
        failures.append("no cover point named in %s" % options.plan)
    print("%-34s %6s %6s" % ("cover point", "bins", "hit"))
    for name in sorted(bins):
        hit = sum(1 for _, count in bins[name] if count > 0)
        print("%-34s %6d %6d" % (name, len(bins[name]), hit))
        for label, count in sorted(bins[name]):
            if count == 0:
                failures.append("cover point %s bin %s never hit" % (name, label))
        if name not in planned:
            failures.append("cover point %s is not in %s" % (name, options.plan))
    for name in planned:
        if name not in bins:
            failures.append("cover point %s of %s has no data" % (name, options.plan))

    for text in failures:
        print("coverage: FAIL %s" % text)
    print("coverage: annotated sources in %s" % os.path.relpath(annotated, ROOT))
    print("%d passed, %d failed" % (0 if failures else 1, len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Gerlach-DPRS synthesis area report."""

import argparse
import os
import re
import sys

MODULE = re.compile(r"^=== (\S+) ===")
AREA = re.compile(r"Chip area for (?:top )?module '\\?([^']+)':\s*([0-9.]+)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="WORK_HOME of the synthesis run")
    parser.add_argument("--nickname", default="gdp", help="DESIGN_NICKNAME of the run")
    parser.add_argument("--top", default="gdp_top", help="top module")
    parser.add_argument("--target", type=float, default=40000.0, help="cell area target in um2")
    options = parser.parse_args()
    stat = os.path.join(options.work, "reports", "asap7", options.nickname, "base", "synth_stat.txt")
    if not os.path.exists(stat):
        print("report: %s not found" % stat)
        return 1

    # Collect the area of every module
    areas = {}
    with open(stat) as handle:
        for line in handle:
            found = AREA.search(line)
            if found:
                areas[found.group(1)] = float(found.group(2))
    top = next((name for name in areas if name.startswith(options.top)), None)
    if top is None:
        print("report: no area for %s in %s" % (options.top, stat))
        return 1

    print("%-48s %12s" % ("module", "area (um2)"))
    for name, area in sorted(areas.items(), key=lambda item: -item[1]):
        print("%-48s %12.1f" % (name, area))
    total = areas[top]
    verdict = "meets" if total < options.target else "misses"
    print("report: cell area %.1f um2, %s the target of %.0f um2" % (total, verdict, options.target))
    return 0 if total < options.target else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Gerlach-DPRS unit layout report."""

import argparse
import os
import re
import sys

SECTION_RULE = "=" * 74
STAT_CELLS = re.compile(r"^\s*(\d+)\s+(?:[0-9.E+-]+\s+)?cells$")
STAT_AREA = re.compile(r"Chip area for (?:top )?module '\\?([^']+)':\s*([0-9.]+)")
DESIGN_AREA = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
CELL_ROW = re.compile(r"^\s+(\S.*?)\s+(\d+)\s+([0-9.]+)\s*$")
SLACK = re.compile(r"^slack (\w+) (setup|hold) (-?[0-9.]+(?:e[+-]?\d+)?|inf|-inf) (-?[0-9.]+)$")
UNROUTED = re.compile(r"^unrouted (\d+)$")
GATES = re.compile(r"^gates (\d+)$")
GATE_ENABLE = re.compile(r"^gate_enable (\w+) (setup|hold) (-?[0-9.]+) (\S+)$")
NAMED = re.compile(r"^named (\w+) (setup|hold) (-?[0-9.]+) (\S+) (\S+) (\S.*)$")
UNCONSTRAINED = re.compile(r"^unconstrained (\d+)$")
TREE = re.compile(r"^tree (\w+) (-?[0-9.]+) (-?[0-9.]+)$")
DRC_LINE = re.compile(r"^(violation type:|\s+srcs:|\s+bbox = |\s+layer |\s+congestion information:|\s+comment:)")

# Every check at every corner
CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]

# Named paths of each unit as (label, start patterns, end patterns), where a pattern matches the
# start of a register or tile pin name, or of an input port name at the start, and an empty
# start takes every start point. Several patterns are separated by spaces.
NAMED_PATHS = {
    "gdp_prs_tcam": [
        # Synthesis names the match registers after the prefix OR's first level
        ("lookup compare", "i_key", "g_port*upto"),
    ],
    "gdp_prs_stage": [
        # Synthesis names the state registers after the X state output and the joined Y state,
        # and bits 379 to 364 of parse_t are the position and the parse state
        ("resolve into position and state", "i_hit i_action",
         "o_state_x?36[4-9]] o_state_x?37[0-9]] state_y?36[4-9]] state_y?37[0-9]]"),
    ],
    "gdp_ma_key": [
        ("key container selects", "", "match_key_r"),
    ],
    "gdp_ma_match": [
        ("match way read address", "", "g_way*raddr_in"),
    ],
    "gdp_ma_salu": [
        ("forwarded update loop", "g_array*result_word_r", "g_array*result_word_r"),
        ("array read into the update", "g_array*u_regfile", "g_array*result_word_r"),
        ("stateful operand selects", "", "g_array*operand_r"),
        ("register array read address", "", "g_array*raddr_in"),
    ],
    "gdp_ma_action": [
        ("action source A selects", "", "source_a_r"),
        ("action table read address", "", "u_table*raddr_in"),
    ],
}


class ReportError(Exception):
    pass


def read(path):
    if not os.path.exists(path):
        raise ReportError("%s not found" % path)
    with open(path) as handle:
        return handle.read()


def synth_figures(path, unit):
    """Return (cells, area) of the unit from the synthesis statistics."""
    text = read(path)
    marker = "=== %s ===" % unit
    if marker not in text:
        raise ReportError("no statistics for %s in %s" % (unit, path))
    block = text.split(marker, 1)[1]
    cells = area = None
    for line in block.splitlines():
        found = STAT_CELLS.match(line)
        if found and cells is None:
            cells = int(found.group(1))
        found = STAT_AREA.search(line)
        if found:
            area = float(found.group(2))
            break
    if cells is None or area is None:
        raise ReportError("no cell count or area for %s in %s" % (unit, path))
    return cells, area


def final_area(path):
    """Return (area, utilization) from the final report log."""
    text = read(path)
    lines = text.splitlines()
    title = "finish report_design_area"
    for index, line in enumerate(lines):
        if line.strip() == title and index > 0 and lines[index - 1] == SECTION_RULE:
            following = [entry for entry in lines[index + 2:index + 4] if entry.strip()]
            if not following:
                break
            found = DESIGN_AREA.match(following[0].strip())
            if not found:
                raise ReportError("unparsed design area line in %s: %s" % (path, following[0]))
            return float(found.group(1)), float(found.group(2))
    raise ReportError("section '%s' missing in %s" % (title, path))


def final_cells(path):
    """Return the routed instance count without fill and tap cells."""
    text = read(path)
    if "Cell type report:" not in text:
        raise ReportError("no cell usage table in %s" % path)
    counts = {}
    for line in text.split("Cell type report:", 1)[1].splitlines()[1:]:
        found = CELL_ROW.match(line)
        if not found:
            raise ReportError("unparsed cell usage line in %s: %s" % (path, line))
        counts[found.group(1)] = int(found.group(2))
        if found.group(1) == "Total":
            break
    if "Total" not in counts:
        raise ReportError("no cell usage total in %s" % path)
    return counts["Total"] - counts.get("Fill cell", 0) - counts.get("Tap cell", 0)


def drc_count(path):
    """Count the router's violations, every line of the report must parse."""
    text = read(path)
    count = 0
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        found = DRC_LINE.match(line)
        if not found:
            raise ReportError("unparsed line %d in %s: %s" % (number, path, line))
        if found.group(1) == "violation type:":
            count += 1
    return count


def corner_figures(path):
    """Return the slacks, unrouted nets, clock gate count, gate enable slacks, unconstrained
    endpoints, named path slacks and clock tree latencies."""
    text = read(path)
    slacks = {}
    trees = {}
    enables = {}
    named = {}
    unrouted = gates = unconstrained = None
    for number, line in enumerate(text.splitlines(), 1):
        found = SLACK.match(line)
        if found:
            slacks[(found.group(1), found.group(2))] = (float(found.group(3)),
                                                        float(found.group(4)))
            continue
        found = UNROUTED.match(line)
        if found:
            unrouted = int(found.group(1))
            continue
        found = GATES.match(line)
        if found:
            gates = int(found.group(1))
            continue
        found = GATE_ENABLE.match(line)
        if found:
            enables[(found.group(1), found.group(2))] = (float(found.group(3)), found.group(4))
            continue
        found = NAMED.match(line)
        if found:
            named[(found.group(6), found.group(1), found.group(2))] = (
                float(found.group(3)), found.group(4), found.group(5))
            continue
        found = UNCONSTRAINED.match(line)
        if found:
            unconstrained = int(found.group(1))
            continue
        found = TREE.match(line)
        if found:
            trees[found.group(1)] = (float(found.group(2)), float(found.group(3)))
            continue
        raise ReportError("unparsed line %d in %s: %s" % (number, path, line))
    for key in CHECKS:
        if key not in slacks:
            raise ReportError("no %s slack at %s in %s" % (key[1], key[0], path))
        if gates and key not in enables:
            raise ReportError("no clock gate enable %s slack at %s in %s" % (key[1], key[0], path))
    if unrouted is None:
        raise ReportError("no unrouted net count in %s" % path)
    if gates is None:
        raise ReportError("no clock gate count in %s" % path)
    if unconstrained is None:
        raise ReportError("no unconstrained endpoint count in %s" % path)
    return slacks, unrouted, gates, enables, unconstrained, named, trees


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", help="WORK_HOME of the layout run")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--size", default="full")
    parser.add_argument("--corners", default="6_corners.rpt", help="timing by corner report")
    parser.add_argument("--stage", default="final", choices=["final", "grt", "floorplan"],
                        help="database the timing comes from")
    parser.add_argument("--named-patterns", action="store_true",
                        help="print the unit's named paths for corners.tcl and stop")
    options = parser.parse_args()
    named_paths = NAMED_PATHS.get(options.unit, [])

    # Hand the named paths to the timing script
    if options.named_patterns:
        print(";".join("|".join(entry) for entry in named_paths))
        return 0
    if not options.work:
        parser.error("--work is required")

    reports = os.path.join(options.work, "reports", "asap7", options.unit, options.size)
    logs = os.path.join(options.work, "logs", "asap7", options.unit, options.size)
    print("pnr report: %s at %s size, %s" % (options.unit, options.size, reports), flush=True)

    # Read every report, a missing one fails the run
    failures = []
    routed = options.stage == "final"
    try:
        cells, synth_area = synth_figures(os.path.join(reports, "synth_stat.txt"), options.unit)
        if routed:
            area, utilization = final_area(os.path.join(logs, "6_report.log"))
            placed = final_cells(os.path.join(logs, "6_report.log"))
            drc = drc_count(os.path.join(reports, "5_route_drc.rpt"))
        slacks, unrouted, gates, enables, unconstrained, named, trees = corner_figures(
            os.path.join(reports, options.corners))
    except ReportError as error:
        print("pnr report: %s" % error)
        print("pnr report: FAIL")
        return 1

    print("cells after synthesis    %d (%.1f um2)" % (cells, synth_area))
    if routed:
        print("cells after layout       %d (fill and tap cells left out)" % placed)
        print("design area              %.1f um2 at %.0f%% utilization" % (area, utilization))
    elif options.stage == "grt":
        print("timing after global routing, with estimated wires, no routed result")
    else:
        print("timing at the floorplan, with ideal clocks and no wires, reset paths left out")
    for (corner, check), (worst, total) in sorted(slacks.items()):
        print("%-5s slack at %-2s       worst %.1f ps, total negative %.1f ps"
              % (check, corner, worst, total))
    for corner, (early, late) in sorted(trees.items() if options.stage != "floorplan" else []):
        print("clock tree at %-2s         earliest flop %.1f ps, latest %.1f ps"
              % (corner, early, late))
    print("clock gates              %d" % gates)
    for (corner, check), (slack, start) in sorted(enables.items()):
        print("gate enable %-5s at %-2s worst %.1f ps from %s" % (check, corner, slack, start))
    print("unconstrained endpoints  %d" % unconstrained)
    for label, _, _ in named_paths:
        for corner, check in CHECKS:
            if (label, corner, check) in named:
                slack, start, end = named[(label, corner, check)]
                print("named %-5s at %-2s       %.1f ps, %s: %s to %s"
                      % (check, corner, slack, label, start, end))
    if routed:
        print("router DRC violations    %d" % drc)
        print("unrouted nets            %d" % unrouted)

    # Judge the figures
    # Hold is judged only once the clock tree is in, because the flow adds the hold buffers at CTS
    judged = CHECKS
    if options.stage == "floorplan":
        judged = [key for key in CHECKS if key[1] == "setup"]
        print("hold is reported only, it is repaired after CTS")
    if options.stage != "floorplan":
        for corner in ("WC", "BC"):
            if corner not in trees:
                failures.append("no clock tree latency at %s" % corner)
    for corner, check in judged:
        worst, total = slacks[(corner, check)]
        if worst < 0 or total < 0:
            failures.append("negative %s slack at %s (worst %.1f ps, total %.1f ps)"
                            % (check, corner, worst, total))
        if gates and (corner, check) not in enables:
            failures.append("no clock gate enable %s slack at %s" % (check, corner))
        elif gates and enables[(corner, check)][0] < 0:
            failures.append("negative %s slack at a clock gate enable at %s (%.1f ps)"
                            % (check, corner, enables[(corner, check)][0]))
    if unconstrained:
        failures.append("%d unconstrained endpoints" % unconstrained)
    for label, _, _ in named_paths:
        for corner, check in CHECKS:
            if (label, corner, check) not in named:
                failures.append("named path '%s' missing from the %s report at %s"
                                % (label, check, corner))
            elif (corner, check) in judged and named[(label, corner, check)][0] < 0:
                failures.append("negative %s slack on named path '%s' at %s"
                                % (check, label, corner))
    if routed and drc:
        failures.append("%d router DRC violations" % drc)
    if routed and unrouted:
        failures.append("%d unrouted nets" % unrouted)
    for failure in failures:
        print("pnr report: %s" % failure)
    verdict = "FAIL" if failures else "PASS"
    if options.stage == "grt":
        verdict += ", timing after global routing only"
    elif options.stage == "floorplan":
        verdict += ", timing at the floorplan only"
    print("pnr report: %s" % verdict)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

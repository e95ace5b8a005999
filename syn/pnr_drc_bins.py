#!/usr/bin/env python3
"""Gerlach-DPRS router violation bins."""

# Run under `openroad -python`, which provides the odb module.

import argparse
import bisect
import collections
import re
import sys

import odb

VIOLATION = re.compile(r"^\s*violation type:\s*(.+?)\s*$")
BBOX = re.compile(r"bbox\s*=\s*\(\s*([-\d.]+)\s*,\s*([-\d.]+)\s*\)\s*-\s*"
                  r"\(\s*([-\d.]+)\s*,\s*([-\d.]+)\s*\)\s*on Layer\s+(\S+)")
SOURCES = re.compile(r"^\s*srcs:\s*(.*)$")
EDGE_BINS = (1.0, 2.0, 5.0, 10.0, 20.0)
PIN_BINS = (0.5, 1.0, 2.0, 5.0)
GRID = 2.0


def read_report(path):
    """Return (type, sources, x0, y0, x1, y1, layer) per violation."""
    found = []
    kind, sources = None, []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            match = VIOLATION.match(text)
            if match:
                kind, sources = match.group(1), []
                continue
            match = SOURCES.match(text)
            if match:
                sources = match.group(1).split()
                continue
            match = BBOX.search(text)
            if match:
                if kind is None:
                    raise SystemExit("drc bins: bbox without a type at line %d" % number)
                x0, y0, x1, y1 = (float(value) for value in match.groups()[:4])
                found.append((kind, sources, x0, y0, x1, y1, match.group(5)))
                kind = None
    return found


def spatial_index(block, dbu):
    """Bucket every placed instance by the grid squares its box covers."""
    buckets = collections.defaultdict(list)
    for inst in block.getInsts():
        box = inst.getBBox()
        x0, y0 = box.xMin() / dbu, box.yMin() / dbu
        x1, y1 = box.xMax() / dbu, box.yMax() / dbu
        for gx in range(int(x0 // GRID), int(x1 // GRID) + 1):
            for gy in range(int(y0 // GRID), int(y1 // GRID) + 1):
                buckets[(gx, gy)].append((x0, y0, x1, y1, inst.getMaster().getName()))
    return buckets


def masters_at(buckets, x, y):
    key = (int(x // GRID), int(y // GRID))
    return sorted({name for x0, y0, x1, y1, name in buckets.get(key, ())
                   if x0 <= x <= x1 and y0 <= y <= y1})


def port_points(block, dbu):
    """Return the centres of every port shape, sorted by x."""
    points = []
    for bterm in block.getBTerms():
        for bpin in bterm.getBPins():
            for box in bpin.getBoxes():
                points.append(((box.xMin() + box.xMax()) / 2 / dbu,
                               (box.yMin() + box.yMax()) / 2 / dbu))
    points.sort()
    return points


def nearest_port(points, xs, x, y, reach):
    best = None
    start = bisect.bisect_left(xs, x - reach)
    for px, py in points[start:]:
        if px > x + reach:
            break
        distance = max(abs(px - x), abs(py - y))
        if best is None or distance < best:
            best = distance
    return best


def label(value, limits, unit):
    for limit in limits:
        if value < limit:
            return "under %g %s" % (limit, unit)
    return "%g %s or more" % (limits[-1], unit)


def show(title, counter, total):
    print("drc bins: by %s" % title)
    for key, count in counter.most_common(20):
        print("  %-40s %7d  %5.1f %%" % (key, count, 100.0 * count / total))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--odb", required=True, help="placed or routed database")
    parser.add_argument("--report", required=True, help="detailed router violation report")
    options = parser.parse_args()

    violations = read_report(options.report)
    if not violations:
        print("drc bins: no violation found in %s" % options.report)
        return 1
    db = odb.dbDatabase.create()
    db = odb.read_db(db, options.odb)
    if db is None or db.getChip() is None:
        print("drc bins: cannot read %s" % options.odb)
        return 1
    block = db.getChip().getBlock()
    dbu = block.getDbUnitsPerMicron()
    die = block.getDieArea()
    die_x0, die_y0 = die.xMin() / dbu, die.yMin() / dbu
    die_x1, die_y1 = die.xMax() / dbu, die.yMax() / dbu
    buckets = spatial_index(block, dbu)
    points = port_points(block, dbu)
    xs = [x for x, _ in points]

    # Bin every violation by its centre
    layers, kinds, masters, edges, ports, pairs = (collections.Counter() for _ in range(6))
    for kind, sources, x0, y0, x1, y1, layer in violations:
        x, y = (x0 + x1) / 2, (y0 + y1) / 2
        layers[layer] += 1
        kinds[kind] += 1
        pairs["%s on %s" % (kind, layer)] += 1
        under = masters_at(buckets, x, y)
        masters[" ".join(under) if under else "(no cell)"] += 1
        edge = min(x - die_x0, die_x1 - x, y - die_y0, die_y1 - y)
        edges[label(edge, EDGE_BINS, "um from the die edge")] += 1
        near = nearest_port(points, xs, x, y, PIN_BINS[-1])
        ports[label(near, PIN_BINS, "um from a port") if near is not None else
              "%g um or more from a port" % PIN_BINS[-1]] += 1

    total = len(violations)
    print("drc bins: %d violations in %s, die %.1f x %.1f um, %d port shapes" %
          (total, options.report, die_x1 - die_x0, die_y1 - die_y0, len(points)))
    show("layer", layers, total)
    show("type", kinds, total)
    show("type and layer", pairs, total)
    show("cell master under the centre", masters, total)
    show("distance from the die edge", edges, total)
    show("distance from the nearest port", ports, total)
    return 0


if __name__ == "__main__":
    # Exit only on failure, because openroad -python reports a SystemExit of zero as an error
    status = main()
    if status:
        sys.exit(status)

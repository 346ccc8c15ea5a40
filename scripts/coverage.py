#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file."""

import argparse
import collections
import glob
import re
import sys

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")


def read_points(path):
    """Sum hit counts per coverage point of RTL files, over all instances."""
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(FIELD.findall(key))
            source = fields.get("f", "")
            # Measure shipped RTL only, not macro models or testbenches
            if not source.startswith("rtl/") or source.startswith("rtl/common/macros_sim/"):
                continue
            point = (fields.get("t", ""), source, fields.get("l"), fields.get("n"),
                     fields.get("o", ""))
            points[point] += int(count)
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="coverage file written by verilator_coverage --write")
    parser.add_argument("--goal", type=float, default=90.0, help="percent for lines and branches")
    parser.add_argument("--misses", default=None, help="file to list uncovered points in")
    args = parser.parse_args()

    points = read_points(args.merged)
    if not points:
        print("coverage: FAIL, no RTL coverage points found")
        return 1
    status = 0
    per_file = collections.defaultdict(lambda: collections.Counter())
    misses = []
    for (kind, source, line, column, comment), count in sorted(points.items()):
        per_file[source][kind + "_total"] += 1
        if count > 0:
            per_file[source][kind + "_hit"] += 1
        else:
            misses.append(f"{source}:{line}:{column} {kind} {comment}")

    print(f"{'file':48} {'lines':>14} {'branches':>14}")
    totals = collections.Counter()
    for source, counts in sorted(per_file.items()):
        totals.update(counts)
        cells = []
        for kind in ("line", "branch"):
            hit, total = counts[kind + "_hit"], counts[kind + "_total"]
            cells.append(f"{hit}/{total}" if total else "-")
        print(f"{source:48} {cells[0]:>14} {cells[1]:>14}")
    for kind in ("line", "branch"):
        hit, total = totals[kind + "_hit"], totals[kind + "_total"]
        percent = 100.0 * hit / total if total else 0.0
        verdict = "meets" if percent >= args.goal else "below"
        print(f"coverage: {kind} {percent:.1f}% ({hit}/{total}), {verdict} the {args.goal:g}% goal")
        if percent < args.goal:
            status = 1
    # RTL that no test ran has no points at all, so it cannot meet the goal
    for source in sorted(glob.glob("rtl/*/*.v")):
        if source not in per_file and not source.startswith("rtl/common/macros_sim/"):
            print(f"coverage: {source} has no coverage data, no test simulates it")
            status = 1
    if args.misses:
        with open(args.misses, "w", encoding="utf-8") as handle:
            handle.write("\n".join(misses) + "\n")
        print(f"coverage: {len(misses)} uncovered points listed in {args.misses}")
    print("coverage: PASS" if status == 0 else "coverage: FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Unit layout table"""

import argparse
import glob
import json
import os
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
STAGES = (
    ("1_", "synth"),
    ("2_", "floorplan"),
    ("3_", "place"),
    ("4_", "cts"),
    ("5_1", "global route"),
    ("5_2", "detailed route"),
    ("5_3", "fill"),
    ("6_", "finish"),
)
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
    "drc": "detailedroute__route__drc_errors",
    "antenna": "detailedroute__antenna__violating__nets",
}


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def peak_memory(log_dir):
    # Include the memory that a step still running has printed so far
    peak_mb = 0.0
    for log in glob.glob(os.path.join(log_dir, "*.log")):
        text = read_text(log)
        for match in re.finditer(r"Peak memory: (\d+)KB", text):
            peak_mb = max(peak_mb, int(match.group(1)) / 1024)
        for match in re.finditer(r"(?:memory|peak) = ([\d.]+) \(MB\)", text):
            peak_mb = max(peak_mb, float(match.group(1)))
    return peak_mb / 1024


def last_stage(log_dir):
    reached = "none"
    names = sorted(os.path.basename(log) for log in glob.glob(os.path.join(log_dir, "*.log")))
    for prefix, stage in STAGES:
        if any(name.startswith(prefix) for name in names):
            reached = stage
    return reached


def step_times(log_dir):
    # Wall time in seconds and peak memory in GB of each step log
    steps = []
    for log in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        text = read_text(log)
        seconds = 0.0
        peak_gb = 0.0
        for match in re.finditer(
            r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB", text
        ):
            fields = [float(field) for field in match.group(1).split(":")]
            seconds += sum(field * 60 ** power for power, field in enumerate(reversed(fields)))
            peak_gb = max(peak_gb, int(match.group(2)) / 1024 / 1024)
        if seconds or peak_gb:
            steps.append((os.path.basename(log)[:-4], seconds, peak_gb))
    return steps


def number(metadata, key, path):
    if key not in metadata:
        raise ReportError(f"{key} missing from {path}")
    value = metadata[key]
    try:
        return float(value)
    except (TypeError, ValueError) as error:
        raise ReportError(f"{key} = {value!r} in {path} is not a number") from error


def corner_power(path):
    text = read_text(path)
    start = text.find("finish report_power")
    if start < 0:
        raise ReportError(f"no power section in {path}")
    totals = {}
    for corner, total in re.findall(
        r"^Corner: (\S+)\n(?:.*\n)*?^Total(?:\s+\S+){3}\s+(\S+)", text[start:], flags=re.MULTILINE
    ):
        try:
            totals[corner] = float(total)
        except ValueError as error:
            raise ReportError(f"unparsed power total for {corner} in {path}") from error
    for corner in CORNERS:
        if corner not in totals:
            raise ReportError(f"no power total for corner {corner} in {path}")
    return totals


def corner_slacks(path):
    text = read_text(path)
    if "corners: done" not in text:
        raise ReportError(f"{path} has no end line")
    slacks = {}
    for corner, setup, hold in re.findall(
        r"^corner: (\S+) setup (\S+) hold (\S+)$", text, flags=re.MULTILINE
    ):
        try:
            slacks[corner] = (float(setup), float(hold))
        except ValueError as error:
            raise ReportError(f"unparsed slack line for {corner} in {path}") from error
    for corner in CORNERS:
        if corner not in slacks:
            raise ReportError(f"no slacks for corner {corner} in {path}")
    return slacks


def unit_row(base, unit, nickname=None, label=None):
    nickname = nickname or unit
    row = {"unit": label or unit}
    # Show a design that has no work folder as not run, which is no pass
    if not os.path.isdir(os.path.join(base, "logs", PLATFORM, nickname)):
        row.update(commit="-", params="", memory=0.0, status="not run")
        return row
    # A hierarchical layout records the commit of each design's own synthesis
    commit_path = os.path.join(base, f"{unit}.rtl_commit.txt")
    if not os.path.isfile(commit_path):
        commit_path = os.path.join(base, "rtl_commit.txt")
    row["commit"] = read_text(commit_path).strip() or "unknown"
    row["params"] = read_text(os.path.join(base, "params.txt")).strip()
    log_dir = os.path.join(base, "logs", PLATFORM, nickname, "base")
    report_dir = os.path.join(base, "reports", PLATFORM, nickname, "base")
    row["stage"] = last_stage(log_dir)
    row["memory"] = peak_memory(log_dir)
    metadata_path = os.path.join(report_dir, "metadata.json")
    if not os.path.isfile(metadata_path) or not os.path.isfile(
        os.path.join(log_dir, "6_report.log")
    ):
        row["status"] = f"not finished, reached {row['stage']}"
        stat_path = os.path.join(report_dir, "synth_stat.txt")
        if os.path.isfile(stat_path):
            match = re.search(r"^\s+(\d+)\s+\S+ cells$", read_text(stat_path), flags=re.MULTILINE)
            if not match:
                raise ReportError(f"no cell count in {stat_path}")
            row["synth_cells"] = int(match.group(1))
        return row
    with open(metadata_path, encoding="utf-8") as handle:
        metadata = json.load(handle)
    for name, key in METRICS.items():
        row[name] = number(metadata, key, metadata_path)
    row["power"] = corner_power(os.path.join(report_dir, "6_finish.rpt"))
    row["slacks"] = corner_slacks(os.path.join(log_dir, "corners.log"))
    failures = []
    if row["drc"] != 0:
        failures.append(f"{row['drc']:.0f} DRC errors")
    if row["antenna"] != 0:
        failures.append(f"{row['antenna']:.0f} antenna nets")
    for corner, (setup, hold) in row["slacks"].items():
        if setup < 0:
            failures.append(f"setup {setup:.1f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold {hold:.1f} ps at {corner}")
    row["status"] = "FAIL, " + ", ".join(failures) if failures else "PASS"
    return row


def print_table(rows):
    header = ["unit", "RTL", "cells", "macros", "area um2", "util %", "WC setup", "WC hold",
              "BC setup", "BC hold", "DRC", "WC mW", "BC mW", "peak GB", "result"]
    lines = [header]
    for row in rows:
        if "slacks" in row:
            slacks = [f"{value:.1f}" for corner in CORNERS for value in row["slacks"][corner]]
            lines.append([
                row["unit"] + (f" ({row['params']})" if row["params"] else ""),
                row["commit"],
                f"{row['cells']:.0f}",
                f"{row['macros']:.0f}",
                f"{row['area']:.0f}",
                f"{100 * row['utilization']:.1f}" if row["utilization"] <= 1
                else f"{row['utilization']:.1f}",
                *slacks,
                f"{row['drc']:.0f}",
                *[f"{1000 * row['power'][corner]:.2f}" for corner in CORNERS],
                f"{row['memory']:.1f}",
                row["status"],
            ])
        else:
            cells = f"{row['synth_cells']} synth" if "synth_cells" in row else "-"
            lines.append([row["unit"] + (f" ({row['params']})" if row.get("params") else ""),
                          row["commit"], cells, *["-"] * 10, f"{row['memory']:.1f}",
                          row["status"]])
    widths = [max(len(line[index]) for line in lines) for index in range(len(header))]
    for line in lines:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())


def print_steps(base, designs):
    for label, nickname in designs:
        log_dir = os.path.join(base, "logs", PLATFORM, nickname, "base")
        steps = step_times(log_dir) if os.path.isdir(log_dir) else []
        total = sum(seconds for _, seconds, _ in steps)
        print(f"{label}: {total / 60:.1f} min in {len(steps)} step logs")
        for name, seconds, peak_gb in steps:
            print(f"  {name:<28} {seconds / 60:7.1f} min {peak_gb:6.2f} GB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", default="build/pnr", help="folder of the unit work folders")
    parser.add_argument("--hier", metavar="UNIT",
                        help="read the unit's hierarchical layout, whose blocks are the other names")
    parser.add_argument("--blocks-only", action="store_true",
                        help="with --hier, read the blocks but not the unit")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()

    # A hierarchical layout keeps every block and the unit in one work folder
    if args.hier:
        base = os.path.join(args.dir, args.hier)
        designs = [(block, f"{args.hier}_{block}", block) for block in args.units]
        if not args.blocks_only:
            designs.append((args.hier, args.hier, f"{args.hier} (blocks as macros)"))
    else:
        if not args.units:
            parser.error("name at least one unit")
        designs = [(unit, unit, unit) for unit in args.units]

    rows = []
    errors = 0
    for design, nickname, label in designs:
        print(f"pnr_table: reading {label}", file=sys.stderr)
        unit_base = base if args.hier else os.path.join(args.dir, design)
        try:
            rows.append(unit_row(unit_base, design, nickname, label))
        except (ReportError, json.JSONDecodeError) as error:
            print(f"pnr_table: FAIL, {label}: {error}", file=sys.stderr)
            rows.append({"unit": label, "commit": "?", "memory": 0.0,
                         "status": f"FAIL, report not read: {error}"})
            errors += 1
    print_table(rows)

    if args.hier:
        print("pnr_table: wall time and peak memory of each step")
        print_steps(base, [(label, nickname) for _, nickname, label in designs])

    passed = sum(row["status"] == "PASS" for row in rows)
    kind = "designs" if args.hier else "units"
    print(f"pnr_table: {passed} of {len(rows)} {kind} routed clean at both corners")
    return 0 if passed == len(rows) and errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line, branch and functional coverage from a merged Verilator coverage file."""

import argparse
import collections
import glob
import os
import re
import sys

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
RESULT = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+) \(([\d.]+) s\)(?::\s*(.*))?")
STARTED = re.compile(r"^running (\d+) tests")

# Bins that no legal job can reach, as (covergroup or None for both, point,
# bin), each with its reason. Verilator ignores binsof and ignore_bins in
# crosses, so the covergroups cannot leave them out themselves.
OVERRUN_REASON = ("no descriptor that passes validation can cause OVERRUN, and the top-level "
                  "tests force no internal signal (the unit tests corr_sweep, corr_full and "
                  "chk_overrun raise it)")
EXCLUDED_BINS = {
    (None, "x_spacing_window", "chips4_x_lags[%d]" % k):
        "W above 512 lags is invalid at a spacing of 4 chips"
    for k in range(3, 7)
}
EXCLUDED_BINS.update({
    ("inline_job_cg", "x_segments_place", "count[0]_x_segment1"):
        "previous-segment placement with one segment is invalid",
    (None, "cp_status", "overrun"): OVERRUN_REASON,
    ("verify_job_cg", "cp_outside", "set"):
        "the verify build checks at F = PLACE_LAG, so i = PRE_OFFSET, which validation keeps "
        "at or above EARLY_SPAN and the 6-bit field keeps at or below 63",
})


# Code points that no test can reach, as (file, kind, arm, source line), each
# with its reason. The arm is Verilator's comment for the point (if, else or
# case), so an exclusion never covers the other arm of the same line. They
# stay in the figures and are reported apart from the misses.
UNREACHABLE = ("after reset the state register only holds the named states, so the arm is "
               "reached only from random initial state before the first reset, in some builds")
CODE_EXCLUSIONS = {
    ("rtl/chk/mrm_chk_eval.v", "branch", "else", "if (coherence_done_q && early_done) begin"):
        "the coherence test and the early-lag sum start at ST_FETCH and end within about "
        "80 cycles, while the two block passes before ST_WAIT take over 128, so ST_WAIT "
        "never waits",
    ("rtl/stsgen/mrm_stsgen_check.v", "branch", "else", "if (step_q < STEP_DECIDE) begin"):
        "after reset the step register counts up to STEP_DECIDE and never past it",
    ("rtl/fp/mrm_fp_divider.v", "line", "case", "default: begin"): UNREACHABLE,
    ("rtl/fp/mrm_fp_edge.v", "line", "case", "default: begin"): UNREACHABLE,
    ("rtl/fp/mrm_fp_fit.v", "line", "case", "default: begin"): UNREACHABLE,
    ("rtl/dma/mrm_dma.v", "line", "case", "default: state_q <= ST_IDLE;"): UNREACHABLE,
    ("rtl/seq/mrm_seq.v", "line", "case", "default: state_q <= ST_IDLE;"): UNREACHABLE,
    ("rtl/derot/mrm_derot_cos_table.v", "line", "case", "default: value = 8'd0;"):
        "the table index never exceeds 256",
    ("rtl/stsgen/mrm_stsgen_aes.v", "line", "case", "default: rcon = 8'h00;"):
        "after reset the round constant is only looked up for rounds 1 to 10",
}


# Cover properties of the bound checkers that no test can reach, as (file,
# name), each with its reason
COVER_EXCLUSIONS = {}


def source_line(source, line):
    """Text of one line of an RTL file, stripped, or an empty string."""
    try:
        with open(source, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return ""
    index = int(line) - 1
    return lines[index].strip() if 0 <= index < len(lines) else ""


def unit_of(source):
    """rtl/<unit>/<file> belongs to <unit>."""
    parts = source.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def read_points(path):
    """Sum hit counts per code coverage point of RTL files over all instances,
    and per covergroup bin over the whole run."""
    points = collections.Counter()
    bins = collections.Counter()
    covers = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(FIELD.findall(key))
            kind = fields.get("t", "")
            if kind == "covergroup":
                group, point, name = fields.get("h", "").split(".", 2)
                bins[(group, point, name)] += int(count)
                continue
            source = fields.get("f", "")
            if kind == "user" and source.startswith("dv/checkers/"):
                covers[(source, fields.get("o", ""))] += int(count)
                continue
            # Measure shipped RTL only, not macro models or testbenches
            if not source.startswith("rtl/") or source.startswith("rtl/common/macros_sim/"):
                continue
            point = (kind, source, fields.get("l"), fields.get("n"), fields.get("o", ""))
            points[point] += int(count)
    return points, bins, covers


def read_results(path):
    """Test results of the coverage run from the runner's output."""
    results = {}
    expected = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = RESULT.match(line.strip())
            if match:
                results[match.group(2)] = (match.group(1), match.group(4) or "")
            match = STARTED.match(line)
            if match:
                expected = int(match.group(1))
    return results, expected


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def code_coverage(points, goal, misses_path):
    """Print line and branch figures per unit and in total; return 0 when every unit meets the goal."""
    status = 0
    per_unit = collections.defaultdict(collections.Counter)
    misses = []
    excluded = []
    for (kind, source, line, column, comment), count in sorted(points.items()):
        counts = per_unit[unit_of(source)]
        counts[kind + "_total"] += 1
        if count > 0:
            counts[kind + "_hit"] += 1
            continue
        text = f"{source}:{line}:{column} {kind} {comment}"
        reason = CODE_EXCLUSIONS.get((source, kind, comment, source_line(source, line)))
        if reason is None:
            misses.append(text)
        else:
            excluded.append(f"{text}: {reason}")

    print(f"{'unit':10} {'lines':>18} {'branches':>18}")
    totals = collections.Counter()
    for unit, counts in sorted(per_unit.items()):
        totals.update(counts)
        cells = []
        below = False
        for kind in ("line", "branch"):
            hit, total = counts[kind + "_hit"], counts[kind + "_total"]
            value = percent(hit, total)
            cells.append(f"{value:5.1f}% {hit:>5}/{total:<5}" if total else "-")
            below |= total > 0 and value < goal
        print(f"{unit:10} {cells[0]:>18} {cells[1]:>18}{'  below the goal' if below else ''}")
        if below:
            status = 2
    cells = []
    for kind in ("line", "branch"):
        hit, total = totals[kind + "_hit"], totals[kind + "_total"]
        cells.append(f"{percent(hit, total):5.1f}% {hit:>5}/{total:<5}")
    print(f"{'total':10} {cells[0]:>18} {cells[1]:>18}")

    # RTL that no test ran has no points at all, so it cannot meet the goal.
    # A file of instances and assigns alone has no points either.
    measured = {point[1] for point in points}
    for source in sorted(glob.glob("rtl/*/*.v")):
        if source.startswith("rtl/common/macros_sim/") or source in measured:
            continue
        with open(source, encoding="utf-8") as handle:
            procedural = re.search(r"\b(always|initial)\b", handle.read())
        if procedural:
            print(f"coverage: {source} has no coverage data, no test simulates it")
            status = 1
        else:
            print(f"coverage: {source} has no always or initial block, so no points")
    # Fail an exclusion whose line is gone, so the list follows the RTL
    for source, kind, arm, text in sorted(CODE_EXCLUSIONS):
        try:
            with open(source, encoding="utf-8") as handle:
                found = any(line.strip() == text for line in handle)
        except OSError:
            found = False
        if not found:
            print(f"coverage: FAIL, the exclusion of {source} {kind} {arm} '{text}' "
                  "matches no line of the file")
            status |= 1
    for text in excluded:
        print(f"coverage: excluded {text}")
    for text in misses:
        print(f"coverage: uncovered {text}")
    print(f"coverage: {len(misses)} uncovered points, {len(excluded)} more excluded with reasons")
    if misses_path:
        with open(misses_path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(misses + excluded) + "\n")
    print(f"coverage: {'a unit is below' if status & 2 else 'every measured unit meets'} "
          f"the {goal:g}% goal")
    return 1 if status else 0


def functional_coverage(bins, missed_path):
    """Print bins hit and missed per covergroup and list the missed bins."""
    if not bins:
        print("functional: FAIL, no covergroup bins in the coverage file")
        return 1
    groups = collections.defaultdict(lambda: [0, 0, 0])
    missed = []
    for (group, point, name), count in sorted(bins.items()):
        reason = EXCLUDED_BINS.get((group, point, name), EXCLUDED_BINS.get((None, point, name)))
        if reason is not None:
            groups[group][2] += 1
            if count:
                missed.append(f"{group}.{point}.{name} hit {count} times but listed as excluded")
            continue
        groups[group][0 if count else 1] += 1
        if not count:
            missed.append(f"{group}.{point}.{name}")
    # Fail a covergroup that no test sampled, since its bins cannot be counted
    for group in sorted({key[0] for key in EXCLUDED_BINS if key[0]} - set(groups)):
        missed.append(f"{group}, no bins in the coverage file")
    print(f"{'covergroup':16} {'hit':>5} {'missed':>7} {'excluded':>9}")
    for group, (hit, lost, excluded) in sorted(groups.items()):
        print(f"{group:16} {hit:>5} {lost:>7} {excluded:>9}")
    for line in missed:
        print(f"functional: missed {line}")
    for (group, point, name), reason in sorted(EXCLUDED_BINS.items(), key=str):
        print(f"functional: excluded {group or 'both groups'} {point}.{name}: {reason}")
    if missed_path:
        with open(missed_path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(missed) + "\n")
    return 1 if missed else 0


def cover_properties(covers):
    """Print the cover properties of the bound checkers; return 1 on a miss."""
    status = 0
    hit = sum(1 for count in covers.values() if count)
    print(f"covers: {hit} of {len(covers)} cover properties hit")
    for (source, name), count in sorted(covers.items()):
        reason = COVER_EXCLUSIONS.get((source, name))
        if reason is not None and count:
            print(f"covers: FAIL, {source} {name} hit {count} times but listed as excluded")
            status = 1
        elif reason is not None:
            print(f"covers: excluded {source} {name}: {reason}")
        elif not count:
            print(f"covers: missed {source} {name}")
            status = 1
    if not covers:
        print("covers: FAIL, no cover properties in the coverage file")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="coverage file written by verilator_coverage --write")
    parser.add_argument("--goal", type=float, default=90.0, help="percent for lines and branches")
    parser.add_argument("--misses", default=None, help="file to list uncovered points in")
    parser.add_argument("--missed-bins", default=None, help="file to list missed bins in")
    parser.add_argument("--tests-log", default=None, help="output of the test runner")
    parser.add_argument("--functional-only", action="store_true",
                        help="report covergroup bins alone, for a run without code coverage")
    args = parser.parse_args()

    if not os.path.exists(args.merged):
        print(f"coverage: FAIL, {args.merged} does not exist")
        return 1
    points, bins, covers = read_points(args.merged)
    if not points and not args.functional_only:
        print("coverage: FAIL, no RTL coverage points found")
        return 1

    # Tests that failed leave partial or no data, so they fail the run
    status = 0
    if args.tests_log:
        print(f"coverage: reading test results from {args.tests_log}")
        results, expected = read_results(args.tests_log)
        if not results or expected is None:
            print("coverage: FAIL, no test results in the runner's output")
            status = 1
        elif len(results) != expected:
            print(f"coverage: {expected - len(results)} of {expected} tests have no result")
            status = 1
        for name, (verdict, reason) in sorted(results.items()):
            # A known issue fails too, because its coverage file is just as partial
            if verdict != "PASS":
                print(f"coverage: test {name} {verdict} under coverage: {reason}")
                status = 1
        print(f"coverage: {sum(v == 'PASS' for v, _ in results.values())} of {len(results)} "
              "tests passed under coverage")

    if not args.functional_only:
        print("coverage: line and branch coverage of the RTL per unit")
        status |= code_coverage(points, args.goal, args.misses)
        print("covers: cover properties of the bound checkers")
        status |= cover_properties(covers)
    print("functional: covergroup bins of the top-level testbenches")
    status |= functional_coverage(bins, args.missed_bins)
    print("coverage: PASS" if status == 0 else "coverage: FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())

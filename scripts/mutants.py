#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy and run its test."""

import argparse
import concurrent.futures
import difflib
import hashlib
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
OUT = os.path.join(ROOT, "build", "mutants")
CACHE = os.path.join(OUT, "ccache")
RTL = os.path.join(ROOT, "rtl")
RECORD = os.path.join(ROOT, "dv", "mutants", "last_run.tsv")
# The rows of the first draw across the units, which every CI run tries
SIGN_OFF_ROWS = 30
OUTCOMES = ("killed", "equivalent", "survived", "open", "waived", "build error", "timed out",
            "not run")
FAILING = ("survived", "build error", "timed out", "not run")
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.MULTILINE)


def read_mutants(path):
    """Return the table rows as dicts, skipping comments and the header."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cells = line.rstrip("\n").split("\t")
            if cells[0] == "id":
                continue
            if len(cells) < 6:
                sys.exit(f"{path}:{number}: expected id, file, line, old, new, test")
            # A row may name several tests, separated by commas
            rows.append({"id": cells[0], "file": cells[1], "line": int(cells[2]),
                         "old": cells[3], "new": cells[4], "test": cells[5],
                         "tests": cells[5].split(","),
                         "waiver": cells[6] if len(cells) > 6 else ""})
    return rows


def unit_of(path):
    """The unit of an RTL file is its folder under rtl/, or None."""
    parts = os.path.normpath(path).split(os.sep)
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def find_include(name, folder):
    """Path of an included file, looked up beside the includer, then in rtl/include."""
    for place in (folder, os.path.join(RTL, "include")):
        path = os.path.join(place, name)
        if os.path.isfile(path):
            return path
    return None


def fingerprints():
    """SHA-256 of each unit's files and of every file they include, by unit.

    Paths are hashed relative to the repository, so the fingerprint needs no
    git and is the same in any clone or unpacked copy.
    """
    units = {}
    for unit in sorted(os.listdir(RTL)):
        folder = os.path.join(RTL, unit)
        if not os.path.isdir(folder):
            continue
        files = set()
        for here, _, names in os.walk(folder):
            files.update(os.path.join(here, name) for name in names)

        # Follow includes until no new file turns up
        pending = sorted(files)
        while pending:
            path = pending.pop()
            with open(path, encoding="utf-8", errors="replace") as handle:
                text = handle.read()
            for name in INCLUDE.findall(text):
                found = find_include(name, os.path.dirname(path))
                if found is None:
                    raise ValueError(f"{os.path.relpath(path, ROOT)} includes '{name}', "
                                     "which is neither beside it nor in rtl/include")
                if found not in files:
                    files.add(found)
                    pending.append(found)

        digest = hashlib.sha256()
        for path in sorted(files, key=lambda p: os.path.relpath(p, ROOT)):
            digest.update(os.path.relpath(path, ROOT).encode() + b"\0")
            with open(path, "rb") as handle:
                digest.update(handle.read())
            digest.update(b"\0")
        units[unit] = digest.hexdigest()
    return units


def row_digest(row):
    """Short hash of a row's cells, so a row edited since the record is run again."""
    text = "\t".join([row["file"], str(row["line"]), row["old"], row["new"], row["test"],
                      row["waiver"]])
    return hashlib.sha256(text.encode()).hexdigest()[:16]


def tree_commit():
    """Commit of the work tree, with +changes if it differs from it, or None without git."""
    try:
        commit = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                                text=True, check=True).stdout.strip()
        status = subprocess.run(["git", "status", "--porcelain"], cwd=ROOT,
                                capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None
    return commit + ("+changes" if status.strip() else "")


def write_record(path, commit, units, rows, results, cpu_minutes):
    """Write the outcome of a whole-table run and the fingerprints it ran on."""
    counts = {outcome: 0 for outcome in OUTCOMES}
    for row in rows:
        counts[results[row["id"]][0]] += 1
    lines = [
        "# Generated by scripts/mutants.py from a run of the whole table (make mutants).",
        "# Do not edit by hand. CI runs the sign-off rows and every row of a unit whose",
        "# fingerprint differs from the one below. Write it again with make mutants on a",
        "# committed tree and commit it.",
        f"commit\t{commit}",
        f"rows\t{len(rows)}",
    ]
    lines += [f"outcome\t{outcome}\t{counts[outcome]}" for outcome in OUTCOMES]
    lines.append(f"cpu_minutes\t{cpu_minutes:.1f}")
    lines += [f"unit\t{unit}\t{digest}" for unit, digest in sorted(units.items())]
    lines += [f"row\t{row['id']}\t{results[row['id']][0]}\t{row_digest(row)}" for row in rows]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def read_record(path):
    """Parse a record; raise ValueError on anything it cannot read."""
    record = {"commit": None, "rows": None, "units": {}, "outcomes": {}, "row": {}}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cells = line.rstrip("\n").split("\t")
            kind = cells[0]
            if kind == "commit" and len(cells) == 2:
                record["commit"] = cells[1]
            elif kind == "rows" and len(cells) == 2 and cells[1].isdigit():
                record["rows"] = int(cells[1])
            elif kind == "outcome" and len(cells) == 3 and cells[1] in OUTCOMES \
                    and cells[2].isdigit():
                record["outcomes"][cells[1]] = int(cells[2])
            elif kind == "cpu_minutes" and len(cells) == 2:
                record["cpu_minutes"] = cells[1]
            elif kind == "unit" and len(cells) == 3 and re.fullmatch(r"[0-9a-f]{64}", cells[2]):
                record["units"][cells[1]] = cells[2]
            elif kind == "row" and len(cells) == 4 and cells[2] in OUTCOMES:
                record["row"][cells[1]] = (cells[2], cells[3])
            else:
                raise ValueError(f"{path}:{number}: cannot read '{line.strip()}'")
    if record["commit"] is None or record["rows"] is None or not record["units"]:
        raise ValueError(f"{path}: no commit, row count or unit fingerprint")
    if record["rows"] != len(record["row"]) or \
            sum(record["outcomes"].values()) != record["rows"]:
        raise ValueError(f"{path}: the row count, the outcome counts and the rows disagree")
    return record


def ci_selection(rows, record_path):
    """Rows of a CI run: the sign-off rows and every row the record cannot vouch for.

    Returns (rows, None) or (None, reason). A row is run again when its unit's
    fingerprint differs from the record, when the record lacks it or holds
    other cells for it, or when its recorded outcome fails the sign-off.
    """
    try:
        record = read_record(record_path)
    except OSError as error:
        return None, f"no record of a whole-table run ({error})"
    except ValueError as error:
        return None, f"unreadable record: {error}"
    try:
        units = fingerprints()
    except (OSError, ValueError) as error:
        return None, f"cannot fingerprint the RTL: {error}"
    # A unit that is gone since the record counts as changed, so its rows fail
    changed = sorted(set(unit for unit, digest in units.items()
                         if record["units"].get(unit) != digest) |
                     (set(record["units"]) - set(units)))
    print(f"mutants: CI run against the record of commit {record['commit']} "
          f"({os.path.relpath(record_path, ROOT)})", flush=True)

    chosen = {row["id"]: "sign-off" for row in rows[:SIGN_OFF_ROWS]}
    per_unit = {unit: 0 for unit in changed}
    unit_rows = {unit: sum(unit_of(row["file"]) == unit for row in rows) for unit in changed}
    others = {"not in the record or edited since": 0, "failing in the record": 0,
              "outside the unit folders": 0}
    for row in rows:
        unit = unit_of(row["file"])
        recorded = record["row"].get(row["id"])
        if unit in per_unit:
            reason = "unit"
        elif unit is None:
            reason = "outside the unit folders"
        elif recorded is None or recorded[1] != row_digest(row):
            reason = "not in the record or edited since"
        elif recorded[0] in FAILING:
            reason = "failing in the record"
        else:
            continue
        if row["id"] in chosen:
            continue
        chosen[row["id"]] = reason
        if reason == "unit":
            per_unit[unit] += 1
        else:
            others[reason] += 1

    print(f"mutants: {min(SIGN_OFF_ROWS, len(rows))} sign-off rows "
          f"({rows[0]['id']} to {rows[min(SIGN_OFF_ROWS, len(rows)) - 1]['id']})", flush=True)
    if changed:
        for unit in changed:
            print(f"mutants: unit {unit} differs from the record, {unit_rows[unit]} rows, "
                  f"{per_unit[unit]} of them beyond the sign-off rows", flush=True)
    else:
        print("mutants: no unit differs from the record", flush=True)
    for reason, count in others.items():
        if count:
            print(f"mutants: {count} {'row' if count == 1 else 'rows'} {reason}", flush=True)
    return [row for row in rows if row["id"] in chosen], None


def copy_tree(target):
    """Copy the work tree without build output or git data."""
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=lambda folder, names: [n for n in names
                                                  if folder == ROOT and n in ("build", ".git")])


def run_in_copy(name, tree, command, timeout):
    """Run one test command in a copy; return (verdict, reason, seconds, CPU seconds)."""
    reason, seconds, cpu, _ = run_tests.run_measured(name, command, OUT, timeout, cwd=tree)
    verdict, reason = classify(name, reason)
    return verdict, reason, seconds, cpu


def quiet(text):
    """Lower-case the runner's failure markers, which a report must not trip."""
    for marker in run_tests.FAIL_MARKERS:
        text = text.replace(marker, marker.lower())
    return text


def classify(name, reason):
    """Verdict of one finished test run."""
    if reason is None:
        return "passed", ""
    # A wall-clock time-out is no kill; only the testbench's own watchdog is
    if reason.startswith("time-out"):
        return "timed out", reason
    with open(os.path.join(OUT, name + ".log"), encoding="utf-8", errors="replace") as log:
        text = log.read()
    # A test built by scripts/vsim.mk that never finished its build was not run
    if "vsim: building" in text and "vsim: build of" not in text:
        return "build error", reason
    return "failed", reason


def apply_mutant(row, tree):
    """Change one line in the copy; return an error text or None."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return f"{row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = row["line"] - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"].strip():
        return f"line {row['line']} of {row['file']} no longer reads '{row['old']}'"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip() + "\n"
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return None


def write_diff(row, tree):
    """Keep the change of a row in <id>.diff, so its copy can be deleted."""
    path = os.path.join(tree, row["file"])
    with open(os.path.join(ROOT, row["file"]), encoding="utf-8") as handle:
        old = handle.readlines()
    with open(path, encoding="utf-8") as handle:
        new = handle.readlines()
    with open(os.path.join(OUT, row["id"] + ".diff"), "w", encoding="utf-8") as handle:
        handle.writelines(difflib.unified_diff(old, new, "a/" + row["file"], "b/" + row["file"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="run only these mutant ids")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--cache-size", default=os.environ.get("MUTANT_CACHE_SIZE", "1G"),
                        help="limit of the object cache (ccache size, for example 1G)")
    parser.add_argument("--remove-cache", action="store_true",
                        default=os.environ.get("MRM_REMOVE_BUILDS") == "1",
                        help="delete the object cache at the end (also set by MRM_REMOVE_BUILDS=1)")
    parser.add_argument("--ci", action="store_true",
                        help="run the sign-off rows and the rows of every unit whose RTL "
                        "differs from the record")
    parser.add_argument("--record", default=RECORD,
                        help="record of the last whole-table run (read with --ci, written "
                        "by a whole-table run)")
    parser.add_argument("--force-record", action="store_true",
                        help="write the record even from a tree with uncommitted changes")
    parser.add_argument("--no-record", action="store_true",
                        help="run the whole table without writing the record")
    args = parser.parse_args()
    if args.ci and args.ids:
        print("mutants: FAIL, --ci takes no row ids")
        return 1

    commands = dict(run_tests.read_table(os.path.join(ROOT, "dv", "tests.txt")))
    tests = {name: run_tests.split_timeout(command, 0)[0] for name, command in commands.items()}
    table = read_mutants(args.table)
    rows = [r for r in table if not args.ids or r["id"] in args.ids]
    if not rows:
        print("mutants: FAIL, no mutant selected")
        return 1

    # A record of a tree that no commit holds could not be compared later
    whole = not args.ids and not args.ci
    commit = None
    if whole and not args.no_record:
        commit = tree_commit()
        if commit is None or commit.endswith("+changes"):
            if not args.force_record:
                why = "no git commit is known" if commit is None else \
                    "the tree has uncommitted changes"
                print(f"mutants: FAIL, {why}, so the record of this run could not be "
                      "compared. Commit first, or run with --no-record (MUTANT_RECORD=0) "
                      "or --force-record (MUTANT_RECORD=force).")
                return 1
            commit = commit or "unknown"
        try:
            units = fingerprints()
        except (OSError, ValueError) as error:
            print(f"mutants: FAIL, cannot fingerprint the RTL: {error}")
            return 1
        print(f"mutants: whole table of {len(rows)} rows at commit {commit}, the record "
              f"goes to {os.path.relpath(args.record, ROOT)}", flush=True)
    if args.ci:
        rows, reason = ci_selection(table, args.record)
        if rows is None:
            print(f"mutants: FAIL, {reason}")
            return 1
        print(f"mutants: CI run of {len(rows)} of {len(table)} rows", flush=True)
    os.makedirs(OUT, exist_ok=True)

    # Build every copy without optimization and share objects through ccache.
    # Paths below OUT are hashed relative to the build folder, so a row's copy
    # finds the objects that the baseline copy compiled from the same files.
    os.environ["MRM_QUICK_BUILD"] = "1"
    os.environ["CCACHE_DIR"] = CACHE
    os.environ["CCACHE_BASEDIR"] = OUT
    os.environ["CCACHE_NOHASHDIR"] = "1"
    os.environ["CCACHE_MAXSIZE"] = args.cache_size
    cache = shutil.which("ccache")
    # Builds that do not go through scripts/vsim.mk take the cache from the
    # OBJCACHE default of Verilator's makefile
    if cache:
        os.environ["OBJCACHE"] = cache
    where = f"{cache} in {CACHE}, at most {args.cache_size}" if cache else \
        "missing, every copy compiles in full"
    print(f"mutants: quick builds, object cache {where}", flush=True)
    results = {}
    runnable = []
    for row in rows:
        missing = [name for name in row["tests"] if name not in tests]
        if missing:
            results[row["id"]] = ("not run", f"test '{missing[0]}' is not in dv/tests.txt")
        else:
            runnable.append(row)

    # A row that a proof, a listing or a waiver decides gives the same outcome
    # whatever its test does, so a run of the whole table skips its test;
    # naming the row runs it
    def decided(row):
        return bool(row["waiver"]) and not args.ids

    # A miter proof takes about a minute, so every run proves its rows again
    # instead of trusting the note
    def miter_row(row):
        return row["waiver"].startswith("equivalent") and "--method miter" in row["waiver"]

    def prove(row):
        """Run a row's miter proof; return (outcome, reason, seconds, CPU seconds)."""
        command = (f"{sys.executable} scripts/mutants_eqy.py --method miter {row['id']}"
                   " && echo TEST PASSED")
        reason, seconds, cpu, _ = run_tests.run_measured(row["id"] + "_miter", command, OUT,
                                                         args.timeout)
        if reason is None:
            return ("equivalent", row["waiver"] + f" (proved again in {seconds:.0f} s)",
                    seconds, cpu)
        log = os.path.relpath(os.path.join(OUT, row["id"] + "_miter.log"), ROOT)
        return "survived", f"miter proof failed: {reason} (log {log})", seconds, cpu

    # Each named test must pass on an unchanged copy, or its kills mean nothing
    baseline = {}
    baseline_cpu = 0.0
    names = sorted({name for r in runnable if not decided(r) for name in r["tests"]})
    if names:
        tree = os.path.join(OUT, "baseline")
        print(f"mutants: baseline run of {', '.join(names)}", flush=True)
        copy_tree(tree)

        # Delete each build folder of the copy once no baseline test needs it;
        # its objects stay in the cache for the rows
        users = {}
        for name in names:
            for folder in run_tests.build_folders(commands[name]):
                users.setdefault(folder, set()).add(name)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {pool.submit(run_in_copy, "baseline_" + name, tree, tests[name],
                                   args.timeout): name for name in names}
            for future in concurrent.futures.as_completed(futures):
                name = futures[future]
                baseline[name] = future.result()
                baseline_cpu += baseline[name][3]
                print(f"mutants: baseline {name} {baseline[name][0]} "
                      f"({baseline[name][2]:.0f} s, CPU {baseline[name][3]:.1f} s)", flush=True)
                for folder, folder_users in users.items():
                    folder_users.discard(name)
                    if not folder_users:
                        run_tests.remove_folder(tree, folder)
        shutil.rmtree(tree, ignore_errors=True)

    # Rows only read the cache, because no other row compiles the same change
    os.environ["CCACHE_READONLY"] = "1"

    def judge(row, verdict, reason):
        """Outcome of a row from its test's verdict and its waiver."""
        if verdict == "failed":
            return "killed", reason
        if verdict in ("build error", "timed out"):
            if verdict == "timed out" and row["waiver"]:
                return "waived", row["waiver"]
            return verdict, reason
        if row["waiver"].startswith("equivalent"):
            return "equivalent", row["waiver"]
        # A survivor that no test reaches yet is listed as a known issue
        if row["waiver"].startswith("open"):
            return "open", row["waiver"]
        if row["waiver"]:
            return "waived", row["waiver"]
        return "survived", "test still passes"

    def evaluate(row):
        if decided(row):
            if miter_row(row):
                return prove(row)
            outcome, reason = judge(row, "passed", "")
            return outcome, reason + " (test not run, the row is decided by its note)", 0.0, 0.0
        for name in row["tests"]:
            verdict, reason = baseline[name][:2]
            if verdict != "passed":
                return "not run", f"test {name} fails without the mutant: {reason}", 0.0, 0.0
        tree = os.path.join(OUT, row["id"])
        copy_tree(tree)
        error = apply_mutant(row, tree)
        if error:
            shutil.rmtree(tree, ignore_errors=True)
            return "not run", error, 0.0, 0.0

        # Run every named test, so each one's verdict is reported. A mutant
        # that hangs the simulation is stopped at three times the unchanged
        # run, and never before ten minutes, because a loaded machine can slow
        # one build that much, so one such row cannot hold the whole table up.
        verdicts = {}
        total = 0.0
        cpu = 0.0
        for name in row["tests"]:
            limit = min(args.timeout, max(600.0, 3.0 * baseline[name][2]))
            log_name = row["id"] if len(row["tests"]) == 1 else f"{row['id']}_{name}"
            verdict, reason, seconds, test_cpu = run_in_copy(log_name, tree, tests[name], limit)
            verdicts[name] = (verdict, reason, seconds)
            total += seconds
            cpu += test_cpu
        seconds = total
        killers = [name for name, result in verdicts.items() if result[0] == "failed"]
        if killers:
            verdict, reason = "failed", verdicts[killers[0]][1]
        else:
            # Without a kill, a build error or time-out of any test decides
            others = [result for result in verdicts.values() if result[0] != "passed"]
            verdict, reason = (others[0][0], others[0][1]) if others else ("passed", "")
        outcome, reason = judge(row, verdict, reason)
        if outcome == "equivalent" and miter_row(row):
            outcome, reason, proof_seconds, proof_cpu = prove(row)
            seconds += proof_seconds
            cpu += proof_cpu
        if len(row["tests"]) > 1:
            reason = "; ".join(f"{name} {result[0]} in {result[2]:.0f} s"
                               for name, result in verdicts.items()) + \
                (f"; {reason}" if reason else "")

        # Keep the change of a row that needs a look beside its log, and free
        # the disk of every copy
        if outcome not in ("killed", "equivalent", "waived"):
            write_diff(row, tree)
        shutil.rmtree(tree, ignore_errors=True)
        return outcome, reason, seconds, cpu

    rows_cpu = 0.0
    rows_run = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(evaluate, row): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, reason, seconds, cpu = future.result()
            results[row["id"]] = (verdict, reason)
            if cpu:
                rows_cpu += cpu
                rows_run += 1
            print(f"mutants: {row['id']} {verdict} ({row['file']}:{row['line']}, "
                  f"{row['test']}, {seconds:.0f} s, CPU {cpu:.1f} s): {quiet(reason)}",
                  flush=True)

    counts = {}
    for row in rows:
        verdict, reason = results[row["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        if verdict == "not run" and row not in runnable:
            print(f"mutants: {row['id']} not run: {quiet(reason)}")
    summary = ", ".join(f"{counts.get(v, 0)} {v}" for v in OUTCOMES)
    print(f"mutants: {summary}")
    record_failed = False
    if whole and not args.no_record:
        if fingerprints() != units:
            print("mutants: FAIL, the RTL changed during the run, so no record is written")
            record_failed = True
        else:
            write_record(args.record, commit, units, rows, results,
                         (baseline_cpu + rows_cpu) / 60)
            print(f"mutants: wrote {os.path.relpath(args.record, ROOT)} for commit {commit}")
    print(f"mutants: CPU time {(baseline_cpu + rows_cpu) / 60:.1f} min, baseline "
          f"{baseline_cpu:.0f} s for {len(baseline)} tests, rows {rows_cpu:.0f} s for "
          f"{rows_run} rows run ({rows_cpu / max(1, rows_run):.1f} s a row)")
    if os.path.isdir(CACHE):
        size = run_tests.folder_megabytes(CACHE)
        if args.remove_cache:
            shutil.rmtree(CACHE, ignore_errors=True)
            print(f"mutants: removed the object cache ({size:.0f} MB)")
        else:
            print(f"mutants: object cache {size:.0f} MB in {CACHE}")
    for row in rows:
        if results[row["id"]][0] == "open":
            print(f"mutants: {row['id']} survives and is listed as a known issue: "
                  f"{quiet(row['waiver'])}")
    bad = sum(counts.get(v, 0) for v in FAILING)
    return 1 if bad or record_failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Move mutant rows to the lines where their original text now stands."""

import argparse
import difflib
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def code(text):
    return text.split("//")[0].strip()


def line_map(relative, base):
    """Line numbers of the base revision's unchanged lines in the work tree, or None."""
    try:
        text = subprocess.run(["git", "show", f"{base}:{relative}"], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None
    with open(os.path.join(ROOT, relative), encoding="utf-8") as handle:
        now = handle.read().splitlines()
    mapping = {}
    matcher = difflib.SequenceMatcher(None, text.splitlines(), now, autojunk=False)
    for tag, old_start, old_end, new_start, _ in matcher.get_opcodes():
        if tag == "equal":
            for offset in range(old_end - old_start):
                mapping[old_start + offset + 1] = new_start + offset + 1
    return mapping


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--check", action="store_true", help="report only, change nothing")
    parser.add_argument("--base", default="HEAD",
                        help="revision whose line numbers the table holds (HEAD by default)")
    args = parser.parse_args()

    with open(args.table, encoding="utf-8") as handle:
        table = handle.readlines()

    moved = 0
    lost = []
    sources = {}
    maps = {}
    for number, line in enumerate(table):
        cells = line.rstrip("\n").split("\t")
        if not line.strip() or line.startswith("#") or cells[0] == "id" or len(cells) < 6:
            continue
        path = os.path.join(ROOT, cells[1])
        if not os.path.exists(path):
            lost.append(f"{cells[0]}: {cells[1]} is gone")
            continue
        if path not in sources:
            with open(path, encoding="utf-8") as handle:
                sources[path] = [code(text) for text in handle]
        lines = sources[path]
        old = cells[3].strip()
        at = int(cells[2])

        # Follow an unchanged line through the diff from the base revision, so
        # that a row stays on its own copy of a repeated line
        if cells[1] not in maps:
            maps[cells[1]] = line_map(cells[1], args.base)
        mapped = (maps[cells[1]] or {}).get(at)
        if mapped is not None and lines[mapped - 1] == old:
            if mapped != at:
                print(f"relocate: {cells[0]} {cells[1]} line {at} -> {mapped}")
                cells[2] = str(mapped)
                table[number] = "\t".join(cells) + "\n"
                moved += 1
            continue

        # Keep a row whose line still reads its original text
        if at <= len(lines) and lines[at - 1] == old:
            continue

        # Take the one matching line, or the nearest when the text repeats
        matches = [index + 1 for index, text in enumerate(lines) if text == old]
        if not matches:
            lost.append(f"{cells[0]}: '{old}' no longer stands in {cells[1]}")
            continue
        nearest = min(matches, key=lambda candidate: abs(candidate - at))
        distances = sorted(abs(candidate - at) for candidate in matches)
        if len(distances) > 1 and distances[0] == distances[1]:
            lost.append(f"{cells[0]}: '{old}' stands at lines {matches} of {cells[1]}, "
                        f"equally near line {at}")
            continue
        print(f"relocate: {cells[0]} {cells[1]} line {at} -> {nearest}"
              + (f" (nearest of {len(matches)})" if len(matches) > 1 else ""))
        cells[2] = str(nearest)
        table[number] = "\t".join(cells) + "\n"
        moved += 1

    if moved and not args.check:
        with open(args.table, "w", encoding="utf-8") as handle:
            handle.writelines(table)
    for text in lost:
        print(f"relocate: FAIL, {text}")
    print(f"relocate: {moved} rows {'to move' if args.check else 'moved'}, {len(lost)} lost")
    return 1 if lost else 0


if __name__ == "__main__":
    sys.exit(main())

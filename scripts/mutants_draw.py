#!/usr/bin/env python3
"""Draw RTL lines with shuf and append one-line faults to dv/mutants/mutants.tsv.

Half of the lines come from control logic and half from the data path. Each
line gets the operator picked for it from OPERATORS. Rows already in the table
are kept, and their lines are not drawn again.
"""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py\n"
    "# applies to a copy of the repository in build/mutants/<id>/, never to the\n"
    "# source tree, and runs the named test of dv/tests.txt against it. Rows are\n"
    "# drawn by scripts/mutants_draw.py and only ever appended. An optional\n"
    "# seventh column waives a survivor and gives the reason.\n"
    "id\tfile\tline\told\tnew\ttest\n")

SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|\(\*|(input|output|inout|wire|reg|integer|localparam|parameter|genvar|"
    r"module|endmodule|function|endfunction|task|endtask|generate|endgenerate|begin|end|"
    r"endcase|else|default|always|initial)\b|\.\w+\s*\(|\)\s*;|[\w\s]*\($)")
CONTROL = re.compile(r"state|valid|ready|enable|_en\b|\ben_|count|cnt|\bif\s*\(|\bcase\s*\(|\?|"
                     r"==|!=|[<>]=?\s*\w|&&|\|\|")
PORT_NAME = re.compile(r"^\s*\w+\s*,?\s*$")
ENABLE = re.compile(r"\b\w*(_en|enable|valid|ready)\w*\b")


def assignment_split(text):
    """Split a statement into its target and its expression."""
    match = re.match(r"^(\s*(assign\s+)?[\w\[\]\.:+\-\s{},]*?(<=|=)(?!=))(.*)$", text)
    if match and not re.search(r"\b(if|for|case)\b", match.group(1)):
        return match.group(1), match.group(4)
    return "", text


def swap_add(text):
    head, tail = assignment_split(text)
    new = re.sub(r" ([+-]) (?!:)", lambda m: " - " if m.group(1) == "+" else " + ", tail, count=1)
    return head + new


def invert_condition(text):
    match = re.search(r"\b(if|while)\s*\(", text)
    if not match:
        return text
    start = match.end()
    depth = 1
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:start] + "!(" + text[start:index] + ")" + text[index:]
    return text


def swap_equality(text):
    return re.sub(r"(==|!=)", lambda m: "!=" if m.group(1) == "==" else "==", text, count=1)


def change_relation(text):
    head, tail = assignment_split(text)
    swap = {"<=": "<", "<": "<=", ">=": ">", ">": ">="}
    new = re.sub(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group(1)], tail, count=1)
    return head + new


def off_by_one(text):
    head, tail = assignment_split(text)
    pattern = r"(\d+'[dD])(\d+)|(?<![\w'\[:])(\d+)(?![\w':\]])"

    def bump(match):
        if match.group(1):
            return match.group(1) + str(int(match.group(2)) + 1)
        return str(int(match.group(3)) + 1)

    return head + re.sub(pattern, bump, tail, count=1)


def shift_bit_select(text):
    def shift(match):
        high, low = int(match.group(1)), match.group(2)
        if low is None:
            return f"[{high - 1 if high > 0 else 1}]"
        low = int(low)
        return f"[{high - 1}:{low - 1}]" if low > 0 else f"[{high + 1}:{low + 1}]"

    return re.sub(r"\[(\d+)(?::(\d+))?\]", shift, text, count=1)


def stuck_enable(text):
    head, tail = assignment_split(text)
    value = "1'b0" if len(tail) % 2 == 0 else "1'b1"
    return head + ENABLE.sub(value, tail, count=1)


def swap_logic(text):
    swap = {"&&": "||", "||": "&&", " & ": " | ", " | ": " & "}
    return re.sub(r"&&|\|\||\s&\s|\s\|\s", lambda m: swap[m.group(0)], text, count=1)


def drop_inversion(text):
    return re.sub(r"[!~](?=[\w(])", "", text, count=1)


OPERATORS = [
    ("swap + and -", swap_add),
    ("invert condition", invert_condition),
    ("swap == and !=", swap_equality),
    ("change relation", change_relation),
    ("off-by-one constant", off_by_one),
    ("shift bit select", shift_bit_select),
    ("stuck-at enable", stuck_enable),
    ("swap and/or", swap_logic),
    ("drop inversion", drop_inversion),
]


def mutations(text):
    """Return (operator, new text) for every operator that changes the line."""
    found = []
    for name, operator in OPERATORS:
        new = operator(text)
        if new != text:
            found.append((name, new))
    return found


def changed_lines(commit):
    """Return the (file, line) pairs of the RTL that differ from a commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", "rtl"], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout
    changed = set()
    current = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            current = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and current:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            start, count = int(match.group(1)), int(match.group(2) or 1)
            changed.update((current, number) for number in range(start, start + count))
    return changed


def random_source(seed, path):
    """Write a fixed byte stream for shuf --random-source."""
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="marmande")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only over RTL lines changed since this commit")
    parser.add_argument("--exclude", action="append", default=[], metavar="FOLDER",
                        help="leave out a folder such as rtl/fp (repeatable)")
    parser.add_argument("--list", action="store_true",
                        help="print the lines that can be drawn and append nothing")
    args = parser.parse_args()
    changed = changed_lines(args.changed_since) if args.changed_since else None
    excluded = [os.path.normpath(folder) + os.sep for folder in args.exclude]

    rows = []
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if line.strip() and not line.startswith("#")]
    rows = [row for row in rows if row[0] != "id"]
    taken = {(row[1], int(row[2])) for row in rows}
    numbers = [int(row[0][1:]) for row in rows if re.fullmatch(r"m\d+", row[0])]
    next_number = max(numbers, default=0) + 1

    # Collect candidate lines of the unit folders
    classes = {"control": [], "data": []}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", "*.v"))):
        relative = os.path.relpath(path, ROOT)
        if relative.split(os.sep)[1] in ("common", "include"):
            continue
        if any(relative.startswith(folder) for folder in excluded):
            continue
        with open(path, encoding="utf-8") as handle:
            lines = handle.readlines()
        # Skip generated constant tables, which are not hand-written logic
        if any("Generated by" in line for line in lines[:5]):
            continue
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0].rstrip()
            # Skip port names of a non-ANSI header
            if PORT_NAME.match(code):
                continue
            if SKIP.match(code) or (relative, number) in taken or not mutations(code):
                continue
            if changed is not None and (relative, number) not in changed:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            classes[kind].append(f"{relative}:{number}")
    print(f"mutants_draw: {len(classes['control'])} control and {len(classes['data'])} "
          f"data lines to draw from")
    if not classes["control"] and not classes["data"]:
        print("mutants_draw: no unit RTL found under rtl/<unit>/")
        return 1
    if args.list:
        for kind in ("control", "data"):
            for item in classes[kind]:
                print(f"mutants_draw: {kind} {item}")
        return 0

    # Draw half of the lines from each class with a fixed random source
    drawn = []
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        random_source(args.seed, source)
        for kind, share in (("control", args.count // 2), ("data", args.count - args.count // 2)):
            listing = os.path.join(folder, kind)
            with open(listing, "w", encoding="utf-8") as handle:
                handle.write("\n".join(classes[kind]) + "\n")
            result = subprocess.run(["shuf", "-n", str(share), f"--random-source={source}",
                                     listing], check=True, capture_output=True, text=True)
            drawn += [(kind, item) for item in result.stdout.split()]

    # Pick each line's operator from the fixed list
    new_rows = []
    for kind, item in drawn:
        relative, number = item.rsplit(":", 1)
        with open(os.path.join(ROOT, relative), encoding="utf-8") as handle:
            old = handle.readlines()[int(number) - 1].split("//")[0].strip()
        choices = mutations(old)
        digest = hashlib.sha256(f"{args.seed}:{item}".encode()).digest()
        name, new = choices[digest[0] % len(choices)]
        new_rows.append([f"m{next_number:03d}", relative, number, old, new.strip(), "TBD"])
        print(f"mutants_draw: m{next_number:03d} {kind} {relative}:{number} {name}")
        next_number += 1

    exists = os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if not exists:
            handle.write(HEADER)
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"mutants_draw: appended {len(new_rows)} rows to {os.path.relpath(args.table, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

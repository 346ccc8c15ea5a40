#!/usr/bin/env python3
"""Unit netlist with bare block instances"""

# slang puts every parameter of a black-box instance on the cell, localparams
# included, and Yosys rejects them against the block's Liberty model, which
# has none. The flow checks the hierarchy before any hook can remove them, so
# the unit is elaborated here and written out without them.

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))


def pairs(text):
    words = text.split()
    if len(words) % 2:
        sys.exit(f"unit_glue: FAIL, odd parameter list '{text}'")
    return dict(zip(words[0::2], words[1::2]))


def yosys(script, log):
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(["yosys", "-q", "-l", log, "-s", script], stdout=handle,
                                stderr=subprocess.STDOUT, check=False)
    if result.returncode:
        sys.exit(f"unit_glue: FAIL, yosys exited with {result.returncode}, see {log}")


def strip_blocks(rtlil, blocks):
    """Drop the blocks' black-box modules and the parameters of their instances."""
    kept = []
    pending = []
    seen = {}
    module = None
    cell = None
    for line in rtlil.splitlines():
        words = line.split()

        # Hold a module's attributes until its name is known
        if words[:1] == ["attribute"] and not line.startswith(" "):
            pending.append(line)
            continue
        if words[:1] == ["module"]:
            module = words[1].lstrip("\\")
            if module not in blocks:
                kept += pending
            pending = []

        # Skip a block's own black-box module
        if module in blocks:
            if words == ["end"] and not line.startswith(" "):
                module = None
            continue

        # Check and drop the parameters of a block instance
        if words[:1] == ["cell"] and words[1].lstrip("\\") in blocks:
            cell = words[1].lstrip("\\")
            seen.setdefault(cell, {})[words[2]] = {}
        elif cell and words[:1] == ["parameter"]:
            name = words[1].lstrip("\\")
            value = " ".join(words[2:])
            instance = list(seen[cell])[-1]
            seen[cell][instance][name] = value
            continue
        elif cell and words == ["end"]:
            cell = None
        kept.append(line)
    return "\n".join(kept) + "\n", seen


def rtlil_value(value):
    """Integer value of an RTLIL parameter constant (decimal or sized binary)."""
    match = re.fullmatch(r"(\d+)'([01xz]+)", value)
    if match:
        return int(match.group(2), 2) if set(match.group(2)) <= {"0", "1"} else None
    return int(value) if re.fullmatch(r"-?\d+", value) else None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True, help=".f file list, relative to the repository")
    parser.add_argument("--params", default="", help="unit parameters as 'NAME value ...'")
    parser.add_argument("--block", nargs=2, action="append", default=[],
                        metavar=("NAME", "PARAMS"), help="block and its layout parameters")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    blocks = {name: pairs(params) for name, params in args.block}
    if not blocks:
        sys.exit("unit_glue: FAIL, no --block given")
    out = os.path.abspath(args.out)
    work = os.path.dirname(out)
    os.makedirs(work, exist_ok=True)
    stem = os.path.join(work, args.top + "_glue")

    # Elaborate the unit with its blocks as black boxes
    files = subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "flist.py"), args.list],
                           capture_output=True, text=True, check=True).stdout.split()
    slang = ["-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions",
             "--top", args.top, "-I" + os.path.join(ROOT, "rtl", "include")]
    slang += [f"-G {name}={value}" for name, value in pairs(args.params).items()]
    slang += [f"--blackboxed-module {name}" for name in blocks]
    with open(stem + "_read.ys", "w", encoding="utf-8") as handle:
        handle.write("read_slang " + " ".join(slang + files) + "\n")
        handle.write("setattr -unset init\n")
        handle.write(f"hierarchy -top {args.top}\n")
        handle.write(f"write_rtlil {stem}_read.il\n")
    print(f"unit_glue: elaborating {args.top} with black boxes {' '.join(blocks)}")
    yosys(stem + "_read.ys", stem + "_read.log")

    # Check each instance against its block's layout parameters
    with open(stem + "_read.il", encoding="utf-8") as handle:
        rtlil, seen = strip_blocks(handle.read(), blocks)
    errors = 0
    for name, wanted in blocks.items():
        if name not in seen:
            print(f"unit_glue: FAIL, {args.top} has no instance of {name}")
            errors += 1
            continue
        for instance, given in seen[name].items():
            label = f"{instance.lstrip(chr(92))} ({name})"
            wrong = [param for param, value in wanted.items()
                     if param not in given or rtlil_value(given[param]) != int(value)]
            for param in wrong:
                print(f"unit_glue: FAIL, {label} has {param} {given.get(param, 'unset')}, "
                      f"its layout {wanted[param]}")
            if not wrong:
                print(f"unit_glue: {label} matches "
                      f"{' '.join(f'{param} {value}' for param, value in wanted.items())}")
            errors += len(wrong)
    if errors:
        sys.exit(f"unit_glue: FAIL, {errors} parameter mismatches")

    # Write the unit's own logic with bare block instances
    with open(stem + ".il", "w", encoding="utf-8") as handle:
        handle.write(rtlil)
    with open(stem + "_write.ys", "w", encoding="utf-8") as handle:
        handle.write(f"read_rtlil {stem}.il\n")
        # Lower the cells that write_verilog can only give as instances of
        # Yosys' own library, which the flow's slang reader does not know
        handle.write("bwmuxmap\n")
        handle.write("demuxmap\n")
        handle.write(f"write_verilog -noattr {out}.new\n")
    yosys(stem + "_write.ys", stem + "_write.log")

    # Keep the old file, and its time stamp, when nothing changed
    with open(out + ".new", encoding="utf-8") as handle:
        text = "// Generated by syn/pnr/hier/unit_glue.py, do not edit\n" + handle.read()
    old = open(out, encoding="utf-8").read() if os.path.exists(out) else None
    os.remove(out + ".new")
    if text != old:
        with open(out, "w", encoding="utf-8") as handle:
            handle.write(text)
        print(f"unit_glue: wrote {out}")
    else:
        print(f"unit_glue: {out} unchanged")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy.

The module that holds the mutated line is read twice, once from the source
tree and once from a copy with the row's new text, and eqy compares them.
With --method equiv, Yosys' own equivalence passes compare the two flattened
modules instead, which is much faster on a large module whose netlist the
mutant leaves unchanged.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys

import flist
import mutants

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
MACROS = "rtl/common/macros_sim/macros_sim.f"


def load_row(ident):
    for row in mutants.read_mutants(TABLE):
        if row["id"] == ident:
            return row
    sys.exit(f"mutants_eqy: no row {ident} in {TABLE}")


def sources(path):
    """Files of the mutated unit, the shared wrappers and the macro models."""
    folder = os.path.dirname(path)
    names = sorted(os.path.join(folder, name) for name in os.listdir(os.path.join(ROOT, folder))
                   if name.endswith(".v"))
    shared = flist.expand("rtl/common/common.f") + flist.expand(MACROS)
    return names + [os.path.relpath(name, ROOT) for name in shared]


def equiv_proof(ident, row, top, reader, work):
    """Match the flattened modules by name and prove every pair with Yosys."""
    script = os.path.join(work, f"{ident}.ys")
    with open(script, "w", encoding="utf-8") as handle:
        for name, tree in (("gold", ROOT), ("gate", os.path.join(work, "gate"))):
            handle.write(reader(tree).replace(f"prep -top {top}", f"prep -flatten -top {top}"))
            handle.write(f"rename {top} {name}\ndesign -stash {name}\n")
        handle.write("design -copy-from gold -as gold gold\n"
                     "design -copy-from gate -as gate gate\n"
                     "async2sync\n"
                     "equiv_make gold gate equiv\n"
                     "hierarchy -top equiv\n"
                     "equiv_simple -seq 2\n"
                     "equiv_induct\n"
                     "equiv_status -assert\n")
    print(f"mutants_eqy: {ident} ({row['file']}:{row['line']}, module {top}, Yosys equiv)",
          flush=True)
    log = os.path.join(work, "equiv.log")
    with open(log, "w", encoding="utf-8") as handle:
        code = subprocess.call(["yosys", "-s", script], cwd=work, stdout=handle,
                               stderr=subprocess.STDOUT)
    with open(log, encoding="utf-8") as handle:
        text = handle.read()
    counts = re.findall(r"Found (\d+) \$equiv cells in equiv", text)
    proved = (code == 0 and "Equivalence successfully proven!" in text and bool(counts)
              and int(counts[-1]) > 0)
    if counts:
        print(f"mutants_eqy: {ident} {counts[-1]} matched signal pairs", flush=True)
    print(f"mutants_eqy: {ident} {'equivalent' if proved else 'NOT proved'}"
          f" (log {os.path.relpath(log, ROOT)})", flush=True)
    return proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("-j", "--jobs", type=int, default=6, help="eqy partitions at a time")
    parser.add_argument("--method", choices=("eqy", "equiv"), default="eqy")
    args = parser.parse_args()
    failed = []
    for ident in args.ids:
        row = load_row(ident)
        work = os.path.join(ROOT, "build", "mutants_eqy", ident)
        shutil.rmtree(work, ignore_errors=True)
        gate_tree = os.path.join(work, "gate")
        os.makedirs(gate_tree)

        # Copy the RTL and apply the row to the copy as the mutant run does
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gate_tree, "rtl"))
        error = mutants.apply_mutant(row, gate_tree)
        if error:
            sys.exit(f"mutants_eqy: {ident}: {error}")
        with open(os.path.join(gate_tree, row["file"]), encoding="utf-8") as handle:
            top = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M).group(1)

        # Read both versions of the module with its unit's files
        def reader(tree):
            files = " ".join(os.path.join(tree, name) for name in sources(row["file"]))
            return (f"read_slang --std 1364-2005 -I {tree}/rtl/include -I {tree}/rtl/stsgen "
                    f"--top {top} {files}\nprep -top {top}\n")

        if args.method == "equiv":
            if not equiv_proof(ident, row, top, reader, work):
                failed.append(ident)
            continue

        config = os.path.join(work, f"{ident}.eqy")
        with open(config, "w", encoding="utf-8") as handle:
            handle.write("[gold]\n" + reader(ROOT) + "\n")
            handle.write("[gate]\n" + reader(gate_tree) + "\n")
            # Try Yosys' own SAT first, which is fast on the many small partitions
            handle.write("[strategy sat]\nuse sat\ndepth 5\n\n")
            handle.write("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
        print(f"mutants_eqy: {ident} ({row['file']}:{row['line']}, module {top})", flush=True)
        log = os.path.join(work, "eqy.log")
        with open(log, "w", encoding="utf-8") as handle:
            code = subprocess.call(["eqy", "-j", str(args.jobs), "-f", config, "-d", os.path.join(work, "run")],
                                   cwd=work, stdout=handle, stderr=subprocess.STDOUT)
        with open(log, encoding="utf-8") as handle:
            proved = "Successfully proved designs equivalent" in handle.read()
        print(f"mutants_eqy: {ident} {'equivalent' if code == 0 and proved else 'NOT proved'}"
              f" (log {os.path.relpath(log, ROOT)})", flush=True)
        if not (code == 0 and proved):
            failed.append(ident)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

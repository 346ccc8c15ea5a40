#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy.

The module that holds the mutated line is read twice, once from the source
tree and once from a copy with the row's new text, and eqy compares them.
With --method equiv, Yosys' own equivalence passes compare the two flattened
modules instead, which is much faster on a large module whose netlist the
mutant leaves unchanged.

Both compare every output in every cycle from any state, so neither can
prove a fault that shows only before the first job or in an output that its
valid strobe does not qualify. With --method miter, SymbiYosys proves by
induction, from reset, a miter of the original and the mutated module that
the rules file dv/mutants/miter/<id>.sv describes. Its header lines name the
top module (top:), parameter overrides (parameters:), submodules that are cut
out (cut:) and registers or outputs that are left to the file's own
assertions (free:). Every other register pair must stay equal, and so must
every other output and the inputs of each cut submodule, whose outputs both
copies share. The file's remaining lines are assertions over gold_<name> and
gate_<name>, with the dots of a register's instance path as double
underscores.
"""

import argparse
import json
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
RULES = os.path.join(ROOT, "dv", "mutants", "miter")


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


def read_rules(ident):
    """Header fields and assertion lines of a row's miter rules."""
    path = os.path.join(RULES, f"{ident}.sv")
    if not os.path.exists(path):
        sys.exit(f"mutants_eqy: {ident}: no miter rules in {os.path.relpath(path, ROOT)}")
    fields = {"top": "", "parameters": "", "cut": "", "free": ""}
    body = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"\s*//\s*(top|parameters|cut|free):(.*)", line)
            if match:
                fields[match.group(1)] = match.group(2).strip()
            elif line.strip() and not line.lstrip().startswith("//"):
                body.append(line.rstrip())
    if not fields["top"] or not body:
        sys.exit(f"mutants_eqy: {ident}: the miter rules need a top and at least one assertion")
    return fields, body


def flat_name(port):
    return re.sub(r"\W", "_", port.replace(".", "__"))


def miter_proof(ident, row, work):
    """Prove the mutant equivalent from reset with a SymbiYosys miter."""
    fields, body = read_rules(ident)
    top = fields["top"]
    cut = fields["cut"].split()
    free = set(fields["free"].split())
    params = " ".join(f"-G {item}" for item in fields["parameters"].split())
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in cut)
    print(f"mutants_eqy: {ident} ({row['file']}:{row['line']}, module {top}, SymbiYosys miter"
          f"{', ' + fields['parameters'] if fields['parameters'] else ''})", flush=True)

    # Cut the named submodules out of each copy and make every register an output
    prepare = os.path.join(work, "prepare.ys")
    with open(prepare, "w", encoding="utf-8") as handle:
        for name, tree in (("gold", ROOT), ("gate", os.path.join(work, "gate"))):
            files = " ".join(os.path.join(tree, path) for path in sources(row["file"]))
            if os.path.dirname(row["file"]) != os.path.dirname(rtl_file(top)):
                files += " " + " ".join(os.path.join(tree, path) for path in sources(rtl_file(top)))
            handle.write(f"read_slang --std 1364-2005 -I {tree}/rtl/include "
                         f"-I {tree}/{os.path.dirname(rtl_file(top))} {params} {blackboxes} "
                         f"--top {top} {files}\n"
                         f"hierarchy -top {top}\nproc\n"
                         f"cd {top}\nexpose -evert t:*\ncd ..\n"
                         f"memory_map\nopt_clean\nwrite_json {name}_ports.json\n"
                         "expose -dff\nasync2sync\nopt_clean\n"
                         f"rename {top} {name}\n"
                         f"write_rtlil {name}.il\n"
                         f"write_json {name}.json\n"
                         "design -reset\n")
    log = os.path.join(work, "prepare.log")
    with open(log, "w", encoding="utf-8") as handle:
        code = subprocess.call(["yosys", "-q", "-s", prepare], cwd=work, stdout=handle,
                               stderr=subprocess.STDOUT)
    if code != 0:
        print(f"mutants_eqy: {ident} NOT proved, the miter did not build"
              f" (log {os.path.relpath(log, ROOT)})", flush=True)
        return False

    with open(os.path.join(work, "gold.json"), encoding="utf-8") as handle:
        ports = json.load(handle)["modules"]["gold"]["ports"]
    with open(os.path.join(work, "gate.json"), encoding="utf-8") as handle:
        gate_ports = json.load(handle)["modules"]["gate"]["ports"]
    if {k: len(v["bits"]) for k, v in ports.items()} != \
            {k: len(v["bits"]) for k, v in gate_ports.items()}:
        print(f"mutants_eqy: {ident} NOT proved, the copies have different ports", flush=True)
        return False
    unknown = sorted(name for name in free if name.replace("__", ".") not in ports)
    if unknown:
        sys.exit(f"mutants_eqy: {ident}: free names not in the module: {', '.join(unknown)}")

    # Sort the ports: design inputs, outputs of cut submodules (shared by both
    # copies), and outputs, which are ports, registers or cut submodule inputs
    shared = [name for name, port in ports.items() if port["direction"] == "input"]
    compared = [name for name, port in ports.items() if port["direction"] == "output"]
    lines = ["// Miter of " + ident + ", generated by scripts/mutants_eqy.py", "",
             "module miter ("]
    lines += [f"    input wire [{len(ports[name]['bits']) - 1}:0] {flat_name(name)},"
              for name in shared]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    for side in ("gold", "gate"):
        lines += [f"  wire [{len(ports[name]['bits']) - 1}:0] {side}_{flat_name(name)};"
                  for name in compared]
    for side in ("gold", "gate"):
        connections = [f"      .\\{name} ({flat_name(name)})" for name in shared]
        connections += [f"      .\\{name} ({side}_{flat_name(name)})" for name in compared]
        lines += ["", f"  {side} {side}_copy (", ",\n".join(connections), "  );"]
    checked = [name for name in compared if name.replace(".", "__") not in free]
    with open(os.path.join(work, "gold_ports.json"), encoding="utf-8") as handle:
        before = json.load(handle)["modules"][top]["ports"]
    registers = [name for name in compared if name not in before]
    lines += ["", "  reg init = 1'b1;", "", "  always @(posedge clk) init <= 1'b0;", "",
              "  // Start both copies in reset from one state", "  always @* begin",
              "    if (init) begin", "      assume (!rst_n);"]
    lines += [f"      assume (gold_{flat_name(name)} == gate_{flat_name(name)});"
              for name in registers if name.replace(".", "__") not in free]
    lines += ["    end else begin"]
    lines += [f"      assert (gold_{flat_name(name)} == gate_{flat_name(name)});"
              for name in checked]
    lines += ["      " + line.strip() for line in body]
    lines += ["    end", "  end", "", "endmodule", ""]
    with open(os.path.join(work, "miter.sv"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))

    with open(os.path.join(work, "miter.sby"), "w", encoding="utf-8") as handle:
        handle.write("[options]\nmode prove\ndepth 2\n\n[engines]\nsmtbmc yices\n\n"
                     "[script]\nread_rtlil gold.il\nread_rtlil gate.il\n"
                     "read_verilog -sv -formal miter.sv\nprep -top miter\n\n"
                     "[files]\ngold.il\ngate.il\nmiter.sv\n")
    log = os.path.join(work, "miter.log")
    with open(log, "w", encoding="utf-8") as handle:
        code = subprocess.call(["sby", "-f", "-d", "run", "miter.sby"], cwd=work, stdout=handle,
                               stderr=subprocess.STDOUT)
    status = ""
    if os.path.exists(os.path.join(work, "run", "status")):
        with open(os.path.join(work, "run", "status"), encoding="utf-8") as handle:
            status = (handle.read().split() or [""])[0]
    proved = code == 0 and status == "PASS"
    print(f"mutants_eqy: {ident} {len(registers)} register pairs, {len(checked)} signals compared,"
          f" {len(body)} rules", flush=True)
    print(f"mutants_eqy: {ident} {'equivalent' if proved else 'NOT proved'}"
          f" (sby status '{status}', log {os.path.relpath(log, ROOT)})", flush=True)
    return proved


def rtl_file(module):
    """Source file of a module, found by name in rtl/."""
    for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
        if f"{module}.v" in names:
            return os.path.relpath(os.path.join(folder, f"{module}.v"), ROOT)
    sys.exit(f"mutants_eqy: no file rtl/**/{module}.v")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("-j", "--jobs", type=int, default=6, help="eqy partitions at a time")
    parser.add_argument("--method", choices=("eqy", "equiv", "miter"), default="eqy")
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

        if args.method == "miter":
            if not miter_proof(ident, row, work):
                failed.append(ident)
            continue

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

#!/usr/bin/env bash
# Gate-level runs of one routed unit
#
# scripts/gls.sh <unit> <layout folder> <output folder>
set -euo pipefail

unit=$1
layout=$2
out=$3
netlist=$layout/$unit/results/asap7/$unit/base/6_final.v
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
models=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Pick the unit testbench and its arguments, as in dv/tests.txt
case $unit in
  mrm_derot)
    bench=dv/units/derot/mrm_derot_tb.sv
    top=mrm_derot_tb
    args=""
    options=""
    ;;
  mrm_ingress)
    bench=dv/units/ingress/mrm_ingress_tb.sv
    top=mrm_ingress_tb
    args=""
    # The netlist is the ADC front end at the default slice width, which is
    # also the testbench's, so its parameter override has no pin to land on
    options="-Wno-PINNOTFOUND"
    ;;
  mrm_regs)
    bench=dv/units/regs/mrm_regs_tb.sv
    top=mrm_regs_tb
    args="+seed=1"
    # The netlist is the inline build with VERIFY bound to 0, the testbench's
    # default, and has no parameter left for the testbench to set
    options="-Wno-PINNOTFOUND"
    ;;
  *)
    echo "gls: FAIL, no testbench set up for $unit on its netlist"
    exit 1
    ;;
esac
for tool in yosys verilator iverilog vvp; do
  command -v $tool >/dev/null || { echo "gls: FAIL, $tool not found on PATH"; exit 2; }
done
test -f "$netlist" || { echo "gls: FAIL, no routed netlist $netlist (run make pnr-units UNITS=$unit)"; exit 1; }
mkdir -p "$out"

# Build two-state cell models for Verilator from the typical-corner liberty
echo "gls: cell models from the liberty files"
script=$out/cells.ys
: >"$script"
for kind in AO INVBUF OA SIMPLE SEQ; do
  file=$(ls $libs/asap7sc7p5t_${kind}_RVT_TT_nldm_2*.lib*)
  case $file in
    *.gz) zcat "$file" >"$out/$kind.lib" ;;
    *) cp "$file" "$out/$kind.lib" ;;
  esac
  echo "read_liberty -ignore_miss_func $out/$kind.lib" >>"$script"
done
echo "write_verilog -noattr $out/cells.v" >>"$script"
yosys -q -s "$script"

# Run the unit testbench on the netlist from random initial state. The bound
# checkers are left out because they probe RTL signals that the netlist lacks.
echo "gls: building $top on $netlist"
verilator --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style $options -Irtl/include -j 2 --top-module $top -Mdir "$out/obj" -o $top \
  -f rtl/common/macros_sim/macros_sim.f "$out/cells.v" "$netlist" $bench >"$out/verilator.log" 2>&1 ||
  { tail -20 "$out/verilator.log"; echo "gls: FAIL, Verilator build"; exit 1; }
echo "gls: running $top"
"$out/obj/$top" +verilator+rand+reset+2 +verilator+seed+1 $args 2>&1 | tee "$out/tb.log" || true
if grep -q "TEST FAILED" "$out/tb.log" || ! grep -q "^TEST PASSED" "$out/tb.log"; then
  echo "gls: FAIL, $top on the netlist"
  exit 1
fi

# Write a reset harness from the netlist ports, every input but the clock low
echo "gls: reset from X in Icarus with the platform cell models"
awk -v unit="$unit" '
  /^module / { inside = 1 }
  inside && /^ *(input|output) / {
    gsub(/;/, "")
    width = ($2 ~ /^\[/) ? $2 " " : ""
    name = ($2 ~ /^\[/) ? $3 : $2
    if ($1 == "input") {
      declarations = declarations "  reg " width name ";\n"
      if (name != "clk" && name != "rst_n") drive = drive "    " name " = 0;\n"
    } else {
      declarations = declarations "  wire " width name ";\n"
      check = check "    check(\"" name "\", " (width == "" ? 1 : 0) ", ^" name " === 1bx);\n"
      outputs = outputs (outputs == "" ? "" : ", ") name
    }
    ports = ports (ports == "" ? "" : ",\n") "      ." name "(" name ")"
  }
  inside && /^endmodule/ { exit }
  END {
    gsub(/1bx/, "1'"'"'bx", check)
    print "`timescale 1ns / 1ps"
    print "module gls_reset;"
    printf "%s", declarations
    print "  integer errors = 0;"
    print "  integer data_unknown = 0;"
    print "  " unit " dut (\n" ports "\n  );"
    print "  always #1 clk = ~clk;"
    print "  task check(input [8*40-1:0] name, input control, input unknown);"
    print "    if (unknown && control) begin"
    print "      $display(\"gls: control output %0s unknown after reset\", name);"
    print "      errors = errors + 1;"
    print "    end else if (unknown) begin"
    print "      data_unknown = data_unknown + 1;"
    print "    end"
    print "  endtask"
    print "  initial begin"
    print "    clk = 0;"
    print "    rst_n = 1'"'"'bx;"
    printf "%s", drive
    print "    #2;"
    print "    if (^{" outputs "} !== 1'"'"'bx) begin"
    print "      $display(\"gls: reset FAIL, outputs known before reset, so the cells did not start from X\");"
    print "      $finish;"
    print "    end"
    print "    #1 rst_n = 0;"
    print "    #8.5 rst_n = 1;"
    print "    #4;"
    printf "%s", check
    print "    $display(\"gls: %0d data outputs still unknown after reset\", data_unknown);"
    print "    if (errors == 0) $display(\"gls: reset PASS\");"
    print "    else $display(\"gls: reset FAIL, %0d control outputs unknown\", errors);"
    print "    $finish;"
    print "  end"
    print "endmodule"
  }' "$netlist" >"$out/gls_reset.v"
iverilog -g2005 -o "$out/gls_reset.vvp" "$out/gls_reset.v" "$netlist" $models/*RVT*.v \
  $models/empty.v >"$out/iverilog.log" 2>&1 || { tail -20 "$out/iverilog.log"; echo "gls: FAIL, Icarus build"; exit 1; }
vvp -n "$out/gls_reset.vvp" | tee "$out/reset.log"
grep -q "^gls: reset PASS" "$out/reset.log" || { echo "gls: FAIL, reset from X"; exit 1; }
echo "gls: PASS, $unit netlist passes $top and leaves reset with every control output known"

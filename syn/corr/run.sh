#!/usr/bin/env bash
# Synthesize mrm_corr at full size and time it at the slow corner.
# Run from the repository root; output goes to build/corr/syn.
set -euo pipefail

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
out=build/corr/syn
mkdir -p $out/lib

echo "syn: unpacking the slow-corner RVT libraries"
for kind in SEQ INVBUF SIMPLE AO OA; do
  name=$(echo $kind | tr 'A-Z' 'a-z')
  file=$(ls $lib_dir/asap7sc7p5t_${kind}_RVT_SS_nldm_2*.lib*)
  case $file in
    *.gz) zcat $file >$out/lib/$name.lib ;;
    *) cp $file $out/lib/$name.lib ;;
  esac
done

echo "syn: running yosys"
sed "s#@ABC_SCRIPT@#$FLOW_HOME/scripts/abc_speed.script#" syn/corr/synth.ys >$out/synth.ys
yosys -q -l $out/yosys.log -s $out/synth.ys
grep -i "cells" $out/stat.txt | head -3

echo "syn: running OpenSTA at 2.003 ns"
sta -exit syn/corr/sta.tcl | tee $out/sta.txt | tail -40

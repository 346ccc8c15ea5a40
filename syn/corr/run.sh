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
yosys -q -l $out/yosys.log -s syn/corr/synth.ys
grep -i "cells" $out/stat.txt | head -3

echo "syn: buffering and timing at 2.003 ns in OpenROAD"
openroad -exit -no_init syn/corr/repair.tcl | tee $out/repair.txt | grep -v WARNING | tail -60

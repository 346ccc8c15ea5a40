#!/usr/bin/env bash
# Synthesize mrm_corr at LANES=16, WMAX=128, place it and time it at the
# slow corner. Run from the repository root; output goes to build/corr/place.
set -euo pipefail

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
out=build/corr/place
mkdir -p $out/lib

echo "place: unpacking the slow-corner RVT libraries"
for kind in SEQ INVBUF SIMPLE AO OA; do
  name=$(echo $kind | tr 'A-Z' 'a-z')
  file=$(ls $lib_dir/asap7sc7p5t_${kind}_RVT_SS_nldm_2*.lib*)
  case $file in
    *.gz) zcat $file >$out/lib/$name.lib ;;
    *) cp $file $out/lib/$name.lib ;;
  esac
done

echo "place: running yosys"
yosys -q -l $out/yosys.log -s syn/corr/place.ys
grep -i "cells" $out/stat.txt | head -3

echo "place: running OpenROAD"
openroad -exit -no_init syn/corr/place.tcl | tee $out/place.txt | grep -v WARNING | tail -80

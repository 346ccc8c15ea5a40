#!/usr/bin/env bash
# Synthesize mrm_corr, place it and time it at the slow corner.
# Usage: syn/corr/place.sh [LANES WMAX SWIN OPEN], from the repository root.
# The default size is LANES=16, WMAX=128, SWIN=32, OPEN=16; output goes to
# build/corr/place_<LANES> unless PLACE_OUT names another folder.
set -euo pipefail

lanes=${1:-16}
wmax=${2:-128}
swin=${3:-32}
open=${4:-16}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
out=${PLACE_OUT:-build/corr/place_$lanes}
mkdir -p $out/lib

echo "place: LANES=$lanes WMAX=$wmax SWIN=$swin OPEN=$open, output in $out"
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
sed -e "s|@LANES@|$lanes|; s|@WMAX@|$wmax|; s|@SWIN@|$swin|; s|@OPEN@|$open|; s|@OUT@|$out|g" \
  syn/corr/place.ys >$out/place.ys
yosys -q -l $out/yosys.log -s $out/place.ys
grep -i "cells" $out/stat.txt | head -3

echo "place: running OpenROAD"
PLACE_DIR=$out openroad -exit -no_init syn/corr/place.tcl | tee $out/place.txt | grep -v WARNING |
  tail -80

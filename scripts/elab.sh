#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or
# multiply driven nets.
#
# scripts/elab.sh <file list> <top> <output dir>
set -euo pipefail

list=$1
top=$2
out=$3
macro_list=rtl/common/macros_sim/macros_sim.f

command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 2; }
mkdir -p "$out"

# Keep the macros as black boxes, as synthesis does
blackboxes=""
for model in $(grep -o 'fake[a-z0-9]*_[0-9]*x[0-9]*\.v' "$macro_list"); do
  blackboxes="$blackboxes --blackboxed-module ${model%.v}"
done

cat >"$out/elab.ys" <<SCRIPT
read_slang --std 1364-2005 -Irtl/include --keep-hierarchy --top $top $blackboxes -f $macro_list -f $list
hierarchy -check -top $top
proc
flatten
tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
stat
SCRIPT

echo "elab: yosys on $list (top $top), log $out/yosys.log"
status=0
yosys -q -l "$out/yosys.log" -s "$out/elab.ys" >/dev/null 2>&1 || status=$?

# Every pass must have run and the check must have found nothing
for section in "Executing SLANG frontend" "Executing HIERARCHY pass" "Executing PROC pass" \
  "Executing FLATTEN pass" "Executing CHECK pass" "Found and reported 0 problems" \
  "Printing statistics" "End of script"; do
  if ! grep -q "$section" "$out/yosys.log"; then
    echo "elab: '$section' missing from $out/yosys.log"
    status=1
  fi
done
grep -E "ERROR|found logic loop|multiple conflicting drivers|is used but has no driver" \
  "$out/yosys.log" | sed 's/^/elab: /' || true
if [ -s "$out/latches.txt" ]; then
  echo "elab: latches inferred:"
  sed 's/^/elab:   /' "$out/latches.txt"
fi
if [ "$status" -ne 0 ]; then
  echo "elab: FAIL $list"
  exit 1
fi
echo "elab: PASS $list"

#!/bin/bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or multiply driven nets.
set -euo pipefail
build=$1
shift
params=""
for p in "$@"; do params="$params $p"; done
out=build/elab_$build
mkdir -p "$out"
yosys -q -l "$out/yosys.log" -p "
  read_slang -F rtl/sjp.f $params --top sjp_top
  hierarchy -check -top sjp_top
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  tee -o $out/stat.txt stat
"
echo "elab $build: no latch, loop, undriven or multiply driven net"

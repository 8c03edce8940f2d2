#!/bin/bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or multiply driven nets.
set -euo pipefail
build=$1
shift
params=""
for p in "$@"; do params="$params $p"; done
out=build/elab_$build
mkdir -p "$out"
# The RAM wrappers are read with their simulation models. Their SRAM macro
# view is read by the synthesis flow instead.
yosys -q -l "$out/yosys.log" -p "
  read_slang -U SYNTHESIS -F rtl/sjp.f $params --top sjp_top
  hierarchy -check -top sjp_top
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  tee -o $out/stat.txt stat
"
echo "elab $build: no latch, loop, undriven or multiply driven net"

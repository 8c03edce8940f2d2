#!/bin/bash
# Simulate the synthesized small build: the release from reset in Icarus and
# one top-level test in Verilator.
# usage: syn/netlist.sh <work folder> <synthesis folder>
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$1")
syn=$(realpath -m "$2")
netlist=$syn/results/ihp-sg13g2/sjp_top_small/base/1_2_yosys.v
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
test=rsa_public_1024
mkdir -p "$work"
cd "$root" || exit 1
source scripts/lib.sh

if [[ ! -f $netlist ]]; then
  NUM_CORES=${NUM_CORES:-3} bash syn/synth.sh sjp_top small "$syn" || exit 1
fi
for tool in verilator iverilog vvp; do
  command -v $tool >/dev/null || { echo "FAIL netlist: $tool is not on PATH"; exit 1; }
done
failed=0

# release from reset in Icarus, from unknown state
iverilog -g2012 -o "$work/netlist_reset.vvp" "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v" \
  dv/netlist/*_model.v dv/netlist/RM_*.v "$netlist" dv/netlist/tb_sjp_netlist_reset.v \
  >"$work/iverilog_build.log" 2>&1
timeout 3600 vvp -n "$work/netlist_reset.vvp" >"$work/netlist_reset.log" 2>&1
result=$(grep -E '^(PASS|FAIL) netlist_reset' "$work/netlist_reset.log" | tail -1)
if [[ $result == PASS* ]] && ! grep -q '^FAIL' "$work/netlist_reset.log"; then
  echo "PASS netlist reset (small build, Icarus): ${result#PASS netlist_reset: }"
else
  echo "FAIL netlist reset (small build, Icarus), see $work/netlist_reset.log"
  failed=1
fi

# top-level test in Verilator
# Verilator ignores specify blocks, which leaves the delayed copies of the
# flip-flop inputs undriven, so we tie each to its pin in a copy of the cell
# models. The testbench copy drops the parameters of the netlist's top and
# its backdoor probes, which read RAM models that the netlist does not have.
perl -pe 'if (/^\s*wire\s+(delayed_\w+(?:\s*,\s*delayed_\w+)*)\s*;/) {
    $_ .= join "", map { (my $pin = $_) =~ s/^delayed_//; "\tassign $_ = $pin;\n" } split /\s*,\s*/, $1 }' \
  "$cells/sg13g2_stdcell.v" >"$work/sg13g2_stdcell_tied.v"
grep -q "assign delayed_CLK = CLK;" "$work/sg13g2_stdcell_tied.v" ||
  { echo "FAIL netlist: no delayed input tied in the cell models"; exit 1; }
perl -0pe 's/sjp_top\s*#\(.*?\)\s*dut/sjp_top dut/s;
    s/dut\.u_\w+(?:\.\w+(?:\[\w+\])?)*\.ram_array\[[^\]]*\]\s*!==\s*\x27\x30/1\x27b0/g' \
  dv/tb/tb_sjp_top.sv >"$work/tb_sjp_top.sv"
if grep -q "dut\.\|sjp_top #" "$work/tb_sjp_top.sv"; then
  echo "FAIL netlist: the testbench copy still refers into the design"
  exit 1
fi
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique -j "${NUM_CORES:-3}" \
  -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1' -fno-inline-funcs-eager -fno-expand \
  -Irtl/include -Idv/tb -GLANES=8 -GCONTEXTS=4 -GMAX_BITS=2048 \
  "$cells/sg13g2_udp.v" "$work/sg13g2_stdcell_tied.v" dv/netlist/*_model.v dv/netlist/RM_*.v \
  "$netlist" dv/tb/sjp_axil_if.sv dv/tb/sjp_axi_if.sv dv/tb/sjp_tb_pkg.sv "$work/tb_sjp_top.sv" \
  --top-module tb_sjp_top -Mdir "$work/verilator" >"$work/verilator_build.log" 2>&1
timeout 7200 "$work/verilator/Vtb_sjp_top" +verilator+seed+2 +verilator+rand+reset+2 +SEED=2 \
  +TEST=$test >"$work/$test.log" 2>&1
echo $? >"$work/$test.rc"
if run_passed "$work/$test.rc" "$work/$test.log"; then
  echo "PASS netlist $test (small build, Verilator) $(grep -h '^MEASURE' "$work/$test.log" | tr '\n' ' ')"
else
  echo "FAIL netlist $test (small build, Verilator), see $work/$test.log"
  failed=1
fi
exit $failed

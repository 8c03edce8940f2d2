#!/bin/bash
# Simulate the synthesized small build: the release from reset in Icarus and
# one top-level test in Verilator.
# usage: syn/netlist.sh <work folder> <synthesis folder>
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$1")
syn=$(realpath -m "$2")
netlist=$syn/results/ihp-sg13g2/sjp_top_small/base/1_2_yosys.v
library=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell
cells=$library/verilog
liberty=$library/lib/sg13g2_stdcell_typ_1p20V_25C.lib
test=rsa_public_1024
mkdir -p "$work"
cd "$root" || exit 1
source scripts/lib.sh

if [[ ! -f $netlist ]]; then
  NUM_CORES=${NUM_CORES:-3} bash syn/synth.sh sjp_top small "$syn" || exit 1
fi
for tool in yosys verilator iverilog vvp /usr/bin/time; do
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
# Verilator was still elaborating the netlist with the PDK's cell models after
# 40 minutes, so Yosys first rewrites the netlist in its own gates, each cell
# taking its function from the Liberty file. The design's modules keep their
# hierarchy and the SRAM macros stay black boxes for our models. Every cell
# must be replaced and every flip-flop must keep its asynchronous reset.
flops=$(grep -cE '^\s*sg13g2_s?df\w* ' "$netlist")
((flops > 0)) || { echo "FAIL netlist: no flip-flop cell in $netlist"; exit 1; }
cat >"$work/gates.ys" <<EOF
read_liberty -ignore_miss_func $liberty
read_verilog -lib $(echo dv/netlist/RM_*.v)
read_verilog $netlist
hierarchy -check -top sjp_top
setattr -mod -set keep_hierarchy 1 sjp_*
flatten -noscopeinfo
opt_clean -purge
select -assert-none t:sg13g2_*
select -assert-count $flops t:\$_DFF_*
select -assert-count $flops t:\$_DFF_???_
tee -o $work/gates_stat.log stat
write_verilog -noattr $work/sjp_top_gates.v
EOF
if ! /usr/bin/time -f "%e %U %S %M" -o "$work/gates.time" \
  yosys -q -l "$work/gates.log" -s "$work/gates.ys" >/dev/null 2>&1; then
  echo "FAIL netlist: the gate-level rewrite failed, see $work/gates.log"
  exit 1
fi

# The testbench copy drops the parameters of the netlist's top and its
# backdoor probes, which read RAM models and registers that the netlist does
# not have.
perl -0pe 's/sjp_top\s*#\(.*?\)\s*dut/sjp_top dut/s;
    s/dut\.u_\w+(?:\.\w+(?:\[\w+\])?)*\.ram_array\[[^\]]*\]\s*!==\s*\x27\x30/1\x27b0/g;
    s/dut(?:\.\w+(?:\[\d+\])?)+\.rc_\w+/32\x27d0/g' \
  dv/tb/tb_sjp_top.sv >"$work/tb_sjp_top.sv"
if grep -q "dut\.\|sjp_top #" "$work/tb_sjp_top.sv"; then
  echo "FAIL netlist: the testbench copy still refers into the design"
  exit 1
fi

# Verilator holds some 7 GB until its build ends, so the C++ is compiled in a
# make of its own. gcc at -O1 needs more than two hours on it, so we compile
# at -O0.
rm -rf "$work/verilator"
/usr/bin/time -f "%e %U %S %M" -o "$work/verilator.time" \
  verilator --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --output-groups 0 -fno-inline-funcs-eager -fno-expand \
  -Irtl/include -Idv/tb -GLANES=8 -GCONTEXTS=4 -GMAX_BITS=2048 \
  dv/netlist/*_model.v dv/netlist/RM_*.v "$work/sjp_top_gates.v" \
  dv/tb/sjp_axil_if.sv dv/tb/sjp_axi_if.sv dv/tb/sjp_tb_pkg.sv "$work/tb_sjp_top.sv" \
  --top-module tb_sjp_top -Mdir "$work/verilator" >"$work/verilator_build.log" 2>&1 &&
  /usr/bin/time -f "%e %U %S %M" -o "$work/compile.time" \
    make -C "$work/verilator" -f Vtb_sjp_top.mk -j "${NUM_CORES:-2}" Vtb_sjp_top \
    OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >>"$work/verilator_build.log" 2>&1
/usr/bin/time -f "%e %U %S %M" -o "$work/$test.time" timeout 7200 \
  "$work/verilator/Vtb_sjp_top" +verilator+seed+2 +verilator+rand+reset+2 +SEED=2 \
  +TEST=$test >"$work/$test.log" 2>&1
echo $? >"$work/$test.rc"

# cells, then wall time, processor time and peak memory of each step
figures() {
  awk -v step="$1" 'NF == 4 {printf "%s %d s, %d s processor, %d MB", step, $1, $2 + $3, $4 / 1024}' "$2"
}
echo "netlist: $(grep -cE '^\s*sg13g2_\w+ ' "$netlist") cells with $flops flip-flops," \
  "$(figures "rewrite" "$work/gates.time"), $(figures "Verilator" "$work/verilator.time")," \
  "$(figures "compile" "$work/compile.time")," \
  "$(figures "run" "$work/$test.time")"
if run_passed "$work/$test.rc" "$work/$test.log"; then
  echo "PASS netlist $test (small build, Verilator)"
else
  echo "FAIL netlist $test (small build, Verilator), see $work/$test.log"
  failed=1
fi
exit $failed

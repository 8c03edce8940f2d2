#!/bin/bash
# Synthesize one top in the OpenROAD flow and time it at both corners.
# usage: syn/synth.sh [top] [large|small] [work folder] [flow make variables]
set -euo pipefail

top=${1:-sjp_top}
size=${2:-large}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${3:-$root/build/syn}")
shift $(($# < 3 ? $# : 3))
mkdir -p "$work"

flow=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" DESIGN="$top" SIZE="$size" "$@")

# synthesis
"${flow[@]}" synth

# timing after synthesis
# Recovery and removal checks wait for placement, because the reset net is
# still one unbuffered net here and its slew says nothing about the layout.
report=$work/reports/ihp-sg13g2/${top}_${size}/base/synth_timing.rpt
script=$work/synth_timing_${top}_${size}.tcl
rm -f "$report"
cat >"$script" <<EOF
source \$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0
set report [open $report w]

foreach {corner check} {slow max fast min} {
  set slack [worst_slack -corner \$corner -\$check]
  puts \$report "== worst \$check slack \$corner unbuffered"
  puts \$report [format "%.3f" \$slack]
}

# High-fanout nets leave synthesis unbuffered. We buffer them here, as the flow
# does after placement, so the paths below are the logic's own.
repair_design
foreach {corner check} {slow max fast min} {
  set slack [worst_slack -corner \$corner -\$check]
  puts \$report "== worst \$check slack \$corner"
  puts \$report [format "%.3f" \$slack]
}
puts \$report "== failing setup endpoints"
puts \$report [sta::endpoint_violation_count max]
close \$report

report_checks -path_delay max -corner slow -group_path_count 30 -endpoint_path_count 1 \
  -format summary >> $report
report_checks -path_delay max -corner slow -group_path_count 5 \
  -fields {fanout cap slew} -digits 3 >> $report
report_checks -path_delay min -corner fast -digits 3 >> $report
EOF
"${flow[@]}" run RUN_SCRIPT="$script" RUN_LOG_NAME_STEM=1_3_synth_timing

# every section present
stat=$work/reports/ihp-sg13g2/${top}_${size}/base/synth_stat.txt
for section in "worst max slack slow unbuffered" "worst max slack slow" "worst min slack fast" \
  "failing setup endpoints"; do
  grep -qxF "== $section" "$report" || {
    echo "synth: section '$section' missing from $report" >&2
    exit 1
  }
done
grep -q "^Startpoint" "$report" && grep -q "^Endpoint" "$report" || {
  echo "synth: no timing paths in $report" >&2
  exit 1
}
grep -q "Chip area" "$stat" || {
  echo "synth: no area in $stat" >&2
  exit 1
}

echo "synth $top ($size): $(grep -m1 'Chip area' "$stat" | sed 's/^ *//')"
echo "synth $top ($size): worst setup slack at slow $(sed -n '/worst max slack slow$/{n;p}' "$report") ns" \
  "($(sed -n '/worst max slack slow unbuffered/{n;p}' "$report") ns before buffering)"
echo "synth $top ($size): worst hold slack at fast $(sed -n '/worst min slack fast$/{n;p}' "$report") ns"
echo "synth $top ($size): report in $report"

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
jobs=${NUM_CORES:-3}

flow=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" SIZE="$size" "$@")
results=$work/results/ihp-sg13g2

# Units of the whole block, largest first
# Yosys runs on one core, and the block is too large for one run, so every
# unit below is synthesized in a run of its own and the top in one more, with
# those units left as black boxes. A last run joins the netlists. Each unit
# sees the build parameters of the top and nothing else. The top alone is
# small and is synthesized flat, because the size estimate that decides which
# modules keep their hierarchy stops at a black box.
units=()
if [[ $top == sjp_top ]]; then
  units=(sjp_lane_array sjp_ctxmgr sjp_fwdconv sjp_expctl sjp_keysetup sjp_seq sjp_revconv
    sjp_host sjp_axi_master sjp_keystore)
fi

# synthesis
if ((${#units[@]} == 0)); then
  "${flow[@]}" DESIGN="$top" NUM_CORES="$jobs" synth
else
  part() {
    local unit=$1 variant=base
    shift
    if [[ $unit == "$top" ]]; then
      variant=glue
      set -- "$@" FLOW_VARIANT=glue SYNTH_BLACKBOXES="$units_list" SYNTH_HIERARCHICAL=0
    fi
    if "$@" DESIGN="$unit" NUM_CORES=1 "$results/${unit}_$size/$variant/1_2_yosys.v" \
      >"$work/synth_$unit.log" 2>&1; then
      echo "synth: $unit done"
    else
      echo "synth: $unit failed, see $work/synth_$unit.log" >&2
      return 1
    fi
  }
  export -f part
  export top size work results
  export units_list="${units[*]}"
  printf '%s\n' "${units[@]:0:3}" "$top" "${units[@]:3}" |
    xargs -P "$jobs" -I{} bash -c 'part "$@"' _ {} "${flow[@]}"

  netlists=("$results/${top}_$size/glue/1_2_yosys.v")
  for unit in "${units[@]}"; do
    netlists+=("$results/${unit}_$size/base/1_2_yosys.v")
  done
  "${flow[@]}" DESIGN="$top" NUM_CORES="$jobs" SYNTH_NETLIST_FILES="${netlists[*]}" synth
fi

# timing after synthesis
# Recovery and removal checks wait for placement, because the reset net is
# still one unbuffered net here and its slew says nothing about the layout.
report=$work/reports/ihp-sg13g2/${top}_${size}/base/synth_timing.rpt
paths=$work/reports/ihp-sg13g2/${top}_${size}/base/synth_paths.rpt
script=$work/synth_timing_${top}_${size}.tcl
rm -f "$report" "$paths"
cat >"$script" <<EOF
source \$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0
set report [open $report w]

# area and cells
set cells 0
set macros 0
set cell_area 0
set macro_area 0
set block [ord::get_db_block]
foreach inst [\$block getInsts] {
  set master [\$inst getMaster]
  set area [expr {[\$master getWidth] * [\$master getHeight]}]
  if {[\$master isBlock]} {
    incr macros
    set macro_area [expr {\$macro_area + \$area}]
  } else {
    incr cells
    set cell_area [expr {\$cell_area + \$area}]
  }
}
set dbu [expr {double([\$block getDbUnitsPerMicron])}]
puts \$report "== standard cells"
puts \$report \$cells
puts \$report "== standard cell area um2"
puts \$report [format "%.0f" [expr {\$cell_area / \$dbu / \$dbu}]]
puts \$report "== SRAM macros"
puts \$report \$macros
puts \$report "== SRAM macro area um2"
puts \$report [format "%.0f" [expr {\$macro_area / \$dbu / \$dbu}]]

foreach {corner check} {slow max fast min} {
  set slack [worst_slack -corner \$corner -\$check]
  puts \$report "== worst \$check slack \$corner unbuffered"
  puts \$report [format "%.3f" \$slack]
}

# High-fanout nets leave synthesis unbuffered. We buffer them here, as the flow
# does after placement, so the paths below are the logic's own.
repair_design
foreach {corner check} {slow max fast min slow min} {
  set slack [worst_slack -corner \$corner -\$check]
  puts \$report "== worst \$check slack \$corner"
  puts \$report [format "%.3f" \$slack]
}
puts \$report "== failing setup endpoints, both corners"
puts \$report [sta::endpoint_violation_count max]
puts \$report "== failing hold endpoints, both corners"
puts \$report [sta::endpoint_violation_count min]

# endpoints by unit and kind, with their count and worst slack
proc endpoints_by_unit {check corner slack_max} {
  array set count {}
  array set worst {}
  foreach path_end [find_timing_paths -path_delay \$check -corner \$corner \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max \$slack_max] {
    set path [\$path_end path]
    set pin [\$path pin]
    set name [get_full_name \$pin]
    if {[\$pin is_top_level_port]} {
      set key "ports port"
    } else {
      regexp {^[^/.]+} \$name unit
      set kind register
      if {[string match RM_* [get_property [\$pin instance] ref_name]]} {
        set kind macro
      }
      set key "\$unit \$kind"
    }
    set slack [sta::time_sta_ui [\$path slack]]
    if {![info exists count(\$key)]} {
      set count(\$key) 0
      set worst(\$key) \$slack
    }
    incr count(\$key)
    set worst(\$key) [expr {min(\$worst(\$key), \$slack)}]
  }
  set lines [list "unit kind endpoints worst"]
  foreach key [lsort [array names count]] {
    lappend lines [format "%s %d %.3f" \$key \$count(\$key) \$worst(\$key)]
  }
  return [join \$lines "\\n"]
}
puts \$report "== failing setup endpoints by unit at slow"
puts \$report [endpoints_by_unit max slow 0]
puts \$report "== setup endpoints under 1 ns of slack by unit at slow"
puts \$report [endpoints_by_unit max slow 1.0]
puts \$report "== failing hold endpoints by unit at fast"
puts \$report [endpoints_by_unit min fast 0]
puts \$report "== failing hold endpoints by unit at slow"
puts \$report [endpoints_by_unit min slow 0]

# worst setup paths, one per endpoint, with the cells on each
puts \$report "== worst setup paths"
puts \$report "slack start end cells"
foreach path_end [find_timing_paths -path_delay max -corner slow -group_path_count 50 \
  -endpoint_path_count 1 -sort_by_slack] {
  set path [\$path_end path]
  set start [[\$path start_path] pin]
  set depth 0
  foreach pin [\$path pins] {
    if {\$pin != \$start && [\$pin is_driver]} {
      incr depth
    }
  }
  puts \$report [format "%.3f %s %s %d" [sta::time_sta_ui [\$path slack]] \
    [get_full_name \$start] [get_full_name [\$path pin]] \$depth]
}
close \$report

report_checks -path_delay max -corner slow -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $paths
report_checks -path_delay min -corner fast -group_path_count 5 -digits 3 >> $paths
EOF
"${flow[@]}" DESIGN="$top" NUM_CORES="$jobs" run RUN_SCRIPT="$script" \
  RUN_LOG_NAME_STEM=1_3_synth_timing

# every section present
for section in "standard cell area um2" "SRAM macros" "worst max slack slow unbuffered" \
  "worst max slack slow" "worst min slack fast" "worst min slack slow" \
  "failing setup endpoints, both corners" \
  "failing setup endpoints by unit at slow" "failing hold endpoints by unit at fast" \
  "worst setup paths"; do
  grep -qxF "== $section" "$report" || {
    echo "synth: section '$section' missing from $report" >&2
    exit 1
  }
done
grep -q "^Startpoint" "$paths" && grep -q "^Endpoint" "$paths" || {
  echo "synth: no timing paths in $paths" >&2
  exit 1
}

value() {
  sed -n "/^== $1\$/{n;p}" "$report"
}
# sizes by unit
# Each unit's figures come from the statistics of its own Yosys run, and the
# top's from the run with the units as black boxes. Their sums must match the
# joined netlist exactly, and its cell area to within 0.1%, because Yosys
# takes the areas from the liberty files and OpenROAD from the LEF files.
table=$work/reports/ihp-sg13g2/${top}_${size}/base/synth_units.rpt
sram_lib=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
unit_sizes() {
  awk -v boxes="${units[*]}" -v lib="$sram_lib" '
    function macro_area(name, file, line, area) {
      file = lib "/" name "_typ_1p20V_25C.lib"
      while ((getline line < file) > 0) {
        if (line ~ /^[ \t]*area[ \t]*:/) {
          area = line
          gsub(/[^0-9.]/, "", area)
          break
        }
      }
      close(file)
      if (area == "") failed = 1
      return area
    }
    BEGIN {
      split(boxes, list, " ")
      for (i in list) box[list[i]] = 1
    }
    /^=== / {
      total = chip = ""
      listing = cells = flops = macros = macro_um2 = black = 0
    }
    listing && NF != 3 { listing = 0 }
    listing && $1 ~ /^[0-9]+$/ {
      if ($3 ~ /^sg13g2_/) {
        cells += $1
        if ($3 ~ /^sg13g2_s?df/) flops += $1
      } else if ($3 ~ /^RM_IHPSG13_/) {
        macros += $1
        macro_um2 += $1 * macro_area($3)
      } else if ($3 in box) {
        black += $1
      }
    }
    NF == 3 && $1 ~ /^[0-9]+$/ && $3 == "cells" {
      total = $1
      listing = 1
    }
    /Chip area for (top )?module/ { chip = $NF }
    END {
      if (failed || total == "" || chip !~ /^[0-9.]+$/ || cells + macros + black != total) exit 1
      printf "%d %d %.3f %d %.3f\n", cells, flops, chip - macro_um2, macros, macro_um2
    }' "$1"
}

rows=()
for unit in "${units[@]}" "$top"; do
  variant=base
  [[ $unit == "$top" && ${#units[@]} -gt 0 ]] && variant=glue
  stat=$work/reports/ihp-sg13g2/${unit}_${size}/$variant/synth_stat.txt
  sizes=$(unit_sizes "$stat") || {
    echo "synth: FAIL, cannot read the cell statistics in $stat" >&2
    exit 1
  }
  rows+=("$unit $sizes")
done

for figure in "worst max slack slow" "worst min slack fast" "worst min slack slow" \
  "standard cells" "standard cell area um2" "SRAM macros" "SRAM macro area um2"; do
  [[ $(value "$figure") =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || {
    echo "synth: FAIL, no figure for '$figure' in $report" >&2
    exit 1
  }
done

printf '%s\n' "${rows[@]}" | awk -v cells="$(value "standard cells")" \
  -v area="$(value "standard cell area um2")" -v macros="$(value "SRAM macros")" \
  -v macro_area="$(value "SRAM macro area um2")" -v setup="$(value "worst max slack slow")" \
  -v hold_fast="$(value "worst min slack fast")" -v hold_slow="$(value "worst min slack slow")" '
  BEGIN {
    print "| unit | standard cells | flip-flops | cell area um2 | SRAM macros | SRAM area um2 |"
    print "| --- | ---: | ---: | ---: | ---: | ---: |"
  }
  {
    printf "| %s | %d | %d | %.0f | %d | %.0f |\n", $1, $2, $3, $4, $5, $6
    for (i = 2; i <= 6; i++) sum[i] += $i
  }
  END {
    printf "| block | %d | %d | %.0f | %d | %.0f |\n", sum[2], sum[3], sum[4], sum[5], sum[6]
    printf "\nworst setup slack, slow corner: %s ns\n", setup
    printf "worst hold slack, fast corner: %s ns\n", hold_fast
    printf "worst hold slack, slow corner: %s ns\n", hold_slow
    if (sum[2] != cells || sum[5] != macros || sum[4] < area * 0.999 || sum[4] > area * 1.001 ||
      sum[6] < macro_area - 1 || sum[6] > macro_area + 1) {
      printf "unit sums %d cells in %.0f um2 and %d macros in %.0f um2, joined netlist %d in %d um2 and %d in %d um2\n",
        sum[2], sum[4], sum[5], sum[6], cells, area, macros, macro_area > "/dev/stderr"
      exit 1
    }
  }' >"$table" || {
  echo "synth: FAIL, the unit sums differ from the joined netlist, see $table" >&2
  exit 1
}

echo "synth $top ($size): $(value "standard cells") cells in $(value "standard cell area um2") um2," \
  "$(value "SRAM macros") SRAM macros in $(value "SRAM macro area um2") um2"
echo "synth $top ($size): worst setup slack at slow $(value "worst max slack slow") ns" \
  "($(value "worst max slack slow unbuffered") ns before buffering)," \
  "$(value "failing setup endpoints, both corners") failing endpoints"
echo "synth $top ($size): worst hold slack at fast $(value "worst min slack fast") ns," \
  "at slow $(value "worst min slack slow") ns," \
  "$(value "failing hold endpoints, both corners") failing endpoints"
echo "synth $top ($size): report in $report, sizes by unit in $table"

# Per-corner figures of a finished layout, for syn/pnr_check.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set report [open $::env(REPORTS_DIR)/6_pnr_check.rpt w]

# cells and area
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set physical [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / $dbu / $dbu}]
puts $report "== standard cells"
puts $report $cells
puts $report "== SRAM macros"
puts $report $macros
puts $report "== core area um2"
puts $report [format "%.0f" $core_area]
puts $report "== utilization percent"
puts $report [format "%.1f" [expr {100.0 * $cell_area / $core_area}]]

# signal nets without routing
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "== unrouted signal nets"
puts $report $unrouted

# worst slack per corner
foreach {corner check} {slow max fast max slow min fast min} {
  puts $report "== worst $check slack $corner"
  puts $report [format "%.3f" [worst_slack -corner $corner -$check]]
}

# reset release per corner
# A corner whose asynchronous group holds no path reports none, which the
# check rejects, because every unit has flip-flops with an asynchronous reset.
foreach {check name} {max recovery min removal} {
  foreach corner {slow fast} {
    set worst none
    foreach path_end [find_timing_paths -path_group asynchronous -path_delay $check \
      -corner $corner -group_path_count 1] {
      set worst [format "%.3f" [sta::time_sta_ui [$path_end slack]]]
    }
    puts $report "== worst $name slack $corner"
    puts $report $worst
  }
}

# hold at the SRAM macro inputs
foreach corner {slow fast} {
  set worst 1e9
  set failing 0
  foreach path_end [find_timing_paths -path_delay min -corner $corner -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 1.0] {
    set pin [[$path_end path] pin]
    if {![$pin is_top_level_port]
        && [string match RM_* [get_property [$pin instance] ref_name]]} {
      set slack [sta::time_sta_ui [[$path_end path] slack]]
      set worst [expr {min($worst, $slack)}]
      if {$slack < 0} {
        incr failing
      }
    }
  }
  puts $report "== failing hold endpoints at SRAM macro inputs $corner"
  puts $report $failing
}

# supply connectivity, macros included
foreach net {VDD VSS} {
  puts $report "== power grid $net"
  if {[catch {check_power_grid -net $net} message]} {
    puts $report "failed"
  } else {
    puts $report "connected"
  }
}
close $report

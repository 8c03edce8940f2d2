# Serenje-PKA timing constraints, for the top and for any unit synthesized alone

set clk_period 10.417
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# clock quality before and after the clock tree
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# port budgets
# A neighbour launches or captures every port on clk, so we keep 30 percent of
# the cycle outside the block. The minimum input delay is the neighbour's
# fastest clock-to-output, and the negative minimum output delay is its hold time.
set in_max [expr {0.30 * $clk_period}]
set in_min 0.20
set out_max [expr {0.30 * $clk_period}]
set out_min -0.10
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $in_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]

# asynchronous reset
# The two flip-flops of the reset synchronizer (sync_stage of sjp_reset_sync)
# take rst_n without regard to clk, which is their purpose, so only the paths
# from rst_n to them are false.
# Every other reset pin is timed for recovery and removal, from the
# synchronizer in the top and from the rst_n port, with its port budget, in a
# unit built alone.
set reset_port [get_ports -quiet rst_n]
set reset_sync_flops [get_cells -quiet -hierarchical *sync_stage*]
if {[llength $reset_port] > 0 && [llength $reset_sync_flops] > 0} {
  set_false_path -from $reset_port -to $reset_sync_flops
}

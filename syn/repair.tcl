# Hold repair buffer limit
# Every input port reaches its flip-flops with a minimum input delay of only
# 0.2 ns, against a clock that arrives through the tree, so a small unit needs
# more hold buffers than the resizer's default limit of 20 percent of its cells.
if {[llength [info procs flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent $::env(SJP_MAX_BUFFER_PERCENT)
  }
}

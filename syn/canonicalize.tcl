# Constant tables to logic
# A case table (the channel moduli, for one) is read-only and needs no SRAM
# macro, so we map every memory without a write port to gates here. The flow's
# RAM size check that follows then sees only arrays that hold state.
yosys memory_collect
yosys memory_map t:\$mem_v2 r:WR_PORTS=0 %i

# Units left as black boxes
# Every black box is a unit synthesized in its own run with the build
# parameters of the top, and the netlist reader in OpenROAD takes no
# parameters on an instance, so we drop them from the instances here.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach unit $::env(SYNTH_BLACKBOXES) {
    set cells [tee -q -s result.string dump t:$unit]
    foreach {match name} [regexp -all -inline {parameter \\(\S+)} $cells] {
      yosys setparam -unset $name t:$unit
    }
  }
}

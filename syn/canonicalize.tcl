# Constant tables to logic
# A case table (the channel moduli, for one) is read-only and needs no SRAM
# macro, so we map every memory without a write port to gates here. The flow's
# RAM size check that follows then sees only arrays that hold state.
yosys memory_collect
yosys memory_map t:\$mem_v2 r:WR_PORTS=0 %i

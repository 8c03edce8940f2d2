# Context manager at CONTEXTS=2, LANES=8, MAX_BITS=2048, and its lane arbiter alone (task arb)
[tasks]
banks
states
order
progress
arb

# PDR does not close on the 16-entry command queue within the time budget, so
# the queue and bank tasks are bounded. Only the lane arbiter is proved. The
# progress depth is its bound plus 6 cycles for the state before the watched
# push. For that task dc2 shrinks the AIG once and CaDiCaL solves the frames,
# which is faster here than the default solver.
[options]
# an undecided task ends TIMEOUT, which make formal counts as a failure
timeout 2400
banks: mode bmc
banks: depth 12
states: mode bmc
states: depth 12
order: mode bmc
order: depth 12
progress: mode bmc
progress: depth 56
arb: mode prove

[engines]
banks: abc bmc3
states: abc bmc3
order: abc bmc3
progress: abc dc2; bmc3 -c
arb: abc pdr

[script]
banks: read_slang -D FORMAL_BANKS -I . -G CONTEXTS=2 -G LANES=8 -G MAX_BITS=2048 --top sjp_ctxmgr_formal sjp_ctxmgr_formal.sv sjp_ctxmgr.v sjp_ctx_queue.v sjp_ctx_banks.v sjp_ctx_post.v sjp_ctx_lane_arb.v
states: read_slang -D FORMAL_STATES -I . -G CONTEXTS=2 -G LANES=8 -G MAX_BITS=2048 --top sjp_ctxmgr_formal sjp_ctxmgr_formal.sv sjp_ctxmgr.v sjp_ctx_queue.v sjp_ctx_banks.v sjp_ctx_post.v sjp_ctx_lane_arb.v
order: read_slang -D FORMAL_ORDER -I . -G CONTEXTS=2 -G LANES=8 -G MAX_BITS=2048 --top sjp_ctxmgr_formal sjp_ctxmgr_formal.sv sjp_ctxmgr.v sjp_ctx_queue.v sjp_ctx_banks.v sjp_ctx_post.v sjp_ctx_lane_arb.v
progress: read_slang -D FORMAL_PROGRESS -I . -G CONTEXTS=2 -G LANES=8 -G MAX_BITS=2048 --top sjp_ctxmgr_formal sjp_ctxmgr_formal.sv sjp_ctxmgr.v sjp_ctx_queue.v sjp_ctx_banks.v sjp_ctx_post.v sjp_ctx_lane_arb.v
arb: read_slang -I . -G CONTEXTS=2 -G LANES=8 -G MAX_BITS=2048 --top sjp_ctx_lane_arb_formal sjp_ctx_lane_arb_formal.sv sjp_ctx_lane_arb.v
~arb: prep -top sjp_ctxmgr_formal
arb: prep -top sjp_ctx_lane_arb_formal
# Out-of-range padding of variable part-selects becomes a free value, because
# the AIGER backend takes no x bits.
flatten
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
dv/formal/sjp_ctxmgr_formal.sv
dv/formal/sjp_ctx_lane_arb_formal.sv
rtl/ctx/sjp_ctxmgr.v
rtl/ctx/sjp_ctx_queue.v
rtl/ctx/sjp_ctx_banks.v
rtl/ctx/sjp_ctx_post.v
rtl/ctx/sjp_ctx_lane_arb.v
rtl/include/sjp_params.vh
rtl/include/sjp_defs.vh

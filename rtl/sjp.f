+incdir+include
mem/sjp_reset_sync.v
mem/sjp_fifo.v
mem/sjp_ram_1r1w.v
mem/sjp_ram_sp.v
mem/sjp_ram_2r1w.v
lanes/sjp_lane_delay.v
lanes/sjp_lane_mac.v
lanes/sjp_lane_reduce.v
lanes/sjp_lane.v
lanes/sjp_lane_check.v
lanes/sjp_lane_tree.v
lanes/sjp_lane_array.v
seq/sjp_seq_slot_op.v
seq/sjp_seq_slot.v
seq/sjp_seq_redundant.v
seq/sjp_seq.v
conv/sjp_fwdconv_engine.v
conv/sjp_fwdconv.v
conv/sjp_revconv_mrc.v
conv/sjp_revconv_recon.v
conv/sjp_revconv_scan.v
conv/sjp_revconv_final.v
conv/sjp_revconv.v
keys/sjp_keystore.v
keys/sjp_keysetup_fermat.v
keys/sjp_keysetup_table.v
keys/sjp_keysetup_fetch.v
keys/sjp_keysetup_load_ops.v
keys/sjp_keysetup_convert.v
keys/sjp_keysetup_step_table.v
keys/sjp_keysetup_steps.v
keys/sjp_keysetup_load.v
keys/sjp_keysetup_wipe.v
keys/sjp_keysetup.v
exp/sjp_rr_arbiter.v
exp/sjp_exp_bits.v
exp/sjp_exp_products.v
exp/sjp_exp_job.v
exp/sjp_expctl.v
ctx/sjp_ctx_queue.v
ctx/sjp_ctx_banks.v
ctx/sjp_ctx_post.v
ctx/sjp_ctx_lane_arb.v
ctx/sjp_ctxmgr.v
host/sjp_axi_master.v
host/sjp_host.v
top/sjp_top.v

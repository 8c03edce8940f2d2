// Serenje-PKA top level. The host port takes commands and hands them to the
// context manager, which issues jobs to the exponentiation controller and key
// loads to key setup. Both drive the shared lane array through the sequencer,
// and move operands through the converters and the AXI master.
module sjp_top #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    input wire clk,
    input wire rst_n,

    output wire irq,

    // host registers
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // memory master
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready
);

  `include "sjp_params.vh"
  `include "sjp_defs.vh"


  // reset
  wire top_rst_n;

  sjp_reset_sync #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(top_rst_n)
  );

  // host to context manager
  wire                        host_cmd_valid;
  wire                        host_cmd_ready;
  wire [           TAG_W-1:0] host_cmd_tag;
  wire [           CTX_W-1:0] host_cmd_ctx;
  wire [                 3:0] host_cmd_op;
  wire [          ADDR_W-1:0] host_cmd_src;
  wire [          ADDR_W-1:0] host_cmd_dst;
  wire                        ctx_cpl_valid;
  wire                        ctx_cpl_ready;
  wire [           TAG_W-1:0] ctx_cpl_tag;
  wire [           CTX_W-1:0] ctx_cpl_ctx;
  wire [                 3:0] ctx_cpl_op;
  wire [                 2:0] ctx_cpl_status;
  wire                        host_abort_valid;
  wire [           CTX_W-1:0] host_abort_ctx;
  wire [      8*CONTEXTS-1:0] ctx_bank_state;
  wire                        ks_ready;

  // context manager to key setup
  wire                        ctx_load_valid;
  wire                        ks_load_ready;
  wire [           CTX_W-1:0] ctx_load_ctx;
  wire [          BANK_W-1:0] ctx_load_bank;
  wire [          ADDR_W-1:0] ctx_load_addr;
  wire                        ks_load_done;
  wire [                 2:0] ks_load_status;
  wire [         WORDS_W-1:0] ks_load_words;
  wire [         CLASS_W-1:0] ks_load_class;
  wire [                 6:0] ks_load_ebits;
  wire [                63:0] ks_load_e;
  wire                        ks_load_private;
  wire                        ctx_load_abort;
  wire                        ctx_zero_valid;
  wire                        ks_zero_ready;
  wire [          BANK_W-1:0] ctx_zero_bank;
  wire                        ks_zero_done;
  wire                        exp_wipe_req_valid;
  wire [           CTX_W-1:0] exp_wipe_req_ctx;
  wire                        ks_wipe_ready;
  wire                        ks_wipe_done;
  wire [       JOB_SLOTS-1:0] ks_job_hold_request;
  wire [       JOB_SLOTS-1:0] ctx_job_hold_grant;
  wire [           SLOTS-1:0] ks_slot_scrub;

  // context manager to exponentiation controller
  wire [        CONTEXTS-1:0] ctx_job_valid;
  wire [      4*CONTEXTS-1:0] ctx_job_op;
  wire [ BANK_W*CONTEXTS-1:0] ctx_job_bank;
  wire [ ADDR_W*CONTEXTS-1:0] ctx_job_src;
  wire [ ADDR_W*CONTEXTS-1:0] ctx_job_dst;
  wire [WORDS_W*CONTEXTS-1:0] ctx_job_words;
  wire [CLASS_W*CONTEXTS-1:0] ctx_job_class;
  wire [      7*CONTEXTS-1:0] ctx_job_ebits;
  wire [     64*CONTEXTS-1:0] ctx_job_e;
  wire [        CONTEXTS-1:0] exp_job_ready;
  wire [        CONTEXTS-1:0] exp_job_done;
  wire [      3*CONTEXTS-1:0] exp_job_status;
  wire [        CONTEXTS-1:0] ctx_job_abort;
  wire [        CONTEXTS-1:0] exp_prod_valid;
  wire [  PRG_W*CONTEXTS-1:0] exp_prod_desc;
  wire [        CONTEXTS-1:0] ctx_prod_ready;
  wire [        CONTEXTS-1:0] ctx_prod_done;
  wire [        CONTEXTS-1:0] ctx_prod_fail;
  wire [        CONTEXTS-1:0] ctx_job_private;

  // sequencer slots
  wire [       JOB_SLOTS-1:0] ctx_prg_valid;
  wire [ JOB_SLOTS*PRG_W-1:0] ctx_prg_desc;
  wire [       JOB_SLOTS-1:0] seq_prg_ready;
  wire [       JOB_SLOTS-1:0] seq_prg_done;
  wire [       JOB_SLOTS-1:0] seq_prg_fail;
  wire                        ks_svc_prg_valid;
  wire [           PRG_W-1:0] ks_svc_prg_desc;
  wire                        seq_svc_prg_ready;
  wire                        seq_svc_prg_done;
  wire                        seq_svc_prg_fail;
  wire                        ks_svc_op_valid;
  wire [           LOP_W-1:0] ks_svc_op;
  wire                        seq_svc_op_ready;
  wire                        seq_svc_fence;
  wire                        ks_rs_valid;
  wire [            RS_W-1:0] ks_rs_addr;
  wire [                31:0] ks_rs_data;
  wire                        seq_ks_rs_ready;
  // copies into bank scalars, not used until the sequencer's store takes them
  wire                        ks_rs_copy;
  wire [            RS_W-1:0] ks_rs_src;

  // sequencer to lane array
  wire                        seq_op_valid;
  wire [           LOP_W-1:0] seq_op;
  wire                        lane_fence_valid;
  wire [                 1:0] lane_fence_slot;
  wire                        lane_fence_long_valid;
  wire [                 1:0] lane_fence_long_slot;
  wire                        lane_tree_valid;
  wire [                 1:0] lane_tree_slot;
  wire                        lane_tree_tag;
  wire [                31:0] lane_tree_value;
  wire [           SLOTS-1:0] lane_check_fail;

  // forward converter
  wire [                 1:0] fc_req_valid;
  wire [                 1:0] fc_req_src_ks;
  wire [        2*ADDR_W-1:0] fc_req_src;
  wire [       2*WORDS_W-1:0] fc_req_words;
  wire [       2*CLASS_W-1:0] fc_req_class;
  wire [         2*VEC_W-1:0] fc_req_vec;
  wire [          2*RS_W-1:0] fc_req_rs;
  wire [                 1:0] fc_req_cmp;
  wire [     2*KS_ADDR_W-1:0] fc_req_cmp_addr;
  wire [                 1:0] fc_req_clear;
  wire [                 1:0] fc_req_ready;
  wire [                 1:0] fc_done;
  wire [                 1:0] fc_below;
  // Key setup converts only from the key store, which never reports a bus
  // error, so port 1's error bit is left open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 1:0] fc_bus_error;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           LANES-1:0] fc_wr_valid;
  wire [   LANES*WADDR_W-1:0] fc_wr_addr;
  wire [        LANES*32-1:0] fc_wr_data;
  wire [           LANES-1:0] lane_fc_wr_ready;
  wire                        fc_rs_valid;
  wire [            RS_W-1:0] fc_rs_addr;
  wire [                31:0] fc_rs_data;
  wire                        seq_fc_rs_ready;

  // reverse converter
  wire                        exp_rc_req_valid;
  wire [           VEC_W-1:0] exp_rc_req_vec;
  wire [         CLASS_W-1:0] exp_rc_req_class;
  wire [         WORDS_W-1:0] exp_rc_req_words;
  wire [       KS_ADDR_W-1:0] exp_rc_req_n_addr;
  wire [          ADDR_W-1:0] exp_rc_req_dst;
  wire                        exp_rc_req_sink_ks;
  wire                        exp_rc_req_exact;
  wire                        rc_req_ready;
  wire                        rc_done;
  wire                        rc_bus_error;
  wire                        exp_rc_abort;
  wire                        rc_rd_valid;
  wire [         WADDR_W-1:0] rc_rd_addr;
  wire                        lane_rc_rd_ready;
  wire                        lane_rc_rd_data_valid;
  wire [        LANES*32-1:0] lane_rc_rd_data;

  // key store clients: 0 key setup, 1 forward converter, 2 reverse converter,
  // 3 exponentiation controller
  wire [                 3:0] kst_req_valid;
  wire [                 3:0] kst_req_write;
  wire [     4*KS_ADDR_W-1:0] kst_req_addr;
  wire [            4*64-1:0] kst_req_wdata;
  wire [                 3:0] kst_req_ready;
  // key setup only writes the key store, so its response is left open
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 3:0] kst_rsp_valid;
  wire [            4*64-1:0] kst_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // The controller only reads the key store.
  assign kst_req_write[3] = 1'b0;
  assign kst_req_wdata[192+:64] = 64'd0;

  // AXI master clients: read 0 forward converter, read 1 key setup, write reverse converter
  wire [              1:0] axm_rd_req_valid;
  wire [              1:0] axm_rd_req_ready;
  wire [     2*ADDR_W-1:0] axm_rd_req_addr;
  wire [2*(WORDS_W+1)-1:0] axm_rd_req_words;
  wire [              1:0] axm_rd_data_valid;
  wire [              1:0] axm_rd_data_ready;
  wire [             63:0] axm_rd_data;
  wire                     axm_rd_data_last;
  wire                     axm_rd_data_error;
  wire                     rc_wr_req_valid;
  wire                     axm_wr_req_ready;
  wire [       ADDR_W-1:0] rc_wr_req_addr;
  wire [        WORDS_W:0] rc_wr_req_words;
  wire                     rc_wr_data_valid;
  wire                     axm_wr_data_ready;
  wire [             63:0] rc_wr_data;
  wire                     rc_wr_data_strobe_off;
  wire                     axm_wr_done;
  wire                     axm_wr_error;

  // host port
  sjp_host #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_host (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .irq           (irq),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .cmd_valid     (host_cmd_valid),
      .cmd_ready     (host_cmd_ready),
      .cmd_tag       (host_cmd_tag),
      .cmd_ctx       (host_cmd_ctx),
      .cmd_op        (host_cmd_op),
      .cmd_src       (host_cmd_src),
      .cmd_dst       (host_cmd_dst),
      .cpl_valid     (ctx_cpl_valid),
      .cpl_ready     (ctx_cpl_ready),
      .cpl_tag       (ctx_cpl_tag),
      .cpl_ctx       (ctx_cpl_ctx),
      .cpl_op        (ctx_cpl_op),
      .cpl_status    (ctx_cpl_status),
      .abort_valid   (host_abort_valid),
      .abort_ctx     (host_abort_ctx),
      .bank_state    (ctx_bank_state),
      .ready         (ks_ready)
  );

  // context manager
  sjp_ctxmgr #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_ctxmgr (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .ready           (ks_ready),
      .cmd_valid       (host_cmd_valid),
      .cmd_ready       (host_cmd_ready),
      .cmd_tag         (host_cmd_tag),
      .cmd_ctx         (host_cmd_ctx),
      .cmd_op          (host_cmd_op),
      .cmd_src         (host_cmd_src),
      .cmd_dst         (host_cmd_dst),
      .cpl_valid       (ctx_cpl_valid),
      .cpl_ready       (ctx_cpl_ready),
      .cpl_tag         (ctx_cpl_tag),
      .cpl_ctx         (ctx_cpl_ctx),
      .cpl_op          (ctx_cpl_op),
      .cpl_status      (ctx_cpl_status),
      .abort_valid     (host_abort_valid),
      .abort_ctx       (host_abort_ctx),
      .bank_state      (ctx_bank_state),
      .load_valid      (ctx_load_valid),
      .load_ready      (ks_load_ready),
      .load_ctx        (ctx_load_ctx),
      .load_bank       (ctx_load_bank),
      .load_addr       (ctx_load_addr),
      .load_done       (ks_load_done),
      .load_status     (ks_load_status),
      .load_words      (ks_load_words),
      .load_class      (ks_load_class),
      .load_ebits      (ks_load_ebits),
      .load_e          (ks_load_e),
      .load_private    (ks_load_private),
      .load_abort      (ctx_load_abort),
      .zero_valid      (ctx_zero_valid),
      .zero_ready      (ks_zero_ready),
      .zero_bank       (ctx_zero_bank),
      .zero_done       (ks_zero_done),
      .job_valid       (ctx_job_valid),
      .job_op          (ctx_job_op),
      .job_bank        (ctx_job_bank),
      .job_private     (ctx_job_private),
      .job_src         (ctx_job_src),
      .job_dst         (ctx_job_dst),
      .job_words       (ctx_job_words),
      .job_class       (ctx_job_class),
      .job_ebits       (ctx_job_ebits),
      .job_e           (ctx_job_e),
      .job_ready       (exp_job_ready),
      .job_done        (exp_job_done),
      .job_status      (exp_job_status),
      .job_abort       (ctx_job_abort),
      .prod_valid      (exp_prod_valid),
      .prod_desc       (exp_prod_desc),
      .prod_ready      (ctx_prod_ready),
      .prod_done       (ctx_prod_done),
      .prod_fail       (ctx_prod_fail),
      .job_prg_valid   (ctx_prg_valid),
      .job_prg_desc    (ctx_prg_desc),
      .job_prg_ready   (seq_prg_ready),
      .job_prg_done    (seq_prg_done),
      .job_prg_fail    (seq_prg_fail),
      .job_hold_request(ks_job_hold_request),
      .job_hold_grant  (ctx_job_hold_grant)
  );

  // exponentiation controller
  sjp_expctl #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_expctl (
      .clk            (clk),
      .rst_n          (top_rst_n),
      .job_valid      (ctx_job_valid),
      .job_op         (ctx_job_op),
      .job_bank       (ctx_job_bank),
      .job_private    (ctx_job_private),
      .job_src        (ctx_job_src),
      .job_dst        (ctx_job_dst),
      .job_words      (ctx_job_words),
      .job_class      (ctx_job_class),
      .job_ebits      (ctx_job_ebits),
      .job_e          (ctx_job_e),
      .job_ready      (exp_job_ready),
      .job_done       (exp_job_done),
      .job_status     (exp_job_status),
      .job_abort      (ctx_job_abort),
      .prod_valid     (exp_prod_valid),
      .prod_desc      (exp_prod_desc),
      .prod_ready     (ctx_prod_ready),
      .prod_done      (ctx_prod_done),
      .prod_fail      (ctx_prod_fail),
      .fc_req_valid   (fc_req_valid[0]),
      .fc_req_src_ks  (fc_req_src_ks[0]),
      .fc_req_src     (fc_req_src[0+:ADDR_W]),
      .fc_req_words   (fc_req_words[0+:WORDS_W]),
      .fc_req_class   (fc_req_class[0+:CLASS_W]),
      .fc_req_vec     (fc_req_vec[0+:VEC_W]),
      .fc_req_rs      (fc_req_rs[0+:RS_W]),
      .fc_req_cmp     (fc_req_cmp[0]),
      .fc_req_cmp_addr(fc_req_cmp_addr[0+:KS_ADDR_W]),
      .fc_req_clear   (fc_req_clear[0]),
      .fc_req_ready   (fc_req_ready[0]),
      .fc_done        (fc_done[0]),
      .fc_below       (fc_below[0]),
      .fc_bus_error   (fc_bus_error[0]),
      .rc_req_valid   (exp_rc_req_valid),
      .rc_req_vec     (exp_rc_req_vec),
      .rc_req_class   (exp_rc_req_class),
      .rc_req_words   (exp_rc_req_words),
      .rc_req_n_addr  (exp_rc_req_n_addr),
      .rc_req_dst     (exp_rc_req_dst),
      .rc_req_sink_ks (exp_rc_req_sink_ks),
      .rc_req_exact   (exp_rc_req_exact),
      .rc_req_ready   (rc_req_ready),
      .rc_done        (rc_done),
      .rc_bus_error   (rc_bus_error),
      .rc_abort       (exp_rc_abort),
      .ks_req_valid   (kst_req_valid[3]),
      .ks_req_addr    (kst_req_addr[3*KS_ADDR_W+:KS_ADDR_W]),
      .ks_req_ready   (kst_req_ready[3]),
      .ks_rsp_valid   (kst_rsp_valid[3]),
      .ks_rsp_data    (kst_rsp_data[192+:64]),
      .wipe_req_valid (exp_wipe_req_valid),
      .wipe_req_ctx   (exp_wipe_req_ctx),
      .wipe_req_ready (ks_wipe_ready),
      .wipe_done      (ks_wipe_done)
  );

  // key setup and key store
  sjp_keysetup #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_keysetup (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .ready           (ks_ready),
      .load_valid      (ctx_load_valid),
      .load_ctx        (ctx_load_ctx),
      .load_bank       (ctx_load_bank),
      .load_addr       (ctx_load_addr),
      .load_ready      (ks_load_ready),
      .load_done       (ks_load_done),
      .load_status     (ks_load_status),
      .load_words      (ks_load_words),
      .load_class      (ks_load_class),
      .load_ebits      (ks_load_ebits),
      .load_e          (ks_load_e),
      .load_private    (ks_load_private),
      .load_abort      (ctx_load_abort),
      .zero_valid      (ctx_zero_valid),
      .zero_bank       (ctx_zero_bank),
      .zero_ready      (ks_zero_ready),
      .zero_done       (ks_zero_done),
      .wipe_valid      (exp_wipe_req_valid),
      .wipe_ctx        (exp_wipe_req_ctx),
      .wipe_ready      (ks_wipe_ready),
      .wipe_done       (ks_wipe_done),
      .job_hold_request(ks_job_hold_request),
      .job_hold_grant  (ctx_job_hold_grant),
      .slot_scrub      (ks_slot_scrub),
      .svc_prg_valid   (ks_svc_prg_valid),
      .svc_prg_desc    (ks_svc_prg_desc),
      .svc_prg_ready   (seq_svc_prg_ready),
      .svc_prg_done    (seq_svc_prg_done),
      .svc_prg_fail    (seq_svc_prg_fail),
      .svc_op_valid    (ks_svc_op_valid),
      .svc_op          (ks_svc_op),
      .svc_op_ready    (seq_svc_op_ready),
      .svc_fence       (seq_svc_fence),
      .ks_rs_valid     (ks_rs_valid),
      .ks_rs_addr      (ks_rs_addr),
      .ks_rs_data      (ks_rs_data),
      .ks_rs_copy      (ks_rs_copy),
      .ks_rs_src       (ks_rs_src),
      .ks_rs_ready     (seq_ks_rs_ready),
      .check_fail      (lane_check_fail[SERVICE_SLOT]),
      .fc_req_valid    (fc_req_valid[1]),
      .fc_req_src_ks   (fc_req_src_ks[1]),
      .fc_req_src      (fc_req_src[ADDR_W+:ADDR_W]),
      .fc_req_words    (fc_req_words[WORDS_W+:WORDS_W]),
      .fc_req_class    (fc_req_class[CLASS_W+:CLASS_W]),
      .fc_req_vec      (fc_req_vec[VEC_W+:VEC_W]),
      .fc_req_rs       (fc_req_rs[RS_W+:RS_W]),
      .fc_req_cmp      (fc_req_cmp[1]),
      .fc_req_cmp_addr (fc_req_cmp_addr[KS_ADDR_W+:KS_ADDR_W]),
      .fc_req_ready    (fc_req_ready[1]),
      .fc_done         (fc_done[1]),
      .fc_below        (fc_below[1]),
      .fc_bus_error    (fc_bus_error[1]),
      .ks_req_valid    (kst_req_valid[0]),
      .ks_req_write    (kst_req_write[0]),
      .ks_req_addr     (kst_req_addr[0+:KS_ADDR_W]),
      .ks_req_wdata    (kst_req_wdata[0+:64]),
      .ks_req_ready    (kst_req_ready[0]),
      .rd_req_valid    (axm_rd_req_valid[1]),
      .rd_req_addr     (axm_rd_req_addr[ADDR_W+:ADDR_W]),
      .rd_req_words    (axm_rd_req_words[(WORDS_W+1)+:(WORDS_W+1)]),
      .rd_req_ready    (axm_rd_req_ready[1]),
      .rd_data_valid   (axm_rd_data_valid[1]),
      .rd_data         (axm_rd_data),
      .rd_data_last    (axm_rd_data_last),
      .rd_data_error   (axm_rd_data_error),
      .rd_data_ready   (axm_rd_data_ready[1])
  );

  sjp_keystore #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_keystore (
      .clk         (clk),
      .rst_n       (top_rst_n),
      .ks_req_valid(kst_req_valid),
      .ks_req_write(kst_req_write),
      .ks_req_addr (kst_req_addr),
      .ks_req_wdata(kst_req_wdata),
      .ks_req_ready(kst_req_ready),
      .ks_rsp_valid(kst_rsp_valid),
      .ks_rsp_data (kst_rsp_data)
  );

  // forward converter, port 1 is key setup's and never clears its operand
  assign fc_req_clear[1] = 1'b0;

  sjp_fwdconv #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_fwdconv (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .fc_req_valid    (fc_req_valid),
      .fc_req_src_ks   (fc_req_src_ks),
      .fc_req_src      (fc_req_src),
      .fc_req_words    (fc_req_words),
      .fc_req_class    (fc_req_class),
      .fc_req_vec      (fc_req_vec),
      .fc_req_rs       (fc_req_rs),
      .fc_req_cmp      (fc_req_cmp),
      .fc_req_cmp_addr (fc_req_cmp_addr),
      .fc_req_clear    (fc_req_clear),
      .fc_req_ready    (fc_req_ready),
      .fc_done         (fc_done),
      .fc_below        (fc_below),
      .fc_bus_error    (fc_bus_error),
      .fc_rd_req_valid (axm_rd_req_valid[0]),
      .fc_rd_req_addr  (axm_rd_req_addr[0+:ADDR_W]),
      .fc_rd_req_words (axm_rd_req_words[0+:(WORDS_W+1)]),
      .fc_rd_req_ready (axm_rd_req_ready[0]),
      .fc_rd_data_valid(axm_rd_data_valid[0]),
      .fc_rd_data      (axm_rd_data),
      .fc_rd_data_last (axm_rd_data_last),
      .fc_rd_data_error(axm_rd_data_error),
      .fc_rd_data_ready(axm_rd_data_ready[0]),
      .fc_ks_req_valid (kst_req_valid[1]),
      .fc_ks_req_write (kst_req_write[1]),
      .fc_ks_req_addr  (kst_req_addr[KS_ADDR_W+:KS_ADDR_W]),
      .fc_ks_req_wdata (kst_req_wdata[64+:64]),
      .fc_ks_req_ready (kst_req_ready[1]),
      .fc_ks_rsp_valid (kst_rsp_valid[1]),
      .fc_ks_rsp_data  (kst_rsp_data[64+:64]),
      .fc_wr_valid     (fc_wr_valid),
      .fc_wr_addr      (fc_wr_addr),
      .fc_wr_data      (fc_wr_data),
      .fc_wr_ready     (lane_fc_wr_ready),
      .fc_rs_valid     (fc_rs_valid),
      .fc_rs_addr      (fc_rs_addr),
      .fc_rs_data      (fc_rs_data),
      .fc_rs_ready     (seq_fc_rs_ready)
  );

  // reverse converter
  sjp_revconv #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_revconv (
      .clk                  (clk),
      .rst_n                (top_rst_n),
      .rc_req_valid         (exp_rc_req_valid),
      .rc_req_vec           (exp_rc_req_vec),
      .rc_req_class         (exp_rc_req_class),
      .rc_req_words         (exp_rc_req_words),
      .rc_req_n_addr        (exp_rc_req_n_addr),
      .rc_req_dst           (exp_rc_req_dst),
      .rc_req_sink_ks       (exp_rc_req_sink_ks),
      .rc_req_exact         (exp_rc_req_exact),
      .rc_req_ready         (rc_req_ready),
      .rc_done              (rc_done),
      .rc_bus_error         (rc_bus_error),
      .rc_abort             (exp_rc_abort),
      .rc_rd_valid          (rc_rd_valid),
      .rc_rd_addr           (rc_rd_addr),
      .rc_rd_ready          (lane_rc_rd_ready),
      .rc_rd_data_valid     (lane_rc_rd_data_valid),
      .rc_rd_data           (lane_rc_rd_data),
      .rc_ks_req_valid      (kst_req_valid[2]),
      .rc_ks_req_write      (kst_req_write[2]),
      .rc_ks_req_addr       (kst_req_addr[2*KS_ADDR_W+:KS_ADDR_W]),
      .rc_ks_req_wdata      (kst_req_wdata[128+:64]),
      .rc_ks_req_ready      (kst_req_ready[2]),
      .rc_ks_rsp_valid      (kst_rsp_valid[2]),
      .rc_ks_rsp_data       (kst_rsp_data[128+:64]),
      .rc_wr_req_valid      (rc_wr_req_valid),
      .rc_wr_req_addr       (rc_wr_req_addr),
      .rc_wr_req_words      (rc_wr_req_words),
      .rc_wr_req_ready      (axm_wr_req_ready),
      .rc_wr_data_valid     (rc_wr_data_valid),
      .rc_wr_data           (rc_wr_data),
      .rc_wr_data_strobe_off(rc_wr_data_strobe_off),
      .rc_wr_data_ready     (axm_wr_data_ready),
      .rc_wr_done           (axm_wr_done),
      .rc_wr_error          (axm_wr_error)
  );

  // sequencer
  sjp_seq #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_seq (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .job_prg_valid   (ctx_prg_valid),
      .job_prg_desc    (ctx_prg_desc),
      .job_prg_ready   (seq_prg_ready),
      .job_prg_done    (seq_prg_done),
      .job_prg_fail    (seq_prg_fail),
      .svc_prg_valid   (ks_svc_prg_valid),
      .svc_prg_desc    (ks_svc_prg_desc),
      .svc_prg_ready   (seq_svc_prg_ready),
      .svc_prg_done    (seq_svc_prg_done),
      .svc_prg_fail    (seq_svc_prg_fail),
      .svc_op_valid    (ks_svc_op_valid),
      .svc_op          (ks_svc_op),
      .svc_op_ready    (seq_svc_op_ready),
      .svc_fence       (seq_svc_fence),
      .slot_scrub      (ks_slot_scrub),
      .op_valid        (seq_op_valid),
      .op              (seq_op),
      .fence_valid     (lane_fence_valid),
      .fence_slot      (lane_fence_slot),
      .fence_long_valid(lane_fence_long_valid),
      .fence_long_slot (lane_fence_long_slot),
      .tree_valid      (lane_tree_valid),
      .tree_slot       (lane_tree_slot),
      .tree_tag        (lane_tree_tag),
      .tree_value      (lane_tree_value),
      .check_fail      (lane_check_fail),
      .fc_rs_valid     (fc_rs_valid),
      .fc_rs_addr      (fc_rs_addr),
      .fc_rs_data      (fc_rs_data),
      .fc_rs_ready     (seq_fc_rs_ready),
      .ks_rs_valid     (ks_rs_valid),
      .ks_rs_addr      (ks_rs_addr),
      .ks_rs_data      (ks_rs_data),
      .ks_rs_copy      (ks_rs_copy),
      .ks_rs_src       (ks_rs_src),
      .ks_rs_ready     (seq_ks_rs_ready)
  );

  // lane array
  sjp_lane_array #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_lane_array (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .op_valid        (seq_op_valid),
      .op              (seq_op),
      .fence_valid     (lane_fence_valid),
      .fence_slot      (lane_fence_slot),
      .fence_long_valid(lane_fence_long_valid),
      .fence_long_slot (lane_fence_long_slot),
      .tree_valid      (lane_tree_valid),
      .tree_slot       (lane_tree_slot),
      .tree_tag        (lane_tree_tag),
      .tree_value      (lane_tree_value),
      .check_fail      (lane_check_fail),
      .fc_wr_valid     (fc_wr_valid),
      .fc_wr_addr      (fc_wr_addr),
      .fc_wr_data      (fc_wr_data),
      .fc_wr_ready     (lane_fc_wr_ready),
      .rc_rd_valid     (rc_rd_valid),
      .rc_rd_addr      (rc_rd_addr),
      .rc_rd_ready     (lane_rc_rd_ready),
      .rc_rd_data_valid(lane_rc_rd_data_valid),
      .rc_rd_data      (lane_rc_rd_data)
  );

  // AXI master
  sjp_axi_master #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_axi_master (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .rd_req_valid      (axm_rd_req_valid),
      .rd_req_ready      (axm_rd_req_ready),
      .rd_req_addr       (axm_rd_req_addr),
      .rd_req_words      (axm_rd_req_words),
      .rd_data_valid     (axm_rd_data_valid),
      .rd_data_ready     (axm_rd_data_ready),
      .rd_data           (axm_rd_data),
      .rd_data_last      (axm_rd_data_last),
      .rd_data_error     (axm_rd_data_error),
      .wr_req_valid      (rc_wr_req_valid),
      .wr_req_ready      (axm_wr_req_ready),
      .wr_req_addr       (rc_wr_req_addr),
      .wr_req_words      (rc_wr_req_words),
      .wr_data_valid     (rc_wr_data_valid),
      .wr_data_ready     (axm_wr_data_ready),
      .wr_data           (rc_wr_data),
      .wr_data_strobe_off(rc_wr_data_strobe_off),
      .wr_done           (axm_wr_done),
      .wr_error          (axm_wr_error),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready)
  );

endmodule

module bic_tier
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_lz4_enc_pkg::*;
#(
    parameter int DEC_HOST_CREDITS = 32,

    // write clients, in the order of the memory port's sources
    localparam int WR_ALLOC = 0,
    localparam int WR_MIG   = 1,
    localparam int WR_DEC   = 2,
    localparam int WR_ENC   = 3,
    localparam int WR_PORTS = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input cfg_t               i_cfg,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic               i_meta_init,

    // host port: claims, metadata operations, drains and releases
    output logic                     o_host_slot_ok,
    output logic        [SLOT_W-1:0] o_host_slot,
    input  logic                     i_claim_valid,
    input  mig_kind_e                i_claim_kind,
    input  logic        [SLOT_W-1:0] i_claim_slot,
    input  logic        [PAGE_W-1:0] i_claim_page,
    input  meta_entry_t              i_claim_entry,
    input  logic        [       1:0] i_claim_block,
    output logic                     o_op_valid,
    output mig_op_t                  o_op,
    input  logic                     i_op_ready,
    input  logic                     i_op_rsp_valid,
    input  mig_op_rsp_t              i_op_rsp,
    output logic        [ SLOTS-1:0] o_drain,
    input  logic        [ SLOTS-1:0] i_quiet,
    input  logic        [ SLOTS-1:0] i_host_write,
    output logic                     o_release_valid,
    output logic        [SLOT_W-1:0] o_release_slot,
    output logic                     o_release_ok,
    output err_cause_e               o_release_cause,

    // host port: cold read jobs and hotness
    input  logic                   i_dec_job_valid,
    input  dec_job_t               i_dec_job,
    output logic                   o_dec_job_ready,
    output logic                   o_dec_line_valid,
    output dec_line_t              o_dec_line,
    output logic                   o_dec_done_valid,
    output dec_done_t              o_dec_done,
    input  logic                   i_dec_credit,
    input  logic                   i_hot_valid,
    input  logic      [PAGE_W-1:0] i_hot_page,
    input  tier_e                  i_hot_tier,
    input  logic      [ HOT_W-1:0] i_hot_count,
    output logic                   o_scan_active,

    // memory port clients
    output logic         [RD_SRC_DECP:RD_SRC_ALLOC]             o_rd_req_valid,
    output mem_req_t     [RD_SRC_DECP:RD_SRC_ALLOC]             o_rd_req,
    input  logic         [RD_SRC_DECP:RD_SRC_ALLOC]             i_rd_req_ready,
    input  logic                                                i_rd_valid,
    input  mem_rd_info_t                                        i_rd_info,
    input  logic         [              DATA_W-1:0]             i_rd_data,
    output logic         [            WR_PORTS-1:0]             o_wr_req_valid,
    output mem_req_t     [            WR_PORTS-1:0]             o_wr_req,
    input  logic         [            WR_PORTS-1:0]             i_wr_req_ready,
    output logic         [            WR_PORTS-1:0]             o_wd_valid,
    output logic         [            WR_PORTS-1:0][DATA_W-1:0] o_wd_data,
    output logic         [            WR_PORTS-1:0][STRB_W-1:0] o_wd_strb,
    input  logic         [            WR_PORTS-1:0]             i_wd_ready,
    input  logic                                                i_wr_rsp_valid,
    input  mem_wr_rsp_t                                         i_wr_rsp,

    // registers
    input  logic                              i_alloc_init,
    output logic                              o_alloc_init_done,
    input  logic                              i_alloc_flush,
    output logic                              o_alloc_flush_done,
    output logic     [POOLS-1:0][COUNT_W-1:0] o_free_count,
    output logic     [POOLS-1:0][COUNT_W-1:0] o_stack_depth,
    output logic     [POOLS-1:0][COUNT_W-1:0] o_bump,
    output logic     [POOLS-1:0][COUNT_W-1:0] o_cached,
    output logic                              o_mig_idle,
    output logic                              o_alloc_idle,
    output logic                              o_mig_err_valid,
    output err_rec_t                          o_mig_err,
    output logic                              o_alloc_err_valid,
    output err_rec_t                          o_alloc_err,
    output logic     [STATS-1:0]              o_stat
);

  localparam int DEC_PROMO_CREDITS = 32;

  // policy offers
  logic                           promo_valid;
  logic        [      PAGE_W-1:0] promo_page;
  logic                           promo_ready;
  logic                           promo_done_valid;
  logic        [      PAGE_W-1:0] promo_done_page;
  logic                           promo_done_ok;
  logic                           demote_valid;
  logic        [      PAGE_W-1:0] demote_page;
  logic                           demote_ready;

  // promotions
  logic                           promo_job_valid;
  dec_job_t                       promo_job;
  logic                           promo_job_ready;
  logic                           promo_urgent;
  logic        [     CLASSES-1:0] dec_credit;
  logic                           copy_start_valid;
  logic                           copy_start_ready;
  logic        [      SLOT_W-1:0] copy_start_slot;
  logic        [       PTR_W-1:0] copy_start_frame;
  logic                           copy_done_valid;
  logic        [      SLOT_W-1:0] copy_done_slot;
  logic                           copy_done_ok;
  err_cause_e                     copy_done_cause;
  logic        [       SLOTS-1:0] mig_host_cls;

  // demotions
  logic                           enc_job_valid;
  enc_job_t                       enc_job;
  logic                           enc_job_ready;
  mem_class_e                     enc_cls;
  logic                           enc_done_valid;
  enc_done_t                      enc_done;
  logic                           stage_cmd_valid;
  logic                           stage_cmd_ready;
  logic        [      SLOT_W-1:0] stage_cmd_slot;
  logic        [STAGE_SLOT_W-1:0] stage_cmd_stage;
  logic        [       PTR_W-1:0] stage_cmd_ptr;
  logic        [  STAGE_LINE_W:0] stage_cmd_lines;
  logic                           stage_done_valid;
  logic        [      SLOT_W-1:0] stage_done_slot;
  logic                           stage_done_ok;
  logic                           stage_read;
  logic        [STAGE_SLOT_W-1:0] stage_read_slot;
  logic        [STAGE_LINE_W-1:0] stage_read_line;
  logic        [      DATA_W-1:0] stage_data;
  logic                           stage_release;
  logic        [STAGE_SLOT_W-1:0] stage_release_slot;

  // migration engine to allocator
  logic                           alloc_valid;
  pool_e                          alloc_pool;
  alloc_kind_e                    alloc_kind;
  logic                           alloc_ready;
  logic                           alloc_rsp_valid;
  logic                           alloc_rsp_ok;
  logic        [       PTR_W-1:0] alloc_rsp_ptr;
  logic                           free_valid;
  pool_e                          free_pool;
  logic        [       PTR_W-1:0] free_ptr;
  logic                           free_ready;

  // status
  logic                           mig_idle;
  logic                           policy_idle;
  logic                           enc_idle;
  logic                           copy_idle;
  logic        [       STATS-1:0] mig_stat;
  logic        [       STATS-1:0] alloc_stat;
  logic        [       STATS-1:0] dec_stat;
  logic        [       STATS-1:0] policy_stat;
  logic        [       STATS-1:0] enc_stat;
  logic        [       STATS-1:0] copy_stat;
  /* verilator lint_off UNUSEDSIGNAL */
  // the host port logs a failed host job itself, and a promotion logs through the engine
  logic                           dec_err_valid;
  err_rec_t                       dec_err;
  // the host port and the engine report their own decoder work as busy
  logic                           dec_idle;
  // a failed frame read is logged once by the engine, which aborts the demotion
  logic                           enc_err_valid;
  err_rec_t                       enc_err;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec_credit[DEC_HOST] = i_dec_credit;

  // migration engine
  bic_migrate u_migrate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .o_host_slot_ok    (o_host_slot_ok),
      .o_host_slot       (o_host_slot),
      .i_claim_valid     (i_claim_valid),
      .i_claim_kind      (i_claim_kind),
      .i_claim_slot      (i_claim_slot),
      .i_claim_page      (i_claim_page),
      .i_claim_entry     (i_claim_entry),
      .i_claim_block     (i_claim_block),
      .i_promo_valid     (promo_valid),
      .i_promo_page      (promo_page),
      .o_promo_ready     (promo_ready),
      .o_promo_done_valid(promo_done_valid),
      .o_promo_done_page (promo_done_page),
      .o_promo_done_ok   (promo_done_ok),
      .i_demote_valid    (demote_valid),
      .i_demote_page     (demote_page),
      .o_demote_ready    (demote_ready),
      .o_op_valid        (o_op_valid),
      .o_op              (o_op),
      .i_op_ready        (i_op_ready),
      .i_op_rsp_valid    (i_op_rsp_valid),
      .i_op_rsp          (i_op_rsp),
      .o_drain           (o_drain),
      .i_quiet           (i_quiet),
      .i_host_write      (i_host_write),
      .o_release_valid   (o_release_valid),
      .o_release_slot    (o_release_slot),
      .o_release_ok      (o_release_ok),
      .o_release_cause   (o_release_cause),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_pool      (alloc_pool),
      .o_alloc_kind      (alloc_kind),
      .i_alloc_ready     (alloc_ready),
      .i_alloc_rsp_valid (alloc_rsp_valid),
      .i_alloc_rsp_ok    (alloc_rsp_ok),
      .i_alloc_rsp_ptr   (alloc_rsp_ptr),
      .o_free_valid      (free_valid),
      .o_free_pool       (free_pool),
      .o_free_ptr        (free_ptr),
      .i_free_ready      (free_ready),
      .o_wr_req_valid    (o_wr_req_valid[WR_MIG]),
      .o_wr_req          (o_wr_req[WR_MIG]),
      .i_wr_req_ready    (i_wr_req_ready[WR_MIG]),
      .o_wd_valid        (o_wd_valid[WR_MIG]),
      .o_wd_data         (o_wd_data[WR_MIG]),
      .o_wd_strb         (o_wd_strb[WR_MIG]),
      .i_wd_ready        (i_wd_ready[WR_MIG]),
      .i_wr_rsp_valid    (i_wr_rsp_valid),
      .i_wr_rsp          (i_wr_rsp),
      .o_dec_job_valid   (promo_job_valid),
      .o_dec_job         (promo_job),
      .i_dec_job_ready   (promo_job_ready),
      .o_dec_urgent      (promo_urgent),
      .o_copy_start_valid(copy_start_valid),
      .i_copy_start_ready(copy_start_ready),
      .o_copy_start_slot (copy_start_slot),
      .o_copy_start_frame(copy_start_frame),
      .i_copy_done_valid (copy_done_valid),
      .i_copy_done_slot  (copy_done_slot),
      .i_copy_done_ok    (copy_done_ok),
      .i_copy_done_cause (copy_done_cause),
      .o_host_cls        (mig_host_cls),
      .o_enc_job_valid   (enc_job_valid),
      .o_enc_job         (enc_job),
      .i_enc_job_ready   (enc_job_ready),
      .o_enc_cls         (enc_cls),
      .i_enc_done_valid  (enc_done_valid),
      .i_enc_done        (enc_done),
      .o_stage_cmd_valid (stage_cmd_valid),
      .i_stage_cmd_ready (stage_cmd_ready),
      .o_stage_cmd_slot  (stage_cmd_slot),
      .o_stage_cmd_stage (stage_cmd_stage),
      .o_stage_cmd_ptr   (stage_cmd_ptr),
      .o_stage_cmd_lines (stage_cmd_lines),
      .i_stage_done_valid(stage_done_valid),
      .i_stage_done_slot (stage_done_slot),
      .i_stage_done_ok   (stage_done_ok),
      .o_idle            (mig_idle),
      .o_err_valid       (o_mig_err_valid),
      .o_err             (o_mig_err),
      .o_stat            (mig_stat)
  );

  // space allocator
  bic_alloc u_alloc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_pool     (alloc_pool),
      .i_alloc_kind     (alloc_kind),
      .o_alloc_ready    (alloc_ready),
      .o_alloc_rsp_valid(alloc_rsp_valid),
      .o_alloc_rsp_ok   (alloc_rsp_ok),
      .o_alloc_rsp_ptr  (alloc_rsp_ptr),
      .i_free_valid     (free_valid),
      .i_free_pool      (free_pool),
      .i_free_ptr       (free_ptr),
      .o_free_ready     (free_ready),
      .o_rd_req_valid   (o_rd_req_valid[RD_SRC_ALLOC]),
      .o_rd_req         (o_rd_req[RD_SRC_ALLOC]),
      .i_rd_req_ready   (i_rd_req_ready[RD_SRC_ALLOC]),
      .i_rd_valid       (i_rd_valid),
      .i_rd_info        (i_rd_info),
      .i_rd_data        (i_rd_data),
      .o_wr_req_valid   (o_wr_req_valid[WR_ALLOC]),
      .o_wr_req         (o_wr_req[WR_ALLOC]),
      .i_wr_req_ready   (i_wr_req_ready[WR_ALLOC]),
      .o_wd_valid       (o_wd_valid[WR_ALLOC]),
      .o_wd_data        (o_wd_data[WR_ALLOC]),
      .o_wd_strb        (o_wd_strb[WR_ALLOC]),
      .i_wd_ready       (i_wd_ready[WR_ALLOC]),
      .i_wr_rsp_valid   (i_wr_rsp_valid),
      .i_wr_rsp         (i_wr_rsp),
      .i_init           (i_alloc_init),
      .o_init_done      (o_alloc_init_done),
      .i_flush          (i_alloc_flush),
      .o_flush_done     (o_alloc_flush_done),
      .o_idle           (o_alloc_idle),
      .o_err_valid      (o_alloc_err_valid),
      .o_err            (o_alloc_err),
      .o_stat           (alloc_stat),
      .o_free_count     (o_free_count),
      .o_stack_depth    (o_stack_depth),
      .o_bump           (o_bump),
      .o_cached         (o_cached)
  );

  // LZ4 decompressor
  bic_lz4_dec #(
      .HOST_CREDITS (DEC_HOST_CREDITS),
      .PROMO_CREDITS(DEC_PROMO_CREDITS)
  ) u_lz4_dec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_host_job_valid (i_dec_job_valid),
      .o_host_job_ready (o_dec_job_ready),
      .i_host_job       (i_dec_job),
      .i_promo_job_valid(promo_job_valid),
      .o_promo_job_ready(promo_job_ready),
      .i_promo_job      (promo_job),
      .i_promo_urgent   (promo_urgent),
      .o_rd_req_valid   ({o_rd_req_valid[RD_SRC_DECP], o_rd_req_valid[RD_SRC_DEC]}),
      .o_rd_req         ({o_rd_req[RD_SRC_DECP], o_rd_req[RD_SRC_DEC]}),
      .i_rd_req_ready   ({i_rd_req_ready[RD_SRC_DECP], i_rd_req_ready[RD_SRC_DEC]}),
      .i_rd_valid       (i_rd_valid),
      .i_rd_info        (i_rd_info),
      .i_rd_data        (i_rd_data),
      .i_credit         (dec_credit),
      .o_line_valid     (o_dec_line_valid),
      .o_line           (o_dec_line),
      .o_done_valid     (o_dec_done_valid),
      .o_done           (o_dec_done),
      .o_err_valid      (dec_err_valid),
      .o_err            (dec_err),
      .o_stat           (dec_stat),
      .o_idle           (dec_idle)
  );

  // hotness and policy
  bic_policy u_policy (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_epoch           (i_epoch),
      .i_init            (i_meta_init),
      .i_hot_valid       (i_hot_valid),
      .i_hot_page        (i_hot_page),
      .i_hot_tier        (i_hot_tier),
      .i_hot_count       (i_hot_count),
      .i_frame_free      (o_free_count[POOL_FRAME]),
      .i_ext_free        (o_free_count[POOL_E3K]),
      .o_promo_valid     (promo_valid),
      .o_promo_page      (promo_page),
      .i_promo_ready     (promo_ready),
      .i_promo_done_valid(promo_done_valid),
      .i_promo_done_page (promo_done_page),
      .i_promo_done_ok   (promo_done_ok),
      .o_demote_valid    (demote_valid),
      .o_demote_page     (demote_page),
      .i_demote_ready    (demote_ready),
      .o_rd_req_valid    (o_rd_req_valid[RD_SRC_SCAN]),
      .o_rd_req          (o_rd_req[RD_SRC_SCAN]),
      .i_rd_req_ready    (i_rd_req_ready[RD_SRC_SCAN]),
      .i_rd_valid        (i_rd_valid),
      .i_rd_info         (i_rd_info),
      .i_rd_data         (i_rd_data),
      .o_scan_active     (o_scan_active),
      .o_idle            (policy_idle),
      .o_stat            (policy_stat)
  );

  // LZ4 compressor
  bic_lz4_enc u_lz4_enc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_valid         (enc_job_valid),
      .o_job_ready         (enc_job_ready),
      .i_job               (enc_job),
      .i_cls               (enc_cls),
      .o_rd_req_valid      (o_rd_req_valid[RD_SRC_ENC]),
      .o_rd_req            (o_rd_req[RD_SRC_ENC]),
      .i_rd_req_ready      (i_rd_req_ready[RD_SRC_ENC]),
      .i_rd_valid          (i_rd_valid),
      .i_rd_info           (i_rd_info),
      .i_rd_data           (i_rd_data),
      .o_done_valid        (enc_done_valid),
      .o_done              (enc_done),
      .i_stage_read        (stage_read),
      .i_stage_read_slot   (stage_read_slot),
      .i_stage_read_line   (stage_read_line),
      .o_stage_data        (stage_data),
      .i_stage_release     (stage_release),
      .i_stage_release_slot(stage_release_slot),
      .o_err_valid         (enc_err_valid),
      .o_err               (enc_err),
      .o_stat              (enc_stat),
      .o_idle              (enc_idle)
  );

  // promotion and demotion copies
  bic_mig_copy #(
      .PROMO_CREDITS(DEC_PROMO_CREDITS)
  ) u_mig_copy (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_host_cls          (mig_host_cls),
      .i_copy_start_valid  (copy_start_valid),
      .o_copy_start_ready  (copy_start_ready),
      .i_copy_start_slot   (copy_start_slot),
      .i_copy_start_frame  (copy_start_frame),
      .i_dec_line_valid    (o_dec_line_valid),
      .i_dec_line          (o_dec_line),
      .i_dec_done_valid    (o_dec_done_valid),
      .i_dec_done          (o_dec_done),
      .o_dec_credit        (dec_credit[DEC_PROMO]),
      .o_copy_done_valid   (copy_done_valid),
      .o_copy_done_slot    (copy_done_slot),
      .o_copy_done_ok      (copy_done_ok),
      .o_copy_done_cause   (copy_done_cause),
      .i_stage_cmd_valid   (stage_cmd_valid),
      .o_stage_cmd_ready   (stage_cmd_ready),
      .i_stage_cmd_slot    (stage_cmd_slot),
      .i_stage_cmd_stage   (stage_cmd_stage),
      .i_stage_cmd_ptr     (stage_cmd_ptr),
      .i_stage_cmd_lines   (stage_cmd_lines),
      .o_stage_read        (stage_read),
      .o_stage_read_slot   (stage_read_slot),
      .o_stage_read_line   (stage_read_line),
      .i_stage_data        (stage_data),
      .o_stage_release     (stage_release),
      .o_stage_release_slot(stage_release_slot),
      .o_stage_done_valid  (stage_done_valid),
      .o_stage_done_slot   (stage_done_slot),
      .o_stage_done_ok     (stage_done_ok),
      .o_wr_req_valid      ({o_wr_req_valid[WR_ENC], o_wr_req_valid[WR_DEC]}),
      .o_wr_req            ({o_wr_req[WR_ENC], o_wr_req[WR_DEC]}),
      .i_wr_req_ready      ({i_wr_req_ready[WR_ENC], i_wr_req_ready[WR_DEC]}),
      .o_wd_valid          ({o_wd_valid[WR_ENC], o_wd_valid[WR_DEC]}),
      .o_wd_data           ({o_wd_data[WR_ENC], o_wd_data[WR_DEC]}),
      .o_wd_strb           ({o_wd_strb[WR_ENC], o_wd_strb[WR_DEC]}),
      .i_wd_ready          ({i_wd_ready[WR_ENC], i_wd_ready[WR_DEC]}),
      .i_wr_rsp_valid      (i_wr_rsp_valid),
      .i_wr_rsp            (i_wr_rsp),
      .o_idle              (copy_idle),
      .o_stat              (copy_stat)
  );

  assign o_mig_idle = mig_idle && enc_idle && policy_idle && copy_idle;
  assign o_stat = alloc_stat | mig_stat | dec_stat | policy_stat | enc_stat | copy_stat;

endmodule

module bic_top
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_lz4_enc_pkg::*;
#(
  parameter int ID_W = 8
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // host AXI4 subordinate
  input  logic                   i_host_awvalid,
  output logic                   o_host_awready,
  input  logic [ID_W-1:0]        i_host_awid,
  input  logic [HOST_ADDR_W-1:0] i_host_awaddr,
  input  logic [AXI_LEN_W-1:0]   i_host_awlen,
  input  logic [AXI_SIZE_W-1:0]  i_host_awsize,
  input  logic [AXI_BURST_W-1:0] i_host_awburst,
  input  logic                   i_host_wvalid,
  output logic                   o_host_wready,
  input  logic [DATA_W-1:0]      i_host_wdata,
  input  logic [STRB_W-1:0]      i_host_wstrb,
  input  logic                   i_host_wlast,
  output logic                   o_host_bvalid,
  input  logic                   i_host_bready,
  output logic [ID_W-1:0]        o_host_bid,
  output logic [AXI_RESP_W-1:0]  o_host_bresp,
  input  logic                   i_host_arvalid,
  output logic                   o_host_arready,
  input  logic [ID_W-1:0]        i_host_arid,
  input  logic [HOST_ADDR_W-1:0] i_host_araddr,
  input  logic [AXI_LEN_W-1:0]   i_host_arlen,
  input  logic [AXI_SIZE_W-1:0]  i_host_arsize,
  input  logic [AXI_BURST_W-1:0] i_host_arburst,
  output logic                   o_host_rvalid,
  input  logic                   i_host_rready,
  output logic [ID_W-1:0]        o_host_rid,
  output logic [DATA_W-1:0]      o_host_rdata,
  output logic [AXI_RESP_W-1:0]  o_host_rresp,
  output logic                   o_host_rlast,

  // memory AXI4 manager
  output logic                   o_mem_awvalid,
  input  logic                   i_mem_awready,
  output logic [MEM_ID_W-1:0]    o_mem_awid,
  output logic [MEM_ADDR_W-1:0]  o_mem_awaddr,
  output logic [AXI_LEN_W-1:0]   o_mem_awlen,
  output logic [AXI_SIZE_W-1:0]  o_mem_awsize,
  output logic [AXI_BURST_W-1:0] o_mem_awburst,
  output logic                   o_mem_wvalid,
  input  logic                   i_mem_wready,
  output logic [DATA_W-1:0]      o_mem_wdata,
  output logic [STRB_W-1:0]      o_mem_wstrb,
  output logic                   o_mem_wlast,
  input  logic                   i_mem_bvalid,
  output logic                   o_mem_bready,
  input  logic [MEM_ID_W-1:0]    i_mem_bid,
  input  logic [AXI_RESP_W-1:0]  i_mem_bresp,
  output logic                   o_mem_arvalid,
  input  logic                   i_mem_arready,
  output logic [MEM_ID_W-1:0]    o_mem_arid,
  output logic [MEM_ADDR_W-1:0]  o_mem_araddr,
  output logic [AXI_LEN_W-1:0]   o_mem_arlen,
  output logic [AXI_SIZE_W-1:0]  o_mem_arsize,
  output logic [AXI_BURST_W-1:0] o_mem_arburst,
  input  logic                   i_mem_rvalid,
  output logic                   o_mem_rready,
  input  logic [MEM_ID_W-1:0]    i_mem_rid,
  input  logic [DATA_W-1:0]      i_mem_rdata,
  input  logic [AXI_RESP_W-1:0]  i_mem_rresp,
  input  logic                   i_mem_rlast,

  // APB4 registers
  input  logic                   i_apb_psel,
  input  logic                   i_apb_penable,
  input  logic                   i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]  i_apb_paddr,
  input  logic [APB_DATA_W-1:0]  i_apb_pwdata,
  input  logic [3:0]             i_apb_pstrb,
  input  logic [2:0]             i_apb_pprot,
  output logic [APB_DATA_W-1:0]  o_apb_prdata,
  output logic                   o_apb_pready,
  output logic                   o_apb_pslverr,

  output logic                   o_irq
);

  localparam int ERR_AXI = 0;
  localparam int ERR_PIPE = 1;
  localparam int ERR_META_SRC = 2;
  localparam int ERR_ALLOC_SRC = 3;
  localparam int ERR_MIG_SRC = 4;
  localparam int ERR_LZ4_SRC = 5;
  localparam int DEC_HOST_CREDITS = 32;
  localparam int DEC_PROMO_CREDITS = 32;

  cfg_t                                cfg;
  logic [EPOCH_W-1:0]                  epoch;

  // memory port clients
  logic     [RD_SRCS-1:0]              rd_req_valid;
  mem_req_t [RD_SRCS-1:0]              rd_req;
  logic     [RD_SRCS-1:0]              rd_req_ready;
  logic     [WR_SRCS-1:0]              wr_req_valid;
  mem_req_t [WR_SRCS-1:0]              wr_req;
  logic     [WR_SRCS-1:0]              wr_req_ready;
  logic     [WR_SRCS-1:0]              wd_valid;
  logic     [WR_SRCS-1:0][DATA_W-1:0]  wd_data;
  logic     [WR_SRCS-1:0][STRB_W-1:0]  wd_strb;
  logic     [WR_SRCS-1:0]              wd_ready;
  logic                                rd_valid;
  mem_rd_info_t                        rd_info;
  logic [DATA_W-1:0]                   rd_data;
  logic                                wr_rsp_valid;
  mem_wr_rsp_t                         wr_rsp;

  // pipeline to metadata cache
  logic                                mc_req_valid;
  mc_req_t                             mc_req;
  meta_entry_t                         mc_req_entry;
  logic                                mc_hold;
  logic                                mc_rsp_valid;
  mc_rsp_t                             mc_rsp;
  logic                                mc_s3_pin;
  logic                                mc_fill_valid;
  logic [MSHR_W-1:0]                   mc_fill_mshr;
  logic                                mc_fill_err;
  logic                                mc_retry_wake;

  // host port to decoder
  logic                                dec_host_job_valid;
  dec_job_t                            dec_host_job;
  logic                                dec_host_job_ready;
  logic                                dec_line_valid;
  dec_line_t                           dec_line;
  logic                                dec_done_valid;
  dec_done_t                           dec_done;
  logic [CLASSES-1:0]                  dec_credit;
  logic [STATS-1:0]                    dec_stat;

  /* verilator lint_off UNUSEDSIGNAL */
  // the host port logs a failed host job itself, and a promotion logs through the engine
  logic                                dec_err_valid;
  err_rec_t                            dec_err;
  // the host port and the engine report their own decoder work as busy
  logic                                dec_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // pipeline to migration engine
  logic                                mg_host_slot_ok;
  logic [SLOT_W-1:0]                   mg_host_slot;
  logic                                mg_claim_valid;
  mig_kind_e                           mg_claim_kind;
  logic [SLOT_W-1:0]                   mg_claim_slot;
  logic [PAGE_W-1:0]                   mg_claim_page;
  meta_entry_t                         mg_claim_entry;
  logic [1:0]                          mg_claim_block;
  logic                                mg_op_valid;
  mig_op_t                             mg_op;
  logic                                mg_op_ready;
  logic                                mg_op_rsp_valid;
  mig_op_rsp_t                         mg_op_rsp;
  logic [SLOTS-1:0]                    mg_drain;
  logic [SLOTS-1:0]                    mg_quiet;
  logic [SLOTS-1:0]                    mg_host_write;
  logic                                mg_release_valid;
  logic [SLOT_W-1:0]                   mg_release_slot;
  logic                                mg_release_ok;
  err_cause_e                          mg_release_cause;

  // cold tier: policy offers, promotion jobs, copy unit, compressor
  logic                                promo_valid;
  logic [PAGE_W-1:0]                   promo_page;
  logic                                promo_ready;
  logic                                promo_done_valid;
  logic [PAGE_W-1:0]                   promo_done_page;
  logic                                promo_done_ok;
  logic                                demote_valid;
  logic [PAGE_W-1:0]                   demote_page;
  logic                                demote_ready;
  logic                                promo_job_valid;
  dec_job_t                            promo_job;
  logic                                promo_job_ready;
  logic                                promo_urgent;
  logic                                copy_start_valid;
  logic                                copy_start_ready;
  logic [SLOT_W-1:0]                   copy_start_slot;
  logic [PTR_W-1:0]                    copy_start_frame;
  logic                                copy_done_valid;
  logic [SLOT_W-1:0]                   copy_done_slot;
  logic                                copy_done_ok;
  err_cause_e                          copy_done_cause;
  logic [SLOTS-1:0]                    mig_host_cls;
  logic                                enc_job_valid;
  enc_job_t                            enc_job;
  logic                                enc_job_ready;
  mem_class_e                          enc_cls;
  logic                                enc_done_valid;
  enc_done_t                           enc_done;
  logic                                stage_cmd_valid;
  logic                                stage_cmd_ready;
  logic [SLOT_W-1:0]                   stage_cmd_slot;
  logic [STAGE_SLOT_W-1:0]             stage_cmd_stage;
  logic [PTR_W-1:0]                    stage_cmd_ptr;
  logic [STAGE_LINE_W:0]               stage_cmd_lines;
  logic                                stage_done_valid;
  logic [SLOT_W-1:0]                   stage_done_slot;
  logic                                stage_done_ok;
  logic                                stage_read;
  logic [STAGE_SLOT_W-1:0]             stage_read_slot;
  logic [STAGE_LINE_W-1:0]             stage_read_line;
  logic [DATA_W-1:0]                   stage_data;
  logic                                stage_release;
  logic [STAGE_SLOT_W-1:0]             stage_release_slot;
  logic                                hot_valid;
  logic [PAGE_W-1:0]                   hot_page;
  tier_e                               hot_tier;
  logic [HOT_W-1:0]                    hot_count;
  logic                                policy_idle;
  logic                                policy_promo_valid;
  logic [PAGE_W-1:0]                   policy_promo_page;
  logic                                policy_demote_valid;
  logic [PAGE_W-1:0]                   policy_demote_page;
  logic                                enc_idle;
  logic                                copy_idle;
  logic [STATS-1:0]                    copy_stat;
  logic [STATS-1:0]                    policy_stat;
  logic [STATS-1:0]                    enc_stat;
  /* verilator lint_off UNUSEDSIGNAL */
  // a failed frame read is logged once by the engine, which aborts the demotion
  logic                                enc_err_valid;
  err_rec_t                            enc_err;
  /* verilator lint_on UNUSEDSIGNAL */

  // migration engine to allocator
  logic                                alloc_valid;
  pool_e                               alloc_pool;
  alloc_kind_e                         alloc_kind;
  logic                                alloc_ready;
  logic                                alloc_rsp_valid;
  logic                                alloc_rsp_ok;
  logic [PTR_W-1:0]                    alloc_rsp_ptr;
  logic                                free_valid;
  pool_e                               free_pool;
  logic [PTR_W-1:0]                    free_ptr;
  logic                                free_ready;

  // commands and status
  logic                                meta_init;
  logic                                meta_init_done;
  logic                                meta_flush;
  logic                                meta_flush_done;
  logic                                alloc_init;
  logic                                alloc_init_done;
  logic                                alloc_flush;
  logic                                alloc_flush_done;
  logic                                host_idle;
  logic                                mig_idle;
  logic                                mem_idle;
  logic                                meta_idle;
  logic                                policy_scan_active;
  logic                                alloc_idle;
  logic [POOLS-1:0][COUNT_W-1:0]       pool_free;
  logic [POOLS-1:0][COUNT_W-1:0]       pool_depth;
  logic [POOLS-1:0][COUNT_W-1:0]       pool_bump;
  logic [POOLS-1:0][COUNT_W-1:0]       pool_cached;

  // errors and statistics
  logic     [ERR_SRCS-1:0]             err_valid;
  err_rec_t [ERR_SRCS-1:0]             err;
  logic [STATS-1:0]                    host_stat;
  logic [STATS-1:0]                    meta_stat;
  logic [STATS-1:0]                    alloc_stat;
  logic [STATS-1:0]                    mig_stat;
  logic [STATS-1:0]                    mem_stat;

  // host port and ordering
  bic_host_port #(
    .ID_W              (ID_W),
    .DEC_CREDITS       (DEC_HOST_CREDITS),
    .COLD_WRITE_PROMOTE(1'b1)
  ) u_host_port (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg),
    .i_host_awvalid    (i_host_awvalid),
    .o_host_awready    (o_host_awready),
    .i_host_awid       (i_host_awid),
    .i_host_awaddr     (i_host_awaddr),
    .i_host_awlen      (i_host_awlen),
    .i_host_awsize     (i_host_awsize),
    .i_host_awburst    (i_host_awburst),
    .i_host_wvalid     (i_host_wvalid),
    .o_host_wready     (o_host_wready),
    .i_host_wdata      (i_host_wdata),
    .i_host_wstrb      (i_host_wstrb),
    .i_host_wlast      (i_host_wlast),
    .o_host_bvalid     (o_host_bvalid),
    .i_host_bready     (i_host_bready),
    .o_host_bid        (o_host_bid),
    .o_host_bresp      (o_host_bresp),
    .i_host_arvalid    (i_host_arvalid),
    .o_host_arready    (o_host_arready),
    .i_host_arid       (i_host_arid),
    .i_host_araddr     (i_host_araddr),
    .i_host_arlen      (i_host_arlen),
    .i_host_arsize     (i_host_arsize),
    .i_host_arburst    (i_host_arburst),
    .o_host_rvalid     (o_host_rvalid),
    .i_host_rready     (i_host_rready),
    .o_host_rid        (o_host_rid),
    .o_host_rdata      (o_host_rdata),
    .o_host_rresp      (o_host_rresp),
    .o_host_rlast      (o_host_rlast),
    .o_rd_req_valid    (rd_req_valid[RD_SRC_HOST]),
    .o_rd_req          (rd_req[RD_SRC_HOST]),
    .i_rd_req_ready    (rd_req_ready[RD_SRC_HOST]),
    .o_wr_req_valid    (wr_req_valid[WR_SRC_HOST]),
    .o_wr_req          (wr_req[WR_SRC_HOST]),
    .i_wr_req_ready    (wr_req_ready[WR_SRC_HOST]),
    .o_wd_valid        (wd_valid[WR_SRC_HOST]),
    .o_wd_data         (wd_data[WR_SRC_HOST]),
    .o_wd_strb         (wd_strb[WR_SRC_HOST]),
    .i_wd_ready        (wd_ready[WR_SRC_HOST]),
    .i_rd_valid        (rd_valid),
    .i_rd_info         (rd_info),
    .i_rd_data         (rd_data),
    .i_wr_rsp_valid    (wr_rsp_valid),
    .i_wr_rsp          (wr_rsp),
    .o_mc_req_valid    (mc_req_valid),
    .o_mc_req          (mc_req),
    .o_mc_req_entry    (mc_req_entry),
    .i_mc_hold         (mc_hold),
    .i_mc_rsp_valid    (mc_rsp_valid),
    .i_mc_rsp          (mc_rsp),
    .o_mc_s3_pin       (mc_s3_pin),
    .i_mc_fill_valid   (mc_fill_valid),
    .i_mc_fill_mshr    (mc_fill_mshr),
    .i_mc_fill_err     (mc_fill_err),
    .i_mc_retry_wake   (mc_retry_wake),
    .i_mg_host_slot_ok (mg_host_slot_ok),
    .i_mg_host_slot    (mg_host_slot),
    .o_mg_claim_valid  (mg_claim_valid),
    .o_mg_claim_kind   (mg_claim_kind),
    .o_mg_claim_slot   (mg_claim_slot),
    .o_mg_claim_block  (mg_claim_block),
    .o_mg_claim_page   (mg_claim_page),
    .o_mg_claim_entry  (mg_claim_entry),
    .i_mg_op_valid     (mg_op_valid),
    .i_mg_op           (mg_op),
    .o_mg_op_ready     (mg_op_ready),
    .o_mg_op_rsp_valid (mg_op_rsp_valid),
    .o_mg_op_rsp       (mg_op_rsp),
    .i_mg_drain        (mg_drain),
    .o_mg_quiet        (mg_quiet),
    .o_mg_host_write   (mg_host_write),
    .i_mg_release_valid(mg_release_valid),
    .i_mg_release_slot (mg_release_slot),
    .i_mg_release_ok   (mg_release_ok),
    .i_mg_release_cause(mg_release_cause),
    .o_dec_job_valid   (dec_host_job_valid),
    .o_dec_job         (dec_host_job),
    .i_dec_job_ready   (dec_host_job_ready),
    .i_dec_line_valid  (dec_line_valid),
    .i_dec_line        (dec_line),
    .i_dec_done_valid  (dec_done_valid),
    .i_dec_done        (dec_done),
    .o_dec_credit      (dec_credit[DEC_HOST]),
    .o_hot_valid       (hot_valid),
    .o_hot_page        (hot_page),
    .o_hot_tier        (hot_tier),
    .o_hot_count       (hot_count),
    .o_idle            (host_idle),
    .o_axi_err_valid   (err_valid[ERR_AXI]),
    .o_axi_err         (err[ERR_AXI]),
    .o_pipe_err_valid  (err_valid[ERR_PIPE]),
    .o_pipe_err        (err[ERR_PIPE]),
    .o_stat            (host_stat)
  );

  // metadata cache
  bic_meta_cache u_meta_cache (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_epoch        (epoch),
    .i_req_valid    (mc_req_valid),
    .i_req          (mc_req),
    .i_req_entry    (mc_req_entry),
    .o_hold         (mc_hold),
    .o_rsp_valid    (mc_rsp_valid),
    .o_rsp          (mc_rsp),
    .i_s3_pin       (mc_s3_pin),
    .o_fill_valid   (mc_fill_valid),
    .o_fill_mshr    (mc_fill_mshr),
    .o_fill_err     (mc_fill_err),
    .o_retry_wake   (mc_retry_wake),
    .o_rd_req_valid (rd_req_valid[RD_SRC_META]),
    .o_rd_req       (rd_req[RD_SRC_META]),
    .i_rd_req_ready (rd_req_ready[RD_SRC_META]),
    .o_wr_req_valid (wr_req_valid[WR_SRC_META]),
    .o_wr_req       (wr_req[WR_SRC_META]),
    .i_wr_req_ready (wr_req_ready[WR_SRC_META]),
    .o_wd_valid     (wd_valid[WR_SRC_META]),
    .o_wd_data      (wd_data[WR_SRC_META]),
    .o_wd_strb      (wd_strb[WR_SRC_META]),
    .i_wd_ready     (wd_ready[WR_SRC_META]),
    .i_rd_valid     (rd_valid),
    .i_rd_info      (rd_info),
    .i_rd_data      (rd_data),
    .i_wr_rsp_valid (wr_rsp_valid),
    .i_wr_rsp       (wr_rsp),
    .i_init         (meta_init),
    .o_init_done    (meta_init_done),
    .i_flush        (meta_flush),
    .o_flush_done   (meta_flush_done),
    .i_clean        (policy_scan_active),
    .o_idle         (meta_idle),
    .o_err_valid    (err_valid[ERR_META_SRC]),
    .o_err          (err[ERR_META_SRC]),
    .o_stat         (meta_stat)
  );

  // migration engine
  bic_migrate u_migrate (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg),
    .o_host_slot_ok    (mg_host_slot_ok),
    .o_host_slot       (mg_host_slot),
    .i_claim_valid     (mg_claim_valid),
    .i_claim_kind      (mg_claim_kind),
    .i_claim_slot      (mg_claim_slot),
    .i_claim_page      (mg_claim_page),
    .i_claim_entry     (mg_claim_entry),
    .i_claim_block     (mg_claim_block),
    .i_promo_valid     (promo_valid),
    .i_promo_page      (promo_page),
    .o_promo_ready     (promo_ready),
    .o_promo_done_valid(promo_done_valid),
    .o_promo_done_page (promo_done_page),
    .o_promo_done_ok   (promo_done_ok),
    .i_demote_valid    (demote_valid),
    .i_demote_page     (demote_page),
    .o_demote_ready    (demote_ready),
    .o_op_valid        (mg_op_valid),
    .o_op              (mg_op),
    .i_op_ready        (mg_op_ready),
    .i_op_rsp_valid    (mg_op_rsp_valid),
    .i_op_rsp          (mg_op_rsp),
    .o_drain           (mg_drain),
    .i_quiet           (mg_quiet),
    .i_host_write      (mg_host_write),
    .o_release_valid   (mg_release_valid),
    .o_release_slot    (mg_release_slot),
    .o_release_ok      (mg_release_ok),
    .o_release_cause   (mg_release_cause),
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
    .o_wr_req_valid    (wr_req_valid[WR_SRC_MIG]),
    .o_wr_req          (wr_req[WR_SRC_MIG]),
    .i_wr_req_ready    (wr_req_ready[WR_SRC_MIG]),
    .o_wd_valid        (wd_valid[WR_SRC_MIG]),
    .o_wd_data         (wd_data[WR_SRC_MIG]),
    .o_wd_strb         (wd_strb[WR_SRC_MIG]),
    .i_wd_ready        (wd_ready[WR_SRC_MIG]),
    .i_wr_rsp_valid    (wr_rsp_valid),
    .i_wr_rsp          (wr_rsp),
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
    .o_err_valid       (err_valid[ERR_MIG_SRC]),
    .o_err             (err[ERR_MIG_SRC]),
    .o_stat            (mig_stat)
  );

  // space allocator
  bic_alloc u_alloc (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (cfg),
    .i_alloc_valid   (alloc_valid),
    .i_alloc_pool    (alloc_pool),
    .i_alloc_kind    (alloc_kind),
    .o_alloc_ready   (alloc_ready),
    .o_alloc_rsp_valid(alloc_rsp_valid),
    .o_alloc_rsp_ok  (alloc_rsp_ok),
    .o_alloc_rsp_ptr (alloc_rsp_ptr),
    .i_free_valid    (free_valid),
    .i_free_pool     (free_pool),
    .i_free_ptr      (free_ptr),
    .o_free_ready    (free_ready),
    .o_rd_req_valid  (rd_req_valid[RD_SRC_ALLOC]),
    .o_rd_req        (rd_req[RD_SRC_ALLOC]),
    .i_rd_req_ready  (rd_req_ready[RD_SRC_ALLOC]),
    .i_rd_valid      (rd_valid),
    .i_rd_info       (rd_info),
    .i_rd_data       (rd_data),
    .o_wr_req_valid  (wr_req_valid[WR_SRC_ALLOC]),
    .o_wr_req        (wr_req[WR_SRC_ALLOC]),
    .i_wr_req_ready  (wr_req_ready[WR_SRC_ALLOC]),
    .o_wd_valid      (wd_valid[WR_SRC_ALLOC]),
    .o_wd_data       (wd_data[WR_SRC_ALLOC]),
    .o_wd_strb       (wd_strb[WR_SRC_ALLOC]),
    .i_wd_ready      (wd_ready[WR_SRC_ALLOC]),
    .i_wr_rsp_valid  (wr_rsp_valid),
    .i_wr_rsp        (wr_rsp),
    .i_init          (alloc_init),
    .o_init_done     (alloc_init_done),
    .i_flush         (alloc_flush),
    .o_flush_done    (alloc_flush_done),
    .o_idle          (alloc_idle),
    .o_err_valid     (err_valid[ERR_ALLOC_SRC]),
    .o_err           (err[ERR_ALLOC_SRC]),
    .o_stat          (alloc_stat),
    .o_free_count    (pool_free),
    .o_stack_depth   (pool_depth),
    .o_bump          (pool_bump),
    .o_cached        (pool_cached)
  );

  // LZ4 decompressor
  bic_lz4_dec #(
    .HOST_CREDITS (DEC_HOST_CREDITS),
    .PROMO_CREDITS(DEC_PROMO_CREDITS)
  ) u_lz4_dec (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_host_job_valid (dec_host_job_valid),
    .o_host_job_ready (dec_host_job_ready),
    .i_host_job       (dec_host_job),
    .i_promo_job_valid(promo_job_valid),
    .o_promo_job_ready(promo_job_ready),
    .i_promo_job      (promo_job),
    .i_promo_urgent   (promo_urgent),
    .o_rd_req_valid   ({rd_req_valid[RD_SRC_DECP], rd_req_valid[RD_SRC_DEC]}),
    .o_rd_req         ({rd_req[RD_SRC_DECP], rd_req[RD_SRC_DEC]}),
    .i_rd_req_ready   ({rd_req_ready[RD_SRC_DECP], rd_req_ready[RD_SRC_DEC]}),
    .i_rd_valid       (rd_valid),
    .i_rd_info        (rd_info),
    .i_rd_data        (rd_data),
    .i_credit         (dec_credit),
    .o_line_valid     (dec_line_valid),
    .o_line           (dec_line),
    .o_done_valid     (dec_done_valid),
    .o_done           (dec_done),
    .o_err_valid      (dec_err_valid),
    .o_err            (dec_err),
    .o_stat           (dec_stat),
    .o_idle           (dec_idle)
  );

  // hotness and policy
  bic_policy u_policy (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg),
    .i_epoch           (epoch),
    .i_init            (meta_init),
    .i_hot_valid       (hot_valid),
    .i_hot_page        (hot_page),
    .i_hot_tier        (hot_tier),
    .i_hot_count       (hot_count),
    .i_frame_free      (pool_free[POOL_FRAME]),
    .i_ext_free        (pool_free[POOL_E3K]),
    .o_promo_valid     (policy_promo_valid),
    .o_promo_page      (policy_promo_page),
    .i_promo_ready     (promo_ready),
    .i_promo_done_valid(promo_done_valid),
    .i_promo_done_page (promo_done_page),
    .i_promo_done_ok   (promo_done_ok),
    .o_demote_valid    (policy_demote_valid),
    .o_demote_page     (policy_demote_page),
    .i_demote_ready    (demote_ready),
    .o_rd_req_valid    (rd_req_valid[RD_SRC_SCAN]),
    .o_rd_req          (rd_req[RD_SRC_SCAN]),
    .i_rd_req_ready    (rd_req_ready[RD_SRC_SCAN]),
    .i_rd_valid        (rd_valid),
    .i_rd_info         (rd_info),
    .i_rd_data         (rd_data),
    .o_scan_active     (policy_scan_active),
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
    .o_rd_req_valid      (rd_req_valid[RD_SRC_ENC]),
    .o_rd_req            (rd_req[RD_SRC_ENC]),
    .i_rd_req_ready      (rd_req_ready[RD_SRC_ENC]),
    .i_rd_valid          (rd_valid),
    .i_rd_info           (rd_info),
    .i_rd_data           (rd_data),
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
    .i_dec_line_valid    (dec_line_valid),
    .i_dec_line          (dec_line),
    .i_dec_done_valid    (dec_done_valid),
    .i_dec_done          (dec_done),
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
    .o_wr_req_valid      ({wr_req_valid[WR_SRC_ENC], wr_req_valid[WR_SRC_DEC]}),
    .o_wr_req            ({wr_req[WR_SRC_ENC], wr_req[WR_SRC_DEC]}),
    .i_wr_req_ready      ({wr_req_ready[WR_SRC_ENC], wr_req_ready[WR_SRC_DEC]}),
    .o_wd_valid          ({wd_valid[WR_SRC_ENC], wd_valid[WR_SRC_DEC]}),
    .o_wd_data           ({wd_data[WR_SRC_ENC], wd_data[WR_SRC_DEC]}),
    .o_wd_strb           ({wd_strb[WR_SRC_ENC], wd_strb[WR_SRC_DEC]}),
    .i_wd_ready          ({wd_ready[WR_SRC_ENC], wd_ready[WR_SRC_DEC]}),
    .i_wr_rsp_valid      (wr_rsp_valid),
    .i_wr_rsp            (wr_rsp),
    .o_idle              (copy_idle),
    .o_stat              (copy_stat)
  );

  // clients of later units, whose ready bits are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RD_SRCS-1:0] rd_ready_spare;
  logic [WR_SRCS-1:0] wr_ready_spare;
  logic [WR_SRCS-1:0] wd_ready_spare;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_ready_spare = rd_req_ready;
  assign wr_ready_spare = wr_req_ready;
  assign wd_ready_spare = wd_ready;
  assign err_valid[ERR_LZ4_SRC]    = 1'b0;

  // policy offers
  assign promo_valid      = policy_promo_valid;
  assign promo_page       = policy_promo_page;
  assign demote_valid     = policy_demote_valid;
  assign demote_page      = policy_demote_page;
  assign err[ERR_LZ4_SRC]          = '0;

  // memory port and arbiter
  bic_mem_port u_mem_port (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg),
    .i_rd_req_valid(rd_req_valid),
    .i_rd_req      (rd_req),
    .o_rd_req_ready(rd_req_ready),
    .i_wr_req_valid(wr_req_valid),
    .i_wr_req      (wr_req),
    .o_wr_req_ready(wr_req_ready),
    .i_wd_valid    (wd_valid),
    .i_wd_data     (wd_data),
    .i_wd_strb     (wd_strb),
    .o_wd_ready    (wd_ready),
    .o_rd_valid    (rd_valid),
    .o_rd_info     (rd_info),
    .o_rd_data     (rd_data),
    .o_wr_rsp_valid(wr_rsp_valid),
    .o_wr_rsp      (wr_rsp),
    .o_mem_arvalid (o_mem_arvalid),
    .i_mem_arready (i_mem_arready),
    .o_mem_arid    (o_mem_arid),
    .o_mem_araddr  (o_mem_araddr),
    .o_mem_arlen   (o_mem_arlen),
    .o_mem_arsize  (o_mem_arsize),
    .o_mem_arburst (o_mem_arburst),
    .i_mem_rvalid  (i_mem_rvalid),
    .o_mem_rready  (o_mem_rready),
    .i_mem_rid     (i_mem_rid),
    .i_mem_rdata   (i_mem_rdata),
    .i_mem_rresp   (i_mem_rresp),
    .i_mem_rlast   (i_mem_rlast),
    .o_mem_awvalid (o_mem_awvalid),
    .i_mem_awready (i_mem_awready),
    .o_mem_awid    (o_mem_awid),
    .o_mem_awaddr  (o_mem_awaddr),
    .o_mem_awlen   (o_mem_awlen),
    .o_mem_awsize  (o_mem_awsize),
    .o_mem_awburst (o_mem_awburst),
    .o_mem_wvalid  (o_mem_wvalid),
    .i_mem_wready  (i_mem_wready),
    .o_mem_wdata   (o_mem_wdata),
    .o_mem_wstrb   (o_mem_wstrb),
    .o_mem_wlast   (o_mem_wlast),
    .i_mem_bvalid  (i_mem_bvalid),
    .o_mem_bready  (o_mem_bready),
    .i_mem_bid     (i_mem_bid),
    .i_mem_bresp   (i_mem_bresp),
    .o_idle        (mem_idle),
    .o_stat        (mem_stat)
  );

  // registers, commands, statistics and error log
  bic_csr u_csr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_apb_psel       (i_apb_psel),
    .i_apb_penable    (i_apb_penable),
    .i_apb_pwrite     (i_apb_pwrite),
    .i_apb_paddr      (i_apb_paddr),
    .i_apb_pwdata     (i_apb_pwdata),
    .i_apb_pstrb      (i_apb_pstrb),
    .i_apb_pprot      (i_apb_pprot),
    .o_apb_prdata     (o_apb_prdata),
    .o_apb_pready     (o_apb_pready),
    .o_apb_pslverr    (o_apb_pslverr),
    .o_cfg            (cfg),
    .o_epoch          (epoch),
    .o_meta_init      (meta_init),
    .i_meta_init_done (meta_init_done),
    .o_meta_flush     (meta_flush),
    .i_meta_flush_done(meta_flush_done),
    .o_alloc_init     (alloc_init),
    .i_alloc_init_done(alloc_init_done),
    .o_alloc_flush    (alloc_flush),
    .i_alloc_flush_done(alloc_flush_done),
    .o_wr_req_valid   (wr_req_valid[WR_SRC_INIT]),
    .o_wr_req         (wr_req[WR_SRC_INIT]),
    .i_wr_req_ready   (wr_req_ready[WR_SRC_INIT]),
    .o_wd_valid       (wd_valid[WR_SRC_INIT]),
    .o_wd_data        (wd_data[WR_SRC_INIT]),
    .o_wd_strb        (wd_strb[WR_SRC_INIT]),
    .i_wd_ready       (wd_ready[WR_SRC_INIT]),
    .i_wr_rsp_valid   (wr_rsp_valid),
    .i_wr_rsp         (wr_rsp),
    .i_host_idle      (host_idle),
    .i_mig_idle       (mig_idle && enc_idle && policy_idle && copy_idle),
    .i_mem_idle       (mem_idle),
    .i_meta_idle      (meta_idle),
    .i_alloc_idle     (alloc_idle),
    .i_err_valid      (err_valid),
    .i_err            (err),
    .i_stat           (host_stat | meta_stat | alloc_stat | mig_stat | mem_stat | dec_stat |
                       policy_stat | enc_stat | copy_stat),
    .i_pool_free      (pool_free),
    .i_pool_depth     (pool_depth),
    .i_pool_bump      (pool_bump),
    .i_pool_cached    (pool_cached),
    .o_irq            (o_irq)
  );

endmodule

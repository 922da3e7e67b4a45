module bic_top
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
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
  logic                                dec_credit;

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

  // host port to policy
  logic                                hot_valid;
  logic [PAGE_W-1:0]                   hot_page;
  tier_e                               hot_tier;
  logic [HOT_W-1:0]                    hot_count;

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
  logic                                tier_idle;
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
  logic [STATS-1:0]                    tier_stat;
  logic [STATS-1:0]                    mem_stat;

  // host port and ordering
  bic_host_port #(
    .ID_W       (ID_W),
    .DEC_CREDITS(DEC_HOST_CREDITS)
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
    .o_dec_credit      (dec_credit),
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

  // policy, migration engine, allocator and LZ4 engines
  bic_tier #(
    .DEC_HOST_CREDITS(DEC_HOST_CREDITS)
  ) u_tier (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg),
    .i_epoch           (epoch),
    .i_meta_init       (meta_init),
    .o_host_slot_ok    (mg_host_slot_ok),
    .o_host_slot       (mg_host_slot),
    .i_claim_valid     (mg_claim_valid),
    .i_claim_kind      (mg_claim_kind),
    .i_claim_slot      (mg_claim_slot),
    .i_claim_page      (mg_claim_page),
    .i_claim_entry     (mg_claim_entry),
    .i_claim_block     (mg_claim_block),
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
    .i_dec_job_valid   (dec_host_job_valid),
    .i_dec_job         (dec_host_job),
    .o_dec_job_ready   (dec_host_job_ready),
    .o_dec_line_valid  (dec_line_valid),
    .o_dec_line        (dec_line),
    .o_dec_done_valid  (dec_done_valid),
    .o_dec_done        (dec_done),
    .i_dec_credit      (dec_credit),
    .i_hot_valid       (hot_valid),
    .i_hot_page        (hot_page),
    .i_hot_tier        (hot_tier),
    .i_hot_count       (hot_count),
    .o_scan_active     (policy_scan_active),
    .o_rd_req_valid    (rd_req_valid[RD_SRC_DECP:RD_SRC_ALLOC]),
    .o_rd_req          (rd_req[RD_SRC_DECP:RD_SRC_ALLOC]),
    .i_rd_req_ready    (rd_req_ready[RD_SRC_DECP:RD_SRC_ALLOC]),
    .i_rd_valid        (rd_valid),
    .i_rd_info         (rd_info),
    .i_rd_data         (rd_data),
    .o_wr_req_valid    ({wr_req_valid[WR_SRC_ENC], wr_req_valid[WR_SRC_DEC],
                         wr_req_valid[WR_SRC_MIG], wr_req_valid[WR_SRC_ALLOC]}),
    .o_wr_req          ({wr_req[WR_SRC_ENC], wr_req[WR_SRC_DEC],
                         wr_req[WR_SRC_MIG], wr_req[WR_SRC_ALLOC]}),
    .i_wr_req_ready    ({wr_req_ready[WR_SRC_ENC], wr_req_ready[WR_SRC_DEC],
                         wr_req_ready[WR_SRC_MIG], wr_req_ready[WR_SRC_ALLOC]}),
    .o_wd_valid        ({wd_valid[WR_SRC_ENC], wd_valid[WR_SRC_DEC],
                         wd_valid[WR_SRC_MIG], wd_valid[WR_SRC_ALLOC]}),
    .o_wd_data         ({wd_data[WR_SRC_ENC], wd_data[WR_SRC_DEC],
                         wd_data[WR_SRC_MIG], wd_data[WR_SRC_ALLOC]}),
    .o_wd_strb         ({wd_strb[WR_SRC_ENC], wd_strb[WR_SRC_DEC],
                         wd_strb[WR_SRC_MIG], wd_strb[WR_SRC_ALLOC]}),
    .i_wd_ready        ({wd_ready[WR_SRC_ENC], wd_ready[WR_SRC_DEC],
                         wd_ready[WR_SRC_MIG], wd_ready[WR_SRC_ALLOC]}),
    .i_wr_rsp_valid    (wr_rsp_valid),
    .i_wr_rsp          (wr_rsp),
    .i_alloc_init      (alloc_init),
    .o_alloc_init_done (alloc_init_done),
    .i_alloc_flush     (alloc_flush),
    .o_alloc_flush_done(alloc_flush_done),
    .o_free_count      (pool_free),
    .o_stack_depth     (pool_depth),
    .o_bump            (pool_bump),
    .o_cached          (pool_cached),
    .o_mig_idle        (tier_idle),
    .o_alloc_idle      (alloc_idle),
    .o_mig_err_valid   (err_valid[ERR_MIG_SRC]),
    .o_mig_err         (err[ERR_MIG_SRC]),
    .o_alloc_err_valid (err_valid[ERR_ALLOC_SRC]),
    .o_alloc_err       (err[ERR_ALLOC_SRC]),
    .o_stat            (tier_stat)
  );

  // decoder errors are logged by the host port and the migration engine
  assign err_valid[ERR_LZ4_SRC] = 1'b0;
  assign err[ERR_LZ4_SRC]       = '0;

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
    .i_mig_idle       (tier_idle),
    .i_mem_idle       (mem_idle),
    .i_meta_idle      (meta_idle),
    .i_alloc_idle     (alloc_idle),
    .i_err_valid      (err_valid),
    .i_err            (err),
    .i_stat           (host_stat | meta_stat | tier_stat | mem_stat),
    .i_pool_free      (pool_free),
    .i_pool_depth     (pool_depth),
    .i_pool_bump      (pool_bump),
    .i_pool_cached    (pool_cached),
    .o_irq            (o_irq)
  );

endmodule

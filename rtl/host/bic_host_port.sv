module bic_host_port
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
#(
  parameter int ID_W = 8,
  parameter int DEC_CREDITS = 32
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  cfg_t                         i_cfg,

  // host AXI4 subordinate
  input  logic                         i_host_awvalid,
  output logic                         o_host_awready,
  input  logic [ID_W-1:0]              i_host_awid,
  input  logic [HOST_ADDR_W-1:0]       i_host_awaddr,
  input  logic [AXI_LEN_W-1:0]         i_host_awlen,
  input  logic [AXI_SIZE_W-1:0]        i_host_awsize,
  input  logic [AXI_BURST_W-1:0]       i_host_awburst,
  input  logic                         i_host_wvalid,
  output logic                         o_host_wready,
  input  logic [DATA_W-1:0]            i_host_wdata,
  input  logic [STRB_W-1:0]            i_host_wstrb,
  input  logic                         i_host_wlast,
  output logic                         o_host_bvalid,
  input  logic                         i_host_bready,
  output logic [ID_W-1:0]              o_host_bid,
  output logic [AXI_RESP_W-1:0]        o_host_bresp,
  input  logic                         i_host_arvalid,
  output logic                         o_host_arready,
  input  logic [ID_W-1:0]              i_host_arid,
  input  logic [HOST_ADDR_W-1:0]       i_host_araddr,
  input  logic [AXI_LEN_W-1:0]         i_host_arlen,
  input  logic [AXI_SIZE_W-1:0]        i_host_arsize,
  input  logic [AXI_BURST_W-1:0]       i_host_arburst,
  output logic                         o_host_rvalid,
  input  logic                         i_host_rready,
  output logic [ID_W-1:0]              o_host_rid,
  output logic [DATA_W-1:0]            o_host_rdata,
  output logic [AXI_RESP_W-1:0]        o_host_rresp,
  output logic                         o_host_rlast,

  // memory port, host source
  output logic                         o_rd_req_valid,
  output mem_req_t                     o_rd_req,
  input  logic                         i_rd_req_ready,
  output logic                         o_wr_req_valid,
  output mem_req_t                     o_wr_req,
  input  logic                         i_wr_req_ready,
  output logic                         o_wd_valid,
  output logic [DATA_W-1:0]            o_wd_data,
  output logic [STRB_W-1:0]            o_wd_strb,
  input  logic                         i_wd_ready,
  input  logic                         i_rd_valid,
  input  mem_rd_info_t                 i_rd_info,
  input  logic [DATA_W-1:0]            i_rd_data,
  input  logic                         i_wr_rsp_valid,
  input  mem_wr_rsp_t                  i_wr_rsp,

  // metadata cache
  output logic                         o_mc_req_valid,
  output mc_req_t                      o_mc_req,
  output meta_entry_t                  o_mc_req_entry,
  input  logic                         i_mc_hold,
  input  logic                         i_mc_rsp_valid,
  input  mc_rsp_t                      i_mc_rsp,
  output logic                         o_mc_s3_pin,
  input  logic                         i_mc_fill_valid,
  input  logic [MSHR_W-1:0]            i_mc_fill_mshr,
  input  logic                         i_mc_fill_err,
  input  logic                         i_mc_retry_wake,

  // migration engine
  input  logic                         i_mg_host_slot_ok,
  input  logic [SLOT_W-1:0]            i_mg_host_slot,
  output logic                         o_mg_claim_valid,
  output mig_kind_e                    o_mg_claim_kind,
  output logic [SLOT_W-1:0]            o_mg_claim_slot,
  output logic [1:0]                   o_mg_claim_block,
  output logic [PAGE_W-1:0]            o_mg_claim_page,
  output meta_entry_t                  o_mg_claim_entry,
  input  logic                         i_mg_op_valid,
  input  mig_op_t                      i_mg_op,
  output logic                         o_mg_op_ready,
  output logic                         o_mg_op_rsp_valid,
  output mig_op_rsp_t                  o_mg_op_rsp,
  input  logic [SLOTS-1:0]             i_mg_drain,
  output logic [SLOTS-1:0]             o_mg_quiet,
  output logic [SLOTS-1:0]             o_mg_host_write,
  input  logic                         i_mg_release_valid,
  input  logic [SLOT_W-1:0]            i_mg_release_slot,
  input  logic                         i_mg_release_ok,
  input  err_cause_e                   i_mg_release_cause,

  // decoder host class
  output logic                         o_dec_job_valid,
  output dec_job_t                     o_dec_job,
  input  logic                         i_dec_job_ready,
  input  logic                         i_dec_line_valid,
  input  dec_line_t                    i_dec_line,
  input  logic                         i_dec_done_valid,
  input  dec_done_t                    i_dec_done,
  output logic                         o_dec_credit,

  // hotness of every counted hit
  output logic                         o_hot_valid,
  output logic [PAGE_W-1:0]            o_hot_page,
  output tier_e                        o_hot_tier,
  output logic [HOT_W-1:0]             o_hot_count,

  output logic                         o_idle,
  output logic                         o_axi_err_valid,
  output err_rec_t                     o_axi_err,
  output logic                         o_pipe_err_valid,
  output err_rec_t                     o_pipe_err,
  output logic [STATS-1:0]             o_stat
);

  host_req_t                  iq;
  logic                       iq_valid;
  logic                       iq_ready;
  logic                       cpl_valid;
  logic [TAG_W-1:0]           cpl_tag;
  logic                       cpl_zero;
  logic [AXI_RESP_W-1:0]      cpl_resp;
  logic                       wgrant_valid;
  logic [TAG_W-1:0]           wgrant_tag;
  logic                       next_write_valid;
  logic [TAG_W-1:0]           next_write_tag;
  logic                       axi_idle;
  logic                       pipe_idle;
  logic [STATS-1:0]           axi_stat;
  logic [STATS-1:0]           pipe_stat;
  logic [TAG_W-1:0]           pipe_id_tag;
  logic [ID_W-1:0]            pipe_id;
  logic                       cold_idle;
  logic                       cold_valid;
  logic [RTAG_W-1:0]          cold_tag;
  logic [LINE_W-1:0]          cold_line_lo;
  logic [LINE_W-1:0]          cold_line_hi;
  logic [PTR_W-1:0]           cold_loc;
  logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] cold_len;
  logic                       space_valid;
  logic [RTAG_W-1:0]          space_tag;
  logic                       space_ready;
  logic                       cold_done_valid;
  logic [RTAG_W-1:0]          cold_done_tag;
  logic                       cold_done_err;
  err_cause_e                 cold_done_cause;
  logic                       cold_beat_valid;
  mem_rd_info_t               cold_beat_info;
  logic [DATA_W-1:0]          cold_beat_data;
  logic                       host_beat;
  logic                       front_rd_valid;
  mem_rd_info_t               front_rd_info;
  logic [DATA_W-1:0]          front_rd_data;

  // decoded lines fill the read buffer in cycles without a host memory beat
  assign host_beat      = i_rd_valid && i_rd_info.src == SRC_W'(RD_SRC_HOST);
  assign front_rd_valid = i_rd_valid || cold_beat_valid;
  assign front_rd_info  = cold_beat_valid ? cold_beat_info : i_rd_info;
  assign front_rd_data  = cold_beat_valid ? cold_beat_data : i_rd_data;

  // axi front end
  bic_host_axi #(
    .ID_W(ID_W)
  ) u_axi (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_host_awvalid(i_host_awvalid),
    .o_host_awready(o_host_awready),
    .i_host_awid   (i_host_awid),
    .i_host_awaddr (i_host_awaddr),
    .i_host_awlen  (i_host_awlen),
    .i_host_awsize (i_host_awsize),
    .i_host_awburst(i_host_awburst),
    .i_host_wvalid (i_host_wvalid),
    .o_host_wready (o_host_wready),
    .i_host_wdata  (i_host_wdata),
    .i_host_wstrb  (i_host_wstrb),
    .i_host_wlast  (i_host_wlast),
    .o_host_bvalid (o_host_bvalid),
    .i_host_bready (i_host_bready),
    .o_host_bid    (o_host_bid),
    .o_host_bresp  (o_host_bresp),
    .i_host_arvalid(i_host_arvalid),
    .o_host_arready(o_host_arready),
    .i_host_arid   (i_host_arid),
    .i_host_araddr (i_host_araddr),
    .i_host_arlen  (i_host_arlen),
    .i_host_arsize (i_host_arsize),
    .i_host_arburst(i_host_arburst),
    .o_host_rvalid (o_host_rvalid),
    .i_host_rready (i_host_rready),
    .o_host_rid    (o_host_rid),
    .o_host_rdata  (o_host_rdata),
    .o_host_rresp  (o_host_rresp),
    .o_host_rlast  (o_host_rlast),
    .i_id_tag      (pipe_id_tag),
    .o_id_of_tag   (pipe_id),
    .o_iq_valid    (iq_valid),
    .o_iq          (iq),
    .i_iq_ready    (iq_ready),
    .i_cpl_valid   (cpl_valid),
    .i_cpl_tag     (cpl_tag),
    .i_cpl_zero    (cpl_zero),
    .i_cpl_resp    (cpl_resp),
    .i_cold_valid  (cold_valid),
    .i_cold_tag    (cold_tag),
    .i_space_valid (space_valid),
    .i_space_tag   (space_tag),
    .o_space_ready (space_ready),
    .i_wgrant_valid(wgrant_valid),
    .i_wgrant_tag  (wgrant_tag),
    .i_next_write_valid(next_write_valid),
    .i_next_write_tag  (next_write_tag),
    .o_wd_valid    (o_wd_valid),
    .o_wd_data     (o_wd_data),
    .o_wd_strb     (o_wd_strb),
    .i_wd_ready    (i_wd_ready),
    .i_rd_valid    (front_rd_valid),
    .i_rd_info     (front_rd_info),
    .i_rd_data     (front_rd_data),
    .i_wr_rsp_valid(i_wr_rsp_valid),
    .i_wr_rsp      (i_wr_rsp),
    .o_idle        (axi_idle),
    .o_err_valid   (o_axi_err_valid),
    .o_err         (o_axi_err),
    .o_stat        (axi_stat)
  );

  // request pipeline and hazard table
  bic_host_pipe #(
    .ID_W(ID_W)
  ) u_pipe (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (i_cfg),
    .i_iq_valid        (iq_valid),
    .i_iq              (iq),
    .o_iq_ready        (iq_ready),
    .o_cpl_valid       (cpl_valid),
    .o_cpl_tag         (cpl_tag),
    .o_cpl_zero        (cpl_zero),
    .o_cpl_resp        (cpl_resp),
    .o_wgrant_valid    (wgrant_valid),
    .o_wgrant_tag      (wgrant_tag),
    .o_next_write_valid(next_write_valid),
    .o_next_write_tag  (next_write_tag),
    .o_rd_req_valid    (o_rd_req_valid),
    .o_rd_req          (o_rd_req),
    .i_rd_req_ready    (i_rd_req_ready),
    .o_wr_req_valid    (o_wr_req_valid),
    .o_wr_req          (o_wr_req),
    .i_wr_req_ready    (i_wr_req_ready),
    .i_rd_valid        (i_rd_valid),
    .i_rd_info         (i_rd_info),
    .i_wr_rsp_valid    (i_wr_rsp_valid),
    .i_wr_rsp          (i_wr_rsp),
    .o_mc_req_valid    (o_mc_req_valid),
    .o_mc_req          (o_mc_req),
    .o_mc_req_entry    (o_mc_req_entry),
    .i_mc_hold         (i_mc_hold),
    .i_mc_rsp_valid    (i_mc_rsp_valid),
    .i_mc_rsp          (i_mc_rsp),
    .o_mc_s3_pin       (o_mc_s3_pin),
    .i_mc_fill_valid   (i_mc_fill_valid),
    .i_mc_fill_mshr    (i_mc_fill_mshr),
    .i_mc_fill_err     (i_mc_fill_err),
    .i_mc_retry_wake   (i_mc_retry_wake),
    .i_mg_host_slot_ok (i_mg_host_slot_ok),
    .i_mg_host_slot    (i_mg_host_slot),
    .o_mg_claim_valid  (o_mg_claim_valid),
    .o_mg_claim_kind   (o_mg_claim_kind),
    .o_mg_claim_slot   (o_mg_claim_slot),
    .o_mg_claim_block  (o_mg_claim_block),
    .o_mg_claim_page   (o_mg_claim_page),
    .o_mg_claim_entry  (o_mg_claim_entry),
    .i_mg_op_valid     (i_mg_op_valid),
    .i_mg_op           (i_mg_op),
    .o_mg_op_ready     (o_mg_op_ready),
    .o_mg_op_rsp_valid (o_mg_op_rsp_valid),
    .o_mg_op_rsp       (o_mg_op_rsp),
    .i_mg_drain        (i_mg_drain),
    .o_mg_quiet        (o_mg_quiet),
    .o_mg_host_write   (o_mg_host_write),
    .i_mg_release_valid(i_mg_release_valid),
    .i_mg_release_slot (i_mg_release_slot),
    .i_mg_release_ok   (i_mg_release_ok),
    .i_mg_release_cause(i_mg_release_cause),
    .o_cold_valid      (cold_valid),
    .o_cold_tag        (cold_tag),
    .o_cold_line_lo    (cold_line_lo),
    .o_cold_line_hi    (cold_line_hi),
    .o_cold_loc        (cold_loc),
    .o_cold_len        (cold_len),
    .i_cold_done_valid (cold_done_valid),
    .i_cold_done_tag   (cold_done_tag),
    .i_cold_done_err   (cold_done_err),
    .i_cold_done_cause (cold_done_cause),
    .o_hot_valid       (o_hot_valid),
    .o_hot_page        (o_hot_page),
    .o_hot_tier        (o_hot_tier),
    .o_hot_count       (o_hot_count),
    .o_id_tag          (pipe_id_tag),
    .i_id              (pipe_id),
    .o_idle            (pipe_idle),
    .o_err_valid       (o_pipe_err_valid),
    .o_err             (o_pipe_err),
    .o_stat            (pipe_stat)
  );

  // cold reads: decoder jobs and line intake
  bic_host_cold #(
    .LINE_CREDITS(DEC_CREDITS)
  ) u_cold (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_req_valid  (cold_valid),
    .i_req_tag    (cold_tag),
    .i_req_line_lo(cold_line_lo),
    .i_req_line_hi(cold_line_hi),
    .i_req_loc    (cold_loc),
    .i_req_len    (cold_len),
    .o_job_valid  (o_dec_job_valid),
    .o_job        (o_dec_job),
    .i_job_ready  (i_dec_job_ready),
    .i_line_valid (i_dec_line_valid),
    .i_line       (i_dec_line),
    .i_done_valid (i_dec_done_valid),
    .i_done       (i_dec_done),
    .o_credit     (o_dec_credit),
    .o_space_valid(space_valid),
    .o_space_tag  (space_tag),
    .i_space_ready(space_ready),
    .i_port_busy  (host_beat),
    .o_beat_valid (cold_beat_valid),
    .o_beat_info  (cold_beat_info),
    .o_beat_data  (cold_beat_data),
    .o_done_valid (cold_done_valid),
    .o_done_tag   (cold_done_tag),
    .o_done_err   (cold_done_err),
    .o_done_cause (cold_done_cause),
    .o_idle       (cold_idle)
  );

  assign o_idle = axi_idle & pipe_idle & cold_idle;
  assign o_stat = axi_stat | pipe_stat;

endmodule

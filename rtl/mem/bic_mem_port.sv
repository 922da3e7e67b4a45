module bic_mem_port
  import bic_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the bandwidth cap fields are used here
    input  cfg_t                                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [    RD_SRCS-1:0]             i_rd_req_valid,
    input  mem_req_t     [    RD_SRCS-1:0]             i_rd_req,
    output logic         [    RD_SRCS-1:0]             o_rd_req_ready,
    input  logic         [    WR_SRCS-1:0]             i_wr_req_valid,
    input  mem_req_t     [    WR_SRCS-1:0]             i_wr_req,
    output logic         [    WR_SRCS-1:0]             o_wr_req_ready,
    input  logic         [    WR_SRCS-1:0]             i_wd_valid,
    input  logic         [    WR_SRCS-1:0][DATA_W-1:0] i_wd_data,
    input  logic         [    WR_SRCS-1:0][STRB_W-1:0] i_wd_strb,
    output logic         [    WR_SRCS-1:0]             o_wd_ready,
    output logic                                       o_rd_valid,
    output mem_rd_info_t                               o_rd_info,
    output logic         [     DATA_W-1:0]             o_rd_data,
    output logic                                       o_wr_rsp_valid,
    output mem_wr_rsp_t                                o_wr_rsp,
    output logic                                       o_mem_arvalid,
    input  logic                                       i_mem_arready,
    output logic         [   MEM_ID_W-1:0]             o_mem_arid,
    output logic         [ MEM_ADDR_W-1:0]             o_mem_araddr,
    output logic         [  AXI_LEN_W-1:0]             o_mem_arlen,
    output logic         [ AXI_SIZE_W-1:0]             o_mem_arsize,
    output logic         [AXI_BURST_W-1:0]             o_mem_arburst,
    input  logic                                       i_mem_rvalid,
    output logic                                       o_mem_rready,
    input  logic         [   MEM_ID_W-1:0]             i_mem_rid,
    input  logic         [     DATA_W-1:0]             i_mem_rdata,
    input  logic         [ AXI_RESP_W-1:0]             i_mem_rresp,
    input  logic                                       i_mem_rlast,
    output logic                                       o_mem_awvalid,
    input  logic                                       i_mem_awready,
    output logic         [   MEM_ID_W-1:0]             o_mem_awid,
    output logic         [ MEM_ADDR_W-1:0]             o_mem_awaddr,
    output logic         [  AXI_LEN_W-1:0]             o_mem_awlen,
    output logic         [ AXI_SIZE_W-1:0]             o_mem_awsize,
    output logic         [AXI_BURST_W-1:0]             o_mem_awburst,
    output logic                                       o_mem_wvalid,
    input  logic                                       i_mem_wready,
    output logic         [     DATA_W-1:0]             o_mem_wdata,
    output logic         [     STRB_W-1:0]             o_mem_wstrb,
    output logic                                       o_mem_wlast,
    input  logic                                       i_mem_bvalid,
    output logic                                       o_mem_bready,
    input  logic         [   MEM_ID_W-1:0]             i_mem_bid,
    input  logic         [ AXI_RESP_W-1:0]             i_mem_bresp,
    output logic                                       o_idle,
    output logic         [      STATS-1:0]             o_stat
);

  // the bucket holds two full bursts
  localparam int BUCKET_MAX = 2 * LINES_PER_PAGE;
  localparam int TOKEN_W = $clog2(BUCKET_MAX + 1);
  localparam int PENDING_W = 16;

  logic [  TOKEN_W-1:0] tokens;
  logic                 rd_turn;
  logic                 wr_turn;
  logic                 rd_take;
  logic [AXI_LEN_W-1:0] rd_take_len;
  logic                 wr_take;
  logic [AXI_LEN_W-1:0] wr_take_len;
  logic                 rd_mig_beat;
  logic                 wr_mig_beat;
  logic                 rd_idle;
  logic                 wr_idle;
  logic [PENDING_W-1:0] mig_pending_r;
  logic [PENDING_W-1:0] mig_pending_nxt;
  logic                 uncapped;

  bic_mem_cap #(
      .TOKEN_W   (TOKEN_W),
      .BUCKET_MAX(BUCKET_MAX)
  ) u_cap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cap_beats   (i_cfg.cap_beats),
      .i_cap_interval(i_cfg.cap_interval),
      .i_rd_take     (rd_take),
      .i_rd_len      (rd_take_len),
      .i_wr_take     (wr_take),
      .i_wr_len      (wr_take_len),
      .o_tokens      (tokens),
      .o_rd_turn     (rd_turn),
      .o_wr_turn     (wr_turn)
  );

  bic_mem_rd #(
      .TOKEN_W(TOKEN_W)
  ) u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_rd_req_valid),
      .i_req        (i_rd_req),
      .o_req_ready  (o_rd_req_ready),
      .i_tokens     (tokens),
      .i_token_turn (rd_turn),
      .i_unlimited  (uncapped),
      .o_take_tokens(rd_take),
      .o_take_len   (rd_take_len),
      .o_mem_arvalid(o_mem_arvalid),
      .i_mem_arready(i_mem_arready),
      .o_mem_arid   (o_mem_arid),
      .o_mem_araddr (o_mem_araddr),
      .o_mem_arlen  (o_mem_arlen),
      .o_mem_arsize (o_mem_arsize),
      .o_mem_arburst(o_mem_arburst),
      .i_mem_rvalid (i_mem_rvalid),
      .o_mem_rready (o_mem_rready),
      .i_mem_rid    (i_mem_rid),
      .i_mem_rdata  (i_mem_rdata),
      .i_mem_rresp  (i_mem_rresp),
      .i_mem_rlast  (i_mem_rlast),
      .o_rd_valid   (o_rd_valid),
      .o_rd_info    (o_rd_info),
      .o_rd_data    (o_rd_data),
      .o_mig_beat   (rd_mig_beat),
      .o_idle       (rd_idle)
  );

  bic_mem_wr #(
      .TOKEN_W(TOKEN_W)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_wr_req_valid),
      .i_req         (i_wr_req),
      .o_req_ready   (o_wr_req_ready),
      .i_wd_valid    (i_wd_valid),
      .i_wd_data     (i_wd_data),
      .i_wd_strb     (i_wd_strb),
      .o_wd_ready    (o_wd_ready),
      .i_tokens      (tokens),
      .i_token_turn  (wr_turn),
      .i_unlimited   (uncapped),
      .o_take_tokens (wr_take),
      .o_take_len    (wr_take_len),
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
      .o_wr_rsp_valid(o_wr_rsp_valid),
      .o_wr_rsp      (o_wr_rsp),
      .o_mig_beat    (wr_mig_beat),
      .o_idle        (wr_idle)
  );

  // migration beats moved on R and W, reported one per cycle. The count saturates, so the
  // statistic is exact while the two channels together average at most one migration beat
  // per cycle, which a single DRAM channel cannot exceed for long.
  always_comb begin
    mig_pending_nxt = mig_pending_r;
    if (mig_pending_r != '0) begin
      mig_pending_nxt = mig_pending_nxt - 1'b1;
    end
    if (mig_pending_nxt <= PENDING_W'({PENDING_W{1'b1}} - 2)) begin
      mig_pending_nxt = mig_pending_nxt + PENDING_W'(rd_mig_beat) + PENDING_W'(wr_mig_beat);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mig_pending_r <= '0;
    end else begin
      mig_pending_r <= mig_pending_nxt;
    end
  end

  always_comb begin
    o_stat = '0;
    o_stat[STAT_MIG_BEATS] = mig_pending_r != '0;
  end

  assign o_idle = rd_idle && wr_idle;

  // No policy migration is admitted while the cap is zero, so the migration traffic still in
  // flight is let through without tokens and its slots and pins are released.
  assign uncapped = i_cfg.cap_unlimited || (i_cfg.cap_beats == '0);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_take && wr_take))
  else $error("bic_mem_port: both channels took tokens in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_mem_rready && $past(
      !i_rst_n
  )) && !(o_mem_bready && $past(
      !i_rst_n
  )))
  else $error("bic_mem_port: response ready in the first cycle after reset");
`endif

endmodule

module bic_host_axi
  import bic_pkg::*;
#(
    parameter int ID_W = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  cfg_t                           i_cfg,
    input  logic                           i_host_awvalid,
    output logic                           o_host_awready,
    input  logic         [       ID_W-1:0] i_host_awid,
    input  logic         [HOST_ADDR_W-1:0] i_host_awaddr,
    input  logic         [  AXI_LEN_W-1:0] i_host_awlen,
    input  logic         [ AXI_SIZE_W-1:0] i_host_awsize,
    input  logic         [AXI_BURST_W-1:0] i_host_awburst,
    input  logic                           i_host_wvalid,
    output logic                           o_host_wready,
    input  logic         [     DATA_W-1:0] i_host_wdata,
    input  logic         [     STRB_W-1:0] i_host_wstrb,
    input  logic                           i_host_wlast,
    output logic                           o_host_bvalid,
    input  logic                           i_host_bready,
    output logic         [       ID_W-1:0] o_host_bid,
    output logic         [ AXI_RESP_W-1:0] o_host_bresp,
    input  logic                           i_host_arvalid,
    output logic                           o_host_arready,
    input  logic         [       ID_W-1:0] i_host_arid,
    input  logic         [HOST_ADDR_W-1:0] i_host_araddr,
    input  logic         [  AXI_LEN_W-1:0] i_host_arlen,
    input  logic         [ AXI_SIZE_W-1:0] i_host_arsize,
    input  logic         [AXI_BURST_W-1:0] i_host_arburst,
    output logic                           o_host_rvalid,
    input  logic                           i_host_rready,
    output logic         [       ID_W-1:0] o_host_rid,
    output logic         [     DATA_W-1:0] o_host_rdata,
    output logic         [ AXI_RESP_W-1:0] o_host_rresp,
    output logic                           o_host_rlast,
    input  logic         [      TAG_W-1:0] i_id_tag,
    output logic         [       ID_W-1:0] o_id_of_tag,
    output logic                           o_iq_valid,
    output host_req_t                      o_iq,
    input  logic                           i_iq_ready,
    input  logic                           i_cpl_valid,
    input  logic         [      TAG_W-1:0] i_cpl_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // every completion without data returns zeros, so the flag is only checked
    input  logic                           i_cpl_zero,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [ AXI_RESP_W-1:0] i_cpl_resp,
    input  logic                           i_wgrant_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the direction bit of a write grant is always set
    input  logic         [      TAG_W-1:0] i_wgrant_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_wd_valid,
    output logic         [     DATA_W-1:0] o_wd_data,
    output logic         [     STRB_W-1:0] o_wd_strb,
    input  logic                           i_wd_ready,
    input  logic                           i_rd_valid,
    input  mem_rd_info_t                   i_rd_info,
    input  logic         [     DATA_W-1:0] i_rd_data,
    input  logic                           i_wr_rsp_valid,
    input  mem_wr_rsp_t                    i_wr_rsp,
    output logic                           o_idle,
    output logic                           o_err_valid,
    output err_rec_t                       o_err,
    output logic         [      STATS-1:0] o_stat
);

  localparam int CLASS_W = $clog2(LINE_W + 1);
  localparam int INTAKE_DEPTH = 8;
  localparam int ERR_DEPTH = 4;

  logic      live_r;
  logic      live;
  logic      room;
  logic      intake_room;
  logic      intake_empty;
  logic      err_room;
  logic      err_empty;
  logic      rd_idle;
  logic      wr_idle;

  logic      rd_acc_valid;
  host_req_t rd_acc_req;
  logic      rd_acc_reject;
  err_rec_t  rd_acc_err;
  logic      wr_acc_valid;
  host_req_t wr_acc_req;
  logic      wr_acc_reject;
  err_rec_t  wr_acc_err;

  logic      rd_cpl_valid;
  logic      wr_cpl_valid;
  logic      rd_valid;
  logic      wr_rsp_valid;

  // nothing is accepted in the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign live         = i_rst_n && live_r;
  assign room         = intake_room && err_room;

  // steering by direction and source
  assign rd_cpl_valid = i_cpl_valid && !i_cpl_tag[TAG_W-1];
  assign wr_cpl_valid = i_cpl_valid && i_cpl_tag[TAG_W-1];
  assign rd_valid     = i_rd_valid && (i_rd_info.src == SRC_W'(RD_SRC_HOST));
  assign wr_rsp_valid = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_HOST));

  // host id of a tag, for error records of the pipeline
  logic [ID_W-1:0] rd_id_of_tag;
  logic [ID_W-1:0] wr_id_of_tag;

  assign o_id_of_tag = i_id_tag[TAG_W-1] ? wr_id_of_tag : rd_id_of_tag;

  bic_host_axi_wr #(
      .ID_W   (ID_W),
      .CLASS_W(CLASS_W)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_live        (live),
      .i_room        (room),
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
      .o_acc_valid   (wr_acc_valid),
      .o_acc_req     (wr_acc_req),
      .o_acc_reject  (wr_acc_reject),
      .o_acc_err     (wr_acc_err),
      .i_cpl_valid   (wr_cpl_valid),
      .i_cpl_tag     (i_cpl_tag[WTAG_W-1:0]),
      .i_cpl_resp    (i_cpl_resp),
      .i_wgrant_valid(i_wgrant_valid),
      .i_wgrant_tag  (i_wgrant_tag[WTAG_W-1:0]),
      .o_wd_valid    (o_wd_valid),
      .o_wd_data     (o_wd_data),
      .o_wd_strb     (o_wd_strb),
      .i_wd_ready    (i_wd_ready),
      .i_rsp_valid   (wr_rsp_valid),
      .i_rsp_tag     (i_wr_rsp.ctx[WTAG_W-1:0]),
      .i_rsp_err     (i_wr_rsp.err),
      .i_id_tag      (i_id_tag[WTAG_W-1:0]),
      .o_id_of_tag   (wr_id_of_tag),
      .o_idle        (wr_idle)
  );

  bic_host_axi_rd #(
      .ID_W   (ID_W),
      .CLASS_W(CLASS_W)
  ) u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_live        (live),
      .i_room        (room),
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
      .o_acc_valid   (rd_acc_valid),
      .o_acc_req     (rd_acc_req),
      .o_acc_reject  (rd_acc_reject),
      .o_acc_err     (rd_acc_err),
      .i_cpl_valid   (rd_cpl_valid),
      .i_cpl_tag     (i_cpl_tag[RTAG_W-1:0]),
      .i_cpl_resp    (i_cpl_resp),
      .i_rd_valid    (rd_valid),
      .i_rd_info     (i_rd_info),
      .i_rd_data     (i_rd_data),
      .i_id_tag      (i_id_tag[RTAG_W-1:0]),
      .o_id_of_tag   (rd_id_of_tag),
      .o_idle        (rd_idle)
  );

  // intake queue, a write goes ahead of a read accepted in the same cycle
  bic_host_axi_queue #(
      .WIDTH ($bits(host_req_t)),
      .DEPTH (INTAKE_DEPTH),
      .BYPASS(1'b1)
  ) u_intake (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_first_valid (wr_acc_valid && !wr_acc_reject),
      .i_first_data  (wr_acc_req),
      .i_second_valid(rd_acc_valid && !rd_acc_reject),
      .i_second_data (rd_acc_req),
      .o_room        (intake_room),
      .o_valid       (o_iq_valid),
      .o_data        (o_iq),
      .i_ready       (i_iq_ready),
      .o_empty       (intake_empty)
  );

  // error records of rejected requests
  bic_host_axi_queue #(
      .WIDTH ($bits(err_rec_t)),
      .DEPTH (ERR_DEPTH),
      .BYPASS(1'b0)
  ) u_err (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_first_valid (wr_acc_valid && wr_acc_reject),
      .i_first_data  (wr_acc_err),
      .i_second_valid(rd_acc_valid && rd_acc_reject),
      .i_second_data (rd_acc_err),
      .o_room        (err_room),
      .o_valid       (o_err_valid),
      .o_data        (o_err),
      .i_ready       (1'b1),
      .o_empty       (err_empty)
  );

  always_comb begin
    o_stat = '0;
    o_stat[STAT_HOST_ERR] = o_err_valid;
  end

  assign o_idle = rd_idle && wr_idle && intake_empty && err_empty;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) !i_rst_n |->
      !o_host_awready && !o_host_wready && !o_host_arready)
  else $error("bic_host_axi: ready asserted in reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_rst_n
  ) |-> !o_host_awready && !o_host_wready && !o_host_arready)
  else $error("bic_host_axi: ready asserted in the first cycle after reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wgrant_valid |-> i_wgrant_tag[TAG_W-1])
  else $error("bic_host_axi: write grant for a read tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid && i_cpl_zero |->
      !i_cpl_tag[TAG_W-1] && i_cpl_resp == AXI_RESP_OKAY)
  else $error("bic_host_axi: zero completion that is not an OKAY read");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iq_valid && !i_iq_ready |=>
      o_iq_valid && $stable(
      o_iq
  ))
  else $error("bic_host_axi: intake head changed while stalled");
`endif

endmodule

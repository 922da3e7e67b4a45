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
    input  logic                           i_cold_valid,
    input  logic         [     RTAG_W-1:0] i_cold_tag,
    input  logic                           i_space_valid,
    input  logic         [     RTAG_W-1:0] i_space_tag,
    output logic                           o_space_ready,
    input  logic                           i_wgrant_valid,
    input  logic                           i_next_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the direction bit of a write tag is always set
    input  logic         [      TAG_W-1:0] i_wgrant_tag,
    input  logic         [      TAG_W-1:0] i_next_write_tag,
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

  localparam int INTAKE_DEPTH = 8;
  localparam int ERR_DEPTH = 4;
  // a read tag is freed once its last beat is in the R queue, so up to four more reads
  // can be unanswered at the port than there are tags
  localparam int OPEN_READS = READ_TAGS + 4;
  localparam int OPEN_W = $clog2(OPEN_READS + 1);

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic [HOST_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   enable;
  } ar_t;

  logic                   live_r;
  logic                   room;
  logic                   intake_room;
  logic                   intake_empty;
  logic                   err_room;
  logic                   err_empty;
  logic                   rd_idle;
  logic                   wr_idle;

  logic                   rd_acc_valid;
  host_req_t              rd_acc_req;
  logic                   rd_acc_reject;
  err_rec_t               rd_acc_err;
  logic                   wr_acc_valid;
  host_req_t              wr_acc_req;
  logic                   wr_acc_reject;
  err_rec_t               wr_acc_err;

  logic                   rd_cpl_valid;
  logic                   wr_cpl_valid;
  logic                   rd_valid;
  logic                   wr_rsp_valid;

  // read ingress
  logic                   ar_ready_r;
  logic                   ar_held_r;
  ar_t                    ar_held_data_r;
  logic                   ar_take;
  logic                   ar_valid;
  ar_t                    ar_in;
  ar_t                    ar;
  logic                   rd_arready;
  logic                   ar_held_nxt;
  logic                   ar_held_young_r;
  logic                   ar_after_write;
  logic                   ar_wait;
  logic                   wr_last_waiting;
  logic                   wr_read_conflict;
  logic      [OPEN_W-1:0] open_reads_r;
  logic      [OPEN_W-1:0] open_reads_nxt;
  cfg_t                   rd_cfg;
  logic                   wr_defer_next;

  // nothing is accepted in the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign room           = intake_room && err_room;

  // AR READY comes from a flop. A request that the read half cannot take at once waits in
  // the held register with ENABLE as sampled at its handshake. A later write to its page is
  // deferred by the write half until the read has gone in, and AR stays closed while a write
  // is deferred, so acceptance order is kept both ways.
  assign ar_in.id       = i_host_arid;
  assign ar_in.addr     = i_host_araddr;
  assign ar_in.len      = i_host_arlen;
  assign ar_in.size     = i_host_arsize;
  assign ar_in.burst    = i_host_arburst;
  assign ar_in.enable   = i_cfg.enable;

  assign o_host_arready = ar_ready_r;
  assign ar_take        = i_host_arvalid && ar_ready_r;
  assign ar_valid       = ar_held_r || ar_take;
  assign ar             = ar_held_r ? ar_held_data_r : ar_in;
  assign ar_held_nxt    = ar_valid && (!rd_arready || ar_wait);

  // A read taken while the last W beat of a write waits is younger than that write, and the
  // write is not deferred for it. Only a read of the same page, or any read while the write
  // is to be rejected, is held until the beat is taken. Other reads go in at once.
  assign ar_after_write = wr_last_waiting && (!ar_held_r || ar_held_young_r);
  assign ar_wait        = ar_after_write && wr_read_conflict;

  always_comb begin
    rd_cfg = i_cfg;
    rd_cfg.enable = ar.enable;
  end

  always_comb begin
    open_reads_nxt = open_reads_r;
    if (ar_take) begin
      open_reads_nxt = open_reads_nxt + 1'b1;
    end
    if (o_host_rvalid && i_host_rready && o_host_rlast) begin
      open_reads_nxt = open_reads_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready_r      <= 1'b0;
      ar_held_r       <= 1'b0;
      ar_held_young_r <= 1'b0;
      open_reads_r    <= '0;
    end else begin
      ar_ready_r      <= !ar_held_nxt && !wr_defer_next && (32'(open_reads_nxt) < OPEN_READS);
      ar_held_r       <= ar_held_nxt;
      ar_held_young_r <= ar_held_nxt && ar_after_write;
      open_reads_r    <= open_reads_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ar_held_r) begin
      ar_held_data_r <= ar_in;
    end
  end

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
      .ID_W(ID_W)
  ) u_wr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_live            (live_r),
      .i_room            (room),
      .i_hold_valid      (ar_held_r && !ar_held_young_r),
      .i_hold_page       (ar_held_data_r.addr[HOST_ADDR_W-1:PAGE_OFS_W]),
      .i_read_page       (ar.addr[HOST_ADDR_W-1:PAGE_OFS_W]),
      .o_defer_next      (wr_defer_next),
      .o_last_waiting    (wr_last_waiting),
      .o_read_conflict   (wr_read_conflict),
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
      .o_acc_valid       (wr_acc_valid),
      .o_acc_req         (wr_acc_req),
      .o_acc_reject      (wr_acc_reject),
      .o_acc_err         (wr_acc_err),
      .i_cpl_valid       (wr_cpl_valid),
      .i_cpl_tag         (i_cpl_tag[WTAG_W-1:0]),
      .i_cpl_resp        (i_cpl_resp),
      .i_wgrant_valid    (i_wgrant_valid),
      .i_wgrant_tag      (i_wgrant_tag[WTAG_W-1:0]),
      .i_next_write_valid(i_next_write_valid),
      .i_next_write_tag  (i_next_write_tag[WTAG_W-1:0]),
      .o_wd_valid        (o_wd_valid),
      .o_wd_data         (o_wd_data),
      .o_wd_strb         (o_wd_strb),
      .i_wd_ready        (i_wd_ready),
      .i_rsp_valid       (wr_rsp_valid),
      .i_rsp_tag         (i_wr_rsp.ctx[WTAG_W-1:0]),
      .i_rsp_err         (i_wr_rsp.err),
      .i_id_tag          (i_id_tag[WTAG_W-1:0]),
      .o_id_of_tag       (wr_id_of_tag),
      .o_idle            (wr_idle)
  );

  bic_host_axi_rd #(
      .ID_W(ID_W)
  ) u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (rd_cfg),
      .i_live        (live_r),
      .i_room        (room),
      .i_host_arvalid(ar_valid && !ar_wait),
      .o_host_arready(rd_arready),
      .i_host_arid   (ar.id),
      .i_host_araddr (ar.addr),
      .i_host_arlen  (ar.len),
      .i_host_arsize (ar.size),
      .i_host_arburst(ar.burst),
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
      .i_cold_valid  (i_cold_valid),
      .i_cold_tag    (i_cold_tag),
      .i_space_valid (i_space_valid),
      .i_space_tag   (i_space_tag),
      .o_space_ready (o_space_ready),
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

  assign o_idle = rd_idle && wr_idle && intake_empty && err_empty && !ar_held_r;

`ifndef SYNTHESIS
  // the READY flops clear at a reset edge and stay low for the cycle after reset
  assert property (@(posedge i_clk) !i_rst_n |=> !o_host_awready && !o_host_wready && !o_host_arready)
  else $error("bic_host_axi: ready asserted in reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_held_r |-> !o_host_arready)
  else $error("bic_host_axi: AR ready while a request is held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_reads_r) <= OPEN_READS)
  else $error("bic_host_axi: more reads open than tags and the R queue allow");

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

  // a read goes past a write whose last beat waits, and a read of its page waits for it
  read_passes_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_acc_valid && ar_after_write);

  read_waits_for_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && ar_wait && !wr_acc_reject);
`endif

endmodule

module bic_mem_wr
  import bic_pkg::*;
#(
    parameter int TOKEN_W = 8
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [    WR_SRCS-1:0]             i_req_valid,
    input  mem_req_t    [    WR_SRCS-1:0]             i_req,
    output logic        [    WR_SRCS-1:0]             o_req_ready,
    input  logic        [    WR_SRCS-1:0]             i_wd_valid,
    input  logic        [    WR_SRCS-1:0][DATA_W-1:0] i_wd_data,
    input  logic        [    WR_SRCS-1:0][STRB_W-1:0] i_wd_strb,
    output logic        [    WR_SRCS-1:0]             o_wd_ready,
    input  logic        [    TOKEN_W-1:0]             i_tokens,
    input  logic                                      i_token_turn,
    input  logic                                      i_unlimited,
    output logic                                      o_take_tokens,
    output logic        [  AXI_LEN_W-1:0]             o_take_len,
    output logic                                      o_mem_awvalid,
    input  logic                                      i_mem_awready,
    output logic        [   MEM_ID_W-1:0]             o_mem_awid,
    output logic        [ MEM_ADDR_W-1:0]             o_mem_awaddr,
    output logic        [  AXI_LEN_W-1:0]             o_mem_awlen,
    output logic        [ AXI_SIZE_W-1:0]             o_mem_awsize,
    output logic        [AXI_BURST_W-1:0]             o_mem_awburst,
    output logic                                      o_mem_wvalid,
    input  logic                                      i_mem_wready,
    output logic        [     DATA_W-1:0]             o_mem_wdata,
    output logic        [     STRB_W-1:0]             o_mem_wstrb,
    output logic                                      o_mem_wlast,
    input  logic                                      i_mem_bvalid,
    output logic                                      o_mem_bready,
    input  logic        [   MEM_ID_W-1:0]             i_mem_bid,
    input  logic        [ AXI_RESP_W-1:0]             i_mem_bresp,
    output logic                                      o_wr_rsp_valid,
    output mem_wr_rsp_t                               o_wr_rsp,
    output logic                                      o_mig_beat,
    output logic                                      o_idle
);

  localparam int SRC_INDEX_W = $clog2(WR_SRCS);
  localparam int W_W = DATA_W + STRB_W + 1;
  localparam int WQ_W = SRC_W + LINE_W + 1;

  // one entry per burst on AW, in AW order, telling the W mux whose beats come next
  typedef struct packed {
    logic [SRC_W-1:0]  src;
    logic [LINE_W-1:0] len;
    logic              mig;
  } wq_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_t;

  // grant
  logic                                   grant_valid;
  logic        [         SRC_INDEX_W-1:0] grant_index;
  logic        [          MEM_WRITES-1:0] busy;
  logic                                   split_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the write side keeps no beat position and no class per id
  logic                                   grant_cross;
  logic        [              LINE_W-1:0] grant_line;
  logic        [            MEM_ID_W-1:0] id_a;
  logic        [            MEM_ID_W-1:0] id_b;
  logic                                   response_mig;
  /* verilator lint_on UNUSEDSIGNAL */

  // address channel
  logic                                   aw_push;
  logic        [           AXI_LEN_W-1:0] aw_len;
  wq_t                                    wq_in;

  // data channel
  logic                                   wq_ready;
  logic                                   wq_push;
  logic                                   wq_valid;
  wq_t                                    wq_head;
  logic                                   wq_pop;
  logic        [$clog2(MEM_WRITES+1)-1:0] wq_count;
  logic        [              LINE_W-1:0] w_count_r;
  logic                                   w_ready;
  logic                                   w_take;
  logic                                   w_early;
  logic        [         SRC_INDEX_W-1:0] w_src;
  w_t                                     w_in;
  w_t                                     w_out;

  // id table
  logic        [          MEM_WRITES-1:0] err_r;

  // response channel
  logic                                   bready_r;
  logic                                   response;
  logic                                   response_err;
  logic                                   response_split;
  logic        [            MEM_ID_W-1:0] partner;
  logic                                   request_done;
  logic        [               SRC_W-1:0] response_src;
  logic        [               CTX_W-1:0] response_ctx;
  logic                                   rsp_valid_r;
  mem_wr_rsp_t                            rsp_r;

  bic_mem_split #(
      .N      (WR_SRCS),
      .IDS    (MEM_WRITES),
      .TOKEN_W(TOKEN_W)
  ) u_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .i_req        (i_req),
      .o_req_ready  (o_req_ready),
      .i_tokens     (i_tokens),
      .i_token_turn (i_token_turn),
      .i_unlimited  (i_unlimited),
      .o_take_tokens(o_take_tokens),
      .o_take_len   (o_take_len),
      .o_mem_avalid (o_mem_awvalid),
      .i_mem_aready (i_mem_awready),
      .o_mem_aid    (o_mem_awid),
      .o_mem_aaddr  (o_mem_awaddr),
      .o_mem_alen   (o_mem_awlen),
      .o_mem_asize  (o_mem_awsize),
      .o_mem_aburst (o_mem_awburst),
      .o_push       (aw_push),
      .o_push_len   (aw_len),
      .o_push_src   (wq_in.src),
      .o_push_mig   (wq_in.mig),
      .o_split_valid(split_valid),
      .o_grant_valid(grant_valid),
      .o_grant_index(grant_index),
      .o_grant_cross(grant_cross),
      .o_grant_line (grant_line),
      .o_id_a       (id_a),
      .o_id_b       (id_b),
      .i_end_valid  (response),
      .i_end_last   (1'b1),
      .i_end_id     (i_mem_bid),
      .o_end_request(request_done),
      .o_end_split  (response_split),
      .o_end_partner(partner),
      .o_end_src    (response_src),
      .o_end_ctx    (response_ctx),
      .o_end_mig    (response_mig),
      .o_busy       (busy)
  );

  assign wq_in.len = aw_len[LINE_W-1:0];

  // the queue holds at most one entry per outstanding write id, so it never overflows
  // a one-beat first part whose beat went out early needs no entry
  assign wq_push   = aw_push && !(w_early && wq_in.len == '0);

  bic_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(MEM_WRITES)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wq_push),
      .o_ready(wq_ready),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  // write data mux, the host is selected while no burst waits for data
  // a host burst granted while no burst waits for data may hand over its first beat in the
  // grant cycle, so W leaves together with AW; the data mux select stays on registered state
  // and the late grant only reaches the valid and count flops
  assign w_src = wq_valid ? SRC_INDEX_W'(wq_head.src) : SRC_INDEX_W'(WR_SRC_HOST);
  assign w_early = !wq_valid && w_ready && grant_valid &&
      (grant_index == SRC_INDEX_W'(WR_SRC_HOST)) && i_wd_valid[WR_SRC_HOST];

  always_comb begin
    o_wd_ready = '0;
    if (wq_valid && w_ready) begin
      o_wd_ready[wq_head.src] = 1'b1;
    end
    if (!wq_valid && w_ready && grant_valid && (grant_index == SRC_INDEX_W'(WR_SRC_HOST))) begin
      o_wd_ready[WR_SRC_HOST] = 1'b1;
    end
  end

  assign w_take = wq_valid && w_ready && i_wd_valid[wq_head.src];
  assign wq_pop = w_take && (w_count_r == wq_head.len);
  assign w_in.data = i_wd_data[w_src];
  assign w_in.strb = i_wd_strb[w_src];
  assign w_in.last = wq_valid ? (w_count_r == wq_head.len) : (wq_in.len == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_count_r <= '0;
    end else if (w_take) begin
      w_count_r <= wq_pop ? '0 : w_count_r + 1'b1;
    end else if (w_early) begin
      w_count_r <= (wq_in.len == '0) ? '0 : LINE_W'(1);
    end
  end

  bic_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_take || w_early),
      .o_ready(w_ready),
      .i_data (w_in),
      .o_valid(o_mem_wvalid),
      .i_ready(i_mem_wready),
      .o_data (w_out)
  );

  assign o_mem_wdata = w_out.data;
  assign o_mem_wstrb = w_out.strb;
  // the payload flops have no reset, so LAST is masked while W is idle
  assign o_mem_wlast = w_out.last && o_mem_wvalid;

  // write responses, a split request answers once after both parts
  assign o_mem_bready = bready_r;
  assign response = i_mem_bvalid && o_mem_bready;
  assign response_err = (i_mem_bresp != AXI_RESP_OKAY) || (response_split && err_r[partner]);

  always_ff @(posedge i_clk) begin
    if (response) begin
      err_r[i_mem_bid] <= i_mem_bresp != AXI_RESP_OKAY;
    end
  end

  // broadcast register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r    <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      bready_r    <= 1'b1;
      rsp_valid_r <= response && request_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (response && request_done) begin
      rsp_r.src <= response_src;
      rsp_r.ctx <= response_ctx;
      rsp_r.err <= response_err;
    end
  end

  assign o_wr_rsp_valid = rsp_valid_r;
  assign o_wr_rsp = rsp_r;
  assign o_mig_beat = (w_take && wq_head.mig) || (w_early && wq_in.mig);
  assign o_idle = (busy == '0) && !split_valid && !o_mem_awvalid && !wq_valid && !o_mem_wvalid
      && !rsp_valid_r;

`ifndef SYNTHESIS
  localparam int CHECK_DEPTH = 2 * MEM_WRITES;
  localparam int CHECK_PTR_W = $clog2(CHECK_DEPTH);

  logic [CHECK_DEPTH-1:0][AXI_LEN_W-1:0] check_len_r;
  logic [CHECK_PTR_W-1:0]                check_wr_ptr_r;
  logic [CHECK_PTR_W-1:0]                check_rd_ptr_r;
  logic [  AXI_LEN_W-1:0]                check_beat_r;
  logic                                  bus_w_beat;

  // burst lengths in AW order, compared with the beats seen on the W bus
  assign bus_w_beat = o_mem_wvalid && i_mem_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_wr_ptr_r <= '0;
      check_rd_ptr_r <= '0;
      check_beat_r   <= '0;
    end else begin
      if (aw_push) begin
        check_len_r[check_wr_ptr_r] <= aw_len;
        check_wr_ptr_r <= check_wr_ptr_r + 1'b1;
      end
      if (bus_w_beat) begin
        check_beat_r <= o_mem_wlast ? '0 : check_beat_r + 1'b1;
        if (o_mem_wlast) begin
          check_rd_ptr_r <= check_rd_ptr_r + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_w_beat |-> check_rd_ptr_r != check_wr_ptr_r)
  else $error("bic_mem_wr: W beat ahead of its AW");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_w_beat |-> o_mem_wlast == (check_beat_r == check_len_r[check_rd_ptr_r]))
  else $error("bic_mem_wr: W beat count differs from AW length");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_wvalid && !i_mem_wready |=> o_mem_wvalid && $stable(
      w_out
  ))
  else $error("bic_mem_wr: W changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_early |-> grant_valid && !split_valid)
  else $error("bic_mem_wr: early W beat without a grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_push |-> wq_ready)
  else $error("bic_mem_wr: AW pushed while full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= $countones(busy))
  else $error("bic_mem_wr: more bursts waiting for W than writes outstanding");

`endif

endmodule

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
  localparam int AW_W = MEM_ID_W + MEM_ADDR_W + AXI_LEN_W;
  localparam int PAGE_NUM_W = MEM_ADDR_W - PAGE_OFS_W;
  localparam int W_W = DATA_W + STRB_W + 1;
  localparam int WQ_W = SRC_W + LINE_W + 1;

  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } aw_t;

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
  logic                                                 issue_ok;
  logic                                                 id_a_valid;
  logic                                                 id_b_valid;
  logic        [            MEM_ID_W-1:0]               id_a;
  logic        [            MEM_ID_W-1:0]               id_b;
  logic        [          MEM_WRITES-1:0]               busy;
  logic                                                 grant_valid;
  logic        [         SRC_INDEX_W-1:0]               grant_index;
  mem_req_t                                             grant_req;
  logic                                                 grant_cross;
  logic        [              LINE_W-1:0]               grant_split_len;
  logic        [              LINE_W-1:0]               grant_line;
  logic        [              LINE_W-1:0]               first_len;

  // second part of a request that crosses a page
  logic                                                 split_valid_r;
  logic        [            MEM_ID_W-1:0]               split_id_r;
  logic        [          PAGE_NUM_W-1:0]               split_page_r;
  logic        [              LINE_W-1:0]               split_len_r;
  logic        [               SRC_W-1:0]               split_src_r;
  logic                                                 split_mig_r;

  // address channel
  logic                                                 aw_ready;
  logic                                                 aw_push;
  aw_t                                                  aw_in;
  aw_t                                                  aw_out;
  wq_t                                                  wq_in;

  // data channel
  logic                                                 wq_ready;
  logic                                                 wq_push;
  logic                                                 wq_valid;
  wq_t                                                  wq_head;
  logic                                                 wq_pop;
  logic        [$clog2(MEM_WRITES+1)-1:0]               wq_count;
  logic        [              LINE_W-1:0]               w_count_r;
  logic                                                 w_ready;
  logic                                                 w_take;
  logic                                                 w_early;
  logic        [         SRC_INDEX_W-1:0]               w_src;
  w_t                                                   w_in;
  w_t                                                   w_out;

  // id table
  logic        [          MEM_WRITES-1:0][   SRC_W-1:0] src_r;
  logic        [          MEM_WRITES-1:0][   CTX_W-1:0] ctx_r;
  logic        [          MEM_WRITES-1:0]               split_r;
  logic        [          MEM_WRITES-1:0][MEM_ID_W-1:0] partner_r;
  logic        [          MEM_WRITES-1:0]               done_r;
  logic        [          MEM_WRITES-1:0]               err_r;

  // response channel
  logic                                                 bready_r;
  logic                                                 response;
  logic                                                 response_err;
  logic        [            MEM_ID_W-1:0]               partner;
  logic                                                 request_done;
  logic        [          MEM_WRITES-1:0]               release_mask;
  logic                                                 rsp_valid_r;
  mem_wr_rsp_t                                          rsp_r;

  // nothing is granted in a reset cycle, when the registers still hold their old state
  assign issue_ok = aw_ready && !split_valid_r && i_rst_n;

  bic_mem_arb #(
      .N      (WR_SRCS),
      .TOKEN_W(TOKEN_W)
  ) u_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (i_req_valid),
      .i_req            (i_req),
      .o_ready          (o_req_ready),
      .i_issue_ok       (issue_ok),
      .i_one_id         (id_a_valid),
      .i_two_ids        (id_a_valid && id_b_valid),
      .i_tokens         (i_tokens),
      .i_token_turn     (i_token_turn),
      .i_unlimited      (i_unlimited),
      .o_grant_valid    (grant_valid),
      .o_grant_index    (grant_index),
      .o_grant_req      (grant_req),
      .o_grant_cross    (grant_cross),
      .o_grant_split_len(grant_split_len),
      .o_take_tokens    (o_take_tokens)
  );

  assign o_take_len = grant_req.len;
  assign grant_line = grant_req.addr[PAGE_OFS_W-1:LINE_OFS_W];
  assign first_len  = ~grant_line;

  bic_mem_ids #(
      .IDS(MEM_WRITES)
  ) u_ids (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take_one  (grant_valid && !grant_cross),
      .i_take_two  (grant_valid && grant_cross),
      .i_release   (release_mask),
      .o_id_a      (id_a),
      .o_id_a_valid(id_a_valid),
      .o_id_b      (id_b),
      .o_id_b_valid(id_b_valid),
      .o_busy      (busy)
  );

  // first part goes out now, the second part follows in the next free cycle
  always_comb begin
    aw_push = grant_valid || (split_valid_r && aw_ready);
    if (split_valid_r) begin
      aw_in.id   = split_id_r;
      aw_in.addr = {split_page_r + 1'b1, {PAGE_OFS_W{1'b0}}};
      aw_in.len  = AXI_LEN_W'(split_len_r);
      wq_in.src  = split_src_r;
      wq_in.len  = split_len_r;
      wq_in.mig  = split_mig_r;
    end else begin
      aw_in.id   = id_a;
      aw_in.addr = grant_req.addr;
      aw_in.len  = grant_cross ? AXI_LEN_W'(first_len) : grant_req.len;
      wq_in.src  = SRC_W'(grant_index);
      wq_in.len  = aw_in.len[LINE_W-1:0];
      wq_in.mig  = grant_req.cls == CLS_MIG;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r <= 1'b0;
    end else if (grant_valid) begin
      split_valid_r <= grant_cross;
    end else if (aw_ready) begin
      split_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      split_id_r   <= id_b;
      split_page_r <= grant_req.addr[MEM_ADDR_W-1:PAGE_OFS_W];
      split_len_r  <= grant_split_len;
      split_src_r  <= SRC_W'(grant_index);
      split_mig_r  <= grant_req.cls == CLS_MIG;
    end
  end

  bic_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_push),
      .o_ready(aw_ready),
      .i_data (aw_in),
      .o_valid(o_mem_awvalid),
      .i_ready(i_mem_awready),
      .o_data (aw_out)
  );

  assign o_mem_awid    = aw_out.id;
  assign o_mem_awaddr  = aw_out.addr;
  assign o_mem_awlen   = aw_out.len;
  assign o_mem_awsize  = AXI_SIZE_FULL;
  assign o_mem_awburst = AXI_BURST_INCR;

  // the queue holds at most one entry per outstanding write id, so it never overflows
  // a one-beat first part whose beat went out early needs no entry
  assign wq_push = aw_push && !(w_early && wq_in.len == '0);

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
  // a host burst granted while the W path is empty may hand over its first beat in the grant
  // cycle, so W leaves together with AW; the data mux select stays on registered state and
  // the late grant only reaches the valid and count flops
  assign w_src = wq_valid ? SRC_INDEX_W'(wq_head.src) : SRC_INDEX_W'(WR_SRC_HOST);
  assign w_early = !wq_valid && !o_mem_wvalid && w_ready && i_rst_n && grant_valid &&
      (grant_index == SRC_INDEX_W'(WR_SRC_HOST)) && i_wd_valid[WR_SRC_HOST];

  always_comb begin
    o_wd_ready = '0;
    if (wq_valid && w_ready && i_rst_n) begin
      o_wd_ready[wq_head.src] = 1'b1;
    end
    if (!wq_valid && !o_mem_wvalid && w_ready && i_rst_n && grant_valid &&
        (grant_index == SRC_INDEX_W'(WR_SRC_HOST))) begin
      o_wd_ready[WR_SRC_HOST] = 1'b1;
    end
  end

  assign w_take = wq_valid && w_ready && i_rst_n && i_wd_valid[wq_head.src];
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
  assign partner = partner_r[i_mem_bid];
  assign request_done = !split_r[i_mem_bid] || done_r[partner];
  assign response_err = (i_mem_bresp != AXI_RESP_OKAY) || (split_r[i_mem_bid] && err_r[partner]);

  always_comb begin
    release_mask = '0;
    if (response && request_done) begin
      release_mask[i_mem_bid] = 1'b1;
      if (split_r[i_mem_bid]) begin
        release_mask[partner] = 1'b1;
      end
    end
  end

  // id table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      if (response && !request_done) begin
        done_r[i_mem_bid] <= 1'b1;
      end
      if (grant_valid) begin
        done_r[id_a] <= 1'b0;
        if (grant_cross) begin
          done_r[id_b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (response) begin
      err_r[i_mem_bid] <= i_mem_bresp != AXI_RESP_OKAY;
    end
    if (grant_valid) begin
      src_r[id_a]     <= SRC_W'(grant_index);
      ctx_r[id_a]     <= grant_req.ctx;
      split_r[id_a]   <= grant_cross;
      partner_r[id_a] <= id_b;
      if (grant_cross) begin
        src_r[id_b]     <= SRC_W'(grant_index);
        ctx_r[id_b]     <= grant_req.ctx;
        split_r[id_b]   <= 1'b1;
        partner_r[id_b] <= id_a;
      end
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
      rsp_r.src <= src_r[i_mem_bid];
      rsp_r.ctx <= ctx_r[i_mem_bid];
      rsp_r.err <= response_err;
    end
  end

  assign o_wr_rsp_valid = rsp_valid_r;
  assign o_wr_rsp = rsp_r;
  assign o_mig_beat = (w_take && wq_head.mig) || (w_early && wq_in.mig);
  assign o_idle = (busy == '0) && !split_valid_r && !o_mem_awvalid && !wq_valid && !o_mem_wvalid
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
        check_len_r[check_wr_ptr_r] <= aw_in.len;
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_awvalid && !i_mem_awready |=> o_mem_awvalid && $stable(
      aw_out
  ))
  else $error("bic_mem_wr: AW changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_wvalid && !i_mem_wready |=> o_mem_wvalid && $stable(
      w_out
  ))
  else $error("bic_mem_wr: W changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_early |-> grant_valid && !split_valid_r)
  else $error("bic_mem_wr: early W beat without a grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_push |-> aw_ready && wq_ready)
  else $error("bic_mem_wr: AW pushed while full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) response |-> busy[i_mem_bid])
  else $error("bic_mem_wr: write response for an id that is not outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= $countones(busy))
  else $error("bic_mem_wr: more bursts waiting for W than writes outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> !split_valid_r)
  else $error("bic_mem_wr: grant while the second part is pending");

`endif

endmodule

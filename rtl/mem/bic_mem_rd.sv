module bic_mem_rd
  import bic_pkg::*;
#(
    parameter int TOKEN_W = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic         [    RD_SRCS-1:0] i_req_valid,
    input  mem_req_t     [    RD_SRCS-1:0] i_req,
    output logic         [    RD_SRCS-1:0] o_req_ready,
    input  logic         [    TOKEN_W-1:0] i_tokens,
    input  logic                           i_token_turn,
    input  logic                           i_unlimited,
    output logic                           o_take_tokens,
    output logic         [  AXI_LEN_W-1:0] o_take_len,
    output logic                           o_mem_arvalid,
    input  logic                           i_mem_arready,
    output logic         [   MEM_ID_W-1:0] o_mem_arid,
    output logic         [ MEM_ADDR_W-1:0] o_mem_araddr,
    output logic         [  AXI_LEN_W-1:0] o_mem_arlen,
    output logic         [ AXI_SIZE_W-1:0] o_mem_arsize,
    output logic         [AXI_BURST_W-1:0] o_mem_arburst,
    input  logic                           i_mem_rvalid,
    output logic                           o_mem_rready,
    input  logic         [   MEM_ID_W-1:0] i_mem_rid,
    input  logic         [     DATA_W-1:0] i_mem_rdata,
    input  logic         [ AXI_RESP_W-1:0] i_mem_rresp,
    input  logic                           i_mem_rlast,
    output logic                           o_rd_valid,
    output mem_rd_info_t                   o_rd_info,
    output logic         [     DATA_W-1:0] o_rd_data,
    output logic                           o_mig_beat,
    output logic                           o_idle
);

  localparam int SRC_INDEX_W = $clog2(RD_SRCS);
  localparam int BASE_W = LINE_W + 1;
  localparam int AR_W = MEM_ID_W + MEM_ADDR_W + AXI_LEN_W;
  localparam int PAGE_NUM_W = MEM_ADDR_W - PAGE_OFS_W;

  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } ar_t;

  // grant
  logic                                         issue_ok;
  logic                                         id_a_valid;
  logic                                         id_b_valid;
  logic         [   MEM_ID_W-1:0]               id_a;
  logic         [   MEM_ID_W-1:0]               id_b;
  logic         [  MEM_READS-1:0]               busy;
  logic                                         grant_valid;
  logic         [SRC_INDEX_W-1:0]               grant_index;
  mem_req_t                                     grant_req;
  logic                                         grant_cross;
  logic         [     LINE_W-1:0]               grant_split_len;
  logic         [     LINE_W-1:0]               grant_line;
  logic         [     LINE_W-1:0]               first_len;

  // second part of a request that crosses a page
  logic                                         split_valid_r;
  logic         [   MEM_ID_W-1:0]               split_id_r;
  logic         [ PAGE_NUM_W-1:0]               split_page_r;
  logic         [     LINE_W-1:0]               split_len_r;

  // address channel
  logic                                         ar_ready;
  logic                                         ar_push;
  ar_t                                          ar_in;
  ar_t                                          ar_out;

  // id table
  logic         [  MEM_READS-1:0][   SRC_W-1:0] src_r;
  logic         [  MEM_READS-1:0][   CTX_W-1:0] ctx_r;
  logic         [  MEM_READS-1:0]               mig_r;
  logic         [  MEM_READS-1:0][  BASE_W-1:0] base_r;
  logic         [  MEM_READS-1:0]               split_r;
  logic         [  MEM_READS-1:0][MEM_ID_W-1:0] partner_r;
  logic         [  MEM_READS-1:0]               done_r;
  logic         [  MEM_READS-1:0][  LINE_W-1:0] count_r;

  // data channel
  logic                                         rready_r;
  logic                                         beat;
  logic         [   MEM_ID_W-1:0]               partner;
  logic                                         request_last;
  logic         [  MEM_READS-1:0]               release_mask;
  logic                                         rd_valid_r;
  mem_rd_info_t                                 rd_info_r;
  logic         [     DATA_W-1:0]               rd_data_r;

  // nothing is granted in a reset cycle, when the registers still hold their old state
  assign issue_ok = ar_ready && !split_valid_r && i_rst_n;

  bic_mem_arb #(
      .N      (RD_SRCS),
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
      .IDS(MEM_READS)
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
    ar_push = grant_valid || (split_valid_r && ar_ready);
    if (split_valid_r) begin
      ar_in.id   = split_id_r;
      ar_in.addr = {split_page_r + 1'b1, {PAGE_OFS_W{1'b0}}};
      ar_in.len  = AXI_LEN_W'(split_len_r);
    end else begin
      ar_in.id   = id_a;
      ar_in.addr = grant_req.addr;
      ar_in.len  = grant_cross ? AXI_LEN_W'(first_len) : grant_req.len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r <= 1'b0;
    end else if (grant_valid) begin
      split_valid_r <= grant_cross;
    end else if (ar_ready) begin
      split_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      split_id_r   <= id_b;
      split_page_r <= grant_req.addr[MEM_ADDR_W-1:PAGE_OFS_W];
      split_len_r  <= grant_split_len;
    end
  end

  bic_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_push),
      .o_ready(ar_ready),
      .i_data (ar_in),
      .o_valid(o_mem_arvalid),
      .i_ready(i_mem_arready),
      .o_data (ar_out)
  );

  assign o_mem_arid    = ar_out.id;
  assign o_mem_araddr  = ar_out.addr;
  assign o_mem_arlen   = ar_out.len;
  assign o_mem_arsize  = AXI_SIZE_FULL;
  assign o_mem_arburst = AXI_BURST_INCR;

  // read data, a request is complete when the last beat of both its parts has arrived
  assign o_mem_rready = rready_r;
  assign beat = i_mem_rvalid && o_mem_rready;
  assign partner = partner_r[i_mem_rid];
  assign request_last = i_mem_rlast && (!split_r[i_mem_rid] || done_r[partner]);

  always_comb begin
    release_mask = '0;
    if (beat && request_last) begin
      release_mask[i_mem_rid] = 1'b1;
      if (split_r[i_mem_rid]) begin
        release_mask[partner] = 1'b1;
      end
    end
  end

  // id table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r  <= '0;
      count_r <= '0;
    end else begin
      if (beat) begin
        count_r[i_mem_rid] <= i_mem_rlast ? '0 : count_r[i_mem_rid] + 1'b1;
        if (i_mem_rlast && !request_last) begin
          done_r[i_mem_rid] <= 1'b1;
        end
      end
      if (grant_valid) begin
        done_r[id_a]  <= 1'b0;
        count_r[id_a] <= '0;
        if (grant_cross) begin
          done_r[id_b]  <= 1'b0;
          count_r[id_b] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      src_r[id_a]     <= SRC_W'(grant_index);
      ctx_r[id_a]     <= grant_req.ctx;
      mig_r[id_a]     <= grant_req.cls == CLS_MIG;
      base_r[id_a]    <= '0;
      split_r[id_a]   <= grant_cross;
      partner_r[id_a] <= id_b;
      if (grant_cross) begin
        src_r[id_b]     <= SRC_W'(grant_index);
        ctx_r[id_b]     <= grant_req.ctx;
        mig_r[id_b]     <= grant_req.cls == CLS_MIG;
        base_r[id_b]    <= BASE_W'(LINES_PER_PAGE) - BASE_W'(grant_line);
        split_r[id_b]   <= 1'b1;
        partner_r[id_b] <= id_a;
      end
    end
  end

  // broadcast register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r   <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      rready_r   <= 1'b1;
      rd_valid_r <= beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      rd_info_r.src  <= src_r[i_mem_rid];
      rd_info_r.ctx  <= ctx_r[i_mem_rid];
      rd_info_r.beat <= AXI_LEN_W'(base_r[i_mem_rid]) + AXI_LEN_W'(count_r[i_mem_rid]);
      rd_info_r.last <= request_last;
      rd_info_r.err  <= i_mem_rresp != AXI_RESP_OKAY;
      rd_data_r      <= i_mem_rdata;
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_info  = rd_info_r;
  assign o_rd_data  = rd_data_r;
  assign o_mig_beat = beat && mig_r[i_mem_rid];
  assign o_idle     = (busy == '0) && !split_valid_r && !o_mem_arvalid && !rd_valid_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_arvalid && !i_mem_arready |=> o_mem_arvalid && $stable(
      ar_out
  ))
  else $error("bic_mem_rd: AR changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> busy[i_mem_rid])
  else $error("bic_mem_rd: read data for an id that is not outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat && !i_mem_rlast |-> count_r[i_mem_rid] != '1)
  else $error("bic_mem_rd: burst longer than one page");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_push |-> ar_ready)
  else $error("bic_mem_rd: AR pushed while full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> !split_valid_r)
  else $error("bic_mem_rd: grant while the second part is pending");

`endif

endmodule

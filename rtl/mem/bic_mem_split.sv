module bic_mem_split
  import bic_pkg::*;
#(
    parameter int N       = 4,
    parameter int IDS     = 64,
    parameter int TOKEN_W = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic     [          N-1:0] i_req_valid,
    input  mem_req_t [          N-1:0] i_req,
    output logic     [          N-1:0] o_req_ready,
    input  logic     [    TOKEN_W-1:0] i_tokens,
    input  logic                       i_token_turn,
    input  logic                       i_unlimited,
    output logic                       o_take_tokens,
    output logic     [  AXI_LEN_W-1:0] o_take_len,
    output logic                       o_mem_avalid,
    input  logic                       i_mem_aready,
    output logic     [   MEM_ID_W-1:0] o_mem_aid,
    output logic     [ MEM_ADDR_W-1:0] o_mem_aaddr,
    output logic     [  AXI_LEN_W-1:0] o_mem_alen,
    output logic     [ AXI_SIZE_W-1:0] o_mem_asize,
    output logic     [AXI_BURST_W-1:0] o_mem_aburst,
    output logic                       o_push,
    output logic     [  AXI_LEN_W-1:0] o_push_len,
    output logic     [      SRC_W-1:0] o_push_src,
    output logic                       o_push_mig,
    output logic                       o_split_valid,
    output logic                       o_grant_valid,
    output logic     [  $clog2(N)-1:0] o_grant_index,
    output logic                       o_grant_cross,
    output logic     [     LINE_W-1:0] o_grant_line,
    output logic     [   MEM_ID_W-1:0] o_id_a,
    output logic     [   MEM_ID_W-1:0] o_id_b,
    input  logic                       i_end_valid,
    input  logic                       i_end_last,
    input  logic     [   MEM_ID_W-1:0] i_end_id,
    output logic                       o_end_request,
    output logic                       o_end_split,
    output logic     [   MEM_ID_W-1:0] o_end_partner,
    output logic     [      SRC_W-1:0] o_end_src,
    output logic     [      CTX_W-1:0] o_end_ctx,
    output logic                       o_end_mig,
    output logic     [        IDS-1:0] o_busy
);

  localparam int PAGE_NUM_W = MEM_ADDR_W - PAGE_OFS_W;
  localparam int A_W = MEM_ID_W + MEM_ADDR_W + AXI_LEN_W;

  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } a_t;

  // grant
  logic                                    issue_ok;
  logic                                    id_a_valid;
  logic                                    id_b_valid;
  mem_req_t                                grant_req;
  logic                                    grant_mig;
  logic     [    LINE_W-1:0]               grant_split_len;
  logic     [    LINE_W-1:0]               first_len;

  // second part of a request that crosses a page
  logic                                    split_valid_r;
  logic     [  MEM_ID_W-1:0]               split_id_r;
  logic     [PAGE_NUM_W-1:0]               split_page_r;
  logic     [    LINE_W-1:0]               split_len_r;
  logic     [     SRC_W-1:0]               split_src_r;
  logic                                    split_mig_r;

  // address channel
  logic                                    push_ready;
  a_t                                      push_word;
  a_t                                      a_word;

  // id table
  logic     [       IDS-1:0][   SRC_W-1:0] src_r;
  logic     [       IDS-1:0][   CTX_W-1:0] ctx_r;
  logic     [       IDS-1:0]               mig_r;
  logic     [       IDS-1:0]               split_r;
  logic     [       IDS-1:0][MEM_ID_W-1:0] partner_r;
  logic     [       IDS-1:0]               done_r;
  logic     [       IDS-1:0]               release_mask;

  assign issue_ok = push_ready && !split_valid_r;

  bic_mem_arb #(
      .N      (N),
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
      .o_grant_valid    (o_grant_valid),
      .o_grant_index    (o_grant_index),
      .o_grant_req      (grant_req),
      .o_grant_cross    (o_grant_cross),
      .o_grant_split_len(grant_split_len),
      .o_take_tokens    (o_take_tokens)
  );

  assign o_take_len   = grant_req.len;
  assign o_grant_line = grant_req.addr[PAGE_OFS_W-1:LINE_OFS_W];
  assign grant_mig    = grant_req.cls == CLS_MIG;
  assign first_len    = ~o_grant_line;

  bic_mem_ids #(
      .IDS(IDS)
  ) u_ids (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take_one  (o_grant_valid && !o_grant_cross),
      .i_take_two  (o_grant_valid && o_grant_cross),
      .i_release   (release_mask),
      .o_id_a      (o_id_a),
      .o_id_a_valid(id_a_valid),
      .o_id_b      (o_id_b),
      .o_id_b_valid(id_b_valid),
      .o_busy      (o_busy)
  );

  // first part goes out now, the second part follows in the next free cycle
  always_comb begin
    o_push = o_grant_valid || (split_valid_r && push_ready);
    if (split_valid_r) begin
      push_word.id   = split_id_r;
      push_word.addr = {split_page_r + 1'b1, {PAGE_OFS_W{1'b0}}};
      push_word.len  = AXI_LEN_W'(split_len_r);
      o_push_src     = split_src_r;
      o_push_mig     = split_mig_r;
    end else begin
      push_word.id   = o_id_a;
      push_word.addr = grant_req.addr;
      push_word.len  = o_grant_cross ? AXI_LEN_W'(first_len) : grant_req.len;
      o_push_src     = SRC_W'(o_grant_index);
      o_push_mig     = grant_mig;
    end
  end

  assign o_push_len    = push_word.len;
  assign o_split_valid = split_valid_r;

  bic_skid #(
      .WIDTH(A_W)
  ) u_a_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_push),
      .o_ready(push_ready),
      .i_data (push_word),
      .o_valid(o_mem_avalid),
      .i_ready(i_mem_aready),
      .o_data (a_word)
  );

  assign o_mem_aid    = a_word.id;
  assign o_mem_aaddr  = a_word.addr;
  assign o_mem_alen   = a_word.len;
  assign o_mem_asize  = AXI_SIZE_FULL;
  assign o_mem_aburst = AXI_BURST_INCR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r <= 1'b0;
    end else if (o_grant_valid) begin
      split_valid_r <= o_grant_cross;
    end else if (push_ready) begin
      split_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_grant_valid) begin
      split_id_r   <= o_id_b;
      split_page_r <= grant_req.addr[MEM_ADDR_W-1:PAGE_OFS_W];
      split_len_r  <= grant_split_len;
      split_src_r  <= SRC_W'(o_grant_index);
      split_mig_r  <= grant_mig;
    end
  end

  // a request ends with the last part of both halves
  assign o_end_split   = split_r[i_end_id];
  assign o_end_partner = partner_r[i_end_id];
  assign o_end_request = i_end_last && (!o_end_split || done_r[o_end_partner]);
  assign o_end_src     = src_r[i_end_id];
  assign o_end_ctx     = ctx_r[i_end_id];
  assign o_end_mig     = mig_r[i_end_id];

  always_comb begin
    release_mask = '0;
    if (i_end_valid && o_end_request) begin
      release_mask[i_end_id] = 1'b1;
      if (o_end_split) begin
        release_mask[o_end_partner] = 1'b1;
      end
    end
  end

  // id table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      if (i_end_valid && i_end_last && !o_end_request) begin
        done_r[i_end_id] <= 1'b1;
      end
      if (o_grant_valid) begin
        done_r[o_id_a] <= 1'b0;
        if (o_grant_cross) begin
          done_r[o_id_b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_grant_valid) begin
      src_r[o_id_a]     <= SRC_W'(o_grant_index);
      ctx_r[o_id_a]     <= grant_req.ctx;
      mig_r[o_id_a]     <= grant_mig;
      split_r[o_id_a]   <= o_grant_cross;
      partner_r[o_id_a] <= o_id_b;
      if (o_grant_cross) begin
        src_r[o_id_b]     <= SRC_W'(o_grant_index);
        ctx_r[o_id_b]     <= grant_req.ctx;
        mig_r[o_id_b]     <= grant_mig;
        split_r[o_id_b]   <= 1'b1;
        partner_r[o_id_b] <= o_id_a;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> push_ready)
  else $error("bic_mem_split: request pushed while the channel is full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_avalid && !i_mem_aready |=> o_mem_avalid &&
      $stable(
      a_word
  ))
  else $error("bic_mem_split: address changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end_valid |-> o_busy[i_end_id])
  else $error("bic_mem_split: response for an id that is not outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> !split_valid_r)
  else $error("bic_mem_split: grant while the second part is pending");
`endif

endmodule

module bic_mem_cap
  import bic_pkg::*;
#(
    parameter int TOKEN_W = 8,
    parameter int BUCKET_MAX = 128
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [    CAP_W-1:0] i_cap_beats,
    input  logic [    CAP_W-1:0] i_cap_interval,
    input  logic                 i_rd_take,
    input  logic [AXI_LEN_W-1:0] i_rd_len,
    input  logic                 i_wr_take,
    input  logic [AXI_LEN_W-1:0] i_wr_len,
    output logic [  TOKEN_W-1:0] o_tokens,
    output logic                 o_rd_turn,
    output logic                 o_wr_turn
);

  localparam logic [TOKEN_W-1:0] FULL = TOKEN_W'(BUCKET_MAX);

  logic [  CAP_W-1:0] interval_count_r;
  logic               tick;
  logic [TOKEN_W-1:0] tokens_r;
  logic [  TOKEN_W:0] tokens_nxt;
  logic [TOKEN_W-1:0] tokens_left;
  logic [TOKEN_W-1:0] refill;
  logic               rd_turn_r;

  // reads and writes take tokens on alternate cycles, so one check of the bucket never
  // has to account for a grant on the other channel in the same cycle
  assign o_tokens = tokens_r;
  assign o_rd_turn = rd_turn_r;
  assign o_wr_turn = !rd_turn_r;

  // interval timer, an interval of zero counts as one
  assign tick = (interval_count_r + 1'b1) >= i_cap_interval;

  always_comb begin
    refill = (i_cap_beats >= CAP_W'(BUCKET_MAX)) ? FULL : i_cap_beats[TOKEN_W-1:0];
    tokens_left = tokens_r;
    if (i_rd_take) begin
      tokens_left = tokens_r - TOKEN_W'(i_rd_len) - 1'b1;
    end else if (i_wr_take) begin
      tokens_left = tokens_r - TOKEN_W'(i_wr_len) - 1'b1;
    end
    tokens_nxt = {1'b0, tokens_left} + (tick ? {1'b0, refill} : '0);
    if (tokens_nxt > {1'b0, FULL}) begin
      tokens_nxt = {1'b0, FULL};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_count_r <= '0;
      tokens_r         <= '0;
      rd_turn_r        <= 1'b0;
    end else begin
      interval_count_r <= tick ? '0 : interval_count_r + 1'b1;
      tokens_r         <= tokens_nxt[TOKEN_W-1:0];
      rd_turn_r        <= !rd_turn_r;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tokens_r <= FULL)
  else $error("bic_mem_cap: bucket over its size");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> rd_turn_r && tokens_r > TOKEN_W'(i_rd_len))
  else $error("bic_mem_cap: read took tokens it was not given");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_take |-> !rd_turn_r && tokens_r > TOKEN_W'(i_wr_len))
  else $error("bic_mem_cap: write took tokens it was not given");
`endif

endmodule

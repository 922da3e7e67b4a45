module bic_mem_arb
  import bic_pkg::*;
#(
    parameter int N = 4,
    parameter int TOKEN_W = 8
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic     [        N-1:0] i_valid,
    input  mem_req_t [        N-1:0] i_req,
    output logic     [        N-1:0] o_ready,
    input  logic                     i_issue_ok,
    input  logic                     i_one_id,
    input  logic                     i_two_ids,
    input  logic     [  TOKEN_W-1:0] i_tokens,
    input  logic                     i_token_turn,
    input  logic                     i_unlimited,
    output logic                     o_grant_valid,
    output logic     [$clog2(N)-1:0] o_grant_index,
    output mem_req_t                 o_grant_req,
    output logic                     o_grant_cross,
    output logic     [   LINE_W-1:0] o_grant_split_len,
    output logic                     o_take_tokens
);

  localparam int INDEX_W = $clog2(N);

  logic [      N-1:0]             crosses_page;
  logic [      N-1:0][LINE_W+2:0] line_sum;
  logic [      N-1:0]             host_valid;
  logic [      N-1:0]             host_eligible;
  logic [      N-1:0]             mig_eligible;
  logic                           host_present;
  logic [      N-1:0]             host_grant;
  logic [      N-1:0]             mig_grant;
  logic [INDEX_W-1:0]             host_index;
  logic [INDEX_W-1:0]             mig_index;
  logic [      N-1:0]             grant;

  // per source checks, in parallel with the arbiters
  always_comb begin
    for (int s = 0; s < N; s++) begin
      line_sum[s] = (LINE_W + 3)'(i_req[s].addr[PAGE_OFS_W-1:LINE_OFS_W]) + (LINE_W + 3)'(i_req[s].len);
      crosses_page[s] = line_sum[s] >= (LINE_W + 3)'(LINES_PER_PAGE);
      host_valid[s] = i_valid[s] && (i_req[s].cls == CLS_HOST);
      host_eligible[s] = host_valid[s] && (crosses_page[s] ? i_two_ids : i_one_id);
      mig_eligible[s] = i_valid[s] && (i_req[s].cls == CLS_MIG)
          && (crosses_page[s] ? i_two_ids : i_one_id)
          && (i_unlimited || (i_token_turn && (i_tokens > TOKEN_W'(i_req[s].len))));
    end
  end

  // a waiting host request holds off the migration class even while it waits for ids
  assign host_present = |host_valid;

  bic_rr_arb #(
      .N(N)
  ) u_host_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (host_eligible),
      .i_advance    (i_issue_ok),
      .o_grant      (host_grant),
      .o_grant_index(host_index)
  );

  bic_rr_arb #(
      .N(N)
  ) u_mig_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (mig_eligible),
      .i_advance    (i_issue_ok && !host_present),
      .o_grant      (mig_grant),
      .o_grant_index(mig_index)
  );

  assign grant = host_present ? host_grant : mig_grant;
  assign o_ready = i_issue_ok ? grant : '0;
  assign o_grant_valid = |o_ready;
  assign o_grant_index = host_present ? host_index : mig_index;
  assign o_take_tokens = o_grant_valid && !host_present && !i_unlimited;

  // granted request
  always_comb begin
    o_grant_req = '0;
    o_grant_cross = 1'b0;
    o_grant_split_len = '0;
    for (int s = 0; s < N; s++) begin
      if (grant[s]) begin
        o_grant_req = o_grant_req | i_req[s];
        o_grant_cross = crosses_page[s];
        o_grant_split_len = line_sum[s][LINE_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready))
  else $error("bic_mem_arb: more than one grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == '0)
  else $error("bic_mem_arb: grant without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid && host_present |-> o_grant_req.cls == CLS_HOST)
  else $error("bic_mem_arb: migration class granted ahead of host class");

  for (genvar s = 0; s < N; s++) begin : g_src_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> i_req[s].len < AXI_LEN_W'(LINES_PER_PAGE))
    else $error("bic_mem_arb: request longer than one page");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> i_req[s].addr[LINE_OFS_W-1:0] == '0)
    else $error("bic_mem_arb: request address not line aligned");

    // a waiting request may be raised from the migration to the host class
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] && !o_ready[s] |=> i_valid[s] &&
        $stable(i_req[s].addr) && $stable(i_req[s].len) && $stable(i_req[s].ctx) &&
        (i_req[s].cls == CLS_HOST || $past(i_req[s].cls) == CLS_MIG))
    else $error("bic_mem_arb: request dropped or changed before ready");
  end
`endif

endmodule

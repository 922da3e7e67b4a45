module bic_rr_arb #(
    parameter int N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic [        N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_grant_index
);

  localparam int INDEX_WIDTH = $clog2(N);
  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(N - 1);

  // mask_r has a one for every requester at or above the priority pointer
  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] high_grant;
  logic [N-1:0] low_grant;
  logic [INDEX_WIDTH-1:0] high_index;
  logic [INDEX_WIDTH-1:0] low_index;
  logic high_any;

  assign masked_req = i_req & mask_r;
  assign high_any   = |masked_req;

  // lowest requester above and below the pointer
  always_comb begin
    high_grant = '0;
    low_grant  = '0;
    high_index = '0;
    low_index  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        high_grant = '0;
        high_grant[i] = 1'b1;
        high_index = INDEX_WIDTH'(unsigned'(i));
      end
      if (i_req[i]) begin
        low_grant = '0;
        low_grant[i] = 1'b1;
        low_index = INDEX_WIDTH'(unsigned'(i));
      end
    end
  end

  assign o_grant = high_any ? high_grant : low_grant;
  assign o_grant_index = high_any ? high_index : low_index;

  // pointer moves to the requester after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (|i_req)) begin
      if (o_grant_index == LAST_INDEX) begin
        mask_r <= '1;
      end else begin
        mask_r <= ~((o_grant << 1) - 1'b1);
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("bic_rr_arb: grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("bic_rr_arb: grant without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) == (|o_grant))
  else $error("bic_rr_arb: request left without grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_grant) |-> o_grant[o_grant_index])
  else $error("bic_rr_arb: index does not match grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_r != '0)
  else $error("bic_rr_arb: empty priority mask");
`endif

endmodule

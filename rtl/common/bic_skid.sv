module bic_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic             ready_r;
  logic             accept;
  logic             out_load;

  assign o_valid  = out_valid_r;
  assign o_data   = out_data_r;
  assign o_ready  = ready_r;

  assign accept   = i_valid && ready_r;
  assign out_load = !out_valid_r || i_ready;

  // a beat goes to the skid entry only when the output register is stalled
  always_comb begin
    skid_valid_nxt = skid_valid_r;
    if (out_load) begin
      skid_valid_nxt = 1'b0;
    end else if (accept) begin
      skid_valid_nxt = 1'b1;
    end
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
      ready_r      <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_r <= skid_valid_r || accept;
      end
      skid_valid_r <= skid_valid_nxt;
      ready_r <= !skid_valid_nxt;
    end
  end

  // data
  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (!out_load && accept) begin
      skid_data_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  logic stalled;

  assign stalled = o_valid && !i_ready;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("bic_skid: skid entry held while output empty");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> !ready_r)
  else $error("bic_skid: ready while the skid entry is full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && skid_valid_r))
  else $error("bic_skid: accept with both entries full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled |=> o_valid && $stable(o_data))
  else $error("bic_skid: output changed while stalled");
`endif

endmodule

module bic_lz4_dec_runq
  import bic_lz4_dec_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [ $clog2(RUNS+1)-1:0] i_push,
    input  run_t [           RUNS-1:0] i_runs,
    output logic                       o_space,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output run_t [           RUNS-1:0] o_heads,
    input  logic [ $clog2(RUNS+1)-1:0] i_pop
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  run_t [  DEPTH-1:0] entry_r;
  logic [  PTR_W-1:0] write_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [  DEPTH-1:0] read_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_sel_r <= DEPTH'(1);
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(i_push);
      read_sel_r <= (read_sel_r << i_pop) | (read_sel_r >> (DEPTH - 32'(i_pop)));
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RUNS; k++) begin
      if (k < 32'(i_push)) begin
        entry_r[write_ptr_r+PTR_W'(k)] <= i_runs[k];
      end
    end
  end

  // the read position is held one-hot, so the head select is an and-or of the entries
  // rather than a wide multiplexer behind a heavily loaded pointer
  always_comb begin
    o_heads = '0;
    for (int k = 0; k < RUNS; k++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (read_sel_r[(i+DEPTH-k)%DEPTH]) begin
          o_heads[k] = o_heads[k] | entry_r[i];
        end
      end
    end
  end

  assign o_space = (count_r <= COUNT_W'(DEPTH - RUNS));
  assign o_count = count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push != '0 |-> o_space)
  else $error("bic_lz4_dec_runq: push without space");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(i_pop) <= count_r)
  else $error("bic_lz4_dec_runq: pop of more runs than held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("bic_lz4_dec_runq: count past depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(read_sel_r))
  else $error("bic_lz4_dec_runq: read select not one-hot");
`endif

endmodule

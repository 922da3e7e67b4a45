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
  run_t [   RUNS-1:0] head_r;
  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;

  run_t [2*RUNS-1:0] ahead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(i_push);
      read_ptr_r <= read_ptr_r + PTR_W'(i_pop);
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

  // the runs that can be heads next cycle, with this cycle's pushes written through
  always_comb begin
    for (int d = 0; d < 2 * RUNS; d++) begin
      if (COUNT_W'(d) >= count_r && COUNT_W'(d) < count_r + COUNT_W'(i_push)) begin
        ahead[d] = i_runs[COUNT_W'(d)-count_r];
      end else if (d < RUNS) begin
        ahead[d] = head_r[d];
      end else begin
        ahead[d] = entry_r[read_ptr_r+PTR_W'(d)];
      end
    end
  end

  // the heads are held in their own flops, so the late pop only steers a short multiplexer
  // and the planner starts from a register instead of a read at the queue pointer
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RUNS; k++) begin
      head_r[k] <= ahead[32'(i_pop)+k];
    end
  end

  assign o_heads = head_r;

  assign o_space = (count_r <= COUNT_W'(DEPTH - RUNS));
  assign o_count = count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push != '0 |-> o_space)
  else $error("bic_lz4_dec_runq: push without space");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(i_pop) <= count_r)
  else $error("bic_lz4_dec_runq: pop of more runs than held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("bic_lz4_dec_runq: count past depth");

  for (genvar k = 0; k < RUNS; k++) begin : g_head_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r > COUNT_W'(k) |-> head_r[k] == entry_r[read_ptr_r+PTR_W'(k)])
    else $error("bic_lz4_dec_runq: head register differs from its queue entry");
  end
`endif

endmodule

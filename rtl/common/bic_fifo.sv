module bic_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [PTR_WIDTH-1:0] LAST_SLOT = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] storage_r;
  logic [PTR_WIDTH-1:0] write_ptr_r;
  logic [PTR_WIDTH-1:0] read_ptr_r;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic valid_r;
  logic ready_r;
  logic push;
  logic pop;

  // ready is held low in reset and for the first cycle after it
  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data = storage_r[read_ptr_r];
  assign o_count = count_r;

  assign push = i_valid && ready_r;
  assign pop = valid_r && i_ready;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // pointers and flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_r <= (write_ptr_r == LAST_SLOT) ? '0 : write_ptr_r + 1'b1;
      end
      if (pop) begin
        read_ptr_r <= (read_ptr_r == LAST_SLOT) ? '0 : read_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
      valid_r <= (count_nxt != '0);
      ready_r <= (count_nxt != FULL_COUNT);
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      storage_r[write_ptr_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  logic stalled;

  assign stalled = o_valid && !i_ready;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == (count_r != '0))
  else $error("bic_fifo: valid out of step with count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == FULL_COUNT |-> !ready_r)
  else $error("bic_fifo: ready while full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push && count_r == FULL_COUNT))
  else $error("bic_fifo: push when full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pop && count_r == '0))
  else $error("bic_fifo: pop when empty");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled |=> o_valid && $stable(o_data))
  else $error("bic_fifo: head changed while stalled");
`endif

endmodule

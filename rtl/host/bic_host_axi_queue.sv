module bic_host_axi_queue #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 8,
    parameter bit BYPASS = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_first_valid,
    input  logic [WIDTH-1:0] i_first_data,
    input  logic             i_second_valid,
    input  logic [WIDTH-1:0] i_second_data,
    output logic             o_room,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready,
    output logic             o_empty
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] ROOM_LIMIT = COUNT_W'(DEPTH - 2);

  logic [WIDTH-1:0] storage_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic room_r;
  logic stored;
  logic pop;
  logic bypassed;
  logic store_one_valid;
  logic [WIDTH-1:0] store_one_data;
  logic store_two_valid;
  logic [WIDTH-1:0] store_two_data;
  logic [1:0] store_count;

  assign stored = (count_r != '0);

  // output, optionally straight from the inputs while empty
  if (BYPASS) begin : g_bypass
    assign o_valid = stored || i_first_valid || i_second_valid;
    assign o_data = stored ? storage_r[read_ptr_r] : (i_first_valid ? i_first_data : i_second_data);
  end else begin : g_registered
    assign o_valid = stored;
    assign o_data  = storage_r[read_ptr_r];
  end

  assign pop = o_valid && i_ready;
  assign bypassed = BYPASS && !stored && pop;

  // compact the pushed entries, dropping the one that left through the bypass
  always_comb begin
    store_one_valid = 1'b0;
    store_one_data  = i_first_data;
    store_two_valid = 1'b0;
    store_two_data  = i_second_data;
    if (bypassed) begin
      if (i_first_valid && i_second_valid) begin
        store_one_valid = 1'b1;
        store_one_data  = i_second_data;
      end
    end else if (i_first_valid) begin
      store_one_valid = 1'b1;
      store_two_valid = i_second_valid;
    end else begin
      store_one_valid = i_second_valid;
      store_one_data  = i_second_data;
    end
    store_count = 2'(store_one_valid) + 2'(store_two_valid);
  end

  assign count_nxt = count_r + COUNT_W'(store_count) - COUNT_W'(pop && !bypassed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      room_r <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(store_count);
      if (pop && !bypassed) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
      room_r  <= (count_nxt <= ROOM_LIMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (store_one_valid) begin
      storage_r[write_ptr_r] <= store_one_data;
    end
    if (store_two_valid) begin
      storage_r[write_ptr_r+1'b1] <= store_two_data;
    end
  end

  assign o_room  = room_r;
  assign o_empty = !stored;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (1 << PTR_W) == DEPTH)
    else $error("bic_host_axi_queue: depth must be a power of two");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) + 32'(store_count) <= DEPTH)
  else $error("bic_host_axi_queue: overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_first_valid || i_second_valid) |-> room_r)
  else $error("bic_host_axi_queue: push without room");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready && stored |=> o_valid)
  else $error("bic_host_axi_queue: head dropped while stalled");
`endif

endmodule

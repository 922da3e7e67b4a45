module bic_host_axi_alloc
  import bic_pkg::*;
  import bic_host_pkg::*;
#(
    parameter int FREES   = 1,
    parameter bit RESERVE = 1'b0
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_request,
    input  logic [BLOCK_CLASS_W-1:0]                    i_class,
    output logic                                        o_ready,
    output logic [    BUF_IDX_W-1:0]                    o_base,
    input  logic                                        i_alloc,
    input  logic                                        i_late_valid,
    input  logic [BLOCK_CLASS_W-1:0]                    i_late_class,
    output logic                                        o_late_grant,
    output logic [    BUF_IDX_W-1:0]                    o_late_base,
    input  logic [        FREES-1:0]                    i_free_valid,
    input  logic [        FREES-1:0][    BUF_IDX_W-1:0] i_free_base,
    input  logic [        FREES-1:0][BLOCK_CLASS_W-1:0] i_free_class,
    output logic                                        o_empty
);

  logic [BUF_BEATS-1:0] busy_r;
  logic [BUF_BEATS-1:0] busy_nxt;
  logic [BUF_BEATS-1:0] alloc_mask;
  logic [BUF_BEATS-1:0] free_mask[FREES];
  logic [BUF_BEATS-1:0] free_all;
  logic [BUF_BEATS-1:0] block_free[BLOCK_CLASSES];
  logic [BUF_BEATS-1:0] block_shared[BLOCK_CLASSES];
  logic [BUF_BEATS-1:0] reserve_mask;
  logic reserve_empty;
  logic ar_ready;
  logic late_shared;

  logic [BLOCK_CLASSES-1:0] low_found;
  logic [BLOCK_CLASSES-1:0] high_found;
  logic [BUF_IDX_W-1:0] low_base[BLOCK_CLASSES];
  logic [BUF_IDX_W-1:0] high_base[BLOCK_CLASSES];
  logic [BLOCK_CLASSES-1:0] low_valid_r;
  logic [BLOCK_CLASSES-1:0] high_valid_r;
  logic [BUF_IDX_W-1:0] low_base_r[BLOCK_CLASSES];
  logic [BUF_IDX_W-1:0] high_base_r[BLOCK_CLASSES];
  logic [BLOCK_CLASSES-1:0] low_ok;
  logic [BLOCK_CLASSES-1:0] high_ok;
  logic [BLOCK_CLASSES-1:0] low_shared;

  logic last_valid_r;
  logic [BUF_IDX_W-1:0] last_base_r;
  logic [BLOCK_CLASS_W-1:0] last_class_r;

  // two aligned blocks overlap when they agree above the larger size
  function automatic logic overlap(
      input logic [BUF_IDX_W-1:0] base_a, input logic [BLOCK_CLASS_W-1:0] class_a,
      input logic [BUF_IDX_W-1:0] base_b, input logic [BLOCK_CLASS_W-1:0] class_b);
    logic [BLOCK_CLASS_W-1:0] larger;
    logic [BUF_IDX_W-1:0] keep;
    larger = (class_a > class_b) ? class_a : class_b;
    keep   = ~((BUF_IDX_W'(1) << larger) - 1'b1);
    return (((base_a ^ base_b) & keep) == '0);
  endfunction

  function automatic logic in_reserve(input logic [BUF_IDX_W-1:0] base,
                                      input logic [BLOCK_CLASS_W-1:0] size_class);
    return RESERVE && overlap(base, size_class, RESERVE_BASE, BLOCK_CLASS_W'(RESERVE_CLASS));
  endfunction

  // free aligned blocks of every size, and those outside the reserve
  always_comb begin
    block_free[0] = ~busy_r;
    for (int size_class = 1; size_class < BLOCK_CLASSES; size_class++) begin
      block_free[size_class] = '0;
      for (int block = 0; block < (BUF_BEATS >> size_class); block++) begin
        block_free[size_class][block] = block_free[size_class-1][2*block] &
                                        block_free[size_class-1][2*block+1];
      end
    end
    for (int size_class = 0; size_class < BLOCK_CLASSES; size_class++) begin
      block_shared[size_class] = block_free[size_class];
      for (int block = 0; block < (BUF_BEATS >> size_class); block++) begin
        if (in_reserve(BUF_IDX_W'(block << size_class), BLOCK_CLASS_W'(size_class))) begin
          block_shared[size_class][block] = 1'b0;
        end
      end
    end
  end

  // lowest and highest free block of every size
  for (genvar size_class = 0; size_class < BLOCK_CLASSES; size_class++) begin : g_class
    localparam int BLOCKS = BUF_BEATS >> size_class;
    logic [$clog2(BLOCKS)-1:0] low_block;
    logic [$clog2(BLOCKS)-1:0] high_block;

    bic_host_axi_prio #(
        .WIDTH  (BLOCKS),
        .HIGHEST(1'b0)
    ) u_low (
        .i_req  (block_free[size_class][BLOCKS-1:0]),
        .o_valid(low_found[size_class]),
        .o_index(low_block)
    );

    bic_host_axi_prio #(
        .WIDTH  (BLOCKS),
        .HIGHEST(1'b1)
    ) u_high (
        .i_req  (block_shared[size_class][BLOCKS-1:0]),
        .o_valid(high_found[size_class]),
        .o_index(high_block)
    );

    assign low_base[size_class]  = BUF_IDX_W'(low_block) << size_class;
    assign high_base[size_class] = BUF_IDX_W'(high_block) << size_class;
  end

  // the candidates are a cycle old, so drop one that the last grant took
  always_comb begin
    for (int size_class = 0; size_class < BLOCK_CLASSES; size_class++) begin
      low_ok[size_class] = low_valid_r[size_class] &&
          !(last_valid_r &&
            overlap(low_base_r[size_class], BLOCK_CLASS_W'(size_class), last_base_r, last_class_r));
      high_ok[size_class] = high_valid_r[size_class] &&
          !(last_valid_r && overlap(high_base_r[size_class], BLOCK_CLASS_W'(size_class),
                                    last_base_r, last_class_r));
      low_shared[size_class] = low_ok[size_class] &&
          !in_reserve(low_base_r[size_class], BLOCK_CLASS_W'(size_class));
    end
  end

  always_comb begin
    ar_ready = 1'b0;
    o_base   = '0;
    for (int size_class = 0; size_class < BLOCK_CLASSES; size_class++) begin
      if (i_class == BLOCK_CLASS_W'(size_class)) begin
        ar_ready = low_shared[size_class] || high_ok[size_class];
        o_base   = low_shared[size_class] ? low_base_r[size_class] : high_base_r[size_class];
      end
    end
  end

  // A late request goes first and can always take the whole reserve once it is empty. It
  // leaves other blocks to a new request that waits for one, so it cannot starve AR.
  assign reserve_mask  = RESERVE ? block_mask(RESERVE_BASE, BLOCK_CLASS_W'(RESERVE_CLASS)) : '0;
  assign reserve_empty = RESERVE && ((busy_r & reserve_mask) == '0);

  always_comb begin
    late_shared = 1'b0;
    for (int size_class = 0; size_class < BLOCK_CLASSES; size_class++) begin
      if (i_late_class == BLOCK_CLASS_W'(size_class)) begin
        late_shared = low_ok[size_class] && !(i_request && !ar_ready);
      end
    end
  end

  assign o_late_grant = RESERVE && i_late_valid && (late_shared || reserve_empty);
  assign o_late_base = late_shared ? low_base_r[i_late_class] : RESERVE_BASE;

  assign o_ready = ar_ready && !o_late_grant;

  // bitmap update
  always_comb begin
    alloc_mask = '0;
    if (o_late_grant) begin
      alloc_mask = block_mask(o_late_base, i_late_class);
    end else if (i_alloc) begin
      alloc_mask = block_mask(o_base, i_class);
    end
    free_all = '0;
    for (int port = 0; port < FREES; port++) begin
      free_mask[port] = i_free_valid[port] ? block_mask(i_free_base[port], i_free_class[port]) : '0;
      free_all = free_all | free_mask[port];
    end
    busy_nxt = (busy_r & ~free_all) | alloc_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      low_valid_r  <= '0;
      high_valid_r <= '0;
      last_valid_r <= 1'b0;
    end else begin
      busy_r       <= busy_nxt;
      low_valid_r  <= low_found;
      high_valid_r <= high_found;
      last_valid_r <= i_alloc || o_late_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    low_base_r   <= low_base;
    high_base_r  <= high_base;
    last_base_r  <= o_late_grant ? o_late_base : o_base;
    last_class_r <= o_late_grant ? i_late_class : i_class;
  end

  assign o_empty = (busy_r == '0);

`ifndef SYNTHESIS
  logic [BUF_BEATS-1:0] free_overlap;

  always_comb begin
    free_overlap = '0;
    for (int port = 0; port < FREES; port++) begin
      for (int other = port + 1; other < FREES; other++) begin
        free_overlap = free_overlap | (free_mask[port] & free_mask[other]);
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_ready)
  else $error("bic_host_axi_alloc: grant taken while not ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_mask & busy_r) == '0)
  else $error("bic_host_axi_alloc: block allocated twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_all & ~busy_r) == '0)
  else $error("bic_host_axi_alloc: free of a block not allocated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_all & alloc_mask) == '0)
  else $error("bic_host_axi_alloc: block freed and allocated in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_overlap == '0)
  else $error("bic_host_axi_alloc: one block freed twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> 32'(i_class) < BLOCK_CLASSES)
  else $error("bic_host_axi_alloc: block size beyond the largest class");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> (alloc_mask & reserve_mask) == '0)
  else $error("bic_host_axi_alloc: reserve handed out to a new request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_late_valid |->
      32'(i_late_class) <= RESERVE_CLASS)
  else $error("bic_host_axi_alloc: late request larger than the reserve");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_late_valid && reserve_empty |-> o_late_grant)
  else $error("bic_host_axi_alloc: late request refused with the reserve empty");

  // a cold read takes the reserve while a read on AR waits for a block
  reserve_while_ar_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_late_grant && !late_shared && i_request && !ar_ready);
`endif

endmodule

module bic_alloc_pool
  import bic_pkg::*;
#(
    parameter logic [POOL_W-1:0] POOL = POOL_FRAME
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the limit field is not needed by the allocator
    input  pool_cfg_t                  i_cfg_pool,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_init,
    input  logic                       i_flush,
    input  logic                       i_parked,
    input  logic                       i_alloc,
    output logic                       o_alloc_avail,
    output logic      [     PTR_W-1:0] o_alloc_ptr,
    input  logic                       i_free,
    input  logic      [     PTR_W-1:0] i_free_ptr,
    output logic                       o_free_ready,
    output logic                       o_want_spill,
    output logic                       o_want_refill,
    input  logic                       i_select,
    input  logic                       i_spill_issue,
    output logic      [MEM_ADDR_W-1:0] o_spill_addr,
    output logic      [    DATA_W-1:0] o_spill_data,
    output logic      [    STRB_W-1:0] o_spill_strb,
    input  logic                       i_spill_done,
    input  logic                       i_refill_issue,
    output logic      [MEM_ADDR_W-1:0] o_refill_addr,
    input  logic                       i_refill_valid,
    input  logic                       i_refill_err,
    /* verilator lint_off UNUSEDSIGNAL */  // stack items are 32 bits wide, pointers are narrower
    input  logic      [    DATA_W-1:0] i_refill_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [MEM_ADDR_W-1:0] o_op_addr,
    output logic                       o_busy,
    output logic      [   COUNT_W-1:0] o_free_count,
    output logic      [   COUNT_W-1:0] o_depth,
    output logic      [   COUNT_W-1:0] o_bump,
    output logic      [   COUNT_W-1:0] o_cached
);

  localparam int LINE_ITEMS = LINE_BYTES / 4;
  localparam int ITEM_W = $clog2(LINE_ITEMS);
  localparam int CACHE_SLOTS = 2 * LINE_ITEMS;
  localparam int CACHE_INDEX_W = $clog2(CACHE_SLOTS);
  localparam int CACHED_W = CACHE_INDEX_W + 1;
  localparam int SPILL_MARK = CACHE_SLOTS - LINE_ITEMS / 2;
  localparam int REFILL_MARK = LINE_ITEMS / 2;
  localparam int ITEM_BITS = 32;
  localparam logic [3:0] UNITS = pool_units(POOL);

  // the stack is one sequence of positions: [0, depth) in DRAM, [depth, depth + cached) in
  // the cache, and position i always sits in cache slot i mod CACHE_SLOTS, so that a stack line
  // is one row of the cache
  logic [   LINE_ITEMS-1:0][PTR_W-1:0] slot_r         [2];
  logic [     CACHED_W-1:0]            cached_r;
  logic [     CACHED_W-1:0]            cached_nxt;
  logic [      COUNT_W-1:0]            depth_r;
  logic [      COUNT_W-1:0]            depth_nxt;
  logic [      COUNT_W-1:0]            bump_r;
  logic [        PTR_W-1:0]            bump_ptr_r;
  logic [      COUNT_W-1:0]            free_r;
  logic [      COUNT_W-1:0]            free_nxt;
  logic [      COUNT_W-1:0]            count_r;
  logic                                busy_r;
  logic                                ready_r;
  logic [     CACHED_W-1:0]            refill_items_r;
  logic [   MEM_ADDR_W-1:0]            op_addr_r;

  logic [CACHE_INDEX_W-1:0]            top_slot;
  logic [CACHE_INDEX_W-1:0]            push_slot;
  logic [CACHE_INDEX_W-1:0]            free_slot;
  logic [        PTR_W-1:0]            top_ptr;
  logic                                bump_avail;
  logic                                cache_avail;
  logic                                alloc_cache;
  logic                                alloc_bump;
  logic [       ITEM_W-1:0]            depth_item;
  logic [     CACHED_W-1:0]            line_room;
  logic [     CACHED_W-1:0]            spill_items;
  logic                                spill_half;
  logic [      COUNT_W-1:0]            refill_last;
  logic [     CACHED_W-1:0]            refill_items;
  logic                                refill_half;
  logic                                refill_write;
  logic [   MEM_ADDR_W-1:0]            stack_addr;

  // stack positions
  assign top_slot = CACHE_INDEX_W'(depth_r) + CACHE_INDEX_W'(cached_r) - 1'b1;
  assign push_slot = CACHE_INDEX_W'(depth_r) + CACHE_INDEX_W'(cached_r);
  assign depth_item = depth_r[ITEM_W-1:0];
  assign line_room = CACHED_W'(LINE_ITEMS) - CACHED_W'(depth_item);
  assign spill_items = (cached_r < line_room) ? cached_r : line_room;
  assign spill_half = depth_r[ITEM_W];
  assign refill_last = depth_r - 1'b1;
  assign refill_items = CACHED_W'(refill_last[ITEM_W-1:0]) + 1'b1;
  assign refill_half = refill_last[ITEM_W];
  assign stack_addr = ptr_addr(i_cfg_pool.stack_base);

  // allocation takes the top of the cache, else a never used item; the pool holds nothing
  // between reset and the first INIT
  assign bump_avail = ready_r && (bump_r < count_r);
  assign cache_avail = cached_r > (i_spill_issue ? spill_items : '0);
  assign o_alloc_avail = cache_avail || bump_avail;
  assign alloc_cache = i_alloc && cache_avail;
  assign alloc_bump = i_alloc && !cache_avail;

  always_comb begin
    top_ptr = bump_ptr_r;
    for (int i = 0; i < LINE_ITEMS; i++) begin
      if (cache_avail && top_slot[ITEM_W-1:0] == ITEM_W'(i)) begin
        top_ptr = slot_r[top_slot[ITEM_W]][i];
      end
    end
  end

  assign o_alloc_ptr = top_ptr;

  // a free pushes above the top, or into the slot that an allocation empties in the same cycle
  assign o_free_ready = (cached_r + refill_items_r) < CACHED_W'(CACHE_SLOTS);
  assign free_slot = alloc_cache ? top_slot : push_slot;

  assign o_want_spill = !busy_r && ((cached_r >= CACHED_W'(SPILL_MARK)) || (i_flush && cached_r != '0));
  assign o_want_refill = !busy_r && !i_flush && !i_parked && (cached_r < CACHED_W'(REFILL_MARK)) && (depth_r != '0);

  // line images
  always_comb begin
    o_spill_data = '0;
    o_spill_strb = '0;
    for (int i = 0; i < LINE_ITEMS; i++) begin
      o_spill_data[i*ITEM_BITS+:ITEM_BITS] = ITEM_BITS'(slot_r[spill_half][i]);
      if ((i >= int'(depth_item)) && (i < int'(depth_item) + int'(spill_items))) begin
        o_spill_strb[i*4+:4] = '1;
      end
    end
  end

  assign o_spill_addr  = stack_addr + MEM_ADDR_W'({depth_r[COUNT_W-1:ITEM_W], LINE_OFS_W'(0)});
  assign o_refill_addr = stack_addr + MEM_ADDR_W'({refill_last[COUNT_W-1:ITEM_W], LINE_OFS_W'(0)});
  assign o_op_addr     = op_addr_r;

  always_comb begin
    cached_nxt = cached_r;
    depth_nxt  = depth_r;
    if (i_spill_issue) begin
      cached_nxt = cached_nxt - spill_items;
      depth_nxt  = depth_nxt + COUNT_W'(spill_items);
    end
    if (i_refill_valid) begin
      depth_nxt = depth_nxt - COUNT_W'(refill_items_r);
      if (!i_refill_err) begin
        cached_nxt = cached_nxt + refill_items_r;
      end
    end
    if (alloc_cache) begin
      cached_nxt = cached_nxt - 1'b1;
    end
    if (i_free) begin
      cached_nxt = cached_nxt + 1'b1;
    end
  end

  // a line that came back with an error is dropped rather than handed out
  always_comb begin
    free_nxt = free_r;
    if (i_refill_valid && i_refill_err) begin
      free_nxt = free_nxt - COUNT_W'(refill_items_r);
    end
    if (i_alloc && !i_free) begin
      free_nxt = free_nxt - 1'b1;
    end else if (i_free && !i_alloc) begin
      free_nxt = free_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cached_r       <= '0;
      depth_r        <= '0;
      bump_r         <= '0;
      bump_ptr_r     <= '0;
      free_r         <= '0;
      count_r        <= '0;
      busy_r         <= 1'b0;
      ready_r        <= 1'b0;
      refill_items_r <= '0;
      op_addr_r      <= '0;
    end else if (i_init) begin
      ready_r        <= 1'b1;
      cached_r       <= '0;
      depth_r        <= '0;
      bump_r         <= '0;
      bump_ptr_r     <= i_cfg_pool.base;
      free_r         <= i_cfg_pool.count;
      count_r        <= i_cfg_pool.count;
      busy_r         <= 1'b0;
      refill_items_r <= '0;
    end else begin
      cached_r <= cached_nxt;
      depth_r  <= depth_nxt;
      if (alloc_bump) begin
        bump_r     <= bump_r + 1'b1;
        bump_ptr_r <= bump_ptr_r + PTR_W'(UNITS);
      end
      free_r <= free_nxt;
      if (i_select) begin
        busy_r <= 1'b1;
      end else if (i_spill_done || i_refill_valid) begin
        busy_r <= 1'b0;
      end
      if (i_refill_issue) begin
        refill_items_r <= refill_items;
      end else if (i_refill_valid) begin
        refill_items_r <= '0;
      end
      if (i_spill_issue) begin
        op_addr_r <= o_spill_addr;
      end else if (i_refill_issue) begin
        op_addr_r <= o_refill_addr;
      end
    end
  end

  // cache rows, the refilled line lands below the cached positions
  // Each slot decodes its own write enable. An indexed write into the packed rows would
  // synthesize to shifters across all 864 bits.
  assign refill_write = i_refill_valid && !i_refill_err;

  for (genvar h = 0; h < 2; h++) begin : g_row
    for (genvar i = 0; i < LINE_ITEMS; i++) begin : g_item
      always_ff @(posedge i_clk) begin
        if (i_free && free_slot == {1'(h), ITEM_W'(i)}) begin
          slot_r[h][i] <= i_free_ptr;
        end else if (refill_write && refill_half == 1'(h) && i < int'(refill_items_r)) begin
          slot_r[h][i] <= i_refill_data[i*ITEM_BITS+:PTR_W];
        end
      end
    end
  end

  assign o_busy       = busy_r;
  assign o_free_count = free_r;
  assign o_depth      = depth_r;
  assign o_bump       = bump_r;
  assign o_cached     = COUNT_W'(cached_r);

`ifndef SYNTHESIS
  logic double_free;
  logic [COUNT_W-1:0] free_offset;

  always_comb begin
    double_free = 1'b0;
    for (int i = 0; i < CACHE_SLOTS; i++) begin
      if ((CACHE_INDEX_W'(i - int'(depth_r[CACHE_INDEX_W-1:0])) < CACHE_INDEX_W'(cached_r) || cached_r == CACHED_W'(CACHE_SLOTS))
          && slot_r[i/LINE_ITEMS][i%LINE_ITEMS] == i_free_ptr) begin
        double_free = 1'b1;
      end
    end
    free_offset = COUNT_W'(i_free_ptr - i_cfg_pool.base);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_free && double_free))
  else $error("bic_alloc_pool: pointer freed while it is in the cache");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> i_free_ptr >= i_cfg_pool.base
      && free_offset < count_r * COUNT_W'(UNITS) && free_offset % COUNT_W'(UNITS) == 0)
  else $error("bic_alloc_pool: freed pointer is not an item of the pool");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == COUNT_W'(cached_r) + depth_r + (ready_r ? count_r - bump_r : '0))
  else $error("bic_alloc_pool: free count differs from cached, stacked and never used items");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) cached_r + refill_items_r <= CACHED_W'(CACHE_SLOTS))
  else $error("bic_alloc_pool: cache over its size");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r |-> bump_r <= count_r)
  else $error("bic_alloc_pool: bump index past the pool");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_avail)
  else $error("bic_alloc_pool: allocation from an empty pool");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> o_free_ready)
  else $error("bic_alloc_pool: free into a full cache");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_select |-> !busy_r)
  else $error("bic_alloc_pool: second line operation while one is in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_spill_issue || i_refill_issue || i_spill_done || i_refill_valid) |-> busy_r)
  else $error("bic_alloc_pool: line operation without the pool being selected");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spill_issue |-> spill_items != '0)
  else $error("bic_alloc_pool: empty spill");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refill_issue |-> depth_r != '0 && cached_r + refill_items <= CACHED_W'(CACHE_SLOTS))
  else $error("bic_alloc_pool: refill without room or without stacked items");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refill_valid |-> refill_items_r != '0)
  else $error("bic_alloc_pool: refill data without a refill");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> !busy_r)
  else $error("bic_alloc_pool: INIT during a line operation");
`endif

endmodule

module bic_alloc_formal
  import bic_pkg::*;
#(
    parameter int ITEMS = 5,
    parameter int MEM_WAIT = 3,
    parameter int WAIT_LIMIT = 12
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_alloc_want,
    input logic [              1:0] i_alloc_kind,
    input logic                     i_free_want,
    input logic [$clog2(ITEMS)-1:0] i_free_item,
    input logic                     i_init_want,
    input logic                     i_flush_want,
    input logic                     i_rd_ready,
    input logic                     i_rd_go,
    input logic                     i_wr_ready,
    input logic                     i_wd_ready,
    input logic                     i_wr_go
);

  localparam int ITEM_INDEX_W = $clog2(ITEMS);
  localparam int ITEM_COUNT_W = $clog2(ITEMS + 1);
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int MEM_WAIT_W = $clog2(MEM_WAIT + 1);
  localparam int ITEM_BITS = 32;
  localparam logic [PTR_W-1:0] FRAME_BASE = PTR_W'(64);
  localparam logic [PTR_W-1:0] STACK_BASE = PTR_W'(32);
  localparam logic [COUNT_W-1:0] RESERVE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] LOW_WM = COUNT_W'(2);
  localparam logic [MEM_ADDR_W-1:0] STACK_ADDR = ptr_addr(STACK_BASE);

  cfg_t                                         cfg;

  logic                                         alloc_valid;
  alloc_kind_e                                  alloc_kind;
  logic                                         alloc_ready;
  logic                                         rsp_valid;
  logic                                         rsp_ok;
  logic         [       PTR_W-1:0]              rsp_ptr;
  logic                                         free_valid;
  logic         [       PTR_W-1:0]              free_ptr;
  logic                                         free_ready;
  logic                                         init;
  /* verilator lint_off UNUSEDSIGNAL */
  // INIT takes one cycle, so its done pulse carries nothing for the properties
  logic                                         init_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         flush;
  logic                                         flush_done;
  logic                                         idle;

  logic                                         rd_req_valid;
  mem_req_t                                     rd_req;
  logic                                         rd_req_ready;
  logic                                         rd_valid;
  mem_rd_info_t                                 rd_info;
  logic         [      DATA_W-1:0]              rd_data;
  logic                                         wr_req_valid;
  mem_req_t                                     wr_req;
  logic                                         wr_req_ready;
  logic                                         wd_valid;
  logic         [      DATA_W-1:0]              wd_data;
  logic         [      STRB_W-1:0]              wd_strb;
  logic                                         wd_ready;
  logic                                         wr_rsp_valid;
  mem_wr_rsp_t                                  wr_rsp;

  /* verilator lint_off UNUSEDSIGNAL */
  // only the frame pool is configured, and status and error outputs are not part of the properties
  logic         [       POOLS-1:0][COUNT_W-1:0] free_count;
  logic         [       POOLS-1:0][COUNT_W-1:0] stack_depth;
  logic         [       POOLS-1:0][COUNT_W-1:0] bump;
  logic         [       POOLS-1:0][COUNT_W-1:0] cached;
  logic                                         err_valid;
  err_rec_t                                     err;
  logic         [       STATS-1:0]              stat;
  /* verilator lint_on UNUSEDSIGNAL */

  // environment state
  logic                                         inited_r;
  logic                                         flushing_r;
  logic                                         hold_r;
  alloc_kind_e                                  hold_kind_r;
  logic         [       ITEMS-1:0]              owned_r;
  logic         [       ITEMS-1:0]              used_r;
  logic         [ITEM_COUNT_W-1:0]              owned_count;
  logic         [ITEM_COUNT_W-1:0]              outstanding;
  logic                                         expect_ok_r;
  logic         [      WAIT_W-1:0]              wait_r;

  // stack memory, one line holds every item of the pool
  logic         [       PTR_W-1:0]              stack_r      [ITEMS];
  logic                                         rd_busy_r;
  logic         [  MEM_WAIT_W-1:0]              rd_age_r;
  logic         [  MEM_WAIT_W-1:0]              rd_stall_r;
  logic                                         aw_taken_r;
  logic                                         w_taken_r;
  logic         [  MEM_WAIT_W-1:0]              wr_age_r;
  logic         [  MEM_WAIT_W-1:0]              aw_stall_r;
  logic         [  MEM_WAIT_W-1:0]              w_stall_r;
  logic         [       PTR_W-1:0]              wr_word_r    [ITEMS];
  logic         [       ITEMS-1:0]              wr_keep_r;

  logic                                         alloc_take;
  logic                                         free_take;
  logic                                         rd_take;
  logic                                         aw_take;
  logic                                         w_take;
  logic         [       PTR_W-1:0]              rsp_offset;
  logic         [ITEM_INDEX_W-1:0]              rsp_index;
  logic                                         rsp_item;
  logic         [     COUNT_W-1:0]              floor_count;
  logic         [     COUNT_W-1:0]              expect_free;
  logic                                         rd_line_ok;
  logic                                         wr_line_ok;

  // configuration, the frame pool only
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.pool[POOL_FRAME].base = FRAME_BASE;
    cfg.pool[POOL_FRAME].count = COUNT_W'(ITEMS);
    cfg.pool[POOL_FRAME].limit = (PTR_W + 1)'(FRAME_BASE) + (PTR_W + 1)'(ITEMS * 8);
    cfg.pool[POOL_FRAME].stack_base = STACK_BASE;
    cfg.frame_reserve = RESERVE;
    cfg.frame_low_wm = LOW_WM;
    cfg.frame_high_wm = COUNT_W'(ITEMS);
  end

  // requests, held until taken as the allocator requires
  assign alloc_valid = hold_r || (i_alloc_want && !init);
  assign alloc_kind = hold_r ? hold_kind_r : alloc_kind_e'(i_alloc_kind);
  assign alloc_take = alloc_valid && alloc_ready;

  // only an outstanding item is freed
  assign free_valid = i_free_want && (32'(i_free_item) < ITEMS) && owned_r[i_free_item];
  assign free_ptr = FRAME_BASE + PTR_W'({i_free_item, 3'b000});
  assign free_take = free_valid && free_ready;

  // commands only while idle, as the register block issues them
  assign init = i_init_want && idle && !flushing_r;
  assign flush = i_flush_want && idle && !flushing_r && !init;

  bic_alloc u_alloc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_pool     (POOL_FRAME),
      .i_alloc_kind     (alloc_kind),
      .o_alloc_ready    (alloc_ready),
      .o_alloc_rsp_valid(rsp_valid),
      .o_alloc_rsp_ok   (rsp_ok),
      .o_alloc_rsp_ptr  (rsp_ptr),
      .i_free_valid     (free_valid),
      .i_free_pool      (POOL_FRAME),
      .i_free_ptr       (free_ptr),
      .o_free_ready     (free_ready),
      .o_rd_req_valid   (rd_req_valid),
      .o_rd_req         (rd_req),
      .i_rd_req_ready   (rd_req_ready),
      .i_rd_valid       (rd_valid),
      .i_rd_info        (rd_info),
      .i_rd_data        (rd_data),
      .o_wr_req_valid   (wr_req_valid),
      .o_wr_req         (wr_req),
      .i_wr_req_ready   (wr_req_ready),
      .o_wd_valid       (wd_valid),
      .o_wd_data        (wd_data),
      .o_wd_strb        (wd_strb),
      .i_wd_ready       (wd_ready),
      .i_wr_rsp_valid   (wr_rsp_valid),
      .i_wr_rsp         (wr_rsp),
      .i_init           (init),
      .o_init_done      (init_done),
      .i_flush          (flush),
      .o_flush_done     (flush_done),
      .o_idle           (idle),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_stat           (stat),
      .o_free_count     (free_count),
      .o_stack_depth    (stack_depth),
      .o_bump           (bump),
      .o_cached         (cached)
  );

  // memory, every handshake and response within MEM_WAIT cycles
  assign rd_req_ready = !rd_busy_r && (i_rd_ready || rd_stall_r == MEM_WAIT_W'(MEM_WAIT));
  assign rd_take = rd_req_valid && rd_req_ready;
  assign rd_valid = rd_busy_r && (i_rd_go || rd_age_r == MEM_WAIT_W'(MEM_WAIT));

  always_comb begin
    rd_info = '0;
    rd_info.src = SRC_W'(RD_SRC_ALLOC);
    rd_info.ctx = CTX_W'(POOL_FRAME);
    rd_info.last = 1'b1;
    rd_data = '0;
    for (int i = 0; i < ITEMS; i++) begin
      rd_data[i*ITEM_BITS+:PTR_W] = stack_r[i];
    end
  end

  // one line of the frame stack, single beat, answered by pool context
  assign rd_line_ok = rd_req.addr == STACK_ADDR && rd_req.len == '0 && rd_req.cls == CLS_HOST &&
      rd_req.ctx == CTX_W'(POOL_FRAME);
  assign wr_line_ok = wr_req.addr == STACK_ADDR && wr_req.len == '0 && wr_req.cls == CLS_HOST &&
      wr_req.ctx == CTX_W'(POOL_FRAME) &&
      wd_strb[STRB_W-1:ITEMS*4] == '0;

  assign wr_req_ready = !aw_taken_r && (i_wr_ready || aw_stall_r == MEM_WAIT_W'(MEM_WAIT));
  assign wd_ready = !w_taken_r && (i_wd_ready || w_stall_r == MEM_WAIT_W'(MEM_WAIT));
  assign aw_take = wr_req_valid && wr_req_ready;
  assign w_take = wd_valid && wd_ready;
  assign wr_rsp_valid = aw_taken_r && w_taken_r && (i_wr_go || wr_age_r == MEM_WAIT_W'(MEM_WAIT));

  always_comb begin
    wr_rsp = '0;
    wr_rsp.src = SRC_W'(WR_SRC_ALLOC);
    wr_rsp.ctx = CTX_W'(POOL_FRAME);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_age_r   <= '0;
      rd_stall_r <= '0;
      aw_taken_r <= 1'b0;
      w_taken_r  <= 1'b0;
      wr_age_r   <= '0;
      aw_stall_r <= '0;
      w_stall_r  <= '0;
    end else begin
      if (rd_take) begin
        rd_busy_r <= 1'b1;
        rd_age_r  <= '0;
      end else if (rd_valid) begin
        rd_busy_r <= 1'b0;
      end else if (rd_busy_r) begin
        rd_age_r <= rd_age_r + 1'b1;
      end
      rd_stall_r <= (rd_req_valid && !rd_req_ready) ? rd_stall_r + 1'b1 : '0;

      if (aw_take) begin
        aw_taken_r <= 1'b1;
      end else if (wr_rsp_valid) begin
        aw_taken_r <= 1'b0;
      end
      if (w_take) begin
        w_taken_r <= 1'b1;
      end else if (wr_rsp_valid) begin
        w_taken_r <= 1'b0;
      end
      if (!(aw_taken_r && w_taken_r)) begin
        wr_age_r <= '0;
      end else if (!wr_rsp_valid) begin
        wr_age_r <= wr_age_r + 1'b1;
      end
      aw_stall_r <= (wr_req_valid && !wr_req_ready) ? aw_stall_r + 1'b1 : '0;
      w_stall_r  <= (wd_valid && !wd_ready) ? w_stall_r + 1'b1 : '0;
    end
  end

  // the line is written when its B is sent, the latest point memory may choose
  always_ff @(posedge i_clk) begin
    if (w_take) begin
      for (int i = 0; i < ITEMS; i++) begin
        wr_word_r[i] <= wd_data[i*ITEM_BITS+:PTR_W];
        wr_keep_r[i] <= wd_strb[i*4];
      end
    end
    if (wr_rsp_valid) begin
      for (int i = 0; i < ITEMS; i++) begin
        if (wr_keep_r[i]) begin
          stack_r[i] <= wr_word_r[i];
        end
      end
    end
  end

  // ownership, one bit per item
  always_comb begin
    owned_count = '0;
    for (int i = 0; i < ITEMS; i++) begin
      owned_count = owned_count + ITEM_COUNT_W'(owned_r[i]);
    end
    outstanding = owned_count + ITEM_COUNT_W'(rsp_valid && rsp_ok);
    rsp_offset = rsp_ptr - FRAME_BASE;
    rsp_index = ITEM_INDEX_W'(rsp_offset >> 3);
    rsp_item = (rsp_ptr >= FRAME_BASE) && (rsp_offset[2:0] == '0) &&
        ((rsp_offset >> 3) < PTR_W'(ITEMS));
    case (alloc_kind)
      ALLOC_ZFILL:  floor_count = RESERVE;
      ALLOC_POLICY: floor_count = (RESERVE > LOW_WM) ? RESERVE : LOW_WM;
      default:      floor_count = '0;
    endcase
    expect_free = inited_r ? COUNT_W'(ITEMS) - COUNT_W'(outstanding) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inited_r   <= 1'b0;
      flushing_r <= 1'b0;
      hold_r     <= 1'b0;
      owned_r    <= '0;
      used_r     <= '0;
      wait_r     <= '0;
    end else begin
      if (init) begin
        inited_r <= 1'b1;
      end
      if (flush) begin
        flushing_r <= 1'b1;
      end else if (flush_done) begin
        flushing_r <= 1'b0;
      end
      hold_r <= alloc_valid && !alloc_ready;
      if (init) begin
        owned_r <= '0;
        used_r  <= '0;
      end else begin
        if (rsp_valid && rsp_ok && rsp_item) begin
          owned_r[rsp_index] <= 1'b1;
          used_r[rsp_index]  <= 1'b1;
        end
        if (free_take) begin
          owned_r[i_free_item] <= 1'b0;
        end
      end
      wait_r <= (alloc_valid && !alloc_ready && !flushing_r && !init) ? wait_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_kind_r <= alloc_kind;
    if (alloc_take) begin
      expect_ok_r <= inited_r && (COUNT_W'(ITEMS) - COUNT_W'(outstanding) > floor_count);
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  alloc_unique :
  assert property (@(posedge i_clk) !i_rst_n || !(rsp_valid && rsp_ok) ||
      (rsp_item && !owned_r[rsp_index]));

  free_count_match :
  assert property (@(posedge i_clk) !i_rst_n || free_count[POOL_FRAME] == expect_free);

  refuse_rule :
  assert property (@(posedge i_clk) !i_rst_n || !rsp_valid || rsp_ok == expect_ok_r);

  alloc_wait :
  assert property (@(posedge i_clk) !i_rst_n || wait_r < WAIT_W'(WAIT_LIMIT));

  stack_line :
  assert property (@(posedge i_clk) !i_rst_n ||
      ((!rd_take || rd_line_ok) && (!aw_take || wr_line_ok)));

  cover_refill :
  cover property (@(posedge i_clk) i_rst_n && rd_valid);

  cover_spill :
  cover property (@(posedge i_clk) i_rst_n && wr_rsp_valid);

  cover_refused :
  cover property (@(posedge i_clk) i_rst_n && rsp_valid && !rsp_ok && inited_r);

  cover_reuse :
  cover property (@(posedge i_clk) i_rst_n && rsp_valid && rsp_ok && rsp_item && used_r[rsp_index]);
`else
  alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid && rsp_ok |->
      rsp_item && !owned_r[rsp_index])
  else $error("bic_alloc_formal: pointer handed out while outstanding");

  free_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count[POOL_FRAME] == expect_free)
  else
    $error("bic_alloc_formal: free count %0d, expected %0d", free_count[POOL_FRAME], expect_free);

  refuse_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid |-> rsp_ok == expect_ok_r)
  else $error("bic_alloc_formal: allocation answered ok=%0d, expected %0d", rsp_ok, expect_ok_r);

  alloc_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_valid && !alloc_ready &&
      !flushing_r |-> ##[1:WAIT_LIMIT] alloc_ready || flushing_r || !i_rst_n)
  else $error("bic_alloc_formal: allocation waited %0d cycles", WAIT_LIMIT);

  stack_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take || aw_take |->
      (!rd_take || rd_line_ok) && (!aw_take || wr_line_ok))
  else $error("bic_alloc_formal: stack access outside the stack line");
`endif

endmodule

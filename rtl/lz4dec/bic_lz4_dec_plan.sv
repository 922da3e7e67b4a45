module bic_lz4_dec_plan
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // run queue heads of both contexts
    input  logic  [CLASSES-1:0][$clog2(QUEUE_DEPTH+1)-1:0] i_count,
    input  logic  [CLASSES-1:0][       $clog2(RUNS+1)-1:0] i_push,
    input  run_t  [CLASSES-1:0][                 RUNS-1:0] i_heads,
    output logic  [CLASSES-1:0][       $clog2(RUNS+1)-1:0] o_pop,
    input  logic                                           i_urgent,
    // planned window
    output plan_t                                          o_plan
);

  localparam int PUSH_W = $clog2(RUNS + 1);
  localparam int RUN_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int COLORINGS = 2 ** (RUNS - 1);

  dec_class_e ctx_r;
  logic [CLASSES-1:0][OUT_POS_W-1:0] pos_r;
  plan_t plan_r;

  logic [CLASSES-1:0] ready_next;
  dec_class_e ctx_nxt;
  run_t [RUNS-1:0] heads;
  logic [RUN_COUNT_W-1:0] count;
  logic [OUT_POS_W-1:0] pos;
  logic [OUT_POS_W-1:0] pos_nxt;
  logic work;
  logic job_end;

  logic [RUNS-1:0][OUT_POS_W-1:0] left;
  logic [RUNS-1:0] room_after;
  logic [RUNS-1:0] fits;
  logic [RUNS-1:0] hist;
  logic [RUNS-1:0][WIN_BYTES-1:0] banks;
  logic [RUNS-1:0][RUNS-1:0] clash;
  logic [RUNS-1:0] take;
  logic [RUNS-1:0] last;
  logic [PUSH_W-1:0] pops;
  logic [COLORINGS-1:0] coloring_ok;
  logic [RUNS-1:0] port;

  // source banks of the bytes from lane lo up to lane hi of the window, all when full
  function automatic logic [WIN_BYTES-1:0] bank_arc(input logic [LANE_W-1:0] lo,
                                                    input logic [LANE_W-1:0] hi, input logic full);
    logic [WIN_BYTES-1:0] arc;
    logic [LANE_W-1:0] distance;
    for (int b = 0; b < WIN_BYTES; b++) begin
      distance = LANE_W'(b) - lo;
      arc[b]   = full || (distance < hi - lo);
    end
    return arc;
  endfunction

  // context for the next cycle: host first, an urgent promotion once released
  for (genvar c = 0; c < CLASSES; c++) begin : g_ready
    assign ready_next[c] = (i_count[c] != RUN_COUNT_W'(o_pop[c])) || (i_push[c] != '0);
  end

  assign ctx_nxt = (ready_next[DEC_PROMO] && (!ready_next[DEC_HOST] || i_urgent)) ?
      DEC_PROMO : DEC_HOST;

  assign heads = i_heads[ctx_r];
  assign count = i_count[ctx_r];
  assign pos = pos_r[ctx_r];
  assign work = (count != '0);
  assign job_end = (heads[0].kind == RUN_END);

  // every head at once from its end position: run k starts where run k-1 ends
  always_comb begin
    logic [LANE_W-1:0] start;
    logic [LANE_W-1:0] lo;
    logic [LANE_W-1:0] hi;
    for (int k = 0; k < RUNS; k++) begin
      left[k] = heads[k].end_pos - pos;
      room_after[k] = (left[k] < OUT_POS_W'(WIN_BYTES));
      fits[k] = (left[k] <= OUT_POS_W'(WIN_BYTES));
      start = (k == 0) ? '0 : left[(k+RUNS-1)%RUNS][LANE_W-1:0];

      // a match needs a port when its first lane reaches past the recent sixteen bytes
      hist[k] = (heads[k].kind == RUN_MATCH) && ((heads[k].offset[OFFSET_W-1:LANE_W+1] != '0) ||
          (heads[k].offset[LANE_W] && heads[k].offset[LANE_W-1:0] > start));
      lo = ((k == 0) ? pos[LANE_W-1:0] : heads[(k+RUNS-1)%RUNS].end_pos[LANE_W-1:0]) -
          heads[k].offset[LANE_W-1:0];
      hi = (fits[k] ? heads[k].end_pos[LANE_W-1:0] : pos[LANE_W-1:0]) - heads[k].offset[LANE_W-1:0];
      banks[k] = bank_arc(lo, hi, (k == 0) && !room_after[0]);
    end
  end

  always_comb begin
    clash = '0;
    for (int k = 1; k < RUNS; k++) begin
      for (int e = 0; e < k; e++) begin
        clash[k][e] = hist[k] && hist[e] && ((banks[k] & banks[e]) != '0);
      end
    end
  end

  // a run joins the window while the runs before it end inside it, and while the matches
  // so far can still be split over the two ports, which fails only on an odd cycle of
  // clashes (three runs that clash pairwise)
  always_comb begin
    logic joined;
    joined  = work && !job_end;
    take[0] = joined;
    for (int k = 1; k < RUNS; k++) begin
      joined = joined && room_after[k-1] && (k < 32'(count)) && (heads[k].kind != RUN_END);
      for (int e = 1; e < k; e++) begin
        for (int d = 0; d < e; d++) begin
          if (clash[k][e] && clash[k][d] && clash[e][d]) begin
            joined = 1'b0;
          end
        end
      end
      take[k] = joined;
    end
    for (int k = 0; k < RUNS; k++) begin
      last[k] = take[k] && ((k == RUNS - 1) || !take[(k+1)%RUNS]);
    end
  end

  // first port assignment that separates every clash of the runs taken, run 0 on port 0
  always_comb begin
    logic [RUNS-1:0] color;
    port = '0;
    for (int a = COLORINGS - 1; a >= 0; a--) begin
      color = {(RUNS - 1)'(a), 1'b0};
      coloring_ok[a] = 1'b1;
      for (int k = 1; k < RUNS; k++) begin
        for (int e = 0; e < k; e++) begin
          if (take[k] && clash[k][e] && color[k] == color[e]) begin
            coloring_ok[a] = 1'b0;
          end
        end
      end
      if (coloring_ok[a]) begin
        port = color;
      end
    end
  end

  // pops and the next position
  always_comb begin
    pops = '0;
    pos_nxt = pos;
    if (work && job_end) begin
      pops = PUSH_W'(1);
      pos_nxt = '0;
    end else begin
      for (int k = 0; k < RUNS; k++) begin
        if (last[k]) begin
          pops = fits[k] ? PUSH_W'(k + 1) : PUSH_W'(k);
          pos_nxt = fits[k] ? heads[k].end_pos : pos + OUT_POS_W'(WIN_BYTES);
        end
      end
    end
  end

  always_comb begin
    o_pop = '0;
    o_pop[ctx_r] = pops;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= DEC_HOST;
      pos_r <= '0;
      plan_r.valid <= 1'b0;
    end else begin
      ctx_r <= ctx_nxt;
      pos_r[ctx_r] <= pos_nxt;
      plan_r.valid <= work;
    end
  end

  // window toward the executor, off the loop above
  always_ff @(posedge i_clk) begin
    plan_r.ctx   <= ctx_r;
    plan_r.pos   <= pos;
    plan_r.last  <= job_end;
    plan_r.code  <= heads[0].code;
    plan_r.count <= '0;
    for (int k = 0; k < RUNS; k++) begin
      plan_r.runs[k].valid <= take[k];
      plan_r.runs[k].kind <= heads[k].kind;
      plan_r.runs[k].start <= (k == 0) ? '0 : left[(k+RUNS-1)%RUNS][LANE_W:0];
      plan_r.runs[k].count <= (fits[k] ? left[k][LANE_W:0] : (LANE_W + 1)'(WIN_BYTES)) -
          ((k == 0) ? '0 : left[(k+RUNS-1)%RUNS][LANE_W:0]);
      plan_r.runs[k].skip <= (k == 0) ? heads[0].len[LANE_W-1:0] - left[0][LANE_W-1:0] : '0;
      plan_r.runs[k].offset <= heads[k].offset;
      plan_r.runs[k].hist <= hist[k];
      plan_r.runs[k].port <= port[k];
      plan_r.runs[k].banks <= banks[k];
      plan_r.runs[k].data <= heads[k].data;
      if (last[k]) begin
        plan_r.count <= fits[k] ? left[k][LANE_W:0] : (LANE_W + 1)'(WIN_BYTES);
      end
    end
  end

  assign o_plan = plan_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take[0] |-> left[0] != '0)
  else $error("bic_lz4_dec_plan: window with work but no bytes");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      work && !job_end |-> {1'b0, pos_nxt} <= (OUT_POS_W + 1)'(BLOCK_BYTES))
  else $error("bic_lz4_dec_plan: window past the end of the block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) take[0] |-> left[0] <= heads[0].len)
  else $error("bic_lz4_dec_plan: head run starts after the window");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) work |-> coloring_ok != '0)
  else $error("bic_lz4_dec_plan: no port assignment for the runs taken");

  for (genvar k = 1; k < RUNS; k++) begin : g_bank_check
    for (genvar e = 0; e < k; e++) begin : g_earlier
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          plan_r.valid && plan_r.runs[k].valid && plan_r.runs[k].hist && plan_r.runs[e].valid &&
          plan_r.runs[e].hist && plan_r.runs[k].port == plan_r.runs[e].port |->
          (plan_r.runs[k].banks & plan_r.runs[e].banks) == '0)
      else $error("bic_lz4_dec_plan: two matches read one history bank of a port");
    end
  end
`endif

endmodule

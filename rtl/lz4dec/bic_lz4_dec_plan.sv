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
    input  run_t  [CLASSES-1:0][                 RUNS-1:0] i_heads,
    output logic  [CLASSES-1:0][       $clog2(RUNS+1)-1:0] o_pop,
    // age of the oldest job of each context
    input  logic  [CLASSES-1:0][            SEQ_NUM_W-1:0] i_seq,
    input  logic                                           i_urgent,
    // planned window
    output plan_t                                          o_plan
);

  localparam int PUSH_W = $clog2(RUNS + 1);
  localparam logic [LANE_W:0] FULL = (LANE_W + 1)'(WIN_BYTES);

  logic [CLASSES-1:0][OUT_POS_W-1:0] used_r;
  logic [CLASSES-1:0][OUT_POS_W-1:0] pos_r;
  plan_t plan_r;

  logic [CLASSES-1:0] ready;
  logic promo_first;
  dec_class_e ctx;
  logic [SEQ_NUM_W-1:0] age_gap;
  run_t [RUNS-1:0] heads;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] count;

  plan_t plan_nxt;
  logic [PUSH_W-1:0] pops;
  logic [OUT_POS_W-1:0] used_nxt;
  logic [LANE_W:0] fill;
  logic stop;
  logic [PORTS-1:0][WIN_BYTES-1:0] port_banks;
  logic [WIN_BYTES-1:0] banks;
  logic [LANE_W-1:0] first_bank;
  logic [PORTS-1:0] port_free;
  logic [OUT_POS_W-1:0] avail;
  logic [LANE_W:0] room;
  logic [LANE_W:0] take;
  logic need_port;

  function automatic logic [WIN_BYTES-1:0] bank_span(input logic [LANE_W-1:0] first,
                                                     input logic [LANE_W:0] length);
    logic [WIN_BYTES-1:0] span;
    logic [LANE_W-1:0] distance;
    for (int b = 0; b < WIN_BYTES; b++) begin
      distance = LANE_W'(b) - first;
      span[b]  = (LANE_W + 1)'(distance) < length;
    end
    return span;
  endfunction

  // context choice: host first, an urgent promotion when its job is older
  assign ready[DEC_HOST] = (i_count[DEC_HOST] != '0);
  assign ready[DEC_PROMO] = (i_count[DEC_PROMO] != '0);
  assign age_gap = i_seq[DEC_PROMO] - i_seq[DEC_HOST];
  assign promo_first = ready[DEC_PROMO] && (!ready[DEC_HOST] || (i_urgent && age_gap[SEQ_NUM_W-1]));
  assign ctx = promo_first ? DEC_PROMO : DEC_HOST;
  assign heads = i_heads[ctx];
  assign count = i_count[ctx];

  // fill the window across run boundaries
  always_comb begin
    plan_nxt = '0;
    plan_nxt.ctx = ctx;
    plan_nxt.pos = pos_r[ctx];
    pops = '0;
    used_nxt = used_r[ctx];
    fill = '0;
    stop = 1'b0;
    port_banks = '0;
    banks = '0;
    first_bank = '0;
    port_free = '0;
    avail = '0;
    room = '0;
    take = '0;
    need_port = 1'b0;

    if (ready[ctx]) begin
      plan_nxt.valid = 1'b1;
      if (heads[0].kind == RUN_END) begin
        plan_nxt.last = 1'b1;
        plan_nxt.code = heads[0].code;
        pops = PUSH_W'(1);
        used_nxt = '0;
      end else begin
        for (int k = 0; k < RUNS; k++) begin
          avail = heads[k].len - ((k == 0) ? used_r[ctx] : '0);
          room = FULL - fill;
          take = (avail < OUT_POS_W'(room)) ? (LANE_W + 1)'(avail) : room;
          need_port = (heads[k].kind == RUN_MATCH) &&
              ({1'b0, heads[k].offset} > (OFFSET_W + 1)'(fill) + (OFFSET_W + 1)'(WIN_BYTES));

          // history banks of the source bytes, a port serves every run whose banks it has free
          first_bank = pos_r[ctx][LANE_W-1:0] + fill[LANE_W-1:0] - heads[k].offset[LANE_W-1:0];
          banks = bank_span(first_bank, take);
          for (int m = 0; m < PORTS; m++) begin
            port_free[m] = (port_banks[m] & banks) == '0;
          end

          if (stop || k >= 32'(count) || heads[k].kind == RUN_END || fill == FULL ||
              (need_port && port_free == '0)) begin
            stop = 1'b1;
          end else begin
            plan_nxt.runs[k].valid  = 1'b1;
            plan_nxt.runs[k].kind   = heads[k].kind;
            plan_nxt.runs[k].start  = fill;
            plan_nxt.runs[k].count  = take;
            plan_nxt.runs[k].skip   = (k == 0) ? used_r[ctx][LANE_W-1:0] : '0;
            plan_nxt.runs[k].offset = heads[k].offset;
            plan_nxt.runs[k].hist   = need_port;
            plan_nxt.runs[k].port   = !port_free[0];
            plan_nxt.runs[k].banks  = banks;
            plan_nxt.runs[k].data   = heads[k].data;
            if (need_port) begin
              port_banks[!port_free[0]] = port_banks[!port_free[0]] | banks;
            end
            fill = fill + take;
            if (OUT_POS_W'(take) == avail) begin
              pops = PUSH_W'(k + 1);
              used_nxt = '0;
            end else begin
              used_nxt = ((k == 0) ? used_r[ctx] : '0) + OUT_POS_W'(take);
              stop = 1'b1;
            end
          end
        end
        plan_nxt.count = fill;
      end
    end
  end

  always_comb begin
    o_pop = '0;
    o_pop[ctx] = pops;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      pos_r <= '0;
      plan_r.valid <= 1'b0;
    end else begin
      plan_r.valid <= plan_nxt.valid;
      if (plan_nxt.valid) begin
        used_r[ctx] <= used_nxt;
        pos_r[ctx]  <= plan_nxt.last ? '0 : pos_r[ctx] + OUT_POS_W'(fill);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    plan_r.ctx   <= plan_nxt.ctx;
    plan_r.pos   <= plan_nxt.pos;
    plan_r.count <= plan_nxt.count;
    plan_r.last  <= plan_nxt.last;
    plan_r.code  <= plan_nxt.code;
    plan_r.runs  <= plan_nxt.runs;
  end

  assign o_plan = plan_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready[ctx] && heads[0].kind != RUN_END |-> fill != '0)
  else $error("bic_lz4_dec_plan: window with work but no bytes");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) plan_nxt.valid |-> fill <= FULL)
  else $error("bic_lz4_dec_plan: window overfilled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      plan_nxt.valid && !plan_nxt.last |-> {1'b0, pos_r[ctx]} + (OUT_POS_W + 1)'(fill) <=
      (OUT_POS_W + 1)'(BLOCK_BYTES))
  else $error("bic_lz4_dec_plan: window past the end of the block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      heads[0].kind == RUN_END && ready[ctx] |-> used_r[ctx] == '0)
  else $error("bic_lz4_dec_plan: job end with a run half taken");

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

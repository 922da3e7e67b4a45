module bic_policy_cand
  import bic_pkg::*;
  import bic_policy_pkg::*;
#(
    parameter int ENTRIES = CAND_SLOTS
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic [ HOT_W-1:0] i_promote_thresh,
    input  logic              i_gate,
    input  logic              i_hint_valid,
    input  logic [PAGE_W-1:0] i_hint_page,
    input  logic [ HOT_W-1:0] i_hint_count,
    output logic              o_promo_valid,
    output logic [PAGE_W-1:0] o_promo_page,
    input  logic              i_promo_ready,
    input  logic              i_done_valid,
    input  logic [PAGE_W-1:0] i_done_page,
    output logic              o_idle
);

  localparam int HINT_W = PAGE_W + HOT_W;
  localparam int HINT_COUNT_W = $clog2(HINT_DEPTH + 1);
  localparam int CROSS_COUNT_W = $clog2(CROSS_DEPTH + 1);
  localparam int OFFER_W = $clog2(OFFER_MAX + 1);

  // table
  logic   [      ENTRIES-1:0]                  valid_r;
  logic   [      ENTRIES-1:0]                  queued_r;
  logic   [      ENTRIES-1:0][     PAGE_W-1:0] page_r;
  logic   [      ENTRIES-1:0][      HOT_W-1:0] count_r;
  logic   [      ENTRIES-1:0][CROSS_SEQ_W-1:0] seq_r;

  // hint queue
  /* verilator lint_off UNUSEDSIGNAL */  // the queue itself drops a hint when full
  logic                                        hint_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        hint_head_valid;
  logic   [       HINT_W-1:0]                  hint_head;
  logic                                        hint_pop;
  logic   [ HINT_COUNT_W-1:0]                  hint_count;

  // compare stage
  logic                                        check_valid_r;
  logic   [       PAGE_W-1:0]                  check_page_r;
  logic   [        HOT_W-1:0]                  check_count_r;
  logic   [      ENTRIES-1:0]                  check_match;
  logic                                        check_hit;
  logic   [       CAND_W-1:0]                  check_slot;
  logic                                        check_queued;
  logic                                        check_busy;

  // write stage
  logic                                        write_valid_r;
  logic   [       PAGE_W-1:0]                  write_page_r;
  logic   [        HOT_W-1:0]                  write_count_r;
  logic                                        write_hit_r;
  logic   [       CAND_W-1:0]                  write_hit_slot_r;
  logic                                        write_queued_r;
  logic                                        write_drop_r;
  logic                                        write_go;
  logic                                        write_done;
  logic   [       CAND_W-1:0]                  write_slot;
  logic                                        write_cross;

  // minimum search
  logic                                        min_valid;
  logic   [       CAND_W-1:0]                  min_slot;

  // crossing order
  logic                                        cross_ready;
  logic                                        cross_head_valid;
  cross_t                                      cross_head;
  cross_t                                      cross_new;
  logic                                        cross_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic   [CROSS_COUNT_W-1:0]                  cross_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [  CROSS_SEQ_W-1:0]                  seq_next_r;
  logic                                        head_live;
  logic                                        take;

  // offers handed to the engine
  logic                                        offer_valid_r;
  logic   [       PAGE_W-1:0]                  offer_page_r;
  logic                                        promo_fire;
  logic   [    OFFER_MAX-1:0]                  wait_valid_r;
  logic   [    OFFER_MAX-1:0][     PAGE_W-1:0] wait_page_r;
  logic   [    OFFER_MAX-1:0]                  wait_free_first;
  logic   [    OFFER_MAX-1:0]                  done_match;
  logic   [      OFFER_W-1:0]                  out_count_r;

  // table write port, one slot per cycle
  logic                                        table_write;
  logic   [       CAND_W-1:0]                  table_slot;

  function automatic logic [CAND_W-1:0] encode(input logic [ENTRIES-1:0] onehot);
    logic [CAND_W-1:0] index;
    index = '0;
    for (int s = 0; s < ENTRIES; s++) begin
      if (onehot[s]) begin
        index = index | CAND_W'(s);
      end
    end
    return index;
  endfunction

  // hint queue, a hint that finds it full is dropped
  bic_fifo #(
      .WIDTH(HINT_W),
      .DEPTH(HINT_DEPTH)
  ) u_hint_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_clear),
      .i_valid(i_hint_valid),
      .o_ready(hint_ready),
      .i_data ({i_hint_page, i_hint_count}),
      .o_valid(hint_head_valid),
      .i_ready(hint_pop),
      .o_data (hint_head),
      .o_count(hint_count)
  );

  // one hint in the compare or write stage at a time, so a compare always sees the
  // previous write
  assign hint_pop = hint_head_valid && !check_valid_r && (!write_valid_r || write_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= hint_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hint_pop) begin
      {check_page_r, check_count_r} <= hint_head;
    end
  end

  // duplicate check against the table and the pages held by the engine
  always_comb begin
    for (int s = 0; s < ENTRIES; s++) begin
      check_match[s] = valid_r[s] && (page_r[s] == check_page_r);
    end
  end

  assign check_hit = |check_match;
  assign check_slot = encode(check_match);
  assign check_queued = |(check_match & queued_r);

  always_comb begin
    check_busy = offer_valid_r && (offer_page_r == check_page_r);
    for (int i = 0; i < OFFER_MAX; i++) begin
      check_busy = check_busy || (wait_valid_r[i] && (wait_page_r[i] == check_page_r));
    end
    if (take && (page_r[cross_head.slot] == check_page_r)) begin
      check_busy = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_valid_r <= 1'b0;
    end else if (check_valid_r) begin
      write_valid_r <= 1'b1;
    end else if (write_done) begin
      write_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      write_page_r <= check_page_r;
      write_count_r <= check_count_r;
      write_hit_r <= check_hit;
      write_hit_slot_r <= check_slot;
      write_queued_r <= check_queued;
      write_drop_r <= check_busy;
    end
  end

  // update in place, or take the search result (a free slot first, else the lowest count)
  assign write_go = write_valid_r && !write_drop_r && (write_hit_r || min_valid);
  assign write_done = write_valid_r && (write_drop_r || write_hit_r || min_valid);
  assign write_slot = write_hit_r ? write_hit_slot_r : min_slot;
  assign write_cross = write_go && (write_count_r >= i_promote_thresh) &&
      !(write_hit_r && write_queued_r) && cross_ready;

  // crossing order
  assign cross_new.slot = write_slot;
  assign cross_new.seq = seq_next_r;

  bic_fifo #(
      .WIDTH($bits(cross_t)),
      .DEPTH(CROSS_DEPTH)
  ) u_cross_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_clear),
      .i_valid(write_cross),
      .o_ready(cross_ready),
      .i_data (cross_new),
      .o_valid(cross_head_valid),
      .i_ready(cross_pop),
      .o_data (cross_head),
      .o_count(cross_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seq_next_r <= '0;
    end else if (write_cross) begin
      seq_next_r <= seq_next_r + 1'b1;
    end
  end

  // the head is stale once its slot was replaced, taken or crossed again
  assign head_live = valid_r[cross_head.slot] && queued_r[cross_head.slot] &&
      (seq_r[cross_head.slot] == cross_head.seq);

  assign take = cross_head_valid && head_live && i_gate && !write_go &&
      (!offer_valid_r || promo_fire) && (out_count_r < OFFER_W'(OFFER_MAX));
  assign cross_pop = cross_head_valid && (!head_live || take);

  assign table_write = write_go || take;
  assign table_slot = write_go ? write_slot : cross_head.slot;

  // table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r  <= '0;
      queued_r <= '0;
    end else if (write_go) begin
      valid_r[write_slot]  <= 1'b1;
      queued_r[write_slot] <= write_cross || (write_hit_r && write_queued_r);
    end else if (take) begin
      valid_r[cross_head.slot]  <= 1'b0;
      queued_r[cross_head.slot] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_go) begin
      page_r[write_slot]  <= write_page_r;
      count_r[write_slot] <= write_count_r;
      if (write_cross) begin
        seq_r[write_slot] <= seq_next_r;
      end
    end
  end

  bic_policy_min #(
      .ENTRIES(ENTRIES)
  ) u_min (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_slot_valid  (valid_r),
      .i_slot_count  (count_r),
      .i_write       (table_write),
      .i_write_slot  (table_slot),
      .o_result_valid(min_valid),
      .o_result_slot (min_slot)
  );

  // offer register
  assign promo_fire = offer_valid_r && i_promo_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      offer_valid_r <= 1'b0;
    end else if (take) begin
      offer_valid_r <= 1'b1;
    end else if (promo_fire) begin
      offer_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      offer_page_r <= page_r[cross_head.slot];
    end
  end

  // pages with the engine until their done
  always_comb begin
    wait_free_first = '0;
    for (int i = OFFER_MAX - 1; i >= 0; i--) begin
      if (!wait_valid_r[i]) begin
        wait_free_first = '0;
        wait_free_first[i] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < OFFER_MAX; i++) begin
      done_match[i] = i_done_valid && wait_valid_r[i] && (wait_page_r[i] == i_done_page);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_valid_r <= '0;
    end else begin
      wait_valid_r <= (wait_valid_r & ~done_match) | (promo_fire ? wait_free_first : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < OFFER_MAX; i++) begin
      if (promo_fire && wait_free_first[i]) begin
        wait_page_r[i] <= offer_page_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_count_r <= '0;
    end else begin
      out_count_r <= out_count_r + OFFER_W'(take) - OFFER_W'(|done_match);
    end
  end

  assign o_promo_valid = offer_valid_r;
  assign o_promo_page = offer_page_r;
  assign o_idle = (hint_count == '0) && !check_valid_r && !write_valid_r;

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] dup_match;
  logic               in_flight;

  always_comb begin
    for (int s = 0; s < ENTRIES; s++) begin
      dup_match[s] = valid_r[s] && (page_r[s] == write_page_r) && (CAND_W'(s) != write_slot);
    end
  end

  assign in_flight = offer_valid_r || (wait_valid_r != '0);

  // no page twice in the table
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_go |-> dup_match == '0)
  else $error("bic_policy_cand: duplicate page written");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_match))
  else $error("bic_policy_cand: page held in two slots");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_valid_r && check_valid_r))
  else $error("bic_policy_cand: two hints in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !write_go)
  else $error("bic_policy_cand: two table writes");

  // offer handshake and engine protocol
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_promo_valid && !i_promo_ready |=>
                   o_promo_valid && $stable(
      o_promo_page
  ))
  else $error("bic_policy_cand: offer withdrawn");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> done_match != '0)
  else $error("bic_policy_cand: done for a page not offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(done_match))
  else $error("bic_policy_cand: page offered twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r == OFFER_W'($countones(
      wait_valid_r
  )) + OFFER_W'(offer_valid_r))
  else $error("bic_policy_cand: offer count out of step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_flight |-> out_count_r == '0)
  else $error("bic_policy_cand: offers counted with none in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r == (queued_r & valid_r))
  else $error("bic_policy_cand: queued slot not valid");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cross_count <= CROSS_COUNT_W'(CROSS_DEPTH))
  else $error("bic_policy_cand: crossing queue overflow");
`endif

endmodule

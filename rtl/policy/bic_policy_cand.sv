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

  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int FILL_W = $clog2(ENTRIES + 1);
  localparam int OFFER_W = $clog2(OFFER_MAX + 1);
  localparam logic [INDEX_W-1:0] LAST_SLOT = INDEX_W'(ENTRIES - 1);
  localparam logic [FILL_W-1:0] FULL = FILL_W'(ENTRIES);

  // candidates in crossing order
  logic [  ENTRIES-1:0]             valid_r;
  logic [  ENTRIES-1:0][PAGE_W-1:0] page_r;
  logic [  INDEX_W-1:0]             head_r;
  logic [  INDEX_W-1:0]             tail_r;
  logic [   FILL_W-1:0]             fill_r;

  // compare stage
  logic                             check_valid_r;
  logic [   PAGE_W-1:0]             check_page_r;
  logic [  ENTRIES-1:0]             check_match;
  logic                             check_known;
  logic                             check_busy;

  // write stage
  logic                             write_valid_r;
  logic [   PAGE_W-1:0]             write_page_r;
  logic                             push;

  // offers handed to the engine
  logic                             take;
  logic                             offer_valid_r;
  logic [   PAGE_W-1:0]             offer_page_r;
  logic                             promo_fire;
  logic [OFFER_MAX-1:0]             wait_valid_r;
  logic [OFFER_MAX-1:0][PAGE_W-1:0] wait_page_r;
  logic [OFFER_MAX-1:0]             wait_free_first;
  logic [OFFER_MAX-1:0]             done_match;
  logic [  OFFER_W-1:0]             out_count_r;

  function automatic logic [INDEX_W-1:0] next_slot(input logic [INDEX_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // hints below the threshold never make a candidate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= i_hint_valid && (i_hint_count >= i_promote_thresh);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hint_valid) begin
      check_page_r <= i_hint_page;
    end
  end

  // The table is compared before the write stage has pushed its page, so that page is
  // compared here as well.
  always_comb begin
    for (int s = 0; s < ENTRIES; s++) begin
      check_match[s] = valid_r[s] && (page_r[s] == check_page_r);
    end
  end

  assign check_known = (check_match != '0) || (push && (write_page_r == check_page_r));

  // pages with the engine
  always_comb begin
    check_busy = offer_valid_r && (offer_page_r == check_page_r);
    for (int i = 0; i < OFFER_MAX; i++) begin
      check_busy = check_busy || (wait_valid_r[i] && (wait_page_r[i] == check_page_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= check_valid_r && !check_known && !check_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      write_page_r <= check_page_r;
    end
  end

  // a crossing that finds every entry taken is dropped
  assign push = write_valid_r && (fill_r != FULL);

  // oldest candidate to the offer register
  assign promo_fire = offer_valid_r && i_promo_ready;
  assign take = (fill_r != '0) && i_gate && (!offer_valid_r || promo_fire) &&
      (out_count_r < OFFER_W'(OFFER_MAX));

  // table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      fill_r  <= '0;
    end else begin
      if (push) begin
        valid_r[tail_r] <= 1'b1;
        tail_r <= next_slot(tail_r);
      end
      if (take) begin
        valid_r[head_r] <= 1'b0;
        head_r <= next_slot(head_r);
      end
      fill_r <= fill_r + FILL_W'(push) - FILL_W'(take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      page_r[tail_r] <= write_page_r;
    end
  end

  // offer register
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
      offer_page_r <= page_r[head_r];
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
  assign o_idle = !check_valid_r && !write_valid_r;

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] write_match;
  logic               write_busy;
  logic               in_flight;

  always_comb begin
    for (int s = 0; s < ENTRIES; s++) begin
      write_match[s] = valid_r[s] && (page_r[s] == write_page_r);
    end
  end

  always_comb begin
    write_busy = offer_valid_r && (offer_page_r == write_page_r);
    for (int i = 0; i < OFFER_MAX; i++) begin
      write_busy = write_busy || (wait_valid_r[i] && (wait_page_r[i] == write_page_r));
    end
  end

  assign in_flight = offer_valid_r || (wait_valid_r != '0);

  // table
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> write_match == '0)
  else $error("bic_policy_cand: candidate pushed twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !write_busy)
  else $error("bic_policy_cand: page with the engine pushed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_match))
  else $error("bic_policy_cand: page held in two entries");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) FILL_W'($countones(
      valid_r
  )) == fill_r && fill_r <= FULL)
  else $error("bic_policy_cand: fill out of step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (fill_r == '0 || valid_r[head_r]) && (fill_r == FULL || !valid_r[tail_r]))
  else $error("bic_policy_cand: pointers out of step");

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
`endif

endmodule

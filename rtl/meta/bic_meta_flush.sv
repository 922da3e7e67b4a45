module bic_meta_flush
  import bic_pkg::*;
#(
    parameter int WB_COUNT_W = 5
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_init,
    input  logic                  i_flush,
    input  logic                  i_clean,
    input  logic                  i_reserved,
    input  logic                  i_free_cycle,
    input  logic                  i_hold,
    input  logic                  i_fill_pending,
    input  logic [ META_WAYS-1:0] i_dirty_ways,
    input  logic [WB_COUNT_W-1:0] i_wb_free_count,
    input  logic                  i_wb_busy,
    input  logic                  i_s2_flush,
    input  logic                  i_s3_flush,
    output logic                  o_active,
    output logic [     SET_W-1:0] o_set,
    output logic                  o_inject,
    output logic [     WAY_W-1:0] o_way,
    output logic                  o_bubble,
    output logic                  o_done
);

  localparam logic [SET_W-1:0] LAST_SET = SET_W'(META_SETS - 1);
  localparam int STARVE_W = 4;

  logic                 active_r;
  logic                 scan_done_r;
  logic [    SET_W-1:0] set_r;
  logic [META_WAYS-1:0] mask_r;
  logic                 done_r;
  logic [META_WAYS-1:0] candidates;
  logic                 slot_ok;
  logic                 step;
  logic [ STARVE_W-1:0] starve_r;

  // One dirty way per bubble, a write-back slot kept for the step already in stage 2. The
  // cleaning walk writes back in cycles without a lookup or fill and always leaves one slot
  // for the op in stage 2, which may evict a dirty way. While a set is reserved it leaves a
  // second one, which only the reserved page may take.
  assign candidates = i_dirty_ways & ~mask_r;

  always_comb begin
    if (active_r) begin
      step = i_hold && !i_fill_pending && !scan_done_r;
      slot_ok = i_s2_flush ? (i_wb_free_count > WB_COUNT_W'(1)) : (i_wb_free_count != '0);
    end else begin
      step = i_clean && ((candidates == '0) || (i_hold ? !i_fill_pending : i_free_cycle));
      slot_ok = i_wb_free_count > (i_reserved ? WB_COUNT_W'(2) : WB_COUNT_W'(1));
    end
  end

  assign o_inject = step && (candidates != '0) && slot_ok;

  // Lookups at full rate leave the cleaning walk no free cycle, and an entry that stays
  // dirty is never seen by the demotion scanner. The walk passes clean sets at once and
  // asks for a one-cycle bubble after 15 cycles without one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      starve_r <= '0;
    end else if (o_inject || active_r || !i_clean || (candidates == '0)) begin
      starve_r <= '0;
    end else if (starve_r != '1) begin
      starve_r <= starve_r + 1'b1;
    end
  end

  assign o_bubble = !active_r && i_clean && (candidates != '0) && slot_ok && !i_hold &&
      (starve_r == '1);

  always_comb begin
    o_way = '0;
    for (int w = META_WAYS - 1; w >= 0; w--) begin
      if (candidates[w]) begin
        o_way = WAY_W'(w);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      active_r <= 1'b0;
      scan_done_r <= 1'b0;
      set_r <= '0;
      mask_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_flush && !active_r) begin
        active_r <= 1'b1;
        scan_done_r <= 1'b0;
        set_r <= '0;
        mask_r <= '0;
      end else if (step) begin
        if (candidates == '0) begin
          mask_r <= '0;
          if (active_r && (set_r == LAST_SET)) begin
            scan_done_r <= 1'b1;
          end else begin
            set_r <= set_r + SET_W'(1);
          end
        end else if (slot_ok) begin
          mask_r[o_way] <= 1'b1;
        end
      end else if (active_r && scan_done_r && !i_wb_busy && !i_s2_flush && !i_s3_flush) begin
        active_r <= 1'b0;
        done_r   <= 1'b1;
      end
    end
  end

  assign o_active = active_r;
  assign o_set = set_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inject |-> (i_hold && !i_fill_pending) || (i_free_cycle && !active_r))
  else $error("bic_meta_flush: step outside a flush bubble or a free cycle");
`endif

endmodule

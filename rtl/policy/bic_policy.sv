module bic_policy
  import bic_pkg::*;
  import bic_policy_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the policy fields, cap and layout are read
    input  cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [EPOCH_W-1:0] i_epoch,
    input  logic                       i_init,
    input  logic                       i_hot_valid,
    input  logic         [ PAGE_W-1:0] i_hot_page,
    input  tier_e                      i_hot_tier,
    input  logic         [  HOT_W-1:0] i_hot_count,
    input  logic         [COUNT_W-1:0] i_frame_free,
    input  logic         [COUNT_W-1:0] i_ext_free,
    output logic                       o_promo_valid,
    output logic         [ PAGE_W-1:0] o_promo_page,
    input  logic                       i_promo_ready,
    input  logic                       i_promo_done_valid,
    input  logic         [ PAGE_W-1:0] i_promo_done_page,
    /* verilator lint_off UNUSEDSIGNAL */  // a refused page leaves the table like a promoted one
    input  logic                       i_promo_done_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_demote_valid,
    output logic         [ PAGE_W-1:0] o_demote_page,
    input  logic                       i_demote_ready,
    output logic                       o_rd_req_valid,
    output mem_req_t                   o_rd_req,
    input  logic                       i_rd_req_ready,
    input  logic                       i_rd_valid,
    input  mem_rd_info_t               i_rd_info,
    input  logic         [ DATA_W-1:0] i_rd_data,
    output logic                       o_scan_active,
    output logic                       o_idle,
    output logic         [  STATS-1:0] o_stat
);

  logic               migrate_ok;
  logic               cap_zero;
  logic               promote_open;
  logic               demote_open;
  logic               promote_gate_r;
  logic               scan_on_r;
  logic               scan_active_r;
  logic [COUNT_W-1:0] promote_floor;
  logic               promo_offer;
  logic               demote_offer;
  logic               cand_idle;
  logic               scan_idle;

  // policy migrations need the block enabled and a nonzero cap
  assign cap_zero = !i_cfg.cap_unlimited && (i_cfg.cap_beats == '0);
  assign migrate_ok = i_cfg.enable && !i_cfg.fatal && !cap_zero;

  // promotions keep the higher of the reserve and the low watermark free
  assign promote_floor = (i_cfg.frame_reserve > i_cfg.frame_low_wm) ? i_cfg.frame_reserve :
      i_cfg.frame_low_wm;
  assign promote_open = migrate_ok && (i_frame_free > promote_floor);

  // demotions start below the low watermark and stop at the high one, which wins when
  // both hold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_on_r <= 1'b0;
    end else if (i_frame_free >= i_cfg.frame_high_wm) begin
      scan_on_r <= 1'b0;
    end else if (i_frame_free < i_cfg.frame_low_wm) begin
      scan_on_r <= 1'b1;
    end
  end

  assign demote_open = migrate_ok && (i_ext_free > i_cfg.ext_low_wm) &&
      (i_frame_free < i_cfg.frame_high_wm) && (scan_on_r || (i_frame_free < i_cfg.frame_low_wm));

  // The units act on registered gates. An offer already made is hidden in the cycle its
  // gate closes and shown again when it opens, so the engine never sees one while closed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      promote_gate_r <= 1'b0;
      scan_active_r  <= 1'b0;
    end else begin
      promote_gate_r <= promote_open;
      scan_active_r  <= demote_open;
    end
  end

  bic_policy_cand u_cand (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_init),
      .i_promote_thresh(i_cfg.promote_thresh),
      .i_gate          (promote_gate_r),
      .i_hint_valid    (i_hot_valid && (i_hot_tier == TIER_COLD)),
      .i_hint_page     (i_hot_page),
      .i_hint_count    (i_hot_count),
      .o_promo_valid   (promo_offer),
      .o_promo_page    (o_promo_page),
      .i_promo_ready   (i_promo_ready && promote_open),
      .i_done_valid    (i_promo_done_valid),
      .i_done_page     (i_promo_done_page),
      .o_idle          (cand_idle)
  );

  bic_policy_scan u_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_init),
      .i_meta_base    (i_cfg.meta_base),
      .i_host_pages   (i_cfg.host_pages),
      .i_demote_thresh(i_cfg.demote_thresh),
      .i_epoch        (i_epoch),
      .i_active       (scan_active_r),
      .i_cap_zero     (cap_zero),
      .o_rd_req_valid (o_rd_req_valid),
      .o_rd_req       (o_rd_req),
      .i_rd_req_ready (i_rd_req_ready),
      .i_rd_valid     (i_rd_valid),
      .i_rd_info      (i_rd_info),
      .i_rd_data      (i_rd_data),
      .o_demote_valid (demote_offer),
      .o_demote_page  (o_demote_page),
      .i_demote_ready (i_demote_ready && demote_open),
      .o_idle         (scan_idle)
  );

  assign o_promo_valid = promo_offer && promote_open;
  assign o_demote_valid = demote_offer && demote_open;
  assign o_idle = cand_idle && scan_idle;
  assign o_scan_active = scan_active_r;

  // the policy counts nothing of its own
  assign o_stat = '0;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_hot_valid, i_promo_ready, i_promo_done_valid, i_demote_ready, i_rd_req_ready, i_rd_valid}
  ) && (!i_promo_done_valid || !$isunknown(
      i_promo_done_ok
  )))
  else $error("bic_policy: control input unknown");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_promo_valid |-> !$isunknown(
      o_promo_page
  ))
  else $error("bic_policy: promotion page unknown");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_demote_valid |-> !$isunknown(
      o_demote_page
  ))
  else $error("bic_policy: demotion page unknown");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_promo_valid |->
                   i_cfg.enable && !i_cfg.fatal && !cap_zero &&
                   i_frame_free > i_cfg.frame_reserve && i_frame_free > i_cfg.frame_low_wm)
  else $error("bic_policy: promotion offered while closed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_demote_valid |->
                   i_cfg.enable && !i_cfg.fatal && !cap_zero &&
                   i_ext_free > i_cfg.ext_low_wm && i_frame_free < i_cfg.frame_high_wm)
  else $error("bic_policy: demotion offered while closed");
`endif

endmodule

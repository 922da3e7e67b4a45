module bic_migrate
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_lz4_enc_pkg::*;
  import bic_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the enable, fatal and cap fields are read
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // host claims from the pipeline
    output logic                     o_host_slot_ok,
    output logic        [SLOT_W-1:0] o_host_slot,
    input  logic                     i_claim_valid,
    input  mig_kind_e                i_claim_kind,
    input  logic        [SLOT_W-1:0] i_claim_slot,
    input  logic        [PAGE_W-1:0] i_claim_page,
    input  meta_entry_t              i_claim_entry,
    input  logic        [       1:0] i_claim_block,

    // policy offers
    input  logic              i_promo_valid,
    input  logic [PAGE_W-1:0] i_promo_page,
    output logic              o_promo_ready,
    output logic              o_promo_done_valid,
    output logic [PAGE_W-1:0] o_promo_done_page,
    output logic              o_promo_done_ok,
    input  logic              i_demote_valid,
    input  logic [PAGE_W-1:0] i_demote_page,
    output logic              o_demote_ready,

    // metadata operations and the hazard table
    output logic                     o_op_valid,
    output mig_op_t                  o_op,
    input  logic                     i_op_ready,
    input  logic                     i_op_rsp_valid,
    input  mig_op_rsp_t              i_op_rsp,
    output logic        [ SLOTS-1:0] o_drain,
    input  logic        [ SLOTS-1:0] i_quiet,
    input  logic        [ SLOTS-1:0] i_host_write,
    output logic                     o_release_valid,
    output logic        [SLOT_W-1:0] o_release_slot,
    output logic                     o_release_ok,
    output err_cause_e               o_release_cause,

    // allocator
    output logic                    o_alloc_valid,
    output pool_e                   o_alloc_pool,
    output alloc_kind_e             o_alloc_kind,
    input  logic                    i_alloc_ready,
    input  logic                    i_alloc_rsp_valid,
    input  logic                    i_alloc_rsp_ok,
    input  logic        [PTR_W-1:0] i_alloc_rsp_ptr,
    output logic                    o_free_valid,
    output pool_e                   o_free_pool,
    output logic        [PTR_W-1:0] o_free_ptr,
    input  logic                    i_free_ready,

    // zero-page fill writes
    output logic                     o_wr_req_valid,
    output mem_req_t                 o_wr_req,
    input  logic                     i_wr_req_ready,
    output logic                     o_wd_valid,
    output logic        [DATA_W-1:0] o_wd_data,
    output logic        [STRB_W-1:0] o_wd_strb,
    input  logic                     i_wd_ready,
    input  logic                     i_wr_rsp_valid,
    input  mem_wr_rsp_t              i_wr_rsp,

    // promotions: decoder jobs and the copy unit
    output logic                    o_dec_job_valid,
    output dec_job_t                o_dec_job,
    input  logic                    i_dec_job_ready,
    output logic                    o_dec_urgent,
    output logic                    o_copy_start_valid,
    input  logic                    i_copy_start_ready,
    output logic       [SLOT_W-1:0] o_copy_start_slot,
    output logic       [ PTR_W-1:0] o_copy_start_frame,
    input  logic                    i_copy_done_valid,
    input  logic       [SLOT_W-1:0] i_copy_done_slot,
    input  logic                    i_copy_done_ok,
    input  err_cause_e              i_copy_done_cause,
    output logic       [ SLOTS-1:0] o_host_cls,

    // demotions: compressor jobs and staged extent writes
    output logic                          o_enc_job_valid,
    output enc_job_t                      o_enc_job,
    input  logic                          i_enc_job_ready,
    output mem_class_e                    o_enc_cls,
    input  logic                          i_enc_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the tag's upper bits are zero
    input  enc_done_t                     i_enc_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_stage_cmd_valid,
    input  logic                          i_stage_cmd_ready,
    output logic       [      SLOT_W-1:0] o_stage_cmd_slot,
    output logic       [STAGE_SLOT_W-1:0] o_stage_cmd_stage,
    output logic       [       PTR_W-1:0] o_stage_cmd_ptr,
    output logic       [  STAGE_LINE_W:0] o_stage_cmd_lines,
    input  logic                          i_stage_done_valid,
    input  logic       [      SLOT_W-1:0] i_stage_done_slot,
    input  logic                          i_stage_done_ok,

    output logic                 o_idle,
    output logic                 o_err_valid,
    output err_rec_t             o_err,
    output logic     [STATS-1:0] o_stat
);

  localparam int FREE_CNT_W = $clog2(SLOTS + 1);
  localparam int TICK_W = 4;

  logic                                    fatal;
  logic                                    cap_zero_r;
  logic       [    TICK_W-1:0]             tick_r;
  logic                                    retry_tick;
  logic                                    wr_rsp_mine;

  // per slot
  mig_phase_e                              phase            [SLOTS];
  mig_kind_e                               kind             [SLOTS];
  logic       [     STATS-1:0]             slot_stat        [SLOTS];
  logic       [     SLOTS-1:0][PAGE_W-1:0] page;
  mig_end_t   [     SLOTS-1:0]             slot_end;
  logic       [     SLOTS-1:0]             busy_nxt;
  logic       [     SLOTS-1:0]             host_cls;
  logic       [     SLOTS-1:0]             urgent;
  logic       [     SLOTS-1:0]             claim_here;
  logic       [     SLOTS-1:0]             admit_here;
  logic       [     SLOTS-1:0]             release_req;
  logic       [     SLOTS-1:0]             release_take;
  logic       [     SLOTS-1:0]             promo_copy;
  logic       [     SLOTS-1:0]             slot_idle;
  logic       [     STATS-1:0]             stat_any;

  // shared ports, one row per port
  logic       [ MIG_PORTS-1:0][ SLOTS-1:0] req;
  logic       [ MIG_PORTS-1:0][ SLOTS-1:0] take;
  logic       [     SLOTS-1:0]             free_fire;
  mig_alloc_t [     SLOTS-1:0]             alloc_data;
  mem_req_t   [     SLOTS-1:0]             write_data;
  mig_op_t    [     SLOTS-1:0]             op_data;
  mig_free_t  [     SLOTS-1:0]             free_data;
  mig_promo_t [     SLOTS-1:0]             promo_data;
  enc_job_t   [     SLOTS-1:0]             enc_data;
  mig_stage_t [     SLOTS-1:0]             stage_data;
  logic       [    SLOT_W-1:0]             alloc_rsp_slot;
  logic                                    ports_busy;

  // slot offer
  logic                                    host_slot_ok_nxt;
  logic       [    SLOT_W-1:0]             host_slot_nxt;
  logic       [    SLOT_W-1:0]             policy_slot_nxt;
  logic       [FREE_CNT_W-1:0]             free_count_nxt;
  logic       [    SLOT_W-1:0]             slot_start;
  logic       [     SLOTS-1:0]             busy_turned;
  logic                                    host_slot_ok_r;
  logic       [    SLOT_W-1:0]             host_slot_r;
  logic                                    policy_slot_ok_r;
  logic       [    SLOT_W-1:0]             policy_slot_r;
  logic                                    admit_ok;
  logic                                    promo_take;
  logic                                    demote_take;
  logic                                    turn_r;
  logic                                    dec_urgent_r;

  assign fatal = i_cfg.fatal;

  // a cap of zero stops new policy migrations, and the ones in flight finish in the host class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_zero_r <= 1'b0;
      tick_r     <= '0;
    end else begin
      cap_zero_r <= !i_cfg.cap_unlimited && (i_cfg.cap_beats == '0);
      tick_r     <= tick_r + 1'b1;
    end
  end

  // a pin that misses in the cache is retried at the next tick, so it never floods the pipeline
  assign retry_tick = (tick_r == '0);

  // policy admission, alternating between promotions and demotions
  assign admit_ok = policy_slot_ok_r && i_cfg.enable && !fatal && !cap_zero_r;
  assign promo_take = admit_ok && i_promo_valid && (!i_demote_valid || !turn_r);
  assign demote_take = admit_ok && i_demote_valid && !promo_take;
  assign o_promo_ready = promo_take;
  assign o_demote_ready = demote_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else if (promo_take || demote_take) begin
      turn_r <= promo_take;
    end
  end

  // slots
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [MIG_PORTS-1:0] slot_req;
    logic [MIG_PORTS-1:0] slot_take;

    assign claim_here[s] = i_claim_valid && (i_claim_slot == SLOT_W'(s));
    assign admit_here[s] = (promo_take || demote_take) && (policy_slot_r == SLOT_W'(s));

    for (genvar p = 0; p < MIG_PORTS; p++) begin : g_port
      assign req[p][s]    = slot_req[p];
      assign slot_take[p] = take[p][s];
    end

    bic_migrate_slot #(
        .SLOT(SLOT_W'(s))
    ) u_slot (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_fatal           (fatal),
        .i_cap_zero        (cap_zero_r),
        .i_retry_tick      (retry_tick),
        .i_claim_valid     (claim_here[s]),
        .i_claim_kind      (i_claim_kind),
        .i_claim_page      (i_claim_page),
        .i_claim_entry     (i_claim_entry),
        .i_claim_block     (i_claim_block),
        .i_admit_valid     (admit_here[s]),
        .i_admit_kind      (promo_take ? MIG_KIND_PPROMO : MIG_KIND_DEMOTE),
        .i_admit_page      (promo_take ? i_promo_page : i_demote_page),
        .o_req             (slot_req),
        .i_take            (slot_take),
        .i_free_fire       (free_fire[s]),
        .i_release_take    (release_take[s]),
        .o_alloc           (alloc_data[s]),
        .o_write           (write_data[s]),
        .o_op              (op_data[s]),
        .o_free            (free_data[s]),
        .o_promo           (promo_data[s]),
        .o_enc             (enc_data[s]),
        .o_stage           (stage_data[s]),
        .o_end             (slot_end[s]),
        .i_alloc_rsp_valid (i_alloc_rsp_valid && (alloc_rsp_slot == SLOT_W'(s))),
        .i_alloc_rsp_ok    (i_alloc_rsp_ok),
        .i_alloc_rsp_ptr   (i_alloc_rsp_ptr),
        .i_op_rsp_valid    (i_op_rsp_valid && (i_op_rsp.slot == SLOT_W'(s))),
        .i_op_rsp          (i_op_rsp),
        .i_wr_rsp_valid    (wr_rsp_mine && (i_wr_rsp.ctx[SLOT_W-1:0] == SLOT_W'(s))),
        .i_wr_rsp_err      (i_wr_rsp.err),
        .i_copy_done_valid (i_copy_done_valid && (i_copy_done_slot == SLOT_W'(s))),
        .i_copy_done_ok    (i_copy_done_ok),
        .i_copy_done_cause (i_copy_done_cause),
        .i_enc_done_valid  (i_enc_done_valid && (i_enc_done.tag[SLOT_W-1:0] == SLOT_W'(s))),
        .i_enc_done        (i_enc_done),
        .i_stage_done_valid(i_stage_done_valid && (i_stage_done_slot == SLOT_W'(s))),
        .i_stage_done_ok   (i_stage_done_ok),
        .o_drain           (o_drain[s]),
        .i_quiet           (i_quiet[s]),
        .i_host_write      (i_host_write[s]),
        .o_phase           (phase[s]),
        .o_busy_nxt        (busy_nxt[s]),
        .o_urgent          (urgent[s]),
        .o_host_cls        (host_cls[s]),
        .o_stat            (slot_stat[s]),
        .o_page            (page[s]),
        .o_kind            (kind[s])
    );


    assign release_req[s] = (phase[s] == PH_RELEASE);
    assign promo_copy[s]  = (phase[s] == PH_COPY) && (kind[s] != MIG_KIND_ZFILL) && urgent[s];
    assign slot_idle[s]   = (phase[s] == PH_IDLE);
  end

  // shared ports, releases and records
  bic_migrate_ports u_ports (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req             (req),
      .o_take            (take),
      .o_free_fire       (free_fire),
      .i_alloc           (alloc_data),
      .i_write           (write_data),
      .i_op              (op_data),
      .i_free            (free_data),
      .i_promo           (promo_data),
      .i_enc             (enc_data),
      .i_stage           (stage_data),
      .o_alloc_rsp_slot  (alloc_rsp_slot),
      .i_release_req     (release_req),
      .i_end             (slot_end),
      .i_page            (page),
      .o_release_take    (release_take),
      .o_release_valid   (o_release_valid),
      .o_release_slot    (o_release_slot),
      .o_release_ok      (o_release_ok),
      .o_release_cause   (o_release_cause),
      .o_promo_done_valid(o_promo_done_valid),
      .o_promo_done_page (o_promo_done_page),
      .o_promo_done_ok   (o_promo_done_ok),
      .o_op_valid        (o_op_valid),
      .o_op              (o_op),
      .i_op_ready        (i_op_ready),
      .o_alloc_valid     (o_alloc_valid),
      .o_alloc_pool      (o_alloc_pool),
      .o_alloc_kind      (o_alloc_kind),
      .i_alloc_ready     (i_alloc_ready),
      .i_alloc_rsp_valid (i_alloc_rsp_valid),
      .o_free_valid      (o_free_valid),
      .o_free_pool       (o_free_pool),
      .o_free_ptr        (o_free_ptr),
      .i_free_ready      (i_free_ready),
      .o_wr_req_valid    (o_wr_req_valid),
      .o_wr_req          (o_wr_req),
      .i_wr_req_ready    (i_wr_req_ready),
      .o_wd_valid        (o_wd_valid),
      .o_wd_data         (o_wd_data),
      .o_wd_strb         (o_wd_strb),
      .i_wd_ready        (i_wd_ready),
      .o_dec_job_valid   (o_dec_job_valid),
      .o_dec_job         (o_dec_job),
      .i_dec_job_ready   (i_dec_job_ready),
      .o_copy_start_valid(o_copy_start_valid),
      .i_copy_start_ready(i_copy_start_ready),
      .o_copy_start_slot (o_copy_start_slot),
      .o_copy_start_frame(o_copy_start_frame),
      .o_enc_job_valid   (o_enc_job_valid),
      .o_enc_job         (o_enc_job),
      .i_enc_job_ready   (i_enc_job_ready),
      .o_stage_cmd_valid (o_stage_cmd_valid),
      .i_stage_cmd_ready (i_stage_cmd_ready),
      .o_stage_cmd_slot  (o_stage_cmd_slot),
      .o_stage_cmd_stage (o_stage_cmd_stage),
      .o_stage_cmd_ptr   (o_stage_cmd_ptr),
      .o_stage_cmd_lines (o_stage_cmd_lines),
      .i_stat            (stat_any),
      .o_busy            (ports_busy),
      .o_err_valid       (o_err_valid),
      .o_err             (o_err),
      .o_stat            (o_stat)
  );

  always_comb begin
    stat_any = '0;
    for (int s = 0; s < SLOTS; s++) begin
      stat_any = stat_any | slot_stat[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_urgent_r <= 1'b0;
    end else begin
      dec_urgent_r <= |promo_copy;
    end
  end

  // slot offer for the next cycle: host claims take the lowest free slot, policy the last free
  // one counted from a start that moves every cycle
  // The moving start lets every slot but the lowest take policy migrations. Host claims keep
  // the lowest free slot, so their allocations stay in claim order.
  assign slot_start = tick_r[SLOT_W-1:0];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      busy_turned[s] = busy_nxt[SLOT_W'(s)+slot_start];
    end
  end

  always_comb begin
    host_slot_ok_nxt = 1'b0;
    host_slot_nxt    = '0;
    policy_slot_nxt  = '0;
    free_count_nxt   = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!busy_nxt[s]) begin
        host_slot_ok_nxt = 1'b1;
        host_slot_nxt    = SLOT_W'(s);
        free_count_nxt   = free_count_nxt + 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!busy_turned[s] && (SLOT_W'(s) + slot_start) != host_slot_nxt) begin
        policy_slot_nxt = SLOT_W'(s) + slot_start;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_slot_ok_r   <= 1'b0;
      host_slot_r      <= '0;
      policy_slot_ok_r <= 1'b0;
      policy_slot_r    <= '0;
    end else begin
      host_slot_ok_r   <= host_slot_ok_nxt;
      host_slot_r      <= host_slot_nxt;
      policy_slot_ok_r <= (free_count_nxt > FREE_CNT_W'(HOST_SLOTS));
      policy_slot_r    <= policy_slot_nxt;
    end
  end

  assign wr_rsp_mine = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_MIG));

  // outputs
  assign o_host_slot_ok = host_slot_ok_r;
  assign o_host_slot = host_slot_r;
  assign o_dec_urgent = dec_urgent_r;
  assign o_host_cls = host_cls;
  assign o_enc_cls = cap_zero_r ? CLS_HOST : CLS_MIG;
  assign o_idle = (&slot_idle) && !ports_busy;

`ifndef SYNTHESIS
  // claims and admissions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid |-> i_claim_kind == MIG_KIND_ZFILL || i_claim_kind == MIG_KIND_WPROMO)
  else $error("bic_migrate: policy kind claimed by the pipeline");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid |-> o_host_slot_ok && i_claim_slot == o_host_slot)
  else $error("bic_migrate: host claim of a slot not offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid && i_claim_kind == MIG_KIND_ZFILL |-> i_claim_entry.tier == TIER_ZERO)
  else $error("bic_migrate: zero-page fill claimed for a page that is not zero");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid && i_claim_kind == MIG_KIND_WPROMO |-> i_claim_entry.tier == TIER_COLD)
  else $error("bic_migrate: promotion claimed for a page that is not cold");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_slot_ok |-> phase[o_host_slot] == PH_IDLE)
  else $error("bic_migrate: offered slot is busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (promo_take || demote_take) |-> phase[policy_slot_r] == PH_IDLE &&
      !(i_claim_valid && i_claim_slot == policy_slot_r))
  else $error("bic_migrate: policy admission into a busy slot");


  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> phase[$past(
      o_release_slot
  )] == PH_IDLE)
  else $error("bic_migrate: slot released twice");
`endif

endmodule

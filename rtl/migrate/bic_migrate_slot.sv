module bic_migrate_slot
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
  import bic_migrate_pkg::*;
#(
    parameter logic [SLOT_W-1:0] SLOT = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fatal,
    input logic i_cap_zero,
    input logic i_retry_tick,

    // start by a host claim or a policy admission
    input logic                     i_claim_valid,
    input mig_kind_e                i_claim_kind,
    input logic        [PAGE_W-1:0] i_claim_page,
    /* verilator lint_off UNUSEDSIGNAL */  // the location fields of the claimed entry
    input meta_entry_t              i_claim_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [       1:0] i_claim_block,
    input logic                     i_admit_valid,
    input mig_kind_e                i_admit_kind,
    input logic        [PAGE_W-1:0] i_admit_page,

    // shared ports
    output logic       [MIG_PORTS-1:0] o_req,
    input  logic       [MIG_PORTS-1:0] i_take,
    input  logic                       i_free_fire,
    input  logic                       i_release_take,
    output mig_alloc_t                 o_alloc,
    output mem_req_t                   o_write,
    output mig_op_t                    o_op,
    output mig_free_t                  o_free,
    output mig_promo_t                 o_promo,
    output enc_job_t                   o_enc,
    output mig_stage_t                 o_stage,
    output mig_end_t                   o_end,

    // responses routed to this slot
    input logic                    i_alloc_rsp_valid,
    input logic                    i_alloc_rsp_ok,
    input logic        [PTR_W-1:0] i_alloc_rsp_ptr,
    input logic                    i_op_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // responses are routed to the slot by the engine
    input mig_op_rsp_t             i_op_rsp,
    input logic                    i_wr_rsp_valid,
    input logic                    i_wr_rsp_err,
    input logic                    i_copy_done_valid,
    input logic                    i_copy_done_ok,
    input err_cause_e              i_copy_done_cause,
    input logic                    i_enc_done_valid,
    input enc_done_t               i_enc_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    i_stage_done_valid,
    input logic                    i_stage_done_ok,

    // hazard table
    output logic o_drain,
    input  logic i_quiet,
    input  logic i_host_write,

    output mig_phase_e              o_phase,
    output logic                    o_busy_nxt,
    output logic                    o_urgent,
    output logic                    o_host_cls,
    output logic       [ STATS-1:0] o_stat,
    output logic       [PAGE_W-1:0] o_page,
    output mig_kind_e               o_kind
);

  localparam int SUM_W = BLOCK_LEN_W + 2;

  // phases in which a host write to the frame abandons a demotion
  function automatic logic abandonable(input mig_phase_e phase);
    return phase inside {PH_ALLOC, PH_QUIET, PH_ENC, PH_EXTENT, PH_STAGE, PH_DRAIN};
  endfunction

  // smallest class that holds a length sum
  function automatic size_class_e class_of(input logic [SUM_W-1:0] sum);
    size_class_e size_class;
    if (sum <= SUM_W'(512)) size_class = CLASS_512;
    else if (sum <= SUM_W'(1024)) size_class = CLASS_1K;
    else if (sum <= SUM_W'(1536)) size_class = CLASS_1K5;
    else if (sum <= SUM_W'(2048)) size_class = CLASS_2K;
    else size_class = CLASS_3K;
    return size_class;
  endfunction

  // slot state
  mig_phase_e                   phase_r;
  mig_phase_e                   phase_nxt;
  slot_info_t                   info_r;
  slot_info_t                   info_nxt;
  slot_flags_t                  flag_r;
  slot_flags_t                  flag_nxt;

  logic                         cleanup;
  logic                         entry_ok;
  logic        [     SUM_W-1:0] enc_sum;
  size_class_e                  enc_class;
  logic        [STAGE_LINE_W:0] enc_lines;
  logic        [     ITEMS-1:0] free_first;

  // compressed size of the page
  always_comb begin
    enc_sum = '0;
    for (int b = 0; b < BLOCKS_PER_PAGE; b++) begin
      enc_sum = enc_sum + SUM_W'(i_enc_done.len[b]);
    end
  end

  assign enc_class = class_of(enc_sum);
  assign enc_lines = (STAGE_LINE_W + 1)'((enc_sum + SUM_W'(LINE_BYTES - 1)) >> LINE_OFS_W);

  // a policy pin must still find the page in the tier it was offered from
  always_comb begin
    if (info_r.kind == MIG_KIND_DEMOTE) begin
      entry_ok = (i_op_rsp.entry.tier == TIER_HOT) && (i_op_rsp.entry.mig == MIG_NONE);
    end else begin
      entry_ok = (i_op_rsp.entry.tier == TIER_COLD) && (i_op_rsp.entry.mig == MIG_NONE);
    end
  end

  // state machine
  always_comb begin
    phase_nxt        = phase_r;
    info_nxt         = info_r;
    flag_nxt         = flag_r;
    // a request taken in this cycle counts as sent, so an abort still waits for its answer
    flag_nxt.sent    = flag_r.sent || (|i_take);
    flag_nxt.backoff = flag_r.backoff && !i_retry_tick;
    cleanup          = 1'b0;

    // a host write abandons a demotion up to its commit and raises a promotion to host class
    if (i_host_write) begin
      if (info_r.kind == MIG_KIND_DEMOTE) begin
        flag_nxt.abandon = flag_r.abandon || abandonable(phase_r);
      end else begin
        flag_nxt.waited = 1'b1;
      end
    end

    case (phase_r)
      PH_IDLE: begin
        if (i_claim_valid || i_admit_valid) begin
          flag_nxt.sent        = 1'b0;
          flag_nxt.committed   = 1'b0;
          flag_nxt.abandon     = 1'b0;
          flag_nxt.waited      = 1'b0;
          flag_nxt.backoff     = 1'b0;
          flag_nxt.drain       = 1'b0;
          flag_nxt.armed       = 1'b0;
          flag_nxt.staged      = 1'b0;
          flag_nxt.token_held  = 1'b0;
          flag_nxt.extent_held = 1'b0;
          flag_nxt.frame_held  = 1'b0;
          flag_nxt.free        = '0;
          info_nxt.cause       = ERR_NONE;
          info_nxt.result      = RESULT_COLD;
        end
        if (i_claim_valid) begin
          phase_nxt  = PH_ALLOC;
          info_nxt.kind   = i_claim_kind;
          info_nxt.page   = i_claim_page;
          flag_nxt.live   = 1'b1;
          info_nxt.extent = i_claim_entry.loc;
          info_nxt.size_class  = i_claim_entry.size_class;
          info_nxt.len    = i_claim_entry.len;
          info_nxt.block  = i_claim_block;
        end else if (i_admit_valid) begin
          phase_nxt = PH_PIN;
          info_nxt.kind = i_admit_kind;
          info_nxt.page = i_admit_page;
          flag_nxt.live = 1'b0;
          info_nxt.block = '0;
        end
      end

      PH_PIN: begin
        if (i_op_rsp_valid) begin
          flag_nxt.sent = 1'b0;
          case (i_op_rsp.status)
            MC_HIT: begin
              flag_nxt.live   = 1'b1;
              phase_nxt  = entry_ok ? PH_ALLOC : PH_UNPIN;
              info_nxt.frame  = i_op_rsp.entry.loc;
              info_nxt.extent = i_op_rsp.entry.loc;
              info_nxt.size_class  = i_op_rsp.entry.size_class;
              info_nxt.len    = i_op_rsp.entry.len;
            end
            MC_MISS, MC_RETRY: flag_nxt.backoff = 1'b1;
            default: phase_nxt = PH_RELEASE;
          endcase
        end
      end

      PH_ALLOC: begin
        if (!flag_r.sent && i_fatal) begin
          info_nxt.cause = host_kind(info_r.kind) ? ERR_FATAL_STATE : ERR_NONE;
          cleanup = 1'b1;
        end else if (!flag_nxt.sent && flag_nxt.abandon) begin
          cleanup = 1'b1;
        end else if (i_alloc_rsp_valid) begin
          flag_nxt.sent = 1'b0;
          if (!i_alloc_rsp_ok) begin
            info_nxt.cause = host_kind(info_r.kind) ? ERR_ALLOC : ERR_NONE;
            cleanup = 1'b1;
          end else if (info_r.kind == MIG_KIND_DEMOTE) begin
            info_nxt.token      = i_alloc_rsp_ptr;
            flag_nxt.token_held = 1'b1;
            phase_nxt           = PH_QUIET;
            cleanup             = flag_nxt.abandon;
          end else begin
            info_nxt.frame      = i_alloc_rsp_ptr;
            flag_nxt.frame_held = 1'b1;
            phase_nxt           = PH_COPY;
          end
        end
      end

      PH_COPY: begin
        if (i_wr_rsp_valid || i_copy_done_valid) begin
          flag_nxt.sent = 1'b0;
          if (i_wr_rsp_valid && i_wr_rsp_err) begin
            info_nxt.cause = ERR_MIG_MEM;
            cleanup = 1'b1;
          end else if (i_copy_done_valid && !i_copy_done_ok) begin
            info_nxt.cause = i_copy_done_cause;
            cleanup = 1'b1;
          end else begin
            phase_nxt = PH_DRAIN;
            flag_nxt.drain = 1'b1;
          end
        end
      end

      // earlier writes to the frame reach memory before it is read
      PH_QUIET: begin
        if (flag_nxt.abandon) begin
          cleanup = 1'b1;
        end else if (i_quiet) begin
          phase_nxt = PH_ENC;
        end
      end

      PH_ENC: begin
        if (!flag_nxt.sent && flag_nxt.abandon) begin
          cleanup = 1'b1;
        end else if (i_enc_done_valid) begin
          flag_nxt.sent = 1'b0;
          flag_nxt.staged = 1'b1;
          info_nxt.stage = i_enc_done.slot;
          info_nxt.lines = '0;
          phase_nxt = PH_STAGE;
          if (i_enc_done.err) begin
            info_nxt.cause = ERR_MIG_MEM;
          end else if (flag_nxt.abandon) begin
            // the staging slot is still released below
          end else if (i_enc_done.zero || i_enc_done.over) begin
            info_nxt.result           = i_enc_done.zero ? RESULT_ZERO : RESULT_OVER;
            flag_nxt.free[ITEM_TOKEN] = 1'b1;
            flag_nxt.token_held       = 1'b0;
          end else begin
            info_nxt.len = i_enc_done.len;
            info_nxt.lines = enc_lines;
            info_nxt.size_class = enc_class;
            if (enc_class == CLASS_3K) begin
              info_nxt.extent      = info_r.token;
              flag_nxt.extent_held = 1'b1;
              flag_nxt.token_held  = 1'b0;
            end else begin
              phase_nxt = PH_EXTENT;
            end
          end
        end
      end

      // an extent of the exact class, else the token's 3 KB extent
      PH_EXTENT: begin
        if (!flag_nxt.sent && flag_nxt.abandon) begin
          phase_nxt = PH_STAGE;
        end else if (i_alloc_rsp_valid) begin
          flag_nxt.sent        = 1'b0;
          phase_nxt            = PH_STAGE;
          flag_nxt.extent_held = 1'b1;
          flag_nxt.token_held  = 1'b0;
          if (i_alloc_rsp_ok) begin
            info_nxt.extent           = i_alloc_rsp_ptr;
            flag_nxt.free[ITEM_TOKEN] = 1'b1;
          end else begin
            info_nxt.extent = info_r.token;
            info_nxt.size_class = CLASS_3K;
          end
        end
      end

      // an abandoned demotion still releases its staging slot and waits for its writes
      PH_STAGE: begin
        if (i_stage_done_valid) begin
          flag_nxt.sent   = 1'b0;
          flag_nxt.staged = 1'b0;
          if (!i_stage_done_ok) begin
            info_nxt.cause = ERR_MIG_MEM;
            cleanup = 1'b1;
          end else if (flag_nxt.abandon || (info_r.cause != ERR_NONE)) begin
            cleanup = 1'b1;
          end else begin
            phase_nxt = PH_DRAIN;
            flag_nxt.drain = 1'b1;
          end
        end
      end

      // quiet is taken only after the pipeline has seen drain for a cycle
      PH_DRAIN: begin
        flag_nxt.armed = 1'b1;
        if (flag_nxt.abandon) begin
          cleanup = 1'b1;
        end else if (flag_r.armed && i_quiet) begin
          phase_nxt = PH_COMMIT;
        end
      end

      PH_COMMIT: begin
        if (i_op_rsp_valid) begin
          flag_nxt.sent       = 1'b0;
          flag_nxt.committed  = 1'b1;
          flag_nxt.frame_held = 1'b0;
          if (promo_kind(info_r.kind)) begin
            flag_nxt.free[ITEM_EXTENT] = 1'b1;
          end else if (info_r.kind == MIG_KIND_DEMOTE) begin
            flag_nxt.extent_held      = 1'b0;
            flag_nxt.free[ITEM_FRAME] = (info_r.result != RESULT_OVER);
          end
          phase_nxt = (flag_nxt.free != '0) ? PH_FREE : PH_RELEASE;
        end
      end

      PH_UNPIN: begin
        if (i_op_rsp_valid) begin
          flag_nxt.sent = 1'b0;
          phase_nxt = (flag_r.free != '0) ? PH_FREE : PH_RELEASE;
        end
      end

      PH_FREE: begin
        if (i_free_fire) begin
          flag_nxt.sent = 1'b0;
          flag_nxt.free = flag_r.free & ~free_first;
          if (flag_nxt.free == '0) begin
            phase_nxt = PH_RELEASE;
          end
        end
      end

      default: begin
        if (i_release_take) begin
          phase_nxt = PH_IDLE;
          flag_nxt.live = 1'b0;
          flag_nxt.drain = 1'b0;
          flag_nxt.armed = 1'b0;
        end
      end
    endcase

    // abort: return what the slot holds, then unpin
    if (cleanup) begin
      flag_nxt.free[ITEM_TOKEN]  = flag_nxt.free[ITEM_TOKEN] || flag_nxt.token_held;
      flag_nxt.free[ITEM_EXTENT] = flag_nxt.free[ITEM_EXTENT] || flag_nxt.extent_held;
      flag_nxt.free[ITEM_FRAME]  = flag_nxt.free[ITEM_FRAME] || flag_nxt.frame_held;
      flag_nxt.token_held        = 1'b0;
      flag_nxt.extent_held       = 1'b0;
      flag_nxt.frame_held        = 1'b0;
      phase_nxt                  = PH_UNPIN;
      flag_nxt.drain             = 1'b0;
      flag_nxt.armed             = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      flag_r  <= '0;
    end else begin
      phase_r <= phase_nxt;
      flag_r  <= flag_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= info_nxt;
  end

  // port requests and payloads
  bic_migrate_request #(
      .SLOT(SLOT)
  ) u_request (
      .i_phase       (phase_r),
      .i_info        (info_r),
      .i_flag        (flag_r),
      .i_fatal       (i_fatal),
      .i_cap_zero    (i_cap_zero),
      .i_op_rsp_valid(i_op_rsp_valid),
      .i_release_take(i_release_take),
      .o_req         (o_req),
      .o_alloc       (o_alloc),
      .o_write       (o_write),
      .o_op          (o_op),
      .o_free_first  (free_first),
      .o_free        (o_free),
      .o_promo       (o_promo),
      .o_enc         (o_enc),
      .o_stage       (o_stage),
      .o_end         (o_end),
      .o_urgent      (o_urgent),
      .o_host_cls    (o_host_cls),
      .o_stat        (o_stat)
  );

  assign o_drain = flag_r.drain;
  assign o_phase = phase_r;
  assign o_busy_nxt = (phase_nxt != PH_IDLE);
  assign o_page = info_r.page;
  assign o_kind = info_r.kind;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_claim_valid || i_admit_valid) |-> phase_r == PH_IDLE && !(i_claim_valid && i_admit_valid))
  else $error("bic_migrate_slot: slot %0d started twice", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_rsp_valid |-> flag_r.sent && (phase_r == PH_ALLOC || phase_r == PH_EXTENT))
  else $error("bic_migrate_slot: allocator response without request in slot %0d", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_rsp_valid |-> flag_r.sent && (phase_r == PH_PIN || phase_r == PH_COMMIT ||
      phase_r == PH_UNPIN))
  else $error("bic_migrate_slot: op response without op in slot %0d", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_rsp_valid && phase_r != PH_PIN |-> i_op_rsp.status == MC_HIT)
  else $error("bic_migrate_slot: op on a pinned entry did not hit in slot %0d", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_rsp_valid |-> flag_r.sent && phase_r == PH_COPY && info_r.kind == MIG_KIND_ZFILL)
  else $error("bic_migrate_slot: write response without write in slot %0d", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_done_valid |-> flag_r.sent && phase_r == PH_COPY && promo_kind(
      info_r.kind
  ))
  else $error("bic_migrate_slot: copy done without promotion in slot %0d", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enc_done_valid |-> flag_r.sent && phase_r == PH_ENC)
  else $error("bic_migrate_slot: compressor result without job in slot %0d", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stage_done_valid |-> flag_r.sent && phase_r == PH_STAGE && flag_r.staged)
  else $error("bic_migrate_slot: staging done without command in slot %0d", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_write && info_r.kind == MIG_KIND_DEMOTE |-> phase_r != PH_COMMIT)
  else $error("bic_migrate_slot: host write to the frame while slot %0d commits", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_RELEASE |->
      !flag_r.token_held && !flag_r.extent_held && !flag_r.frame_held && flag_r.free == '0 && !flag_r.staged && !flag_r.sent)
  else $error("bic_migrate_slot: slot %0d released while holding a location", SLOT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_fire |-> phase_r == PH_FREE && flag_r.sent && flag_r.free != '0)
  else $error("bic_migrate_slot: free without request in slot %0d", SLOT);

  // a slot unpins its page before it releases
  logic pin_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_held_r <= 1'b0;
    end else if (i_claim_valid || (phase_r == PH_PIN && i_op_rsp_valid && i_op_rsp.status == MC_HIT)) begin
      pin_held_r <= 1'b1;
    end else if ((phase_r == PH_COMMIT || phase_r == PH_UNPIN) && i_op_rsp_valid) begin
      pin_held_r <= 1'b0;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_take |-> !pin_held_r)
  else $error("bic_migrate_slot: slot %0d released with its pin still set", SLOT);
`endif

endmodule

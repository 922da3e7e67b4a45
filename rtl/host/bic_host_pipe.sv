module bic_host_pipe
  import bic_pkg::*;
#(
    parameter int DISPATCH_DEPTH = 8,
    // cold writes claim a write-triggered promotion once the promotion path exists
    parameter bit COLD_WRITE_PROMOTE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the fatal flag matters here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // intake queue
    input  logic      i_iq_valid,
    input  host_req_t i_iq,
    output logic      o_iq_ready,

    // completions and write grants to the front end
    output logic                  o_cpl_valid,
    output logic [     TAG_W-1:0] o_cpl_tag,
    output logic                  o_cpl_zero,
    output logic [AXI_RESP_W-1:0] o_cpl_resp,
    output logic                  o_wgrant_valid,
    output logic [     TAG_W-1:0] o_wgrant_tag,

    // memory requests
    output logic     o_rd_req_valid,
    output mem_req_t o_rd_req,
    input  logic     i_rd_req_ready,
    output logic     o_wr_req_valid,
    output mem_req_t o_wr_req,
    input  logic     i_wr_req_ready,

    // memory broadcasts
    /* verilator lint_off UNUSEDSIGNAL */  // the beat index belongs to the front end
    input logic         i_rd_valid,
    input mem_rd_info_t i_rd_info,
    input logic         i_wr_rsp_valid,
    input mem_wr_rsp_t  i_wr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // metadata cache
    output logic                     o_mc_req_valid,
    output mc_req_t                  o_mc_req,
    output meta_entry_t              o_mc_req_entry,
    input  logic                     i_mc_hold,
    input  logic                     i_mc_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the way is the cache's own business
    input  mc_rsp_t                  i_mc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_mc_s3_pin,
    input  logic                     i_mc_fill_valid,
    input  logic        [MSHR_W-1:0] i_mc_fill_mshr,
    input  logic                     i_mc_fill_err,
    input  logic                     i_mc_retry_wake,

    // migration engine
    input  logic                     i_mg_host_slot_ok,
    input  logic        [SLOT_W-1:0] i_mg_host_slot,
    output logic                     o_mg_claim_valid,
    output mig_kind_e                o_mg_claim_kind,
    output logic        [SLOT_W-1:0] o_mg_claim_slot,
    output logic        [PAGE_W-1:0] o_mg_claim_page,
    output meta_entry_t              o_mg_claim_entry,
    input  logic                     i_mg_op_valid,
    input  mig_op_t                  i_mg_op,
    output logic                     o_mg_op_ready,
    output logic                     o_mg_op_rsp_valid,
    output mig_op_rsp_t              o_mg_op_rsp,
    input  logic        [ SLOTS-1:0] i_mg_drain,
    output logic        [ SLOTS-1:0] o_mg_quiet,
    output logic        [ SLOTS-1:0] o_mg_host_write,
    input  logic                     i_mg_release_valid,
    input  logic        [SLOT_W-1:0] i_mg_release_slot,
    input  logic                     i_mg_release_ok,
    input  err_cause_e               i_mg_release_cause,

    // status
    output logic                 o_idle,
    output logic                 o_err_valid,
    output err_rec_t             o_err,
    output logic     [STATS-1:0] o_stat
);

  localparam int PARK_PORTS = 2;
  localparam int DONE_PORTS = 3;
  localparam int LOOK_PORTS = 3;
  localparam int LOOK_RD = 0;
  localparam int LOOK_WR = 1;
  localparam int LOOK_BACKLOG = 2;
  localparam int FILL_W = $clog2(DISPATCH_DEPTH + 1);

  // park kinds, same encoding as the hazard table
  localparam logic [1:0] PARK_TAG = 2'd0;
  localparam logic [1:0] PARK_MSHR = 2'd1;
  localparam logic [1:0] PARK_SLOT = 2'd2;
  localparam logic [1:0] PARK_RETRY = 2'd3;

  typedef struct packed {
    logic              host;
    pipe_op_e          op;
    logic [TAG_W-1:0]  tag;
    logic              write;
    logic [PAGE_W-1:0] page;
    logic [LINE_W-1:0] line_lo;
    logic [LINE_W-1:0] line_hi;
    logic [SEQ_W-1:0]  seq;
    logic              err;
    err_cause_e        cause;
    logic [SLOT_W-1:0] slot;
    meta_entry_t       entry;
    logic              cache;
  } stage_op_t;

  typedef enum logic [3:0] {
    DECIDE_NONE,
    DECIDE_ZERO,
    DECIDE_ERROR,
    DECIDE_READ,
    DECIDE_WRITE,
    DECIDE_PARK_MSHR,
    DECIDE_PARK_RETRY,
    DECIDE_PARK_SLOT,
    DECIDE_CLAIM
  } decision_e;

  logic run_r;

  logic s1_valid_r;
  stage_op_t s1_r;
  stage_op_t s1_nxt;
  logic s2_valid_r;
  stage_op_t s2_r;
  logic s3_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */  // stage 3 needs neither the age nor the op's entry
  stage_op_t s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s3_killed_r;

  logic [TAGS-1:0] s2_conflict_r;
  logic [TAGS-1:0] s2_page_eq_r;
  logic [SLOTS-1:0] s2_slot_match_r;
  logic [SLOTS-1:0] s2_slot_drain_r;
  logic [TAGS-1:0] s3_page_eq_r;

  // hazard table signals
  logic [SEQ_W-1:0] load_seq;
  logic [TAGS-1:0] cmp_conflict;
  logic [TAGS-1:0] cmp_page_eq;
  logic s2_conflict_any;
  logic [TAG_W-1:0] s2_conflict_tag;
  logic [PARK_PORTS-1:0] park_valid;
  logic [PARK_PORTS-1:0][TAG_W-1:0] park_tag;
  logic [PARK_PORTS-1:0][1:0] park_kind;
  logic [PARK_PORTS-1:0][TAG_W-1:0] park_index;
  logic [DONE_PORTS-1:0] done_valid;
  logic [DONE_PORTS-1:0][TAG_W-1:0] done_tag;
  logic replay_valid;
  logic [TAG_W-1:0] replay_tag;
  logic [PAGE_W-1:0] replay_page;
  logic [LINE_W-1:0] replay_line_lo;
  logic [LINE_W-1:0] replay_line_hi;
  logic [SEQ_W-1:0] replay_seq;
  logic replay_err;
  err_cause_e replay_cause;
  logic [TAGS-1:0] busy;
  logic [TAGS-1:0] issued;
  logic [TAGS-1:0] unissue;
  logic load_stop;
  logic [LOOK_PORTS-1:0][TAG_W-1:0] look_tag;
  logic [LOOK_PORTS-1:0][PAGE_W-1:0] look_page;
  logic [LOOK_PORTS-1:0][LINE_W-1:0] look_line_lo;
  logic backlog_any;

  // slot signals
  logic [SLOTS-1:0] s1_slot_match;
  logic [SLOTS-1:0] s3_slot_match;
  logic [SLOTS-1:0] slot_live;
  logic [SLOTS-1:0][TAGS-1:0] slot_members;
  logic create_valid;
  logic [SLOT_W-1:0] create_slot;
  logic [TAGS-1:0] create_members;
  logic [SLOTS-1:0] release_vector;

  // dispatch
  logic rd_fifo_valid;
  logic rd_fifo_ready;
  mem_req_t rd_fifo_data;
  logic [FILL_W-1:0] rd_fifo_count;
  logic wr_fifo_valid;
  logic wr_fifo_ready;
  mem_req_t wr_fifo_data;
  logic [FILL_W-1:0] wr_fifo_count;
  logic rd_push;
  logic wr_push;
  mem_req_t s3_mem_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // dispatch room: every host op of a direction in flight may still need a FIFO slot
  logic [1:0] reads_in_flight;
  logic [1:0] writes_in_flight;
  logic room_read;
  logic room_write;
  logic can_load;
  logic take_replay;
  logic take_mig;
  logic take_intake;

  always_comb begin
    reads_in_flight = 2'(s1_valid_r && s1_r.host && !s1_r.write) +
        2'(s2_valid_r && s2_r.host && !s2_r.write) + 2'(s3_valid_r && s3_r.host && !s3_r.write);
    writes_in_flight = 2'(s1_valid_r && s1_r.host && s1_r.write) +
        2'(s2_valid_r && s2_r.host && s2_r.write) + 2'(s3_valid_r && s3_r.host && s3_r.write);
    room_read = (rd_fifo_count + FILL_W'(reads_in_flight)) < FILL_W'(DISPATCH_DEPTH);
    room_write = (wr_fifo_count + FILL_W'(writes_in_flight)) < FILL_W'(DISPATCH_DEPTH);
  end

  // source select: replays, then migration ops, then intake
  // A migration op that waited behind a replay goes first in the next load cycle. Retry and
  // fill wake-ups can keep a replay ready in every cycle, and a commit stuck behind them
  // would keep its pins and slot, which is what those replays wait for.
  logic mig_turn_r;

  assign can_load = run_r && !i_mc_hold;
  assign take_replay = can_load && replay_valid && (replay_tag[TAG_W-1] ? room_write : room_read) &&
      !(mig_turn_r && i_mg_op_valid);
  assign o_mg_op_ready = can_load && !take_replay;
  assign take_mig = o_mg_op_ready && i_mg_op_valid;
  assign o_iq_ready = can_load && !replay_valid && !i_mg_op_valid && room_read && room_write &&
      !load_stop && !backlog_any;
  assign take_intake = o_iq_ready && i_iq_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mig_turn_r <= 1'b0;
    end else if (can_load) begin
      mig_turn_r <= take_replay && i_mg_op_valid;
    end
  end

  always_comb begin
    s1_nxt = '0;
    if (take_replay) begin
      s1_nxt.host    = 1'b1;
      s1_nxt.op      = replay_tag[TAG_W-1] ? OP_HOST_WRITE : OP_HOST_READ;
      s1_nxt.tag     = replay_tag;
      s1_nxt.write   = replay_tag[TAG_W-1];
      s1_nxt.page    = replay_page;
      s1_nxt.line_lo = replay_line_lo;
      s1_nxt.line_hi = replay_line_hi;
      s1_nxt.seq     = replay_seq;
      s1_nxt.err     = replay_err;
      s1_nxt.cause   = replay_cause;
      s1_nxt.cache   = !replay_err;
    end else if (take_mig) begin
      s1_nxt.op    = i_mg_op.op;
      s1_nxt.page  = i_mg_op.page;
      s1_nxt.slot  = i_mg_op.slot;
      s1_nxt.entry = i_mg_op.entry;
      s1_nxt.cache = 1'b1;
    end else begin
      s1_nxt.host    = 1'b1;
      s1_nxt.op      = i_iq.write ? OP_HOST_WRITE : OP_HOST_READ;
      s1_nxt.tag     = i_iq.tag;
      s1_nxt.write   = i_iq.write;
      s1_nxt.page    = i_iq.page;
      s1_nxt.line_lo = i_iq.line_lo;
      s1_nxt.line_hi = i_iq.line_hi;
      s1_nxt.seq     = load_seq;
      s1_nxt.cache   = 1'b1;
    end
  end

  // stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s2_valid_r  <= 1'b0;
      s3_valid_r  <= 1'b0;
      s3_killed_r <= 1'b0;
    end else begin
      s1_valid_r  <= take_replay || take_mig || take_intake;
      s2_valid_r  <= s1_valid_r;
      s3_valid_r  <= s2_valid_r;
      s3_killed_r <= park_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r            <= s1_nxt;
    s2_r            <= s1_r;
    s3_r            <= s2_r;
    s2_conflict_r   <= cmp_conflict;
    s2_page_eq_r    <= cmp_page_eq;
    s2_slot_match_r <= s1_slot_match;
    s2_slot_drain_r <= s1_slot_match & i_mg_drain;
    s3_page_eq_r    <= s2_page_eq_r;
  end

  // stage 1: cache lookup and hazard compare
  logic s1_host;

  assign s1_host = s1_valid_r && s1_r.host && !s1_r.err;
  assign o_mc_req_valid = s1_valid_r && s1_r.cache;
  assign o_mc_req.op = s1_r.op;
  assign o_mc_req.page = s1_r.page;
  assign o_mc_req.host_class = s1_r.host;
  assign o_mc_req.count = s1_r.host;
  assign o_mc_req_entry = s1_r.entry;

  bic_hazard_table #(
      .PARK_PORTS(PARK_PORTS),
      .DONE_PORTS(DONE_PORTS),
      .LOOK_PORTS(LOOK_PORTS)
  ) u_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load_valid     (take_replay || take_intake),
      .i_load_replay    (take_replay),
      .i_load_req       (i_iq),
      .o_load_seq       (load_seq),
      .o_load_stop      (load_stop),
      .i_cmp_valid      (s1_host),
      .i_cmp_tag        (s1_r.tag),
      .i_cmp_write      (s1_r.write),
      .i_cmp_page       (s1_r.page),
      .i_cmp_line_lo    (s1_r.line_lo),
      .i_cmp_line_hi    (s1_r.line_hi),
      .i_cmp_seq        (s1_r.seq),
      .o_cmp_conflict   (cmp_conflict),
      .o_cmp_page_eq    (cmp_page_eq),
      .i_s2_conflict    (s2_conflict_r),
      .o_s2_conflict_any(s2_conflict_any),
      .o_s2_conflict_tag(s2_conflict_tag),
      .i_park_valid     (park_valid),
      .i_park_tag       (park_tag),
      .i_park_kind      (park_kind),
      .i_park_index     (park_index),
      .i_done_valid     (done_valid),
      .i_done_tag       (done_tag),
      .i_fill_valid     (i_mc_fill_valid),
      .i_fill_mshr      (i_mc_fill_mshr),
      .i_fill_err       (i_mc_fill_err),
      .i_release_valid  (i_mg_release_valid),
      .i_release_slot   (i_mg_release_slot),
      .i_release_ok     (i_mg_release_ok),
      .i_release_cause  (i_mg_release_cause),
      .i_retry_wake     (i_mc_retry_wake),
      .o_replay_valid   (replay_valid),
      .o_replay_tag     (replay_tag),
      .o_replay_page    (replay_page),
      .o_replay_line_lo (replay_line_lo),
      .o_replay_line_hi (replay_line_hi),
      .o_replay_seq     (replay_seq),
      .o_replay_err     (replay_err),
      .o_replay_cause   (replay_cause),
      .i_replay_take    (take_replay),
      .i_look_tag       (look_tag),
      .o_look_page      (look_page),
      .o_look_line_lo   (look_line_lo),
      .o_busy           (busy),
      .o_issued         (issued),
      .o_unissue        (unissue)
  );

  // stage 2: park on an older conflicting tag or on a draining slot
  logic s2_host;
  logic [SLOTS-1:0] drain_hit;
  logic [SLOT_W-1:0] drain_slot;

  assign s2_host = s2_valid_r && s2_r.host && !s2_r.err;

  always_comb begin
    release_vector = '0;
    if (i_mg_release_valid) begin
      release_vector[i_mg_release_slot] = 1'b1;
    end
    drain_hit  = s2_slot_match_r & (s2_slot_drain_r | i_mg_drain) & slot_live & ~release_vector;
    drain_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (drain_hit[s]) begin
        drain_slot = SLOT_W'(s);
      end
    end
  end

  assign park_valid[0] = s2_host && (s2_conflict_any || (|drain_hit));
  assign park_tag[0]   = s2_r.tag;
  assign park_kind[0]  = s2_conflict_any ? PARK_TAG : PARK_SLOT;
  assign park_index[0] = s2_conflict_any ? s2_conflict_tag : TAG_W'(drain_slot);

  // stage 3: decision on the entry
  logic s3_host;
  logic s3_mig;
  logic s3_slot_hit;
  logic [SLOT_W-1:0] s3_slot;
  logic claim_allowed;
  decision_e decision;
  err_cause_e decision_cause;
  logic pin_create;
  logic pin_duplicate;
  tier_e s3_tier;

  assign s3_host = s3_valid_r && s3_r.host && !s3_killed_r;
  assign s3_mig = s3_valid_r && !s3_r.host;
  assign s3_slot_hit = |s3_slot_match;
  assign s3_tier = i_mc_rsp.entry.tier;
  assign claim_allowed = i_mg_host_slot_ok && i_mc_rsp.pin_ok;

  always_comb begin
    s3_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (s3_slot_match[s]) begin
        s3_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    decision = DECIDE_NONE;
    decision_cause = ERR_NONE;
    if (s3_host) begin
      if (s3_r.err) begin
        decision = DECIDE_ERROR;
        decision_cause = s3_r.cause;
      end else if (i_cfg.fatal) begin
        decision = DECIDE_ERROR;
        decision_cause = ERR_FATAL_STATE;
      end else begin
        case (i_mc_rsp.status)
          MC_HIT: begin
            decision = DECIDE_ERROR;
            decision_cause = ERR_META;
            if (s3_slot_hit) begin
              // a page under migration: writes wait unless the frame stays valid
              if (s3_r.write) begin
                if (s3_tier == TIER_HOT) begin
                  decision = DECIDE_WRITE;
                end else if (s3_tier == TIER_ZERO || s3_tier == TIER_COLD) begin
                  decision = DECIDE_PARK_SLOT;
                end
              end else if (s3_tier == TIER_ZERO) begin
                decision = DECIDE_ZERO;
              end else if (s3_tier == TIER_HOT) begin
                decision = DECIDE_READ;
              end
            end else begin
              case (s3_tier)
                TIER_ZERO: begin
                  if (!s3_r.write) begin
                    decision = DECIDE_ZERO;
                  end else begin
                    decision = claim_allowed ? DECIDE_CLAIM : DECIDE_PARK_RETRY;
                  end
                end
                TIER_HOT: decision = s3_r.write ? DECIDE_WRITE : DECIDE_READ;
                TIER_COLD: begin
                  if (COLD_WRITE_PROMOTE && s3_r.write) begin
                    decision = claim_allowed ? DECIDE_CLAIM : DECIDE_PARK_RETRY;
                  end
                end
                default:  ;
              endcase
            end
          end
          MC_MISS: decision = DECIDE_PARK_MSHR;
          MC_RETRY, MC_PIN_NO: decision = DECIDE_PARK_RETRY;
          default: begin
            decision = DECIDE_ERROR;
            decision_cause = ERR_META;
          end
        endcase
      end
    end
  end

  // parking at stage 3
  always_comb begin
    park_valid[1] = 1'b0;
    park_kind[1]  = PARK_RETRY;
    park_index[1] = '0;
    case (decision)
      DECIDE_PARK_MSHR: begin
        park_valid[1] = 1'b1;
        park_kind[1]  = PARK_MSHR;
        park_index[1] = TAG_W'(i_mc_rsp.mshr);
      end
      DECIDE_PARK_RETRY: begin
        park_valid[1] = 1'b1;
      end
      DECIDE_PARK_SLOT: begin
        park_valid[1] = 1'b1;
        park_kind[1]  = PARK_SLOT;
        park_index[1] = TAG_W'(s3_slot);
      end
      DECIDE_CLAIM: begin
        park_valid[1] = 1'b1;
        park_kind[1]  = PARK_SLOT;
        park_index[1] = TAG_W'(i_mg_host_slot);
      end
      default: ;
    endcase
  end
  assign park_tag[1] = s3_r.tag;

  // claim of a host slot
  assign o_mg_claim_valid = decision == DECIDE_CLAIM;
  assign o_mg_claim_kind = (s3_tier == TIER_COLD) ? MIG_KIND_WPROMO : MIG_KIND_ZFILL;
  assign o_mg_claim_slot = i_mg_host_slot;
  assign o_mg_claim_page = s3_r.page;
  assign o_mg_claim_entry = i_mc_rsp.entry;
  assign o_mc_s3_pin = o_mg_claim_valid;

  // migration op responses; a pin of a page that already has a slot is refused
  assign pin_create = s3_mig && s3_r.op == OP_MIG_PIN && i_mc_rsp.status == MC_HIT &&
      i_mc_rsp.pinned && !s3_slot_hit;
  assign pin_duplicate = s3_mig && s3_r.op == OP_MIG_PIN && i_mc_rsp.status == MC_HIT &&
      s3_slot_hit;
  assign o_mg_op_rsp_valid = s3_mig;
  assign o_mg_op_rsp.slot = s3_r.slot;
  assign o_mg_op_rsp.status = pin_duplicate ? MC_PIN_NO : i_mc_rsp.status;
  assign o_mg_op_rsp.entry = i_mc_rsp.entry;

  // slot creation: every issued request of the page, including the two behind it
  logic [TAGS-1:0] s1_onehot;
  logic [TAGS-1:0] s2_onehot;

  always_comb begin
    s1_onehot = '0;
    s2_onehot = '0;
    if (s1_host) begin
      s1_onehot[s1_r.tag] = 1'b1;
    end
    if (s2_host) begin
      s2_onehot[s2_r.tag] = 1'b1;
    end
    create_valid = o_mg_claim_valid || pin_create;
    create_slot = o_mg_claim_valid ? i_mg_host_slot : s3_r.slot;
    create_members = s3_page_eq_r & issued & ~s1_onehot & ~s2_onehot;
    if (s1_host && s1_r.page == s3_r.page) begin
      create_members = create_members | s1_onehot;
    end
    if (s2_host && s2_r.page == s3_r.page) begin
      create_members = create_members | s2_onehot;
    end
  end

  bic_hazard_slots u_slots (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s1_page       (s1_r.page),
      .o_s1_match      (s1_slot_match),
      .i_s3_page       (s3_r.page),
      .o_s3_match      (s3_slot_match),
      .i_add_valid     (s1_host),
      .i_add_tag       (s1_r.tag),
      .i_add_slots     (s1_slot_match & ~i_mg_drain & ~release_vector),
      .i_create_valid  (create_valid),
      .i_create_slot   (create_slot),
      .i_create_page   (s3_r.page),
      .i_create_members(create_members),
      .i_release_valid (i_mg_release_valid),
      .i_release_slot  (i_mg_release_slot),
      .i_unissue       (unissue),
      .o_live          (slot_live),
      .o_members       (slot_members),
      .o_quiet         (o_mg_quiet)
  );

  // completions at stage 3 are access done
  assign o_cpl_valid = decision == DECIDE_ZERO || decision == DECIDE_ERROR;
  assign o_cpl_tag = s3_r.tag;
  assign o_cpl_zero = decision == DECIDE_ZERO;
  assign o_cpl_resp = (decision == DECIDE_ZERO) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;

  assign done_valid[0] = o_cpl_valid;
  assign done_tag[0] = s3_r.tag;
  assign done_valid[1] = i_rd_valid && i_rd_info.src == SRC_W'(RD_SRC_HOST) && i_rd_info.last;
  assign done_tag[1] = i_rd_info.ctx[TAG_W-1:0];
  assign done_valid[2] = i_wr_rsp_valid && i_wr_rsp.src == SRC_W'(WR_SRC_HOST);
  assign done_tag[2] = i_wr_rsp.ctx[TAG_W-1:0];

  // memory request, frames are 4 KB aligned
  always_comb begin
    s3_mem_req.addr = {i_mc_rsp.entry.loc, {UNIT_OFS_W{1'b0}}} |
        MEM_ADDR_W'({s3_r.line_lo, {LINE_OFS_W{1'b0}}});
    s3_mem_req.len = AXI_LEN_W'(s3_r.line_hi - s3_r.line_lo);
    s3_mem_req.cls = CLS_HOST;
    s3_mem_req.ctx = CTX_W'(s3_r.tag);
  end

  // dispatch with bypass while the FIFO is empty
  assign rd_push = decision == DECIDE_READ && (rd_fifo_valid || !i_rd_req_ready);
  assign wr_push = decision == DECIDE_WRITE && (wr_fifo_valid || !i_wr_req_ready);
  assign o_rd_req_valid = rd_fifo_valid || decision == DECIDE_READ;
  assign o_rd_req = rd_fifo_valid ? rd_fifo_data : s3_mem_req;
  assign o_wr_req_valid = wr_fifo_valid || decision == DECIDE_WRITE;
  assign o_wr_req = wr_fifo_valid ? wr_fifo_data : s3_mem_req;
  assign o_wgrant_valid = o_wr_req_valid && i_wr_req_ready;
  assign o_wgrant_tag = o_wr_req.ctx[TAG_W-1:0];

  bic_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(DISPATCH_DEPTH)
  ) u_rd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_push),
      .o_ready(rd_fifo_ready),
      .i_data (s3_mem_req),
      .o_valid(rd_fifo_valid),
      .i_ready(i_rd_req_ready),
      .o_data (rd_fifo_data),
      .o_count(rd_fifo_count)
  );

  bic_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(DISPATCH_DEPTH)
  ) u_wr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_push),
      .o_ready(wr_fifo_ready),
      .i_data (s3_mem_req),
      .o_valid(wr_fifo_valid),
      .i_ready(i_wr_req_ready),
      .o_data (wr_fifo_data),
      .o_count(wr_fifo_count)
  );

  // error records
  // A memory error on host data is logged once per request, at the last read beat or at the
  // write response, with the first line of the request taken from the table. One record
  // leaves per cycle. A read record goes first, because the front end may hand its tag to a
  // new request one cycle after the last beat and the log reads the AXI ID through the tag.
  // Records that lose the arbitration wait in a per-tag backlog, and intake stops while the
  // backlog holds any, so no tag is loaded again before its record is out.
  logic rd_host_beat;
  logic [TAG_W-1:0] rd_tag;
  logic [TAG_W-1:0] wr_tag;
  logic rd_log;
  logic wr_log;
  logic s3_log;
  logic [READ_TAGS-1:0] rd_err_r;
  logic [TAGS-1:0] backlog_r;
  err_cause_e backlog_cause_r[TAGS];
  logic [TAG_W-1:0] backlog_tag;
  logic [TAGS-1:0] backlog_set;
  logic [TAGS-1:0] backlog_clear;
  logic err_valid_nxt;
  err_rec_t err_nxt;

  assign rd_host_beat = i_rd_valid && i_rd_info.src == SRC_W'(RD_SRC_HOST);
  assign rd_tag = i_rd_info.ctx[TAG_W-1:0];
  assign wr_tag = i_wr_rsp.ctx[TAG_W-1:0];
  assign rd_log = rd_host_beat && i_rd_info.last && (i_rd_info.err || rd_err_r[rd_tag[RTAG_W-1:0]]);
  assign wr_log = i_wr_rsp_valid && i_wr_rsp.src == SRC_W'(WR_SRC_HOST) && i_wr_rsp.err;
  assign s3_log = decision == DECIDE_ERROR;
  assign backlog_any = |backlog_r;

  assign look_tag[LOOK_RD] = rd_tag;
  assign look_tag[LOOK_WR] = wr_tag;
  assign look_tag[LOOK_BACKLOG] = backlog_tag;

  // read errors seen on earlier beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_err_r <= '0;
    end else if (rd_host_beat) begin
      rd_err_r[rd_tag[RTAG_W-1:0]] <= !i_rd_info.last && (i_rd_info.err ||
          rd_err_r[rd_tag[RTAG_W-1:0]]);
    end
  end

  always_comb begin
    backlog_tag = '0;
    for (int e = TAGS - 1; e >= 0; e--) begin
      if (backlog_r[e]) begin
        backlog_tag = TAG_W'(e);
      end
    end
  end

  // arbitration: read, backlog, write, stage 3
  always_comb begin
    err_valid_nxt = 1'b1;
    err_nxt = '0;
    backlog_set = '0;
    backlog_clear = '0;
    if (rd_log) begin
      err_nxt.cause = ERR_HOST_MEM;
      err_nxt.addr  = {look_page[LOOK_RD], look_line_lo[LOOK_RD], {LINE_OFS_W{1'b0}}};
      err_nxt.id    = ERR_ID_W'(rd_tag);
    end else if (backlog_any) begin
      err_nxt.cause = backlog_cause_r[backlog_tag];
      err_nxt.addr = {look_page[LOOK_BACKLOG], look_line_lo[LOOK_BACKLOG], {LINE_OFS_W{1'b0}}};
      err_nxt.id = ERR_ID_W'(backlog_tag);
      backlog_clear[backlog_tag] = 1'b1;
    end else if (wr_log) begin
      err_nxt.cause = ERR_HOST_MEM;
      err_nxt.addr  = {look_page[LOOK_WR], look_line_lo[LOOK_WR], {LINE_OFS_W{1'b0}}};
      err_nxt.id    = ERR_ID_W'(wr_tag);
    end else if (s3_log) begin
      err_nxt.cause = decision_cause;
      err_nxt.addr  = {s3_r.page, s3_r.line_lo, {LINE_OFS_W{1'b0}}};
      err_nxt.id    = ERR_ID_W'(s3_r.tag);
    end else begin
      err_valid_nxt = 1'b0;
    end
    if (wr_log && (rd_log || backlog_any)) begin
      backlog_set[wr_tag] = 1'b1;
    end
    if (s3_log && (rd_log || backlog_any || wr_log)) begin
      backlog_set[s3_r.tag] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else begin
      backlog_r <= (backlog_r & ~backlog_clear) | backlog_set;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < TAGS; e++) begin
      if (backlog_set[e]) begin
        backlog_cause_r[e] <= (wr_log && wr_tag == TAG_W'(e)) ? ERR_HOST_MEM : decision_cause;
      end
    end
  end

  // statistics and host write notices, registered
  logic [STATS-1:0] stat_nxt;
  logic err_valid_r;
  err_rec_t err_r;
  logic [STATS-1:0] stat_r;
  logic [SLOTS-1:0] host_write_r;

  always_comb begin
    stat_nxt = '0;
    stat_nxt[STAT_RD_ZERO] = decision == DECIDE_ZERO;
    stat_nxt[STAT_RD_HOT] = decision == DECIDE_READ;
    stat_nxt[STAT_WR_HOT] = decision == DECIDE_WRITE;
    stat_nxt[STAT_WR_ZERO] = decision == DECIDE_CLAIM && s3_tier == TIER_ZERO;
    stat_nxt[STAT_RD_COLD] = decision == DECIDE_ERROR && decision_cause == ERR_META &&
        i_mc_rsp.status == MC_HIT && s3_tier == TIER_COLD && !s3_r.write;
    stat_nxt[STAT_WR_COLD] = s3_r.write && s3_tier == TIER_COLD && i_mc_rsp.status == MC_HIT &&
        ((decision == DECIDE_ERROR && decision_cause == ERR_META) || decision == DECIDE_CLAIM);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r  <= 1'b0;
      stat_r       <= '0;
      host_write_r <= '0;
    end else begin
      err_valid_r  <= err_valid_nxt;
      stat_r       <= stat_nxt;
      host_write_r <= (decision == DECIDE_WRITE) ? s3_slot_match : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    err_r <= err_nxt;
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_stat = stat_r;
  assign o_mg_host_write = host_write_r;

  assign o_idle = !(|busy) && !s1_valid_r && !s2_valid_r && !s3_valid_r && !rd_fifo_valid &&
      !wr_fifo_valid && !backlog_any && !err_valid_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mc_rsp_valid == (s3_valid_r && s3_r.cache))
  else $error("bic_host_pipe: cache response out of step with stage 3");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_push |-> rd_fifo_ready)
  else $error("bic_host_pipe: read dispatch FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_push |-> wr_fifo_ready)
  else $error("bic_host_pipe: write dispatch FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("bic_host_pipe: read request dropped before its handshake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("bic_host_pipe: write request dropped before its handshake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mc_hold |=> !s1_valid_r)
  else $error("bic_host_pipe: op entered stage 1 during a hold");

  // a request parked on a slot waits on a live slot
  generate
    for (genvar e = 0; e < TAGS; e++) begin : gen_slot_wait_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          u_table.state_r[e] == 2'd2 && u_table.kind_r[e] == 2'(PARK_SLOT) |->
          slot_live[u_table.index_r[e][SLOT_W-1:0]])
      else $error("bic_host_pipe: tag %0d parked on a free slot", e);
    end
  endgenerate

  // a request in the pipeline is issued, never parked at the same time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.host |-> issued[s1_r.tag])
  else $error("bic_host_pipe: stage 1 request is not issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.host |-> issued[s2_r.tag])
  else $error("bic_host_pipe: stage 2 request is not issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_host |-> issued[s3_r.tag])
  else $error("bic_host_pipe: stage 3 request is not issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_fifo_valid |->
      issued[rd_fifo_data.ctx[TAG_W-1:0]])
  else $error("bic_host_pipe: queued read is not issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fifo_valid |->
      issued[wr_fifo_data.ctx[TAG_W-1:0]])
  else $error("bic_host_pipe: queued write is not issued");

  // no memory request for a page whose slot holds its writes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision == DECIDE_WRITE && s3_slot_hit |-> s3_tier == TIER_HOT)
  else $error("bic_host_pipe: write dispatched to a page held by its slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decision == DECIDE_READ || decision == DECIDE_WRITE) && s3_slot_hit |->
      slot_members[s3_slot][s3_r.tag])
  else $error("bic_host_pipe: dispatch to a page under migration outside its member set");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision == DECIDE_READ || decision == DECIDE_WRITE |->
      i_mc_rsp.entry.loc[UNIT_OFS_W-LINE_OFS_W-1:0] == '0)
  else $error("bic_host_pipe: hot frame not 4 KB aligned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mg_claim_valid |->
      i_mg_host_slot_ok && i_mc_rsp.pin_ok && !s3_slot_hit && !slot_live[i_mg_host_slot])
  else $error("bic_host_pipe: claim without a free host slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pin_create |-> !slot_live[s3_r.slot])
  else $error("bic_host_pipe: pin of a live slot");

  // member sets only hold issued requests
  generate
    for (genvar s = 0; s < SLOTS; s++) begin : gen_member_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_members[s] & ~issued) == '0)
      else $error("bic_host_pipe: slot %0d member set holds a request that is not issued", s);
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_r |-> !o_iq_ready && !o_mg_op_ready)
  else $error("bic_host_pipe: intake ready out of reset");

  // a tag holds at most one error record
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (backlog_set & backlog_r) == '0)
  else $error("bic_host_pipe: second error record for a tag in the backlog");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_log && s3_log && wr_tag == s3_r.tag))
  else $error("bic_host_pipe: write response and stage 3 error for one tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_log |-> !rd_tag[TAG_W-1])
  else $error("bic_host_pipe: host read data for a write tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_intake |-> !backlog_any)
  else $error("bic_host_pipe: intake while error records wait");
`endif

endmodule

module bic_migrate
  import bic_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fatal flag is read until promotions and demotions use the pool layout
    input  cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_host_slot_ok,
    output logic        [SLOT_W-1:0] o_host_slot,
    input  logic                     i_claim_valid,
    input  mig_kind_e                i_claim_kind,
    input  logic        [SLOT_W-1:0] i_claim_slot,
    input  logic        [PAGE_W-1:0] i_claim_page,
    /* verilator lint_off UNUSEDSIGNAL */
    // the claimed entry is only checked by an assertion until promotions keep the old location
    input  meta_entry_t              i_claim_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_op_valid,
    output mig_op_t                  o_op,
    input  logic                     i_op_ready,
    input  logic                     i_op_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the returned entry matters only to lookups, which the engine does not issue yet
    input  mig_op_rsp_t              i_op_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ SLOTS-1:0] o_drain,
    input  logic        [ SLOTS-1:0] i_quiet,
    /* verilator lint_off UNUSEDSIGNAL */
    // host writes only matter to demotions, which abort on them
    input  logic        [ SLOTS-1:0] i_host_write,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_release_valid,
    output logic        [SLOT_W-1:0] o_release_slot,
    output logic                     o_release_ok,
    output err_cause_e               o_release_cause,
    output logic                     o_alloc_valid,
    output pool_e                    o_alloc_pool,
    output alloc_kind_e              o_alloc_kind,
    input  logic                     i_alloc_ready,
    input  logic                     i_alloc_rsp_valid,
    input  logic                     i_alloc_rsp_ok,
    input  logic        [ PTR_W-1:0] i_alloc_rsp_ptr,
    output logic                     o_free_valid,
    output pool_e                    o_free_pool,
    output logic        [ PTR_W-1:0] o_free_ptr,
    input  logic                     i_free_ready,
    output logic                     o_wr_req_valid,
    output mem_req_t                 o_wr_req,
    input  logic                     i_wr_req_ready,
    output logic                     o_wd_valid,
    output logic        [DATA_W-1:0] o_wd_data,
    output logic        [STRB_W-1:0] o_wd_strb,
    input  logic                     i_wd_ready,
    input  logic                     i_wr_rsp_valid,
    input  mem_wr_rsp_t              i_wr_rsp,
    output logic                     o_idle,
    output logic                     o_err_valid,
    output err_rec_t                 o_err,
    output logic        [ STATS-1:0] o_stat
);

  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_ALLOC   = 3'd1,
    PH_COPY    = 3'd2,
    PH_DRAIN   = 3'd3,
    PH_COMMIT  = 3'd4,
    PH_UNPIN   = 3'd5,
    PH_FREE    = 3'd6,
    PH_RELEASE = 3'd7
  } phase_e;

  localparam int ZFILL_BEATS = LINES_PER_PAGE;
  localparam int OWED_W = $clog2(SLOTS * ZFILL_BEATS + 1);
  localparam int FREE_CNT_W = $clog2(SLOTS + 1);
  localparam logic [AXI_LEN_W-1:0] ZFILL_LEN = AXI_LEN_W'(ZFILL_BEATS - 1);

  function automatic alloc_kind_e alloc_kind_of(input mig_kind_e kind);
    case (kind)
      MIG_KIND_ZFILL:  return ALLOC_ZFILL;
      MIG_KIND_WPROMO: return ALLOC_HOST;
      MIG_KIND_PPROMO: return ALLOC_POLICY;
      default:         return ALLOC_EXTENT;
    endcase
  endfunction

  function automatic pool_e alloc_pool_of(input mig_kind_e kind);
    return (kind == MIG_KIND_DEMOTE) ? POOL_E3K : POOL_FRAME;
  endfunction

  function automatic logic policy_kind(input mig_kind_e kind);
    return (kind == MIG_KIND_PPROMO) || (kind == MIG_KIND_DEMOTE);
  endfunction

  // slot state
  phase_e                      phase_r          [SLOTS];
  phase_e                      phase_nxt        [SLOTS];
  mig_kind_e                   kind_r           [SLOTS];
  mig_kind_e                   kind_nxt         [SLOTS];
  logic       [    PAGE_W-1:0] page_r           [SLOTS];
  logic       [    PAGE_W-1:0] page_nxt         [SLOTS];
  logic       [     PTR_W-1:0] frame_r          [SLOTS];
  logic       [     PTR_W-1:0] frame_nxt        [SLOTS];
  err_cause_e                  cause_r          [SLOTS];
  err_cause_e                  cause_nxt        [SLOTS];
  logic       [     SLOTS-1:0] frame_held_r;
  logic       [     SLOTS-1:0] frame_held_nxt;
  logic       [     SLOTS-1:0] sent_r;
  logic       [     SLOTS-1:0] sent_nxt;
  logic       [     SLOTS-1:0] write_busy_r;
  logic       [     SLOTS-1:0] write_busy_nxt;
  logic       [     SLOTS-1:0] drain_r;
  logic       [     SLOTS-1:0] drain_nxt;
  logic       [     SLOTS-1:0] armed_r;
  logic       [     SLOTS-1:0] armed_nxt;

  // requests of the slots toward the shared ports
  logic       [     SLOTS-1:0] alloc_req;
  logic       [     SLOTS-1:0] write_req;
  logic       [     SLOTS-1:0] op_req;
  logic       [     SLOTS-1:0] free_req;
  logic       [     SLOTS-1:0] release_req;
  logic       [     SLOTS-1:0] alloc_grant;
  logic       [     SLOTS-1:0] write_grant;
  logic       [     SLOTS-1:0] op_grant;
  logic       [     SLOTS-1:0] free_grant;
  logic       [     SLOTS-1:0] release_grant;
  logic       [    SLOT_W-1:0] alloc_index;
  logic       [    SLOT_W-1:0] write_index;
  logic       [    SLOT_W-1:0] op_index;
  logic       [    SLOT_W-1:0] free_index;
  logic       [    SLOT_W-1:0] release_index;

  // output registers of the shared ports
  logic                        alloc_valid_r;
  logic       [    SLOT_W-1:0] alloc_slot_r;
  mig_kind_e                   alloc_kind_r;
  logic                        alloc_load;
  logic                        alloc_fire;
  logic                        write_valid_r;
  mem_req_t                    write_req_r;
  logic                        write_load;
  logic                        write_fire;
  logic                        op_valid_r;
  mig_op_t                     op_r;
  mig_op_t                     op_nxt;
  logic                        op_load;
  logic                        op_fire;
  logic                        free_valid_r;
  logic       [    SLOT_W-1:0] free_slot_r;
  pool_e                       free_pool_r;
  logic       [     PTR_W-1:0] free_ptr_r;
  logic                        free_load;
  logic                        free_fire;
  logic       [    OWED_W-1:0] owed_r;
  logic       [    OWED_W-1:0] owed_nxt;
  logic                        beat_fire;

  // allocator responses return in request order
  logic                        order_valid;
  logic                        order_ready;
  logic       [    SLOT_W-1:0] order_slot;
  logic       [      SLOT_W:0] order_count;
  logic       [    SLOT_W-1:0] alloc_rsp_slot;

  logic                        wr_rsp_mine;
  logic       [    SLOT_W-1:0] wr_rsp_slot;
  logic                        fatal;

  // slot offer
  logic       [     SLOTS-1:0] busy_nxt;
  logic                        host_slot_ok_nxt;
  logic       [    SLOT_W-1:0] host_slot_nxt;
  logic       [FREE_CNT_W-1:0] free_count_nxt;
  logic                        host_slot_ok_r;
  logic       [    SLOT_W-1:0] host_slot_r;
  logic                        policy_slot_ok_r;

  // release side effects
  logic                        err_valid_r;
  err_rec_t                    err_r;
  logic       [     STATS-1:0] stat_r;
  logic       [     STATS-1:0] stat_nxt;
  logic                        release_ok;
  err_cause_e                  release_cause;
  logic                        idle_slots;

  assign fatal          = i_cfg.fatal;
  assign wr_rsp_mine    = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_MIG));
  assign wr_rsp_slot    = i_wr_rsp.ctx[SLOT_W-1:0];
  assign alloc_rsp_slot = order_slot;

  // requests per slot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      alloc_req[s]   = (phase_r[s] == PH_ALLOC) && !sent_r[s] && !fatal;
      write_req[s]   = (phase_r[s] == PH_COPY) && (kind_r[s] == MIG_KIND_ZFILL) && !sent_r[s];
      op_req[s]      = ((phase_r[s] == PH_COMMIT) || (phase_r[s] == PH_UNPIN)) && !sent_r[s];
      free_req[s]    = (phase_r[s] == PH_FREE) && !sent_r[s] && !write_busy_r[s];
      release_req[s] = (phase_r[s] == PH_RELEASE);
    end
  end

  // port arbiters
  bic_rr_arb #(
      .N(SLOTS)
  ) u_alloc_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (alloc_req),
      .i_advance    (alloc_load),
      .o_grant      (alloc_grant),
      .o_grant_index(alloc_index)
  );

  bic_rr_arb #(
      .N(SLOTS)
  ) u_write_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (write_req),
      .i_advance    (write_load),
      .o_grant      (write_grant),
      .o_grant_index(write_index)
  );

  bic_rr_arb #(
      .N(SLOTS)
  ) u_op_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (op_req),
      .i_advance    (op_load),
      .o_grant      (op_grant),
      .o_grant_index(op_index)
  );

  bic_rr_arb #(
      .N(SLOTS)
  ) u_free_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (free_req),
      .i_advance    (free_load),
      .o_grant      (free_grant),
      .o_grant_index(free_index)
  );

  bic_rr_arb #(
      .N(SLOTS)
  ) u_release_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (release_req),
      .i_advance    (1'b1),
      .o_grant      (release_grant),
      .o_grant_index(release_index)
  );

  // an output register is reloaded only once its request is taken, so data holds under stall
  assign alloc_fire = alloc_valid_r && i_alloc_ready;
  assign alloc_load = (!alloc_valid_r || i_alloc_ready) && (|alloc_req);
  assign write_fire = write_valid_r && i_wr_req_ready;
  assign write_load = (!write_valid_r || i_wr_req_ready) && (|write_req);
  assign op_fire    = op_valid_r && i_op_ready;
  assign op_load    = (!op_valid_r || i_op_ready) && (|op_req);
  assign free_fire  = free_valid_r && i_free_ready;
  assign free_load  = (!free_valid_r || i_free_ready) && (|free_req);
  assign beat_fire  = o_wd_valid && i_wd_ready;

  always_comb begin
    op_nxt      = '0;
    op_nxt.slot = op_index;
    op_nxt.page = page_r[op_index];
    op_nxt.op   = OP_MIG_UNPIN;
    if (phase_r[op_index] == PH_COMMIT) begin
      op_nxt.op         = OP_MIG_WRITE;
      op_nxt.entry.tier = TIER_HOT;
      op_nxt.entry.loc  = frame_r[op_index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r <= 1'b0;
      write_valid_r <= 1'b0;
      op_valid_r    <= 1'b0;
      free_valid_r  <= 1'b0;
      owed_r        <= '0;
    end else begin
      if (alloc_load) begin
        alloc_valid_r <= 1'b1;
      end else if (alloc_fire) begin
        alloc_valid_r <= 1'b0;
      end
      if (write_load) begin
        write_valid_r <= 1'b1;
      end else if (write_fire) begin
        write_valid_r <= 1'b0;
      end
      if (op_load) begin
        op_valid_r <= 1'b1;
      end else if (op_fire) begin
        op_valid_r <= 1'b0;
      end
      if (free_load) begin
        free_valid_r <= 1'b1;
      end else if (free_fire) begin
        free_valid_r <= 1'b0;
      end
      owed_r <= owed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_load) begin
      alloc_slot_r <= alloc_index;
      alloc_kind_r <= kind_r[alloc_index];
    end
    if (write_load) begin
      write_req_r.addr <= ptr_addr(frame_r[write_index]);
      write_req_r.len  <= ZFILL_LEN;
      write_req_r.cls  <= CLS_HOST;
      write_req_r.ctx  <= CTX_W'(write_index);
    end
    if (op_load) begin
      op_r <= op_nxt;
    end
    if (free_load) begin
      free_slot_r <= free_index;
      free_pool_r <= alloc_pool_of(kind_r[free_index]);
      free_ptr_r  <= frame_r[free_index];
    end
  end

  // zero data follows the granted bursts in order
  always_comb begin
    owed_nxt = owed_r;
    if (write_fire) begin
      owed_nxt = owed_nxt + OWED_W'(ZFILL_BEATS);
    end
    if (beat_fire) begin
      owed_nxt = owed_nxt - 1'b1;
    end
  end

  bic_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_alloc_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(alloc_fire),
      .o_ready(order_ready),
      .i_data (alloc_slot_r),
      .o_valid(order_valid),
      .i_ready(i_alloc_rsp_valid),
      .o_data (order_slot),
      .o_count(order_count)
  );

  // slot state machines
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      phase_nxt[s]      = phase_r[s];
      kind_nxt[s]       = kind_r[s];
      page_nxt[s]       = page_r[s];
      frame_nxt[s]      = frame_r[s];
      cause_nxt[s]      = cause_r[s];
      frame_held_nxt[s] = frame_held_r[s];
      sent_nxt[s]       = sent_r[s];
      write_busy_nxt[s] = write_busy_r[s];
      drain_nxt[s]      = drain_r[s];
      armed_nxt[s]      = armed_r[s];

      if ((alloc_load && alloc_grant[s]) || (write_load && write_grant[s]) ||
          (op_load && op_grant[s]) || (free_load && free_grant[s])) begin
        sent_nxt[s] = 1'b1;
      end
      if (write_fire && (write_req_r.ctx[SLOT_W-1:0] == SLOT_W'(s))) begin
        write_busy_nxt[s] = 1'b1;
      end

      case (phase_r[s])
        PH_IDLE: begin
          if (i_claim_valid && (i_claim_slot == SLOT_W'(s))) begin
            kind_nxt[s]       = i_claim_kind;
            page_nxt[s]       = i_claim_page;
            frame_held_nxt[s] = 1'b0;
            sent_nxt[s]       = 1'b0;
            write_busy_nxt[s] = 1'b0;
            drain_nxt[s]      = 1'b0;
            armed_nxt[s]      = 1'b0;
            // only the zero-page fill has a copy phase so far, other kinds are refused
            if (i_claim_kind == MIG_KIND_ZFILL) begin
              phase_nxt[s] = PH_ALLOC;
              cause_nxt[s] = ERR_NONE;
            end else begin
              phase_nxt[s] = PH_UNPIN;
              cause_nxt[s] = ERR_META;
            end
          end
        end

        PH_ALLOC: begin
          if (!sent_r[s] && fatal) begin
            phase_nxt[s] = PH_UNPIN;
            cause_nxt[s] = ERR_FATAL_STATE;
          end else if (i_alloc_rsp_valid && (alloc_rsp_slot == SLOT_W'(s))) begin
            sent_nxt[s] = 1'b0;
            if (i_alloc_rsp_ok) begin
              phase_nxt[s]      = PH_COPY;
              frame_nxt[s]      = i_alloc_rsp_ptr;
              frame_held_nxt[s] = 1'b1;
            end else begin
              phase_nxt[s] = PH_UNPIN;
              cause_nxt[s] = ERR_ALLOC;
            end
          end
        end

        PH_COPY: begin
          if (wr_rsp_mine && (wr_rsp_slot == SLOT_W'(s))) begin
            sent_nxt[s]       = 1'b0;
            write_busy_nxt[s] = 1'b0;
            if (i_wr_rsp.err) begin
              phase_nxt[s] = PH_UNPIN;
              cause_nxt[s] = ERR_MIG_MEM;
            end else begin
              phase_nxt[s] = PH_DRAIN;
              drain_nxt[s] = 1'b1;
            end
          end
        end

        // quiet is taken only after the pipeline has seen drain for a cycle
        PH_DRAIN: begin
          armed_nxt[s] = 1'b1;
          if (armed_r[s] && i_quiet[s]) begin
            phase_nxt[s] = PH_COMMIT;
            sent_nxt[s]  = 1'b0;
          end
        end

        PH_COMMIT: begin
          if (i_op_rsp_valid && (i_op_rsp.slot == SLOT_W'(s))) begin
            phase_nxt[s]      = PH_RELEASE;
            frame_held_nxt[s] = 1'b0;
          end
        end

        PH_UNPIN: begin
          if (i_op_rsp_valid && (i_op_rsp.slot == SLOT_W'(s))) begin
            phase_nxt[s] = frame_held_r[s] ? PH_FREE : PH_RELEASE;
            sent_nxt[s]  = 1'b0;
          end
        end

        PH_FREE: begin
          if (free_fire && (free_slot_r == SLOT_W'(s))) begin
            phase_nxt[s]      = PH_RELEASE;
            frame_held_nxt[s] = 1'b0;
          end
        end

        default: begin
          if (release_grant[s]) begin
            phase_nxt[s] = PH_IDLE;
            drain_nxt[s] = 1'b0;
            armed_nxt[s] = 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        phase_r[s] <= PH_IDLE;
      end
      frame_held_r <= '0;
      sent_r       <= '0;
      write_busy_r <= '0;
      drain_r      <= '0;
      armed_r      <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        phase_r[s] <= phase_nxt[s];
      end
      frame_held_r <= frame_held_nxt;
      sent_r       <= sent_nxt;
      write_busy_r <= write_busy_nxt;
      drain_r      <= drain_nxt;
      armed_r      <= armed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      kind_r[s]  <= kind_nxt[s];
      page_r[s]  <= page_nxt[s];
      frame_r[s] <= frame_nxt[s];
      cause_r[s] <= cause_nxt[s];
    end
  end

  // slot offer for the next cycle
  always_comb begin
    host_slot_ok_nxt = 1'b0;
    host_slot_nxt    = '0;
    free_count_nxt   = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      busy_nxt[s] = (phase_nxt[s] != PH_IDLE);
      if (!busy_nxt[s]) begin
        host_slot_ok_nxt = 1'b1;
        host_slot_nxt    = SLOT_W'(s);
        free_count_nxt   = free_count_nxt + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_slot_ok_r   <= 1'b0;
      host_slot_r      <= '0;
      policy_slot_ok_r <= 1'b0;
    end else begin
      host_slot_ok_r   <= host_slot_ok_nxt;
      host_slot_r      <= host_slot_nxt;
      policy_slot_ok_r <= (free_count_nxt > FREE_CNT_W'(HOST_SLOTS));
    end
  end

  // release, error record and statistics
  assign release_cause = cause_r[release_index];
  assign release_ok    = (release_cause == ERR_NONE);

  always_comb begin
    stat_nxt = '0;
    if (i_op_rsp_valid && (phase_r[i_op_rsp.slot] == PH_COMMIT) &&
        (kind_r[i_op_rsp.slot] == MIG_KIND_ZFILL)) begin
      stat_nxt[STAT_ZERO_FILL] = 1'b1;
    end
    if ((|release_req) && (release_cause == ERR_MIG_MEM)) begin
      stat_nxt[STAT_ABORT_ERROR] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      stat_r      <= '0;
    end else begin
      err_valid_r <= (|release_req) && !release_ok;
      stat_r      <= stat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((|release_req) && !release_ok) begin
      err_r.cause <= release_cause;
      err_r.addr  <= {page_r[release_index], {PAGE_OFS_W{1'b0}}};
      err_r.id    <= ERR_ID_W'(release_index);
    end
  end

  always_comb begin
    idle_slots = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (phase_r[s] != PH_IDLE) begin
        idle_slots = 1'b0;
      end
    end
  end

  // outputs
  assign o_host_slot_ok = host_slot_ok_r;
  assign o_host_slot = host_slot_r;
  assign o_op_valid = op_valid_r;
  assign o_op = op_r;
  assign o_drain = drain_r;
  assign o_release_valid = |release_req;
  assign o_release_slot = release_index;
  assign o_release_ok = release_ok;
  assign o_release_cause = release_cause;
  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc_pool = alloc_pool_of(alloc_kind_r);
  assign o_alloc_kind = alloc_kind_of(alloc_kind_r);
  assign o_free_valid = free_valid_r;
  assign o_free_pool = free_pool_r;
  assign o_free_ptr = free_ptr_r;
  assign o_wr_req_valid = write_valid_r;
  assign o_wr_req = write_req_r;
  assign o_wd_valid = (owed_r != '0);
  assign o_wd_data = '0;
  assign o_wd_strb = '1;
  assign o_idle          = idle_slots && !alloc_valid_r && !write_valid_r && !op_valid_r &&
                           !free_valid_r && (owed_r == '0);
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_stat = stat_r;

`ifndef SYNTHESIS
  // claims
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid |-> phase_r[i_claim_slot] == PH_IDLE)
  else $error("bic_migrate: slot claimed twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_valid && !policy_kind(
      i_claim_kind
  ) |-> o_host_slot_ok && i_claim_slot == o_host_slot)
  else $error("bic_migrate: host claim of a slot not offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_valid && policy_kind(
      i_claim_kind
  ) |-> policy_slot_ok_r)
  else $error("bic_migrate: policy claim into the host reserve");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid && i_claim_kind == MIG_KIND_ZFILL |-> i_claim_entry.tier == TIER_ZERO)
  else $error("bic_migrate: zero-page fill claimed for a page that is not zero");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_slot_ok |-> phase_r[o_host_slot] == PH_IDLE)
  else $error("bic_migrate: offered slot is busy");

  // releases
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid |-> phase_r[o_release_slot] == PH_RELEASE)
  else $error("bic_migrate: release of a slot not releasing");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> phase_r[$past(
      o_release_slot
  )] == PH_IDLE)
  else $error("bic_migrate: slot released twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid |-> !frame_held_r[o_release_slot] && !write_busy_r[o_release_slot])
  else $error("bic_migrate: slot released while holding a frame or a write");

  // responses
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_rsp_valid |-> order_valid && phase_r[order_slot] == PH_ALLOC && sent_r[order_slot])
  else $error("bic_migrate: allocator response without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> order_ready)
  else $error("bic_migrate: allocator order queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_rsp_valid |-> sent_r[i_op_rsp.slot] &&
      (phase_r[i_op_rsp.slot] == PH_COMMIT || phase_r[i_op_rsp.slot] == PH_UNPIN))
  else $error("bic_migrate: op response without op");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_rsp_valid |-> i_op_rsp.status == MC_HIT)
  else $error("bic_migrate: op on a pinned entry did not hit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_rsp_mine |-> write_busy_r[wr_rsp_slot] && phase_r[wr_rsp_slot] == PH_COPY)
  else $error("bic_migrate: write response without write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_load |-> frame_held_r[free_index] && !write_busy_r[free_index])
  else $error("bic_migrate: frame freed with a write outstanding");

  // handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && !i_alloc_ready |=> o_alloc_valid && $stable(
      o_alloc_kind
  ) && $stable(
      o_alloc_pool
  ))
  else $error("bic_migrate: allocation request dropped or changed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("bic_migrate: write request dropped or changed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      o_op
  ))
  else $error("bic_migrate: op dropped or changed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free_ptr
  ) && $stable(
      o_free_pool
  ))
  else $error("bic_migrate: free request dropped or changed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(beat_fire && owed_r == '0) && !(write_fire && owed_nxt < owed_r))
  else $error("bic_migrate: write data count wrapped");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count <= (SLOT_W + 1)'(SLOTS))
  else $error("bic_migrate: more allocations in flight than slots");
`endif

endmodule

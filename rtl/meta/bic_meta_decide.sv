module bic_meta_decide
  import bic_pkg::*;
#(
    parameter int WB_SLOTS = 16,
    parameter int WB_W = $clog2(WB_SLOTS),
    parameter int FIELD_W = HOT_W + EPOCH_W + 1
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_init,
    input  logic                                      i_fatal,
    input  logic        [   EPOCH_W-1:0]              i_epoch,
    input  logic                                      i_s2_req,
    input  logic                                      i_s2_flush,
    input  logic                                      i_fill_apply,
    input  pipe_op_e                                  i_op,
    input  logic        [    PAGE_W-1:0]              i_page,
    input  logic                                      i_host_class,
    input  logic                                      i_count,
    input  meta_entry_t                               i_entry,
    input  logic        [     WAY_W-1:0]              i_way,
    input  logic                                      i_fill_err,
    input  logic        [     MSHRS-1:0]              i_match,
    input  logic        [META_TAG_W-1:0]              i_tag            [META_WAYS],
    input  logic        [ META_WAYS-1:0]              i_row_valid,
    input  logic        [ META_WAYS-1:0]              i_row_dirty,
    input  logic        [ META_WAYS-1:0]              i_row_pending,
    input  logic        [ META_WAYS-1:0]              i_row_pin,
    input  logic        [ META_WAYS-1:0]              i_row_pin_host,
    input  logic        [ META_WAYS-1:0]              i_row_bad,
    output logic        [ META_WAYS-1:0]              o_next_valid,
    output logic        [ META_WAYS-1:0]              o_next_dirty,
    output logic        [ META_WAYS-1:0]              o_next_pin,
    output logic        [ META_WAYS-1:0]              o_next_pin_host,
    input  logic        [ META_WAYS-1:0][FIELD_W-1:0] i_hot_row,
    output logic                                      o_hot_write,
    output logic        [ META_WAYS-1:0][FIELD_W-1:0] o_hot_row,
    output logic        [ META_WAYS-1:0]              o_entry_write,
    input  logic        [   ENTRY_W-1:0]              i_entry_rdata    [META_WAYS],
    input  logic        [     MSHRS-1:0]              i_mshr_valid,
    input  logic                                      i_mshr_free_ok,
    input  logic                                      i_mshr_spare,
    input  logic        [    MSHR_W-1:0]              i_mshr_free_index,
    output logic                                      o_alloc_valid,
    output logic        [     WAY_W-1:0]              o_victim_way,
    output logic                                      o_arm_valid,
    output logic        [    MSHR_W-1:0]              o_arm_index,
    input  logic                                      i_wb_free_ok,
    input  logic                                      i_wb_spare,
    input  logic        [      WB_W-1:0]              i_wb_free_index,
    input  logic                                      i_wb_done,
    output logic                                      o_wb_alloc,
    output logic        [    PAGE_W-1:0]              o_wb_page,
    output logic                                      o_wb_data_valid,
    output logic        [      WB_W-1:0]              o_wb_data_index,
    output meta_entry_t                               o_wb_entry,
    output logic        [    PAGE_W-1:0]              o_s3_page,
    output logic                                      o_s3_flush,
    input  logic                                      i_s3_pin,
    output logic                                      o_pin_apply,
    output logic        [     WAY_W-1:0]              o_pin_way,
    output logic                                      o_pin_host,
    output logic                                      o_rsp_valid,
    output mc_rsp_t                                   o_rsp,
    output logic                                      o_retry_wake,
    output logic                                      o_reserved,
    /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
    input  logic                                      i_memory_late,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      o_stat_hit,
    output logic                                      o_stat_miss
);

  localparam int WRITTEN_BIT = HOT_W + EPOCH_W;
  localparam int PIN_COUNT_W = $clog2(META_WAYS + 1);
  localparam logic [HOT_W-1:0] HOT_MAX = '1;

  function automatic logic [WAY_W-1:0] lowest(input logic [META_WAYS-1:0] vector);
    logic [WAY_W-1:0] index;
    index = '0;
    for (int w = META_WAYS - 1; w >= 0; w--) begin
      if (vector[w]) begin
        index = WAY_W'(w);
      end
    end
    return index;
  endfunction

  // first set bit at or after start, wrapping
  function automatic logic [WAY_W-1:0] rotate_pick(input logic [META_WAYS-1:0] vector,
                                                   input logic [WAY_W-1:0] start);
    logic [META_WAYS-1:0] rotated;
    for (int w = 0; w < META_WAYS; w++) begin
      rotated[w] = vector[WAY_W'(w)+start];
    end
    return lowest(rotated) + start;
  endfunction

  // halve once per epoch passed, then count this access
  function automatic logic [HOT_W-1:0] hot_next(input logic [HOT_W-1:0] hot,
                                                input logic [EPOCH_W-1:0] stamp,
                                                input logic [EPOCH_W-1:0] epoch);
    logic [HOT_W-1:0] decayed;
    decayed = hot_decay(hot, stamp, epoch);
    return (decayed == HOT_MAX) ? HOT_MAX : decayed + HOT_W'(1);
  endfunction

  // stage 2 compare
  logic        [      SET_W-1:0]            s2_set;
  logic        [ META_TAG_W-1:0]            s2_tag;
  logic        [  META_WAYS-1:0]            hit_vector;
  logic                                     hit;
  logic        [      WAY_W-1:0]            hit_way;
  logic                                     hit_bad;
  logic                                     pin_blocked;
  logic        [  META_WAYS-1:0]            s3_exclude;
  logic        [  META_WAYS-1:0]            pin_eff;
  logic        [  META_WAYS-1:0]            pin_host_eff;
  logic        [PIN_COUNT_W-1:0]            pins_total;
  logic        [PIN_COUNT_W-1:0]            pins_policy;
  logic        [      MSHRS-1:0]            merge_vector;
  logic                                     merge;
  logic        [     MSHR_W-1:0]            merge_index;

  // reservation
  logic                                     reserve_valid_r;
  logic        [     PAGE_W-1:0]            reserve_page_r;
  logic                                     reserve_foreign;
  logic                                     reserve_other;
  logic                                     reserve_take;
  logic                                     reserve_release;
  logic                                     reserve_end_fatal;
  logic                                     mshr_ok;
  logic                                     wb_ok;

  // victim choice
  logic        [  META_WAYS-1:0]            eligible;
  logic        [  META_WAYS-1:0]            victim_empty;
  logic        [  META_WAYS-1:0]            victim_clean;
  logic        [  META_WAYS-1:0]            victim_dirty;
  logic                                     victim_ok;
  logic                                     victim_writeback;
  logic        [      WAY_W-1:0]            victim_way;
  logic        [      WAY_W-1:0]            victim_start_r;

  // op decision
  logic                                     is_commit_op;
  logic                                     is_host_op;
  logic                                     is_lookup_op;
  mc_status_e                               status;
  logic                                     pin_ok;
  logic                                     pin_grant;
  logic                                     allocate;
  logic                                     host_update;
  logic                                     mig_write;
  logic                                     unpin;
  logic                                     host_write;
  logic                                     flush_wb;
  logic                                     s2_wb;
  logic        [      WAY_W-1:0]            s2_sel_way;
  logic        [      WAY_W-1:0]            wb_way;
  logic        [      HOT_W-1:0]            sel_hot;
  logic        [    EPOCH_W-1:0]            sel_epoch;
  logic                                     sel_written;
  logic        [      HOT_W-1:0]            new_hot;
  logic        [  META_WAYS-1:0][HOT_W-1:0] way_new_hot;
  logic                                     conservative_wake;
  logic                                     wake_r;

  // stage 3
  logic                                     s3_req_r;
  logic                                     s3_flush_r;
  mc_status_e                               s3_status_r;
  logic        [     MSHR_W-1:0]            s3_mshr_r;
  logic        [      WAY_W-1:0]            s3_way_r;
  logic        [  META_WAYS-1:0]            s3_way_select_r;
  logic                                     s3_pinned_r;
  logic                                     s3_pin_ok_r;
  logic                                     s3_host_op_r;
  logic                                     s3_may_pin_r;
  logic                                     s3_pin_host_r;
  logic        [      HOT_W-1:0]            s3_hot_r;
  logic        [    EPOCH_W-1:0]            s3_epoch_r;
  logic                                     s3_written_r;
  logic                                     s3_use_write_r;
  meta_entry_t                              s3_write_entry_r;
  logic        [     PAGE_W-1:0]            s3_page_r;
  logic                                     s3_alloc_r;
  logic        [     MSHR_W-1:0]            s3_alloc_mshr_r;
  logic                                     s3_wb_r;
  logic        [       WB_W-1:0]            s3_wb_slot_r;
  logic        [    ENTRY_W-1:0]            s3_ram_entry;
  meta_entry_t                              s3_entry;

  // stage 2 compare

  assign s2_set = i_page[SET_W-1:0];
  assign s2_tag = i_page[PAGE_W-1:SET_W];

  always_comb begin
    for (int w = 0; w < META_WAYS; w++) begin
      hit_vector[w] = i_row_valid[w] && (i_tag[w] == s2_tag);
    end
  end

  assign hit = hit_vector != '0;
  assign hit_way = lowest(hit_vector);

  // the op in stage 3 may still pin its way, so count it as pinned
  assign s3_exclude = (s3_may_pin_r && (s3_page_r[SET_W-1:0] == s2_set)) ? s3_way_select_r : '0;
  assign pin_eff = i_row_pin | s3_exclude;
  assign pin_host_eff = i_row_pin_host | (s3_pin_host_r ? s3_exclude : '0);
  assign pins_total = PIN_COUNT_W'($countones(pin_eff));
  assign pins_policy = PIN_COUNT_W'($countones(pin_eff & ~pin_host_eff));

  // A tag matches in at most one way, so the hit vector selects the hit way's bits directly
  // and the way index stays off the decision path. The write-back page likewise takes the
  // victim way without waiting for the decision, because it is used only on an allocation.
  assign hit_bad = (i_row_bad & hit_vector) != '0;
  assign pin_blocked = ((pin_eff & hit_vector) != '0) || reserve_other;

  // secondary miss, including a register allocated by the op now in stage 3
  always_comb begin
    merge_vector = i_match & i_mshr_valid;
    if (s3_alloc_r && (s3_page_r == i_page)) begin
      merge_vector[s3_alloc_mshr_r] = 1'b1;
    end
  end

  assign merge = merge_vector != '0;

  always_comb begin
    merge_index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (merge_vector[m]) begin
        merge_index = MSHR_W'(m);
      end
    end
  end

  // victim order is empty, dirty, then clean. Every host hit dirties its way, so a clean way
  // is mostly a fill whose waiting requests have not replayed yet, and evicting it would
  // send them back to memory.
  assign eligible = ~i_row_pending & ~pin_eff;
  assign victim_empty = eligible & ~i_row_valid;
  assign victim_clean = eligible & i_row_valid & ~i_row_dirty;
  assign victim_dirty = eligible & i_row_valid & i_row_dirty;

  always_comb begin
    victim_ok = 1'b1;
    victim_writeback = 1'b0;
    victim_way = '0;
    if (reserve_other) begin
      victim_ok = 1'b0;
    end else if (victim_empty != '0) begin
      victim_way = lowest(victim_empty);
    end else if ((victim_dirty != '0) && wb_ok) begin
      victim_way = rotate_pick(victim_dirty, victim_start_r);
      victim_writeback = 1'b1;
    end else if (victim_clean != '0) begin
      victim_way = rotate_pick(victim_clean, victim_start_r);
    end else begin
      victim_ok = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      victim_start_r <= '0;
    end else if (i_s2_req && allocate) begin
      victim_start_r <= victim_start_r + WAY_W'(1);
    end
  end

  // A host miss refused for want of a way reserves its set until a host lookup finds its page.
  // Meanwhile no other page takes or pins a way of the set, because a replay woken by an unpin
  // or a fill reaches this stage several cycles behind new requests.
  assign reserve_foreign = reserve_valid_r && (reserve_page_r != i_page);
  assign reserve_other = reserve_foreign && (reserve_page_r[SET_W-1:0] == s2_set);
  assign reserve_take = !reserve_valid_r && is_host_op && !hit && !merge && !victim_ok;
  assign reserve_release = reserve_valid_r && (reserve_page_r == i_page) &&
      ((is_host_op && hit) || (i_fill_apply && i_fill_err));

  // In the fatal state the host pipeline answers every request in stage 3 whatever the
  // lookup found, so the reserved page's answer there ends the reservation.
  assign reserve_end_fatal = reserve_valid_r && i_fatal && s3_req_r && s3_host_op_r &&
      (s3_page_r == reserve_page_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      reserve_valid_r <= 1'b0;
    end else if (reserve_take || reserve_release || reserve_end_fatal) begin
      reserve_valid_r <= reserve_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reserve_take) begin
      reserve_page_r <= i_page;
    end
  end

  assign o_reserved = reserve_valid_r;

  // While a set is reserved, other pages leave the last free miss register and write-back
  // slot to the reserved page. Without this, newer misses of other sets could take every
  // register freed after the unpin.
  assign mshr_ok = i_mshr_free_ok && (!reserve_foreign || i_mshr_spare);
  assign wb_ok = i_wb_free_ok && (!reserve_foreign || i_wb_spare);

  // op code and tag compare are meaningless for a fill or flush step
  assign is_host_op = i_s2_req && ((i_op == OP_HOST_READ) || (i_op == OP_HOST_WRITE));
  assign is_lookup_op = is_host_op ||
      (i_s2_req && ((i_op == OP_MIG_PIN) || (i_op == OP_MIG_LOOKUP)));
  assign is_commit_op = i_s2_req && ((i_op == OP_MIG_WRITE) || (i_op == OP_MIG_UNPIN));

  // op decision
  always_comb begin
    status = MC_RETRY;
    pin_ok = 1'b0;
    pin_grant = 1'b0;
    allocate = 1'b0;
    host_update = 1'b0;
    mig_write = 1'b0;
    unpin = 1'b0;
    if (is_lookup_op) begin
      if (hit && hit_bad) begin
        status = MC_BAD;
      end else if (hit) begin
        status = MC_HIT;
        if (is_host_op) begin
          host_update = i_count;
          pin_ok = !pin_blocked && (pins_total < PIN_COUNT_W'(HOST_PIN_MAX));
        end else if (i_op == OP_MIG_PIN) begin
          if (pin_blocked || (pins_total >= PIN_COUNT_W'(HOST_PIN_MAX)) ||
              (!i_host_class && (pins_policy >= PIN_COUNT_W'(POLICY_PIN_MAX)))) begin
            status = MC_PIN_NO;
          end else begin
            pin_grant = 1'b1;
          end
        end
      end else if (merge) begin
        status = MC_MISS;
      end else if (mshr_ok && victim_ok) begin
        status   = MC_MISS;
        allocate = 1'b1;
      end
    end else if (is_commit_op && hit && ((i_row_pin & hit_vector) != '0)) begin
      status = MC_HIT;
      unpin = 1'b1;
      mig_write = i_op == OP_MIG_WRITE;
    end else begin
      status = MC_PIN_NO;
    end
  end

  assign flush_wb = i_s2_flush && i_row_valid[i_way] && i_row_dirty[i_way];
  assign s2_wb = (i_s2_req && allocate && victim_writeback) || flush_wb;

  // next state of the set
  always_comb begin
    o_next_valid = i_row_valid;
    o_next_dirty = i_row_dirty;
    o_next_pin = i_row_pin;
    o_next_pin_host = i_row_pin_host;
    if (i_s2_req) begin
      if (allocate) begin
        o_next_valid[victim_way] = 1'b0;
        o_next_dirty[victim_way] = 1'b0;
        o_next_pin[victim_way] = 1'b0;
        o_next_pin_host[victim_way] = 1'b0;
      end
      if (host_update || host_write || mig_write) begin
        o_next_dirty = o_next_dirty | hit_vector;
      end
      if (unpin) begin
        o_next_pin = o_next_pin & ~hit_vector;
        o_next_pin_host = o_next_pin_host & ~hit_vector;
      end
    end else if (i_fill_apply) begin
      o_next_valid[i_way] = !i_fill_err;
      o_next_dirty[i_way] = 1'b0;
      o_next_pin[i_way] = 1'b0;
      o_next_pin_host[i_way] = 1'b0;
    end else if (i_s2_flush) begin
      o_next_dirty[i_way] = 1'b0;
    end
  end

  // entry writes of a fill or a migration commit
  for (genvar w = 0; w < META_WAYS; w++) begin : g_entry_write
    assign o_entry_write[w] = (i_fill_apply && !i_fill_err && (i_way == WAY_W'(w))) ||
        (i_s2_req && mig_write && hit_vector[w]);
  end

  // hotness of the selected way, and the update of a host hit or a fill
  always_comb begin
    if (i_s2_req) begin
      s2_sel_way = allocate ? victim_way : hit_way;
    end else begin
      s2_sel_way = i_way;
    end
  end

  assign sel_hot = i_hot_row[s2_sel_way][HOT_W-1:0];
  assign sel_epoch = i_hot_row[s2_sel_way][WRITTEN_BIT-1:HOT_W];
  assign sel_written = i_hot_row[s2_sel_way][WRITTEN_BIT];
  // every host write hit marks the entry written, a replayed write that is not counted too
  assign host_write = (status == MC_HIT) && (i_op == OP_HOST_WRITE);

  // decay every way ahead of the way select
  always_comb begin
    for (int w = 0; w < META_WAYS; w++) begin
      way_new_hot[w] =
          hot_next(i_hot_row[w][HOT_W-1:0], i_hot_row[w][WRITTEN_BIT-1:HOT_W], i_epoch);
    end
  end

  always_comb begin
    new_hot = '0;
    for (int w = 0; w < META_WAYS; w++) begin
      new_hot = new_hot | (hit_vector[w] ? way_new_hot[w] : '0);
    end
  end

  // The written flag stands in for MIG none until the entry is replaced, because the entry
  // RAM has no write port free in the cycle of a host hit.
  always_comb begin
    o_hot_write = 1'b0;
    o_hot_row   = i_hot_row;
    if (i_s2_req && (host_update || host_write)) begin
      o_hot_write = 1'b1;
      for (int w = 0; w < META_WAYS; w++) begin
        if (hit_vector[w]) begin
          o_hot_row[w] = host_update ?
              {i_hot_row[w][WRITTEN_BIT] || host_write, i_epoch, way_new_hot[w]} :
              {1'b1, i_hot_row[w][WRITTEN_BIT-1:0]};
        end
      end
    end else if (i_s2_req && mig_write) begin
      o_hot_write = 1'b1;
      for (int w = 0; w < META_WAYS; w++) begin
        if (hit_vector[w]) begin
          o_hot_row[w][WRITTEN_BIT] = 1'b0;
        end
      end
    end else if (i_fill_apply && !i_fill_err) begin
      o_hot_write = 1'b1;
      o_hot_row[i_way] = {1'b0, i_entry.epoch, i_entry.hot};
    end
  end

  // a pin counted for stage 3 that did not happen may have caused a refusal
  assign conservative_wake = (s3_exclude != '0) && i_s2_req && !i_s3_pin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      wake_r <= 1'b0;
    end else begin
      wake_r <= i_fill_apply || (i_s2_req && unpin) || i_wb_done || conservative_wake ||
          reserve_release || reserve_end_fatal;
    end
  end

  assign o_retry_wake = wake_r;

  // stage 3 registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      s3_req_r <= 1'b0;
      s3_flush_r <= 1'b0;
      s3_alloc_r <= 1'b0;
      s3_wb_r <= 1'b0;
      s3_may_pin_r <= 1'b0;
    end else begin
      s3_req_r <= i_s2_req;
      s3_flush_r <= i_s2_flush;
      s3_alloc_r <= i_s2_req && allocate;
      s3_wb_r <= s2_wb;
      s3_may_pin_r <= i_s2_req && (pin_ok || pin_grant);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_status_r <= status;
    s3_mshr_r <= allocate ? i_mshr_free_index : merge_index;
    s3_way_r <= s2_sel_way;
    for (int w = 0; w < META_WAYS; w++) begin
      s3_way_select_r[w] <= (s2_sel_way == WAY_W'(w));
    end
    s3_pinned_r <= i_row_pin[hit_way] || pin_grant || (o_pin_apply && (s3_exclude[hit_way]));
    s3_pin_ok_r <= pin_ok;
    s3_host_op_r <= is_host_op;
    s3_pin_host_r <= is_host_op || i_host_class;
    s3_hot_r <= host_update ? new_hot : sel_hot;
    s3_epoch_r <= host_update ? i_epoch : sel_epoch;
    s3_written_r <= !mig_write && (sel_written || host_write);
    s3_use_write_r <= mig_write;
    s3_write_entry_r <= i_entry;
    s3_page_r <= i_page;
    s3_alloc_mshr_r <= i_mshr_free_index;
    s3_wb_slot_r <= i_wb_free_index;
  end

  // stage 3 response

  always_comb begin
    s3_ram_entry = '0;
    for (int w = 0; w < META_WAYS; w++) begin
      s3_ram_entry = s3_ram_entry | (s3_way_select_r[w] ? i_entry_rdata[w] : '0);
    end
  end

  always_comb begin
    s3_entry = s3_use_write_r ? s3_write_entry_r : meta_entry_t'(s3_ram_entry);
    s3_entry.hot = s3_hot_r;
    s3_entry.epoch = s3_epoch_r;
    if (s3_written_r && (s3_entry.mig == MIG_INCOMPRESSIBLE)) begin
      s3_entry.mig = MIG_NONE;
    end
  end

  assign o_rsp_valid = s3_req_r;
  assign o_rsp.status = s3_status_r;
  assign o_rsp.mshr = s3_mshr_r;
  assign o_rsp.way = s3_way_r;
  assign o_rsp.pinned = s3_pinned_r;
  assign o_rsp.pin_ok = s3_pin_ok_r;
  assign o_rsp.entry = s3_entry;

  // Host claims and MIG_PIN grants both set their pin here, once the host pipeline has taken
  // them. A pin set in stage 2 would stay behind when stage 3 refuses a page that a committing
  // slot still holds.
  assign o_pin_apply = i_s3_pin && s3_req_r && s3_may_pin_r;
  assign o_pin_way = s3_way_r;
  assign o_pin_host = s3_pin_host_r;

  // miss register and write-back slot of the op
  assign o_alloc_valid = i_s2_req && allocate;
  assign o_victim_way = victim_way;
  assign o_arm_valid = s3_alloc_r;
  assign o_arm_index = s3_alloc_mshr_r;
  assign o_wb_alloc = s2_wb;
  assign wb_way = i_s2_req ? victim_way : i_way;
  assign o_wb_page = {i_tag[wb_way], s2_set};
  assign o_wb_data_valid = s3_wb_r;
  assign o_wb_data_index = s3_wb_slot_r;
  assign o_s3_page = s3_page_r;
  assign o_s3_flush = s3_flush_r;

  // victim or flushed entry, with its hotness
  always_comb begin
    o_wb_entry = meta_entry_t'(s3_ram_entry);
    o_wb_entry.hot = s3_hot_r;
    o_wb_entry.epoch = s3_epoch_r;
    if (s3_written_r && (o_wb_entry.mig == MIG_INCOMPRESSIBLE)) begin
      o_wb_entry.mig = MIG_NONE;
    end
  end

  assign o_stat_hit = s3_req_r && s3_host_op_r && ((s3_status_r == MC_HIT) || (s3_status_r == MC_BAD));
  assign o_stat_miss = s3_req_r && s3_host_op_r && (s3_status_r == MC_MISS);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_req && ((i_op == OP_MIG_WRITE) || (i_op == OP_MIG_UNPIN)) |->
      hit && i_row_pin[hit_way])
  else $error("bic_meta_decide: commit or unpin of a page that is not pinned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_vector) || !i_s2_req)
  else $error("bic_meta_decide: page cached in two ways");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_req && is_host_op && hit && !hit_bad && !i_count |->
      (i_op == OP_HOST_WRITE) ? (o_hot_row[hit_way][WRITTEN_BIT-1:0] ==
      i_hot_row[hit_way][WRITTEN_BIT-1:0]) : (!o_hot_write && (o_next_dirty == i_row_dirty)))
  else $error("bic_meta_decide: a lookup that does not count changed the hotness");

  // spare miss register and write-back slot of the reserved page
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve_valid_r && reserve_foreign && i_s2_req && allocate |=> i_mshr_free_ok)
  else $error("bic_meta_decide: another page took the last free miss register");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve_valid_r && s2_wb && !(i_s2_req && !reserve_foreign) |=> i_wb_free_ok)
  else $error("bic_meta_decide: another page took the last free write-back slot");

  // A wait is counted from the first unpin in the set, or from the reservation when no way of
  // the set was pinned. Replays go oldest first and every wake readies every retry waiter, so
  // an older request of another page that keeps being refused can hold the reserved page back
  // while wakes keep coming. Such a refusal, like a late read or write-back, leaves the wait
  // unchecked.
  localparam int UNPIN_WAIT_MAX = 2048;
  localparam int RESERVE_WAIT_MAX = 4096;

  logic        blocked_miss;
  logic        other_retry;
  logic        watch_start_quiet;
  logic        watch_armed_r;
  logic        watch_quiet_r;
  logic        watch_excused_r;
  int unsigned watch_wait_r;
  logic        s3_write_r;

  assign blocked_miss = is_host_op && !hit && !merge && (eligible == '0);

  always_ff @(posedge i_clk) begin
    s3_write_r <= i_op == OP_HOST_WRITE;
  end

  // a host write to a zero or cold page that takes no pin is parked for a retry as well
  assign other_retry = s3_req_r && s3_host_op_r && !i_fatal && (s3_page_r != reserve_page_r) &&
      ((s3_status_r == MC_RETRY) || ((s3_status_r == MC_HIT) && s3_write_r && !i_s3_pin &&
      ((s3_entry.tier == TIER_ZERO) || (s3_entry.tier == TIER_COLD))));

  assign watch_start_quiet = reserve_take && (pin_eff == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      watch_armed_r <= 1'b0;
      watch_quiet_r <= 1'b0;
      watch_excused_r <= 1'b0;
      watch_wait_r <= 0;
    end else if (!reserve_valid_r) begin
      watch_armed_r <= watch_start_quiet;
      watch_quiet_r <= 1'b1;
      watch_excused_r <= i_memory_late;
      watch_wait_r <= 0;
    end else if (watch_armed_r) begin
      watch_wait_r <= watch_wait_r + 1;
      watch_excused_r <= watch_excused_r || i_memory_late || other_retry;
    end else begin
      watch_armed_r   <= i_s2_req && unpin && (s2_set == reserve_page_r[SET_W-1:0]);
      watch_quiet_r   <= 1'b0;
      watch_excused_r <= i_memory_late || other_retry;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_armed_r && !watch_excused_r && !i_memory_late && !other_retry |->
      watch_wait_r <= (watch_quiet_r ? RESERVE_WAIT_MAX : UNPIN_WAIT_MAX))
  else $error("bic_meta_decide: reserved page not found after %0d cycles", watch_wait_r);

  miss_blocked_by_pins :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) blocked_miss);

  reservation_ended_in_fatal_state :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reserve_end_fatal);

  refused_page_after_unpin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_armed_r && !watch_quiet_r && is_host_op && (i_page == reserve_page_r));

  reservation_without_pins :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_start_quiet);

  checked_wait_ended :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_armed_r && !watch_excused_r && (reserve_release || reserve_end_fatal));
`endif

endmodule

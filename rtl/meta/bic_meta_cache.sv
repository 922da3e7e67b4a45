module bic_meta_cache
  import bic_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  cfg_t                       i_cfg,
    input  logic         [EPOCH_W-1:0] i_epoch,
    input  logic                       i_req_valid,
    input  mc_req_t                    i_req,
    input  meta_entry_t                i_req_entry,
    output logic                       o_hold,
    output logic                       o_rsp_valid,
    output mc_rsp_t                    o_rsp,
    input  logic                       i_s3_pin,
    output logic                       o_fill_valid,
    output logic         [ MSHR_W-1:0] o_fill_mshr,
    output logic                       o_fill_err,
    output logic                       o_retry_wake,
    output logic                       o_rd_req_valid,
    output mem_req_t                   o_rd_req,
    input  logic                       i_rd_req_ready,
    output logic                       o_wr_req_valid,
    output mem_req_t                   o_wr_req,
    input  logic                       i_wr_req_ready,
    output logic                       o_wd_valid,
    output logic         [ DATA_W-1:0] o_wd_data,
    output logic         [ STRB_W-1:0] o_wd_strb,
    input  logic                       i_wd_ready,
    input  logic                       i_rd_valid,
    input  mem_rd_info_t               i_rd_info,
    input  logic         [ DATA_W-1:0] i_rd_data,
    input  logic                       i_wr_rsp_valid,
    input  mem_wr_rsp_t                i_wr_rsp,
    input  logic                       i_init,
    output logic                       o_init_done,
    input  logic                       i_flush,
    output logic                       o_flush_done,
    output logic                       o_idle,
    output logic                       o_err_valid,
    output err_rec_t                   o_err,
    output logic         [  STATS-1:0] o_stat
);

  localparam int WB_SLOTS = 16;
  localparam int WB_W = $clog2(WB_SLOTS);
  localparam int WB_COUNT_W = $clog2(WB_SLOTS + 1);
  localparam int FIELD_W = HOT_W + EPOCH_W;
  localparam int PIN_COUNT_W = $clog2(META_WAYS + 1);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(META_SETS - 1);
  localparam logic [HOT_W-1:0] HOT_MAX = '1;

  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_REQ   = 2'd1,
    KIND_FILL  = 2'd2,
    KIND_FLUSH = 2'd3
  } kind_e;

  function automatic logic [PIN_COUNT_W-1:0] ones(input logic [META_WAYS-1:0] vector);
    logic [PIN_COUNT_W-1:0] count;
    count = '0;
    for (int w = 0; w < META_WAYS; w++) begin
      count = count + PIN_COUNT_W'(vector[w]);
    end
    return count;
  endfunction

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

  // state flops
  logic        [  META_WAYS-1:0]              valid_r           [META_SETS];
  logic        [  META_WAYS-1:0]              dirty_r           [META_SETS];
  logic        [  META_WAYS-1:0]              pending_r         [META_SETS];
  logic        [  META_WAYS-1:0]              pin_r             [META_SETS];
  logic        [  META_WAYS-1:0]              pin_host_r        [META_SETS];
  logic        [  META_WAYS-1:0]              bad_r             [META_SETS];

  // control
  logic                                       hold_r;
  logic                                       hold_nxt;
  logic                                       init_done_r;
  logic                                       flush_done_r;
  logic                                       wake_r;
  logic                                       flush_active_r;
  logic                                       flush_scan_done_r;
  logic        [      SET_W-1:0]              flush_set_r;
  logic        [  META_WAYS-1:0]              flush_mask_r;

  // stage 1
  kind_e                                      s1_kind;
  logic        [      SET_W-1:0]              s1_set;
  logic                                       s1_fill_live;
  logic                                       fill_head_valid;
  logic        [     MSHR_W-1:0]              fill_head_mshr;
  meta_entry_t                                fill_head_entry;
  logic                                       fill_head_bad;
  logic                                       fill_head_err;
  logic                                       fill_pending_nxt;
  logic                                       fill_busy;
  logic                                       fill_pop;
  logic        [     PAGE_W-1:0]              fill_page;
  logic        [      WAY_W-1:0]              fill_way;
  logic        [  META_WAYS-1:0]              flush_candidates;
  logic                                       flush_slot_ok;
  logic                                       flush_step;
  logic                                       flush_inject;
  logic        [      WAY_W-1:0]              flush_way;
  logic        [      MSHRS-1:0]              lookup_match;

  // stage 2
  kind_e                                      s2_kind_r;
  pipe_op_e                                   s2_op_r;
  logic        [     PAGE_W-1:0]              s2_page_r;
  logic                                       s2_host_class_r;
  logic                                       s2_count_r;
  meta_entry_t                                s2_entry_r;
  logic        [      WAY_W-1:0]              s2_way_r;
  logic        [     MSHR_W-1:0]              s2_mshr_r;
  logic                                       s2_live_r;
  logic                                       s2_bad_r;
  logic                                       s2_err_r;
  logic        [      MSHRS-1:0]              s2_match_r;

  // stage 3
  kind_e                                      s3_kind_r;
  mc_status_e                                 s3_status_r;
  logic        [     MSHR_W-1:0]              s3_mshr_r;
  logic        [      WAY_W-1:0]              s3_way_r;
  logic        [  META_WAYS-1:0]              s3_way_select_r;
  logic                                       s3_pinned_r;
  logic                                       s3_pin_ok_r;
  logic                                       s3_host_op_r;
  logic                                       s3_may_pin_r;
  logic        [      HOT_W-1:0]              s3_hot_r;
  logic        [    EPOCH_W-1:0]              s3_epoch_r;
  logic                                       s3_use_write_r;
  meta_entry_t                                s3_write_entry_r;
  logic        [     PAGE_W-1:0]              s3_page_r;
  logic                                       s3_alloc_r;
  logic        [     MSHR_W-1:0]              s3_alloc_mshr_r;
  logic                                       s3_wb_r;
  logic        [       WB_W-1:0]              s3_wb_slot_r;

  // RAM ports
  logic        [ META_TAG_W-1:0]              tag_rdata         [META_WAYS];
  logic        [    ENTRY_W-1:0]              entry_rdata       [META_WAYS];
  logic        [  META_WAYS-1:0][FIELD_W-1:0] hot_row;
  logic        [  META_WAYS-1:0][FIELD_W-1:0] hot_write_row;
  logic                                       hot_write;
  logic        [  META_WAYS-1:0]              entry_write;
  logic        [    ENTRY_W-1:0]              entry_wdata;

  // stage 2 decision
  logic        [      SET_W-1:0]              s2_set;
  logic        [ META_TAG_W-1:0]              s2_tag;
  logic        [  META_WAYS-1:0]              row_valid;
  logic        [  META_WAYS-1:0]              row_dirty;
  logic        [  META_WAYS-1:0]              row_pending;
  logic        [  META_WAYS-1:0]              row_pin;
  logic        [  META_WAYS-1:0]              row_pin_host;
  logic        [  META_WAYS-1:0]              row_bad;
  logic        [  META_WAYS-1:0]              next_valid;
  logic        [  META_WAYS-1:0]              next_dirty;
  logic        [  META_WAYS-1:0]              next_pending;
  logic        [  META_WAYS-1:0]              next_pin;
  logic        [  META_WAYS-1:0]              next_pin_host;
  logic        [  META_WAYS-1:0]              next_bad;
  logic        [  META_WAYS-1:0]              hit_vector;
  logic        [  META_WAYS-1:0]              s3_exclude;
  logic        [  META_WAYS-1:0]              pin_eff;
  logic        [  META_WAYS-1:0]              pin_host_eff;
  logic        [PIN_COUNT_W-1:0]              pins_total;
  logic        [PIN_COUNT_W-1:0]              pins_policy;
  logic                                       hit;
  logic        [      WAY_W-1:0]              hit_way;
  logic        [      MSHRS-1:0]              merge_vector;
  logic                                       merge;
  logic        [     MSHR_W-1:0]              merge_index;
  logic        [  META_WAYS-1:0]              eligible;
  logic        [  META_WAYS-1:0]              victim_empty;
  logic        [  META_WAYS-1:0]              victim_clean;
  logic        [  META_WAYS-1:0]              victim_dirty;
  logic                                       victim_ok;
  logic                                       victim_writeback;
  logic        [      WAY_W-1:0]              victim_way;
  logic        [      WAY_W-1:0]              victim_start_r;
  logic                                       mshr_free_ok;
  logic        [     MSHR_W-1:0]              mshr_free_index;
  logic        [      MSHRS-1:0]              mshr_valid;
  logic                                       wb_free_ok;
  logic        [       WB_W-1:0]              wb_free_index;
  logic        [ WB_COUNT_W-1:0]              wb_free_count;
  logic                                       wb_busy;
  logic                                       mshr_busy;
  logic                                       s2_request;
  logic                                       is_commit_op;
  logic                                       is_host_op;
  logic                                       is_lookup_op;
  mc_status_e                                 status;
  logic                                       pin_ok;
  logic                                       pin_grant;
  logic                                       allocate;
  logic                                       host_update;
  logic                                       mig_write;
  logic                                       unpin;
  logic                                       fill_apply;
  logic                                       flush_wb;
  logic                                       s2_wb;
  logic        [      WAY_W-1:0]              s2_sel_way;
  logic        [      HOT_W-1:0]              sel_hot;
  logic        [    EPOCH_W-1:0]              sel_epoch;
  logic        [      HOT_W-1:0]              new_hot;
  logic        [  META_WAYS-1:0][  HOT_W-1:0] way_new_hot;
  logic                                       conservative_wake;

  // stage 3 output
  logic        [    ENTRY_W-1:0]              s3_ram_entry;
  meta_entry_t                                s3_entry;
  meta_entry_t                                s3_wb_entry;
  logic        [   WB_SLOTS-1:0]              wb_match;
  logic                                       wb_done;
  logic        [       WB_W-1:0]              wb_done_slot;
  logic                                       s3_pin_apply;

  // errors and statistics
  logic                                       wb_err_valid;
  err_rec_t                                   wb_err;
  logic                                       wb_stat;
  logic                                       err_queue_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic                                       err_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  err_rec_t                                   err_queue_head;
  logic                                       fill_err_valid;
  err_rec_t                                   fill_err;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic        [            2:0]              err_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            1:0]              part;
  logic        [     MSHR_W-1:0]              part_mshr;

  // stage 1 op select

  assign s1_fill_live = mshr_valid[fill_head_mshr];

  always_comb begin
    s1_kind = KIND_NONE;
    if (!hold_r) begin
      if (i_req_valid) begin
        s1_kind = KIND_REQ;
      end
    end else if (fill_head_valid) begin
      s1_kind = KIND_FILL;
    end else if (flush_inject) begin
      s1_kind = KIND_FLUSH;
    end
  end

  assign fill_pop = hold_r && fill_head_valid;

  always_comb begin
    case (s1_kind)
      KIND_REQ:  s1_set = i_req.page[SET_W-1:0];
      KIND_FILL: s1_set = fill_page[SET_W-1:0];
      default:   s1_set = flush_set_r;
    endcase
  end

  // flush walks the sets, one dirty way per cycle
  assign flush_candidates = valid_r[flush_set_r] & dirty_r[flush_set_r] & ~flush_mask_r;
  assign flush_slot_ok = (s2_kind_r == KIND_FLUSH) ? (wb_free_count > WB_COUNT_W'(1)) :
      (wb_free_count != '0);
  assign flush_step = hold_r && !fill_head_valid && flush_active_r && !flush_scan_done_r;
  assign flush_inject = flush_step && (flush_candidates != '0) && flush_slot_ok;
  assign flush_way = lowest(flush_candidates);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      flush_active_r <= 1'b0;
      flush_scan_done_r <= 1'b0;
      flush_set_r <= '0;
      flush_mask_r <= '0;
      flush_done_r <= 1'b0;
    end else begin
      flush_done_r <= 1'b0;
      if (i_flush && !flush_active_r) begin
        flush_active_r <= 1'b1;
        flush_scan_done_r <= 1'b0;
        flush_set_r <= '0;
        flush_mask_r <= '0;
      end else if (flush_step) begin
        if (flush_candidates == '0) begin
          flush_mask_r <= '0;
          if (flush_set_r == LAST_SET) begin
            flush_scan_done_r <= 1'b1;
          end else begin
            flush_set_r <= flush_set_r + SET_W'(1);
          end
        end else if (flush_slot_ok) begin
          flush_mask_r[flush_way] <= 1'b1;
        end
      end else if (flush_active_r && flush_scan_done_r && !wb_busy &&
          (s2_kind_r != KIND_FLUSH) && (s3_kind_r != KIND_FLUSH)) begin
        flush_active_r <= 1'b0;
        flush_done_r   <= 1'b1;
      end
    end
  end

  // a fill or a flush step needs a bubble in stage 1; the pipeline loads its stage 1
  // register a cycle ahead, so it is told of the bubble in the cycle before
  assign hold_nxt = i_rst_n && !i_init && (fill_pending_nxt || flush_active_r || i_flush);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

  assign o_hold = hold_nxt;

  // tag RAMs, written only by a fill
  for (genvar w = 0; w < META_WAYS; w++) begin : g_tag
    logic enable;
    logic write;
    assign write  = (s1_kind == KIND_FILL) && s1_fill_live && (fill_way == WAY_W'(w));
    assign enable = (s1_kind == KIND_REQ) || (s1_kind == KIND_FLUSH) || write;

    bic_ram_1p #(
        .WIDTH(META_TAG_W),
        .DEPTH(META_SETS)
    ) u_tag (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (write),
        .i_addr (s1_set),
        .i_wdata(fill_page[PAGE_W-1:SET_W]),
        .o_rdata(tag_rdata[w])
    );
  end

  bic_meta_hot u_hot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_valid(s1_kind != KIND_NONE),
      .i_rd_set  (s1_set),
      .i_set     (s2_set),
      .o_row     (hot_row),
      .i_wr_valid(hot_write),
      .i_wr_set  (s2_set),
      .i_wr_row  (hot_write_row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      s2_kind_r <= KIND_NONE;
    end else begin
      s2_kind_r <= s1_kind;
    end
  end

  always_ff @(posedge i_clk) begin
    case (s1_kind)
      KIND_FILL: begin
        s2_page_r  <= fill_page;
        s2_entry_r <= fill_head_entry;
        s2_way_r   <= fill_way;
      end
      KIND_FLUSH: begin
        s2_page_r <= {{META_TAG_W{1'b0}}, flush_set_r};
        s2_way_r  <= flush_way;
      end
      default: begin
        s2_page_r  <= i_req.page;
        s2_entry_r <= i_req_entry;
      end
    endcase
    s2_op_r <= i_req.op;
    s2_host_class_r <= i_req.host_class;
    s2_count_r <= i_req.count;
    s2_mshr_r <= fill_head_mshr;
    s2_live_r <= s1_fill_live;
    s2_bad_r <= fill_head_bad;
    s2_err_r <= fill_head_err;
    s2_match_r <= lookup_match;
  end

  // stage 2 compare

  assign s2_set = s2_page_r[SET_W-1:0];
  assign s2_tag = s2_page_r[PAGE_W-1:SET_W];

  assign row_valid = valid_r[s2_set];
  assign row_dirty = dirty_r[s2_set];
  assign row_pending = pending_r[s2_set];
  assign row_pin = pin_r[s2_set];
  assign row_pin_host = pin_host_r[s2_set];
  assign row_bad = bad_r[s2_set];

  always_comb begin
    for (int w = 0; w < META_WAYS; w++) begin
      hit_vector[w] = row_valid[w] && (tag_rdata[w] == s2_tag);
    end
  end

  assign hit = hit_vector != '0;
  assign hit_way = lowest(hit_vector);

  // the host op in stage 3 may still pin its way, so count it as pinned
  assign s3_exclude = (s3_may_pin_r && (s3_page_r[SET_W-1:0] == s2_set)) ? s3_way_select_r : '0;
  assign pin_eff = row_pin | s3_exclude;
  assign pin_host_eff = row_pin_host | s3_exclude;
  assign pins_total = ones(pin_eff);
  assign pins_policy = ones(pin_eff & ~pin_host_eff);

  // secondary miss, including a register allocated by the op now in stage 3
  always_comb begin
    merge_vector = s2_match_r & mshr_valid;
    if (s3_alloc_r && (s3_page_r == s2_page_r)) begin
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
  assign eligible = ~row_pending & ~pin_eff;
  assign victim_empty = eligible & ~row_valid;
  assign victim_clean = eligible & row_valid & ~row_dirty;
  assign victim_dirty = eligible & row_valid & row_dirty;

  always_comb begin
    victim_ok = 1'b1;
    victim_writeback = 1'b0;
    victim_way = '0;
    if (victim_empty != '0) begin
      victim_way = lowest(victim_empty);
    end else if ((victim_dirty != '0) && wb_free_ok) begin
      victim_way = rotate_pick(victim_dirty, victim_start_r);
      victim_writeback = 1'b1;
    end else if (victim_clean != '0) begin
      victim_way = rotate_pick(victim_clean, victim_start_r);
    end else begin
      victim_ok = 1'b0;
    end
  end

  // op code and tag compare are meaningless for a fill or flush step
  assign s2_request = s2_kind_r == KIND_REQ;
  assign is_host_op = s2_request && ((s2_op_r == OP_HOST_READ) || (s2_op_r == OP_HOST_WRITE));
  assign is_lookup_op = is_host_op ||
      (s2_request && ((s2_op_r == OP_MIG_PIN) || (s2_op_r == OP_MIG_LOOKUP)));
  assign is_commit_op = s2_request && ((s2_op_r == OP_MIG_WRITE) || (s2_op_r == OP_MIG_UNPIN));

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
      if (hit && row_bad[hit_way]) begin
        status = MC_BAD;
      end else if (hit) begin
        status = MC_HIT;
        if (is_host_op) begin
          host_update = s2_count_r;
          pin_ok = !pin_eff[hit_way] && (pins_total < PIN_COUNT_W'(HOST_PIN_MAX));
        end else if (s2_op_r == OP_MIG_PIN) begin
          if (pin_eff[hit_way] || (pins_total >= PIN_COUNT_W'(HOST_PIN_MAX)) ||
              (!s2_host_class_r && (pins_policy >= PIN_COUNT_W'(POLICY_PIN_MAX)))) begin
            status = MC_PIN_NO;
          end else begin
            pin_grant = 1'b1;
          end
        end
      end else if (merge) begin
        status = MC_MISS;
      end else if (mshr_free_ok && victim_ok) begin
        status   = MC_MISS;
        allocate = 1'b1;
      end
    end else if (is_commit_op && hit && row_pin[hit_way]) begin
      status = MC_HIT;
      unpin = 1'b1;
      mig_write = s2_op_r == OP_MIG_WRITE;
    end else begin
      status = MC_PIN_NO;
    end
  end

  assign fill_apply = (s2_kind_r == KIND_FILL) && s2_live_r;
  assign flush_wb = (s2_kind_r == KIND_FLUSH) && row_valid[s2_way_r] && row_dirty[s2_way_r];
  assign s2_wb = ((s2_kind_r == KIND_REQ) && allocate && victim_writeback) || flush_wb;

  // next state of the set
  always_comb begin
    next_valid = row_valid;
    next_dirty = row_dirty;
    next_pending = row_pending;
    next_pin = row_pin;
    next_pin_host = row_pin_host;
    next_bad = row_bad;
    case (s2_kind_r)
      KIND_REQ: begin
        if (allocate) begin
          next_valid[victim_way] = 1'b0;
          next_dirty[victim_way] = 1'b0;
          next_pending[victim_way] = 1'b1;
          next_pin[victim_way] = 1'b0;
          next_pin_host[victim_way] = 1'b0;
          next_bad[victim_way] = 1'b0;
        end
        if (host_update || mig_write) begin
          next_dirty[hit_way] = 1'b1;
        end
        if (pin_grant) begin
          next_pin[hit_way] = 1'b1;
          next_pin_host[hit_way] = s2_host_class_r;
        end
        if (unpin) begin
          next_pin[hit_way] = 1'b0;
          next_pin_host[hit_way] = 1'b0;
        end
      end
      KIND_FILL: begin
        if (fill_apply) begin
          next_valid[s2_way_r] = !s2_err_r;
          next_dirty[s2_way_r] = 1'b0;
          next_pending[s2_way_r] = 1'b0;
          next_pin[s2_way_r] = 1'b0;
          next_pin_host[s2_way_r] = 1'b0;
          next_bad[s2_way_r] = s2_bad_r;
        end
      end
      KIND_FLUSH: begin
        next_dirty[s2_way_r] = 1'b0;
      end
      default: begin
      end
    endcase
  end

  assign s3_pin_apply = i_s3_pin && (s3_kind_r == KIND_REQ) && s3_may_pin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      for (int s = 0; s < META_SETS; s++) begin
        valid_r[s] <= '0;
        dirty_r[s] <= '0;
        pending_r[s] <= '0;
        pin_r[s] <= '0;
        pin_host_r[s] <= '0;
        bad_r[s] <= '0;
      end
    end else begin
      if (s2_kind_r != KIND_NONE) begin
        valid_r[s2_set] <= next_valid;
        dirty_r[s2_set] <= next_dirty;
        pending_r[s2_set] <= next_pending;
        pin_r[s2_set] <= next_pin;
        pin_host_r[s2_set] <= next_pin_host;
        bad_r[s2_set] <= next_bad;
      end
      if (s3_pin_apply) begin
        pin_r[s3_page_r[SET_W-1:0]][s3_way_r] <= 1'b1;
        pin_host_r[s3_page_r[SET_W-1:0]][s3_way_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      victim_start_r <= '0;
    end else if ((s2_kind_r == KIND_REQ) && allocate) begin
      victim_start_r <= victim_start_r + WAY_W'(1);
    end
  end

  // entry RAMs, read in every way, written by a fill or a migration commit
  assign entry_wdata = s2_entry_r;

  for (genvar w = 0; w < META_WAYS; w++) begin : g_entry
    logic enable;
    assign entry_write[w] = (fill_apply && !s2_err_r && (s2_way_r == WAY_W'(w))) ||
        ((s2_kind_r == KIND_REQ) && mig_write && (hit_way == WAY_W'(w)));
    assign enable = (s2_kind_r == KIND_REQ) || (s2_kind_r == KIND_FLUSH) || entry_write[w];

    bic_ram_1p #(
        .WIDTH(ENTRY_W),
        .DEPTH(META_SETS)
    ) u_entry (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (entry_write[w]),
        .i_addr (s2_set),
        .i_wdata(entry_wdata),
        .o_rdata(entry_rdata[w])
    );
  end

  // hotness of the selected way, and the update of a host hit or a fill
  always_comb begin
    case (s2_kind_r)
      KIND_REQ: s2_sel_way = allocate ? victim_way : hit_way;
      default:  s2_sel_way = s2_way_r;
    endcase
  end

  assign sel_hot   = hot_row[s2_sel_way][HOT_W-1:0];
  assign sel_epoch = hot_row[s2_sel_way][FIELD_W-1:HOT_W];

  // decay every way ahead of the way select
  always_comb begin
    for (int w = 0; w < META_WAYS; w++) begin
      way_new_hot[w] = hot_next(hot_row[w][HOT_W-1:0], hot_row[w][FIELD_W-1:HOT_W], i_epoch);
    end
  end

  assign new_hot = way_new_hot[hit_way];

  always_comb begin
    hot_write = 1'b0;
    hot_write_row = hot_row;
    if ((s2_kind_r == KIND_REQ) && host_update) begin
      hot_write = 1'b1;
      hot_write_row[hit_way] = {i_epoch, new_hot};
    end else if (fill_apply && !s2_err_r) begin
      hot_write = 1'b1;
      hot_write_row[s2_way_r] = {s2_entry_r.epoch, s2_entry_r.hot};
    end
  end

  // fill completion
  assign o_fill_valid = fill_apply;
  assign o_fill_mshr = s2_mshr_r;
  assign o_fill_err = s2_err_r;

  assign fill_err_valid = fill_apply && (s2_err_r || s2_bad_r);
  assign fill_err.cause = s2_err_r ? ERR_META_FILL : ERR_META;
  assign fill_err.addr = {s2_page_r, {PAGE_OFS_W{1'b0}}};
  assign fill_err.id = '0;

  // a pin counted for stage 3 that did not happen may have caused a refusal
  assign conservative_wake = (s3_exclude != '0) && (s2_kind_r == KIND_REQ) && !i_s3_pin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      wake_r <= 1'b0;
    end else begin
      wake_r <= fill_apply || ((s2_kind_r == KIND_REQ) && unpin) || wb_done || conservative_wake;
    end
  end

  assign o_retry_wake = wake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      s3_kind_r <= KIND_NONE;
      s3_alloc_r <= 1'b0;
      s3_wb_r <= 1'b0;
      s3_may_pin_r <= 1'b0;
    end else begin
      s3_kind_r <= s2_kind_r;
      s3_alloc_r <= (s2_kind_r == KIND_REQ) && allocate;
      s3_wb_r <= s2_wb;
      s3_may_pin_r <= (s2_kind_r == KIND_REQ) && pin_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_status_r <= status;
    s3_mshr_r <= allocate ? mshr_free_index : merge_index;
    s3_way_r <= s2_sel_way;
    for (int w = 0; w < META_WAYS; w++) begin
      s3_way_select_r[w] <= (s2_sel_way == WAY_W'(w));
    end
    s3_pinned_r <= row_pin[hit_way] || pin_grant || (s3_pin_apply && (s3_exclude[hit_way]));
    s3_pin_ok_r <= pin_ok;
    s3_host_op_r <= is_host_op;
    s3_hot_r <= host_update ? new_hot : sel_hot;
    s3_epoch_r <= host_update ? i_epoch : sel_epoch;
    s3_use_write_r <= mig_write;
    s3_write_entry_r <= s2_entry_r;
    s3_page_r <= s2_page_r;
    s3_alloc_mshr_r <= mshr_free_index;
    s3_wb_slot_r <= wb_free_index;
  end

  // stage 3 response

  always_comb begin
    s3_ram_entry = '0;
    for (int w = 0; w < META_WAYS; w++) begin
      s3_ram_entry = s3_ram_entry | (s3_way_select_r[w] ? entry_rdata[w] : '0);
    end
  end

  always_comb begin
    s3_entry = s3_use_write_r ? s3_write_entry_r : meta_entry_t'(s3_ram_entry);
    s3_entry.hot = s3_hot_r;
    s3_entry.epoch = s3_epoch_r;
  end

  assign o_rsp_valid = s3_kind_r == KIND_REQ;
  assign o_rsp.status = s3_status_r;
  assign o_rsp.mshr = s3_mshr_r;
  assign o_rsp.way = s3_way_r;
  assign o_rsp.pinned = s3_pinned_r;
  assign o_rsp.pin_ok = s3_pin_ok_r;
  assign o_rsp.entry = s3_entry;

  // victim or flushed entry, with its hotness
  always_comb begin
    s3_wb_entry = meta_entry_t'(s3_ram_entry);
    s3_wb_entry.hot = s3_hot_r;
    s3_wb_entry.epoch = s3_epoch_r;
  end

  // miss registers, fills, write-backs

  bic_meta_mshr #(
      .WB_SLOTS(WB_SLOTS)
  ) u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_init         (i_init),
      .i_lookup_page  (i_req.page),
      .o_lookup_match (lookup_match),
      .o_valid        (mshr_valid),
      .o_free_ok      (mshr_free_ok),
      .o_free_index   (mshr_free_index),
      .i_alloc_valid  ((s2_kind_r == KIND_REQ) && allocate),
      .i_alloc_index  (mshr_free_index),
      .i_alloc_page   (s2_page_r),
      .i_alloc_way    (victim_way),
      .i_arm_valid    (s3_alloc_r),
      .i_arm_index    (s3_alloc_mshr_r),
      .i_arm_wait     (wb_match),
      .i_wb_done_valid(wb_done),
      .i_wb_done_slot (wb_done_slot),
      .i_release_valid(fill_apply),
      .i_release_index(s2_mshr_r),
      .i_fill_index   (fill_head_mshr),
      .o_fill_page    (fill_page),
      .o_fill_way     (fill_way),
      .i_part_index   (part_mshr),
      .o_part         (part),
      .o_rd_req_valid (o_rd_req_valid),
      .o_rd_req       (o_rd_req),
      .i_rd_req_ready (i_rd_req_ready),
      .o_busy         (mshr_busy)
  );

  bic_meta_fill u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_init       (i_init),
      .i_rd_valid   (i_rd_valid),
      .i_rd_info    (i_rd_info),
      .i_rd_data    (i_rd_data),
      .o_part_mshr  (part_mshr),
      .i_part       (part),
      .o_valid      (fill_head_valid),
      .o_mshr       (fill_head_mshr),
      .o_entry      (fill_head_entry),
      .o_bad        (fill_head_bad),
      .o_err        (fill_head_err),
      .i_pop        (fill_pop),
      .o_pending_nxt(fill_pending_nxt),
      .o_busy       (fill_busy)
  );

  bic_meta_wb #(
      .SLOT_COUNT(WB_SLOTS)
  ) u_wb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_init        (i_init),
      .o_free_ok     (wb_free_ok),
      .o_free_index  (wb_free_index),
      .o_free_count  (wb_free_count),
      .i_alloc_valid (s2_wb),
      .i_alloc_index (wb_free_index),
      .i_alloc_page  ({tag_rdata[s2_sel_way], s2_set}),
      .i_data_valid  (s3_wb_r),
      .i_data_index  (s3_wb_slot_r),
      .i_data_entry  (s3_wb_entry),
      .i_match_page  (s3_page_r),
      .o_match       (wb_match),
      .o_done_valid  (wb_done),
      .o_done_index  (wb_done_slot),
      .o_wr_req_valid(o_wr_req_valid),
      .o_wr_req      (o_wr_req),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wd_valid    (o_wd_valid),
      .o_wd_data     (o_wd_data),
      .o_wd_strb     (o_wd_strb),
      .i_wd_ready    (i_wd_ready),
      .i_wr_rsp_valid(i_wr_rsp_valid),
      .i_wr_rsp      (i_wr_rsp),
      .o_err_valid   (wb_err_valid),
      .o_err         (wb_err),
      .o_stat_wb     (wb_stat),
      .o_busy        (wb_busy)
  );

  // errors and statistics

  // write-back errors wait behind a fill error of the same cycle
  bic_fifo #(
      .WIDTH($bits(err_rec_t)),
      .DEPTH(4)
  ) u_err_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wb_err_valid),
      .o_ready(err_queue_ready),
      .i_data (wb_err),
      .o_valid(err_queue_valid),
      .i_ready(!fill_err_valid),
      .o_data (err_queue_head),
      .o_count(err_queue_count)
  );

  assign o_err_valid = fill_err_valid || err_queue_valid;
  assign o_err = fill_err_valid ? fill_err : err_queue_head;

  always_comb begin
    o_stat = '0;
    o_stat[STAT_META_HIT] = (s3_kind_r == KIND_REQ) && s3_host_op_r &&
        ((s3_status_r == MC_HIT) || (s3_status_r == MC_BAD));
    o_stat[STAT_META_MISS] = (s3_kind_r == KIND_REQ) && s3_host_op_r && (s3_status_r == MC_MISS);
    o_stat[STAT_META_WB] = wb_stat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_init;
    end
  end

  assign o_init_done = init_done_r;
  assign o_flush_done = flush_done_r;
  assign o_idle = !mshr_busy && !wb_busy && !fill_busy && !flush_active_r && !o_rd_req_valid;

`ifndef SYNTHESIS
  logic [META_WAYS-1:0] check_pin;
  logic [META_WAYS-1:0] check_pin_host;
  assign check_pin = pin_r[s2_set];
  assign check_pin_host = pin_host_r[s2_set];

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> !hold_r)
  else $error("bic_meta_cache: request during hold");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !i_init |-> ##2 o_rsp_valid)
  else $error("bic_meta_cache: response not two cycles after the request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_pin |-> s3_pin_apply)
  else $error("bic_meta_cache: stage 3 pin without a pinnable hit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_kind_r != KIND_NONE |-> (row_valid & row_pending) == '0)
  else $error("bic_meta_cache: way both valid and pending");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_kind_r != KIND_NONE |-> ones(
      check_pin
  ) <= PIN_COUNT_W'(HOST_PIN_MAX) && ones(
      check_pin & ~check_pin_host
  ) <= PIN_COUNT_W'(POLICY_PIN_MAX))
  else $error("bic_meta_cache: pin limits exceeded");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_kind_r != KIND_NONE |-> (row_pin & (row_pending | ~row_valid)) == '0)
  else $error("bic_meta_cache: pin on a way that is not valid");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_kind_r == KIND_REQ) && ((s2_op_r == OP_MIG_WRITE) || (s2_op_r == OP_MIG_UNPIN)) |->
      hit && row_pin[hit_way])
  else $error("bic_meta_cache: commit or unpin of a page that is not pinned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      hit_vector
  ) || s2_kind_r != KIND_REQ)
  else $error("bic_meta_cache: page cached in two ways");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_err_valid |-> err_queue_ready && (err_queue_count < 3'd4))
  else $error("bic_meta_cache: write-back error record dropped");
`endif

endmodule

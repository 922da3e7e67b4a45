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
    input  logic                       i_clean,
    output logic                       o_idle,
    output logic                       o_err_valid,
    output err_rec_t                   o_err,
    output logic         [  STATS-1:0] o_stat
);

  localparam int WB_SLOTS = 16;
  localparam int WB_W = $clog2(WB_SLOTS);
  localparam int WB_COUNT_W = $clog2(WB_SLOTS + 1);
  localparam int FIELD_W = HOT_W + EPOCH_W + 1;

  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_REQ   = 2'd1,
    KIND_FILL  = 2'd2,
    KIND_FLUSH = 2'd3
  } kind_e;

  // control
  logic                                      hold_r;
  logic                                      hold_nxt;
  logic                                      init_done_r;
  logic                                      flush_active;
  logic        [     SET_W-1:0]              flush_set;
  logic        [ META_WAYS-1:0]              flush_dirty;
  logic                                      clean_bubble;

  // stage 1
  kind_e                                     s1_kind;
  logic        [     SET_W-1:0]              s1_set;
  logic                                      s1_fill_live;
  logic                                      fill_head_valid;
  logic        [    MSHR_W-1:0]              fill_head_mshr;
  meta_entry_t                               fill_head_entry;
  logic                                      fill_head_bad;
  logic                                      fill_head_err;
  logic                                      fill_pending_nxt;
  logic                                      fill_busy;
  logic                                      fill_pop;
  logic        [    PAGE_W-1:0]              fill_page;
  logic        [     WAY_W-1:0]              fill_way;
  logic                                      flush_inject;
  logic        [     WAY_W-1:0]              flush_way;
  logic        [     MSHRS-1:0]              lookup_match;

  // stage 2
  kind_e                                     s2_kind_r;
  pipe_op_e                                  s2_op_r;
  logic        [    PAGE_W-1:0]              s2_page_r;
  logic                                      s2_host_class_r;
  logic                                      s2_count_r;
  meta_entry_t                               s2_entry_r;
  logic        [     WAY_W-1:0]              s2_way_r;
  logic        [    MSHR_W-1:0]              s2_mshr_r;
  logic                                      s2_live_r;
  logic                                      s2_bad_r;
  logic                                      s2_err_r;
  logic        [     MSHRS-1:0]              s2_match_r;
  logic        [     SET_W-1:0]              s2_set;
  logic                                      fill_apply;

  // set state and its update
  logic        [ META_WAYS-1:0]              row_valid;
  logic        [ META_WAYS-1:0]              row_dirty;
  logic        [ META_WAYS-1:0]              row_pending;
  logic        [ META_WAYS-1:0]              row_pin;
  logic        [ META_WAYS-1:0]              row_pin_host;
  logic        [ META_WAYS-1:0]              row_bad;
  logic        [ META_WAYS-1:0]              next_valid;
  logic        [ META_WAYS-1:0]              next_dirty;
  logic        [ META_WAYS-1:0]              next_pin;
  logic        [ META_WAYS-1:0]              next_pin_host;
  logic                                      pin_apply;
  logic        [     WAY_W-1:0]              pin_way;
  logic                                      pin_host;
  logic        [    PAGE_W-1:0]              s3_page;
  logic                                      s3_flush;

  // RAM ports
  logic        [META_TAG_W-1:0]              tag_rdata        [META_WAYS];
  logic        [   ENTRY_W-1:0]              entry_rdata      [META_WAYS];
  logic        [ META_WAYS-1:0][FIELD_W-1:0] hot_row;
  logic        [ META_WAYS-1:0][FIELD_W-1:0] hot_write_row;
  logic                                      hot_write;
  logic        [ META_WAYS-1:0]              entry_write;

  // miss registers and write-back slots
  logic        [     MSHRS-1:0]              mshr_valid;
  logic                                      mshr_free_ok;
  logic        [    MSHR_W-1:0]              mshr_free_index;
  logic                                      mshr_spare;
  logic                                      mshr_busy;
  logic                                      alloc_valid;
  logic        [     WAY_W-1:0]              victim_way;
  logic                                      arm_valid;
  logic        [    MSHR_W-1:0]              arm_index;
  logic                                      wb_free_ok;
  logic        [      WB_W-1:0]              wb_free_index;
  logic        [WB_COUNT_W-1:0]              wb_free_count;
  logic                                      wb_busy;
  logic                                      reserved;
  logic                                      memory_late;
  logic                                      wb_alloc;
  logic        [    PAGE_W-1:0]              wb_page;
  logic                                      wb_data_valid;
  logic        [      WB_W-1:0]              wb_data_index;
  meta_entry_t                               wb_entry;
  logic        [  WB_SLOTS-1:0]              wb_match;
  logic                                      wb_done;
  logic        [      WB_W-1:0]              wb_done_slot;

  // errors and statistics
  logic                                      wb_err_valid;
  err_rec_t                                  wb_err;
  logic                                      wb_stat;
  logic                                      stat_hit;
  logic                                      stat_miss;
  logic                                      err_queue_valid;
  err_rec_t                                  err_queue_head;
  logic                                      fill_err_valid;
  err_rec_t                                  fill_err;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic                                      err_queue_ready;
  logic        [           2:0]              err_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           1:0]              part;
  logic        [    MSHR_W-1:0]              part_mshr;

  // stage 1 op select

  assign s1_fill_live = mshr_valid[fill_head_mshr];

  always_comb begin
    s1_kind = KIND_NONE;
    if (!hold_r) begin
      if (i_req_valid) begin
        s1_kind = KIND_REQ;
      end else if (flush_inject) begin
        s1_kind = KIND_FLUSH;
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
      default:   s1_set = flush_set;
    endcase
  end

  bic_meta_flush #(
      .WB_COUNT_W(WB_COUNT_W)
  ) u_flush (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init         (i_init),
      .i_flush        (i_flush),
      .i_clean        (i_clean),
      .i_reserved     (reserved),
      .i_free_cycle   (!hold_r && !i_req_valid),
      .i_hold         (hold_r),
      .i_fill_pending (fill_head_valid),
      .i_dirty_ways   (flush_dirty),
      .i_wb_free_count(wb_free_count),
      .i_wb_busy      (wb_busy),
      .i_s2_flush     (s2_kind_r == KIND_FLUSH),
      .i_s3_flush     (s3_flush),
      .o_active       (flush_active),
      .o_set          (flush_set),
      .o_inject       (flush_inject),
      .o_way          (flush_way),
      .o_bubble       (clean_bubble),
      .o_done         (o_flush_done)
  );

  // a fill or a flush step needs a bubble in stage 1; the pipeline loads its stage 1
  // register a cycle ahead, so it is told of the bubble in the cycle before
  assign hold_nxt = !i_init && (fill_pending_nxt || flush_active || i_flush || clean_bubble);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

  assign o_hold = hold_nxt;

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
        s2_page_r <= {{META_TAG_W{1'b0}}, flush_set};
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

  assign s2_set = s2_page_r[SET_W-1:0];
  assign fill_apply = (s2_kind_r == KIND_FILL) && s2_live_r;

  // tag, entry and hotness arrays and the state of every way
  bic_meta_store #(
      .FIELD_W(FIELD_W)
  ) u_store (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init         (i_init),
      .i_s1_read      ((s1_kind == KIND_REQ) || (s1_kind == KIND_FLUSH)),
      .i_s1_fill      (s1_kind == KIND_FILL),
      .i_fill_live    (s1_fill_live),
      .i_s1_set       (s1_set),
      .i_fill_way     (fill_way),
      .i_fill_bad     (fill_head_bad),
      .i_fill_tag     (fill_page[PAGE_W-1:SET_W]),
      .o_tag          (tag_rdata),
      .o_bad          (row_bad),
      .i_s2_set       (s2_set),
      .i_s2_read      ((s2_kind_r == KIND_REQ) || (s2_kind_r == KIND_FLUSH)),
      .i_entry_write  (entry_write),
      .i_entry_wdata  (s2_entry_r),
      .o_entry        (entry_rdata),
      .o_hot_row      (hot_row),
      .i_hot_write    (hot_write),
      .i_hot_row      (hot_write_row),
      .o_valid        (row_valid),
      .o_dirty        (row_dirty),
      .o_pin          (row_pin),
      .o_pin_host     (row_pin_host),
      .i_row_write    (s2_kind_r != KIND_NONE),
      .i_next_valid   (next_valid),
      .i_next_dirty   (next_dirty),
      .i_next_pin     (next_pin),
      .i_next_pin_host(next_pin_host),
      .i_pin_apply    (pin_apply),
      .i_pin_set      (s3_page[SET_W-1:0]),
      .i_pin_way      (pin_way),
      .i_pin_host     (pin_host),
      .i_flush_set    (flush_set),
      .o_flush_dirty  (flush_dirty)
  );

  bic_meta_decide #(
      .WB_SLOTS(WB_SLOTS),
      .FIELD_W (FIELD_W)
  ) u_decide (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init           (i_init),
      .i_fatal          (i_cfg.fatal),
      .i_epoch          (i_epoch),
      .i_s2_req         (s2_kind_r == KIND_REQ),
      .i_s2_flush       (s2_kind_r == KIND_FLUSH),
      .i_fill_apply     (fill_apply),
      .i_op             (s2_op_r),
      .i_page           (s2_page_r),
      .i_host_class     (s2_host_class_r),
      .i_count          (s2_count_r),
      .i_entry          (s2_entry_r),
      .i_way            (s2_way_r),
      .i_fill_err       (s2_err_r),
      .i_match          (s2_match_r),
      .i_tag            (tag_rdata),
      .i_row_valid      (row_valid),
      .i_row_dirty      (row_dirty),
      .i_row_pending    (row_pending),
      .i_row_pin        (row_pin),
      .i_row_pin_host   (row_pin_host),
      .i_row_bad        (row_bad),
      .o_next_valid     (next_valid),
      .o_next_dirty     (next_dirty),
      .o_next_pin       (next_pin),
      .o_next_pin_host  (next_pin_host),
      .i_hot_row        (hot_row),
      .o_hot_write      (hot_write),
      .o_hot_row        (hot_write_row),
      .o_entry_write    (entry_write),
      .i_entry_rdata    (entry_rdata),
      .i_mshr_valid     (mshr_valid),
      .i_mshr_free_ok   (mshr_free_ok),
      .i_mshr_free_index(mshr_free_index),
      .i_mshr_spare     (mshr_spare),
      .o_alloc_valid    (alloc_valid),
      .o_victim_way     (victim_way),
      .o_arm_valid      (arm_valid),
      .o_arm_index      (arm_index),
      .i_wb_free_ok     (wb_free_ok),
      .i_wb_free_index  (wb_free_index),
      .i_wb_spare       (wb_free_count > WB_COUNT_W'(1)),
      .i_wb_done        (wb_done),
      .o_wb_alloc       (wb_alloc),
      .o_wb_page        (wb_page),
      .o_wb_data_valid  (wb_data_valid),
      .o_wb_data_index  (wb_data_index),
      .o_wb_entry       (wb_entry),
      .o_s3_page        (s3_page),
      .o_s3_flush       (s3_flush),
      .i_s3_pin         (i_s3_pin),
      .o_pin_apply      (pin_apply),
      .o_pin_way        (pin_way),
      .o_pin_host       (pin_host),
      .o_rsp_valid      (o_rsp_valid),
      .o_rsp            (o_rsp),
      .o_retry_wake     (o_retry_wake),
      .o_reserved       (reserved),
      .i_memory_late    (memory_late),
      .o_stat_hit       (stat_hit),
      .o_stat_miss      (stat_miss)
  );

  // fill completion
  assign o_fill_valid = fill_apply;
  assign o_fill_mshr = s2_mshr_r;
  assign o_fill_err = s2_err_r;

  assign fill_err_valid = fill_apply && (s2_err_r || s2_bad_r);
  assign fill_err.cause = s2_err_r ? ERR_META_FILL : ERR_META;
  assign fill_err.addr = {s2_page_r, {PAGE_OFS_W{1'b0}}};
  assign fill_err.id = '0;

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
      .i_row_set      (s2_set),
      .o_row_pending  (row_pending),
      .o_valid        (mshr_valid),
      .o_free_ok      (mshr_free_ok),
      .o_free_index   (mshr_free_index),
      .o_spare_ok     (mshr_spare),
      .i_alloc_valid  (alloc_valid),
      .i_alloc_index  (mshr_free_index),
      .i_alloc_page   (s2_page_r),
      .i_alloc_way    (victim_way),
      .i_arm_valid    (arm_valid),
      .i_arm_index    (arm_index),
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
      .i_alloc_valid (wb_alloc),
      .i_alloc_index (wb_free_index),
      .i_alloc_page  (wb_page),
      .i_data_valid  (wb_data_valid),
      .i_data_index  (wb_data_index),
      .i_data_entry  (wb_entry),
      .i_match_page  (s3_page),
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
    o_stat[STAT_META_HIT] = stat_hit;
    o_stat[STAT_META_MISS] = stat_miss;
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
  assign o_idle = !mshr_busy && !wb_busy && !fill_busy && !flush_active && !o_rd_req_valid &&
      (s2_kind_r != KIND_FLUSH) && !s3_flush;

`ifndef SYNTHESIS
  // metadata reads and write-backs outstanding at the ports
  localparam int ANSWER_WAIT_MAX = 256;

  int unsigned read_age_r[MSHRS];
  int unsigned write_age_r[WB_SLOTS];

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < MSHRS; m++) begin
      if (!i_rst_n || i_init || (i_rd_valid && (i_rd_info.src == SRC_W'(RD_SRC_META)) &&
                                 (i_rd_info.ctx[MSHR_W-1:0] == MSHR_W'(m)))) begin
        read_age_r[m] <= 0;
      end else if ((read_age_r[m] != 0) ||
                   (o_rd_req_valid && (o_rd_req.ctx[MSHR_W-1:0] == MSHR_W'(m)))) begin
        read_age_r[m] <= read_age_r[m] + 1;
      end
    end
    for (int s = 0; s < WB_SLOTS; s++) begin
      if (!i_rst_n || i_init || (i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_META)) &&
                                 (i_wr_rsp.ctx[WB_W-1:0] == WB_W'(s)))) begin
        write_age_r[s] <= 0;
      end else if ((write_age_r[s] != 0) ||
                   (o_wr_req_valid && (o_wr_req.ctx[WB_W-1:0] == WB_W'(s)))) begin
        write_age_r[s] <= write_age_r[s] + 1;
      end
    end
  end

  always_comb begin
    memory_late = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      memory_late = memory_late || (read_age_r[m] > ANSWER_WAIT_MAX);
    end
    for (int s = 0; s < WB_SLOTS; s++) begin
      memory_late = memory_late || (write_age_r[s] > ANSWER_WAIT_MAX);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> !hold_r)
  else $error("bic_meta_cache: request during hold");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !i_init |-> ##2 o_rsp_valid)
  else $error("bic_meta_cache: response not two cycles after the request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_pin |-> pin_apply)
  else $error("bic_meta_cache: stage 3 pin without a pinnable hit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_kind_r != KIND_NONE |-> (row_valid & row_pending) == '0)
  else $error("bic_meta_cache: way both valid and pending");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_kind_r != KIND_NONE |-> (row_pin & (row_pending | ~row_valid)) == '0)
  else $error("bic_meta_cache: pin on a way that is not valid");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_err_valid |-> err_queue_ready && (err_queue_count < 3'd4))
  else $error("bic_meta_cache: write-back error record dropped");
`else
  assign memory_late = 1'b0;
`endif

endmodule

module bic_host_pipe
  import bic_pkg::*;
  import bic_host_pkg::*;
#(
    parameter int ID_W = 8,
    parameter int DISPATCH_DEPTH = 8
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
    output logic                  o_next_write_valid,
    output logic [     TAG_W-1:0] o_next_write_tag,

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
    output logic        [       1:0] o_mg_claim_block,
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

    // cold reads
    output logic                                              o_cold_valid,
    output logic       [         RTAG_W-1:0]                  o_cold_tag,
    output logic       [         LINE_W-1:0]                  o_cold_line_lo,
    output logic       [         LINE_W-1:0]                  o_cold_line_hi,
    output logic       [          PTR_W-1:0]                  o_cold_loc,
    output logic       [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] o_cold_len,
    input  logic                                              i_cold_done_valid,
    input  logic       [         RTAG_W-1:0]                  i_cold_done_tag,
    input  logic                                              i_cold_done_err,
    input  err_cause_e                                        i_cold_done_cause,

    // hotness of every counted hit
    output logic               o_hot_valid,
    output logic  [PAGE_W-1:0] o_hot_page,
    output tier_e              o_hot_tier,
    output logic  [ HOT_W-1:0] o_hot_count,

    // host id of the request in stage 1
    output logic [TAG_W-1:0] o_id_tag,
    input  logic [ ID_W-1:0] i_id,

    // status
    output logic                 o_idle,
    output logic                 o_err_valid,
    output err_rec_t             o_err,
    output logic     [STATS-1:0] o_stat
);

  localparam int PARK_PORTS = 2;
  localparam int DONE_PORTS = 4;
  localparam int FILL_W = $clog2(DISPATCH_DEPTH + 1);

  logic s1_valid_nxt;
  stage_op_t s1_nxt;
  logic s1_valid_r;
  stage_op_t s1_r;
  logic s2_valid_r;
  stage_op_t s2_r;
  logic s3_valid_r;
  stage_op_t s3_r;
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
  logic look_valid;
  logic [TAG_W-1:0] look_tag;
  logic [PAGE_W-1:0] look_page;
  logic [LINE_W-1:0] look_line_lo;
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

  // stage 3 results
  logic [FILL_W-1:0] rd_fifo_count;
  logic [FILL_W-1:0] wr_fifo_count;
  logic s3_error;
  err_cause_e s3_error_cause;
  logic s3_cpl_valid;
  logic s3_counted;
  logic decide_idle;
  /* verilator lint_off UNUSEDSIGNAL */  // the log names the tag in the low bits of the id
  err_rec_t log_err;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 1 sources: replays, then migration ops, then intake
  logic take_replay;
  logic take_intake;
  logic [1:0] reads_in_flight;
  logic [1:0] writes_in_flight;

  always_comb begin
    reads_in_flight = 2'(s1_valid_r && s1_r.host && !s1_r.write) +
        2'(s2_valid_r && s2_r.host && !s2_r.write) + 2'(s3_valid_r && s3_r.host && !s3_r.write);
    writes_in_flight = 2'(s1_valid_r && s1_r.host && s1_r.write) +
        2'(s2_valid_r && s2_r.host && s2_r.write) + 2'(s3_valid_r && s3_r.host && s3_r.write);
  end

  bic_host_pipe_load #(
      .DISPATCH_DEPTH(DISPATCH_DEPTH)
  ) u_load (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_mc_hold         (i_mc_hold),
      .i_replay_valid    (replay_valid),
      .i_replay_tag      (replay_tag),
      .i_replay_page     (replay_page),
      .i_replay_line_lo  (replay_line_lo),
      .i_replay_line_hi  (replay_line_hi),
      .i_replay_seq      (replay_seq),
      .i_replay_err      (replay_err),
      .i_replay_cause    (replay_cause),
      .o_take_replay     (take_replay),
      .i_mg_op_valid     (i_mg_op_valid),
      .i_mg_op           (i_mg_op),
      .o_mg_op_ready     (o_mg_op_ready),
      .i_iq_valid        (i_iq_valid),
      .i_iq              (i_iq),
      .o_iq_ready        (o_iq_ready),
      .o_take_intake     (take_intake),
      .i_load_seq        (load_seq),
      .i_load_stop       (load_stop),
      .i_backlog_any     (backlog_any),
      .i_reads_in_flight (reads_in_flight),
      .i_writes_in_flight(writes_in_flight),
      .i_rd_count        (rd_fifo_count),
      .i_wr_count        (wr_fifo_count),
      .i_counted         (s3_counted),
      .i_counted_tag     (s3_r.tag),
      .o_load_valid      (s1_valid_nxt),
      .o_load_op         (s1_nxt)
  );

  // stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s2_valid_r  <= 1'b0;
      s3_valid_r  <= 1'b0;
      s3_killed_r <= 1'b0;
    end else begin
      s1_valid_r  <= s1_valid_nxt;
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
  assign o_mc_req.count = s1_r.count;
  assign o_mc_req_entry = s1_r.entry;

  bic_hazard_table #(
      .PARK_PORTS(PARK_PORTS),
      .DONE_PORTS(DONE_PORTS)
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
      .i_look_valid     (look_valid),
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

  // the write in stage 2 is the likely grant of the next cycle
  assign o_next_write_valid = s2_host && s2_r.write;
  assign o_next_write_tag = s2_r.tag;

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

  // stage 3: decision, parking, claims and dispatch
  bic_host_pipe_decide #(
      .DISPATCH_DEPTH(DISPATCH_DEPTH)
  ) u_decide (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_fatal          (i_cfg.fatal),
      .i_s3_valid       (s3_valid_r),
      .i_s3_killed      (s3_killed_r),
      .i_s3             (s3_r),
      .i_mc_rsp         (i_mc_rsp),
      .i_slot_match     (s3_slot_match),
      .o_park_valid     (park_valid[1]),
      .o_park_kind      (park_kind[1]),
      .o_park_index     (park_index[1]),
      .o_create_valid   (create_valid),
      .o_create_slot    (create_slot),
      .o_error          (s3_error),
      .o_error_cause    (s3_error_cause),
      .o_cpl_valid      (s3_cpl_valid),
      .o_cpl_zero       (o_cpl_zero),
      .o_cpl_resp       (o_cpl_resp),
      .o_wgrant_valid   (o_wgrant_valid),
      .o_wgrant_tag     (o_wgrant_tag),
      .o_rd_req_valid   (o_rd_req_valid),
      .o_rd_req         (o_rd_req),
      .i_rd_req_ready   (i_rd_req_ready),
      .o_wr_req_valid   (o_wr_req_valid),
      .o_wr_req         (o_wr_req),
      .i_wr_req_ready   (i_wr_req_ready),
      .o_rd_count       (rd_fifo_count),
      .o_wr_count       (wr_fifo_count),
      .o_cold_valid     (o_cold_valid),
      .i_mg_host_slot_ok(i_mg_host_slot_ok),
      .i_mg_host_slot   (i_mg_host_slot),
      .o_mg_claim_valid (o_mg_claim_valid),
      .o_mg_claim_kind  (o_mg_claim_kind),
      .o_mg_claim_block (o_mg_claim_block),
      .o_mc_s3_pin      (o_mc_s3_pin),
      .o_mg_op_rsp_valid(o_mg_op_rsp_valid),
      .o_mg_op_rsp      (o_mg_op_rsp),
      .o_mg_host_write  (o_mg_host_write),
      .o_counted        (s3_counted),
      .o_hot_valid      (o_hot_valid),
      .o_hot_page       (o_hot_page),
      .o_hot_tier       (o_hot_tier),
      .o_hot_count      (o_hot_count),
      .o_idle           (decide_idle),
      .o_stat           (o_stat),
      .i_issued         (issued),
      .i_slot_live      (slot_live),
      .i_slot_members   (slot_members)
  );

  assign park_tag[1] = s3_r.tag;
  assign o_mg_claim_slot = i_mg_host_slot;
  assign o_mg_claim_page = s3_r.page;
  assign o_mg_claim_entry = i_mc_rsp.entry;

  // cold read record
  assign o_cold_tag = s3_r.tag[RTAG_W-1:0];
  assign o_cold_line_lo = s3_r.line_lo;
  assign o_cold_line_hi = s3_r.line_hi;
  assign o_cold_loc = i_mc_rsp.entry.loc;
  assign o_cold_len = i_mc_rsp.entry.len;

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

  // access done: stage 3 completions, memory responses and cold reads
  assign o_cpl_valid = s3_cpl_valid;
  assign o_cpl_tag = s3_r.tag;

  assign done_valid[0] = s3_cpl_valid;
  assign done_tag[0] = s3_r.tag;
  assign done_valid[1] = i_rd_valid && i_rd_info.src == SRC_W'(RD_SRC_HOST) && i_rd_info.last;
  assign done_tag[1] = i_rd_info.ctx[TAG_W-1:0];
  assign done_valid[2] = i_wr_rsp_valid && i_wr_rsp.src == SRC_W'(WR_SRC_HOST);
  assign done_tag[2] = i_wr_rsp.ctx[TAG_W-1:0];
  assign done_valid[3] = i_cold_done_valid;
  assign done_tag[3] = {1'b0, i_cold_done_tag};

  // error records
  bic_host_pipe_log u_log (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_valid    (i_rd_valid),
      .i_rd_info     (i_rd_info),
      .i_wr_rsp_valid(i_wr_rsp_valid),
      .i_wr_rsp      (i_wr_rsp),
      .i_s3_log      (s3_error),
      .i_s3_tag      (s3_r.tag),
      .i_s3_cause    (s3_error_cause),
      .i_cold_log    (i_cold_done_valid && i_cold_done_err),
      .i_cold_tag    ({1'b0, i_cold_done_tag}),
      .i_cold_cause  (i_cold_done_cause),
      .o_look_valid  (look_valid),
      .o_look_tag    (look_tag),
      .i_look_page   (look_page),
      .i_look_line_lo(look_line_lo),
      .o_backlog_any (backlog_any),
      .o_err_valid   (o_err_valid),
      .o_err         (log_err)
  );

  // The host id is kept per tag from stage 1, because the front end may give a tag to a new
  // request as soon as the old one has responded, while its record still waits to be sent.
  logic [ID_W-1:0] id_r[TAGS];

  assign o_id_tag = s1_r.tag;

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_r.host) begin
      id_r[s1_r.tag] <= i_id;
    end
  end

  always_comb begin
    o_err    = log_err;
    o_err.id = ERR_ID_W'(id_r[log_err.id[TAG_W-1:0]]);
  end

  assign o_idle = !(|busy) && !s1_valid_r && !s2_valid_r && !s3_valid_r && decide_idle &&
      !backlog_any && !o_err_valid;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mc_rsp_valid == (s3_valid_r && s3_r.cache))
  else $error("bic_host_pipe: cache response out of step with stage 3");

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

  // member sets only hold issued requests
  generate
    for (genvar s = 0; s < SLOTS; s++) begin : gen_member_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_members[s] & ~issued) == '0)
      else $error("bic_host_pipe: slot %0d member set holds a request that is not issued", s);
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cold_valid |->
      s3_r.count || u_load.counted_r[s3_r.tag])
  else $error("bic_host_pipe: cold read never counted");

  // the front end has given the tag of a waiting record to a new request
  backlog_tag_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_iq_valid && u_log.backlog_r[i_iq.tag]);
`endif

endmodule

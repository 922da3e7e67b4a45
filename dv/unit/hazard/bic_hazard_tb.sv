`timescale 1ns / 1ps

module bic_hazard_tb;
  import bic_pkg::*;

  localparam int MAX_REQS = (1 << (SEQ_W - 1)) + 1000;
  localparam int LINES = 64;
  localparam int HOST_SLOT_COUNT = 2;

  typedef enum int {
    KIND_ZERO,
    KIND_HOT,
    KIND_COLD,
    KIND_BAD
  } page_kind_e;

  typedef enum int {
    SLOT_FREE,
    SLOT_PIN_WAIT,
    SLOT_HOLD,
    SLOT_COPY,
    SLOT_DRAIN,
    SLOT_OP_WAIT,
    SLOT_RELEASE
  } slot_state_e;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // design ports
  cfg_t cfg;
  logic iq_valid;
  host_req_t iq;
  logic iq_ready;
  logic cpl_valid;
  logic [TAG_W-1:0] cpl_tag;
  logic cpl_zero;
  logic [AXI_RESP_W-1:0] cpl_resp;
  logic wgrant_valid;
  logic [TAG_W-1:0] wgrant_tag;
  logic rd_req_valid;
  mem_req_t rd_req;
  logic rd_req_ready;
  logic wr_req_valid;
  mem_req_t wr_req;
  logic wr_req_ready;
  logic rd_valid;
  mem_rd_info_t rd_info;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  logic mc_req_valid;
  mc_req_t mc_req;
  meta_entry_t mc_req_entry;
  logic mc_hold;
  logic mc_rsp_valid;
  mc_rsp_t mc_rsp;
  logic mc_s3_pin;
  logic mc_fill_valid;
  logic [MSHR_W-1:0] mc_fill_mshr;
  logic mc_fill_err;
  logic mc_retry_wake;
  logic mg_host_slot_ok;
  logic [SLOT_W-1:0] mg_host_slot;
  logic mg_claim_valid;
  mig_kind_e mg_claim_kind;
  logic [SLOT_W-1:0] mg_claim_slot;
  logic [1:0] mg_claim_block;
  logic [PAGE_W-1:0] mg_claim_page;
  meta_entry_t mg_claim_entry;
  logic mg_op_valid;
  mig_op_t mg_op;
  logic mg_op_ready;
  logic mg_op_rsp_valid;
  mig_op_rsp_t mg_op_rsp;
  logic [SLOTS-1:0] mg_drain;
  logic [SLOTS-1:0] mg_quiet;
  logic [SLOTS-1:0] mg_host_write;
  logic mg_release_valid;
  logic [SLOT_W-1:0] mg_release_slot;
  logic mg_release_ok;
  err_cause_e mg_release_cause;
  logic cold_valid;
  logic [RTAG_W-1:0] cold_tag;
  logic [LINE_W-1:0] cold_line_lo;
  logic [LINE_W-1:0] cold_line_hi;
  logic [PTR_W-1:0] cold_loc;
  logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] cold_len;
  logic cold_done_valid;
  logic [RTAG_W-1:0] cold_done_tag;
  logic cold_done_err;
  err_cause_e cold_done_cause;
  logic hot_valid;
  logic [PAGE_W-1:0] hot_page;
  tier_e hot_tier;
  logic [HOT_W-1:0] hot_count;
  logic [TAG_W-1:0] id_tag;
  logic [7:0] id;
  logic idle;
  logic err_valid;
  err_rec_t err;
  logic [STATS-1:0] stat;

  bic_host_pipe u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_iq_valid        (iq_valid),
      .i_iq              (iq),
      .o_iq_ready        (iq_ready),
      .o_cpl_valid       (cpl_valid),
      .o_cpl_tag         (cpl_tag),
      .o_cpl_zero        (cpl_zero),
      .o_cpl_resp        (cpl_resp),
      .o_wgrant_valid    (wgrant_valid),
      .o_wgrant_tag      (wgrant_tag),
      .o_next_write_valid(),
      .o_next_write_tag  (),
      .o_rd_req_valid    (rd_req_valid),
      .o_rd_req          (rd_req),
      .i_rd_req_ready    (rd_req_ready),
      .o_wr_req_valid    (wr_req_valid),
      .o_wr_req          (wr_req),
      .i_wr_req_ready    (wr_req_ready),
      .i_rd_valid        (rd_valid),
      .i_rd_info         (rd_info),
      .i_wr_rsp_valid    (wr_rsp_valid),
      .i_wr_rsp          (wr_rsp),
      .o_mc_req_valid    (mc_req_valid),
      .o_mc_req          (mc_req),
      .o_mc_req_entry    (mc_req_entry),
      .i_mc_hold         (mc_hold),
      .i_mc_rsp_valid    (mc_rsp_valid),
      .i_mc_rsp          (mc_rsp),
      .o_mc_s3_pin       (mc_s3_pin),
      .i_mc_fill_valid   (mc_fill_valid),
      .i_mc_fill_mshr    (mc_fill_mshr),
      .i_mc_fill_err     (mc_fill_err),
      .i_mc_retry_wake   (mc_retry_wake),
      .i_mg_host_slot_ok (mg_host_slot_ok),
      .i_mg_host_slot    (mg_host_slot),
      .o_mg_claim_valid  (mg_claim_valid),
      .o_mg_claim_kind   (mg_claim_kind),
      .o_mg_claim_slot   (mg_claim_slot),
      .o_mg_claim_block  (mg_claim_block),
      .o_mg_claim_page   (mg_claim_page),
      .o_mg_claim_entry  (mg_claim_entry),
      .i_mg_op_valid     (mg_op_valid),
      .i_mg_op           (mg_op),
      .o_mg_op_ready     (mg_op_ready),
      .o_mg_op_rsp_valid (mg_op_rsp_valid),
      .o_mg_op_rsp       (mg_op_rsp),
      .i_mg_drain        (mg_drain),
      .o_mg_quiet        (mg_quiet),
      .o_mg_host_write   (mg_host_write),
      .i_mg_release_valid(mg_release_valid),
      .i_mg_release_slot (mg_release_slot),
      .i_mg_release_ok   (mg_release_ok),
      .i_mg_release_cause(mg_release_cause),
      .o_cold_valid      (cold_valid),
      .o_cold_tag        (cold_tag),
      .o_cold_line_lo    (cold_line_lo),
      .o_cold_line_hi    (cold_line_hi),
      .o_cold_loc        (cold_loc),
      .o_cold_len        (cold_len),
      .i_cold_done_valid (cold_done_valid),
      .i_cold_done_tag   (cold_done_tag),
      .i_cold_done_err   (cold_done_err),
      .i_cold_done_cause (cold_done_cause),
      .o_hot_valid       (hot_valid),
      .o_hot_page        (hot_page),
      .o_hot_tier        (hot_tier),
      .o_hot_count       (hot_count),
      .o_id_tag          (id_tag),
      .i_id              (id),
      .o_idle            (idle),
      .o_err_valid       (err_valid),
      .o_err             (err),
      .o_stat            (stat)
  );

  // knobs of the running test
  int cyc;
  int test_errors;
  int passed;
  int failed;
  int ready_pct;
  int hold_pct;
  int retry_pct;
  int pin_no_pct;
  int evict_pct;
  int mem_lat_min;
  int mem_lat_max;
  int fill_lat;
  bit fill_fails;
  bit abort_fills;
  int policy_pct;
  int mig_delay;

  // pages as the cache stand-in sees them
  page_kind_e page_kind[int];
  bit page_corrupt[int];
  int page_loc[int];
  bit page_cached[int];
  bit page_pinned[int];
  int frame_next;

  // requests, indexed by acceptance number
  int req_count;
  int accepted;
  bit r_write[MAX_REQS];
  int r_page[MAX_REQS];
  int r_lo[MAX_REQS];
  int r_hi[MAX_REQS];
  int r_tag[MAX_REQS];
  bit r_done[MAX_REQS];
  int r_done_cyc[MAX_REQS];
  bit r_dispatched[MAX_REQS];
  bit r_mem_out[MAX_REQS];
  bit r_to_mem[MAX_REQS];
  int r_resp[MAX_REQS];
  int r_acc_cyc[MAX_REQS];
  int r_err_beat[MAX_REQS];
  bit r_expect_err[MAX_REQS];
  int r_counted[MAX_REQS];
  int r_expect[MAX_REQS][LINES];
  int r_result[MAX_REQS][LINES];
  int tag_req[TAGS];
  int r_id[MAX_REQS];
  // the id a front end holds for each tag, handed to a new request as soon as a tag is free
  int tag_id[TAGS];
  int tag_free_cyc[TAGS];
  bit tag_busy[TAGS];

  // reference memory and device memory, one value per line
  int ref_mem[longint];
  int dev_mem[longint];

  // cold read stand-in: each read completes after a random decode time
  typedef struct {
    int acc;
    int at;
  } cold_op_t;
  cold_op_t cold_q[$];
  int cold_lat_min;
  int cold_lat_max;
  int counted_hits;
  int hot_hints;

  // error records seen, keyed by cause, address and tag
  int err_seen[string];
  int err_want[string];
  int backlog_cycles;

  // statistics seen
  int claims;
  int claim_page_count[int];
  int err_count[err_cause_e];
  int stat_count[STATS];

  // cache stand-in
  typedef struct {
    int cyc;
    mc_req_t req;
    meta_entry_t entry;
    int tag;
  } cache_req_t;
  cache_req_t cache_q[$];
  bit mshr_busy[MSHRS];
  int mshr_page[MSHRS];
  int mshr_time[MSHRS];
  int retry_wake_at;

  // memory stand-in
  typedef struct {
    int acc;
    bit write;
    longint line;
    int len;
    int at;
  } mem_op_t;
  mem_op_t mem_q[$];
  int beat_q[$];  // tag * 256 + beat, last flagged by bit 16
  int bresp_q[$];

  // migration stand-in
  slot_state_e slot_state[SLOTS];
  int slot_page[SLOTS];
  int slot_frame[SLOTS];
  int slot_timer[SLOTS];
  bit slot_host[SLOTS];
  bit slot_promote[SLOTS];
  int slot_visible[SLOTS];
  int slot_early_writes[SLOTS][$];
  bit slot_drain[SLOTS];
  bit op_pending;
  mig_op_t op_data;
  int release_q[$];
  int last_claim_slot;

  // intake
  int pending[$];
  bit trace;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit overlap(int a, int b);
    return r_page[a] == r_page[b] && r_lo[a] <= r_hi[b] && r_lo[b] <= r_hi[a];
  endfunction

  function automatic int hot_init(int page, int line);
    return 1000000 + page * LINES + line;
  endfunction

  function automatic int cold_init(int page, int line);
    return 2000000 + page * LINES + line;
  endfunction

  function automatic int cold_block_len(int page, int block);
    return (block == 2) ? 1024 : 100 * (block + 1) + page % 7;
  endfunction

  task automatic fail(string text);
    test_errors++;
    if (test_errors <= 10) begin
      $display("  error at cycle %0d: %s", cyc, text);
    end
  endtask

  function automatic meta_entry_t page_entry(int page);
    meta_entry_t entry;
    entry = '0;
    case (page_kind[page])
      KIND_HOT: begin
        entry.tier = TIER_HOT;
        entry.loc  = PTR_W'(page_loc[page] * UNITS_PER_FRAME);
      end
      KIND_COLD: begin
        entry.tier = TIER_COLD;
        entry.loc  = PTR_W'(page_loc[page] * UNITS_PER_FRAME);
        for (int b = 0; b < BLOCKS_PER_PAGE; b++) entry.len[b] = BLOCK_LEN_W'(cold_block_len(page, b));
      end
      KIND_BAD: entry.tier = TIER_BAD;
      default:  entry.tier = TIER_ZERO;
    endcase
    return entry;
  endfunction

  task automatic add_page(int page, page_kind_e kind, bit cached);
    page_kind[page]   = kind;
    page_corrupt[page] = 1'b0;
    page_cached[page] = cached;
    page_pinned[page] = 1'b0;
    page_loc[page]    = 0;
    if (kind == KIND_HOT || kind == KIND_COLD) begin
      page_loc[page] = frame_next;
      frame_next++;
    end
    for (int l = 0; l < LINES; l++) begin
      ref_mem[longint'(page)*LINES+l] = (kind == KIND_HOT) ? hot_init(page, l) :
          (kind == KIND_COLD) ? cold_init(page, l) : 0;
      if (kind == KIND_HOT) begin
        dev_mem[longint'(page_loc[page])*LINES+l] = hot_init(page, l);
      end
    end
  endtask

  task automatic add_req(bit write, int page, int lo, int hi);
    r_write[req_count] = write;
    r_page[req_count] = page;
    r_lo[req_count] = lo;
    r_hi[req_count] = hi;
    r_done[req_count] = 1'b0;
    r_dispatched[req_count] = 1'b0;
    r_mem_out[req_count] = 1'b0;
    r_to_mem[req_count] = 1'b0;
    r_resp[req_count] = -1;
    r_err_beat[req_count] = -1;
    pending.push_back(req_count);
    req_count++;
  endtask

  // test setup
  task automatic reset_env();
    cfg = '0;
    cfg.enable = 1'b1;
    ready_pct = 100;
    hold_pct = 0;
    retry_pct = 0;
    pin_no_pct = 0;
    evict_pct = 0;
    mem_lat_min = 4;
    mem_lat_max = 4;
    fill_lat = 8;
    fill_fails = 1'b0;
    abort_fills = 1'b0;
    policy_pct = 0;
    mig_delay = 10;
    page_kind.delete();
    page_corrupt.delete();
    page_loc.delete();
    page_cached.delete();
    page_pinned.delete();
    ref_mem.delete();
    dev_mem.delete();
    claim_page_count.delete();
    err_count.delete();
    err_seen.delete();
    err_want.delete();
    backlog_cycles = 0;
    frame_next = 16;
    req_count = 0;
    accepted = 0;
    claims = 0;
    for (int s = 0; s < STATS; s++) stat_count[s] = 0;
    cache_q.delete();
    cold_q.delete();
    cold_lat_min = 10;
    cold_lat_max = 60;
    counted_hits = 0;
    hot_hints = 0;
    mem_q.delete();
    beat_q.delete();
    bresp_q.delete();
    release_q.delete();
    pending.delete();
    for (int m = 0; m < MSHRS; m++) mshr_busy[m] = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      tag_busy[t] = 1'b0;
      tag_free_cyc[t] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_state[s] = SLOT_FREE;
      slot_drain[s] = 1'b0;
      slot_early_writes[s].delete();
    end
    op_pending = 1'b0;
    retry_wake_at = 0;
    last_claim_slot = -1;
    test_errors = 0;
    cyc = 0;
  endtask

  // drive phase: every input of the design for this cycle
  task automatic drive();
    int head;
    iq_valid = 1'b0;
    iq = '0;
    if (pending.size() > 0) begin
      head = pending[0];
      for (int t = 0; t < TAGS; t++) begin
        if (!tag_busy[t] && tag_free_cyc[t] <= cyc && (t >= READ_TAGS) == r_write[head]) begin
          iq_valid = 1'b1;
          iq.tag = TAG_W'(t);
          iq.write = r_write[head];
          iq.page = PAGE_W'(r_page[head]);
          iq.line_lo = LINE_W'(r_lo[head]);
          iq.line_hi = LINE_W'(r_hi[head]);
          break;
        end
      end
    end

    rd_req_ready = ($urandom % 100) < ready_pct;
    wr_req_ready = ($urandom % 100) < ready_pct;
    mc_hold = ($urandom % 100) < hold_pct;

    // memory accesses take effect at a random time, then beats and responses follow
    for (int i = mem_q.size() - 1; i >= 0; i--) begin
      if (mem_q[i].at <= cyc) begin
        mem_op_t op;
        int a;
        op = mem_q[i];
        a  = op.acc;
        mem_q.delete(i);
        for (int b = 0; b <= op.len; b++) begin
          if (op.write) begin
            dev_mem[op.line+b] = a + 1;
          end else begin
            r_result[a][r_lo[a]+b] = dev_mem.exists(op.line + b) ? dev_mem[op.line+b] : -7;
          end
        end
        if (op.write) begin
          bresp_q.push_back(r_tag[a] + ((r_err_beat[a] >= 0) ? 256 : 0));
        end else begin
          for (int b = 0; b <= op.len; b++) begin
            beat_q.push_back(
                r_tag[a] * 256 + b + ((b == op.len) ? 65536 : 0) +
                             ((b == r_err_beat[a]) ? 131072 : 0));
          end
        end
      end
    end
    rd_valid = 1'b0;
    rd_info  = '0;
    if (beat_q.size() > 0 && ($urandom % 100) < 90) begin
      int word;
      word = beat_q.pop_front();
      rd_valid = 1'b1;
      rd_info.src = SRC_W'(RD_SRC_HOST);
      rd_info.ctx = CTX_W'((word >> 8) & 255);
      rd_info.beat = AXI_LEN_W'(word & 255);
      rd_info.last = ((word >> 16) & 1) != 0;
      rd_info.err = ((word >> 17) & 1) != 0;
    end
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    if (bresp_q.size() > 0 && ($urandom % 100) < 90) begin
      wr_rsp_valid = 1'b1;
      wr_rsp.src   = SRC_W'(WR_SRC_HOST);
      wr_rsp.ctx   = CTX_W'(bresp_q[0] & 255);
      wr_rsp.err   = bresp_q.pop_front() >= 256;
    end

    cold_done_valid = 1'b0;
    cold_done_tag = '0;
    cold_done_err = 1'b0;
    cold_done_cause = ERR_NONE;
    for (int i = 0; i < cold_q.size(); i++) begin
      if (cold_q[i].at <= cyc) begin
        int a;
        a = cold_q[i].acc;
        cold_q.delete(i);
        cold_done_valid = 1'b1;
        cold_done_tag = RTAG_W'(r_tag[a]);
        cold_done_err = page_corrupt[r_page[a]];
        cold_done_cause = cold_done_err ? ERR_STREAM : ERR_NONE;
        for (int l = r_lo[a]; l <= r_hi[a]; l++) r_result[a][l] = cold_init(r_page[a], l);
        break;
      end
    end

    id = 8'(tag_id[id_tag]);

    drive_cache();
    drive_migration();
  endtask

  task automatic drive_cache();
    bit fills_first;
    mc_fill_valid = 1'b0;
    mc_fill_mshr = '0;
    mc_fill_err = 1'b0;
    mc_retry_wake = retry_wake_at == cyc;
    mc_rsp_valid = 1'b0;
    mc_rsp = '0;

    // a fill may land before or after the lookup answered in the same cycle
    fills_first = $urandom % 2;
    if (fills_first) do_fill();

    if (cache_q.size() > 0 && cache_q[0].cyc + 2 == cyc) begin
      cache_req_t cr;
      int page;
      cr = cache_q.pop_front();
      page = int'(cr.req.page);
      mc_rsp_valid = 1'b1;
      mc_rsp.pin_ok = ($urandom % 100) >= pin_no_pct;
      if (!mc_rsp.pin_ok) retry_wake_at = cyc + rand_range(2, 12);
      if (!page_kind.exists(page)) begin
        add_page(page, KIND_ZERO, 1'b1);
      end
      if (($urandom % 100) < retry_pct && cr.req.op inside {OP_HOST_READ, OP_HOST_WRITE}) begin
        mc_rsp.status = MC_RETRY;
        retry_wake_at = cyc + rand_range(1, 10);
      end else if (!page_cached[page]) begin
        int found;
        found = -1;
        for (int m = 0; m < MSHRS; m++) begin
          if (mshr_busy[m] && mshr_page[m] == page) found = m;
        end
        if (found < 0) begin
          for (int m = 0; m < MSHRS; m++) begin
            if (!mshr_busy[m] && found < 0 && mshr_time[m] != cyc) found = m;
          end
          if (found >= 0) begin
            mshr_busy[found] = 1'b1;
            mshr_page[found] = page;
            mshr_time[found] = cyc + fill_lat + rand_range(0, fill_lat);
          end
        end
        if (found < 0) begin
          mc_rsp.status = MC_RETRY;
          retry_wake_at = cyc + 3;
        end else begin
          mc_rsp.status = MC_MISS;
          mc_rsp.mshr   = MSHR_W'(found);
        end
      end else begin
        mc_rsp.status = (page_kind[page] == KIND_BAD) ? MC_BAD : MC_HIT;
        mc_rsp.entry  = page_entry(page);
        if (mc_rsp.status == MC_HIT && cr.req.count) begin
          if (cr.req.op inside {OP_HOST_READ, OP_HOST_WRITE}) begin
            r_counted[tag_req[cr.tag]]++;
            counted_hits++;
          end else begin
            fail("migration op counted as a host access");
          end
        end
        case (cr.req.op)
          OP_MIG_PIN: begin
            mc_rsp.pinned = 1'b1;
            page_pinned[page] = 1'b1;
          end
          OP_MIG_WRITE: begin
            page_pinned[page] = 1'b0;
            page_kind[page] = (cr.entry.tier == TIER_HOT) ? KIND_HOT : KIND_ZERO;
            page_loc[page] = int'(cr.entry.loc) / UNITS_PER_FRAME;
          end
          OP_MIG_UNPIN: page_pinned[page] = 1'b0;
          default: ;
        endcase
      end
    end
    if (!fills_first) do_fill();

    // eviction keeps misses coming
    if (evict_pct > 0 && ($urandom % 1000) < evict_pct * 10) begin
      int keys[$];
      foreach (page_cached[p]) if (page_cached[p] && !page_pinned[p]) keys.push_back(p);
      if (keys.size() > 0) page_cached[keys[$urandom%keys.size()]] = 1'b0;
    end
  endtask

  task automatic do_fill();
    if (mc_fill_valid) return;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_busy[m] && mshr_time[m] <= cyc) begin
        mshr_busy[m]  = 1'b0;
        mshr_time[m]  = cyc;
        mc_fill_valid = 1'b1;
        mc_fill_mshr  = MSHR_W'(m);
        mc_fill_err   = fill_fails;
        if (!fill_fails) page_cached[mshr_page[m]] = 1'b1;
        if (retry_wake_at < cyc) retry_wake_at = cyc + 1;
        return;
      end
    end
  endtask

  task automatic drive_migration();
    int free_slot;
    mg_host_slot_ok = 1'b0;
    mg_host_slot = '0;
    for (int s = 0; s < HOST_SLOT_COUNT; s++) begin
      if (slot_state[s] == SLOT_FREE && s != last_claim_slot && !mg_host_slot_ok) begin
        mg_host_slot_ok = 1'b1;
        mg_host_slot = SLOT_W'(s);
      end
    end
    last_claim_slot = -1;
    for (int s = 0; s < SLOTS; s++) mg_drain[s] = slot_drain[s];

    mg_release_valid = 1'b0;
    mg_release_slot = '0;
    mg_release_ok = 1'b0;
    mg_release_cause = ERR_NONE;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] == SLOT_RELEASE) begin
        mg_release_valid = 1'b1;
        mg_release_slot = SLOT_W'(s);
        mg_release_ok = !(slot_host[s] && (abort_fills || page_corrupt[slot_page[s]]));
        mg_release_cause = mg_release_ok ? ERR_NONE : abort_fills ? ERR_MIG_MEM : ERR_STREAM;
        break;
      end
    end

    // a policy migration of a hot page now and then
    if (!op_pending && policy_pct > 0 && ($urandom % 100) < policy_pct) begin
      int keys[$];
      free_slot = -1;
      for (int s = HOST_SLOT_COUNT; s < SLOTS; s++) begin
        if (slot_state[s] == SLOT_FREE && free_slot < 0) free_slot = s;
      end
      foreach (page_kind[p]) begin
        bit used;
        used = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_state[s] != SLOT_FREE && slot_page[s] == p) used = 1'b1;
        end
        if (page_kind[p] == KIND_HOT && page_cached[p] && !used) keys.push_back(p);
      end
      if (free_slot >= 0 && keys.size() > 0) begin
        slot_state[free_slot] = SLOT_PIN_WAIT;
        slot_page[free_slot] = keys[$urandom%keys.size()];
        slot_host[free_slot] = 1'b0;
        op_pending = 1'b1;
        op_data = '0;
        op_data.op = OP_MIG_PIN;
        op_data.slot = SLOT_W'(free_slot);
        op_data.page = PAGE_W'(slot_page[free_slot]);
      end
    end
    mg_op_valid = op_pending;
    mg_op = op_data;
  endtask

  // sample phase: handshakes and outputs of this cycle
  task automatic sample ();
    // intake
    if (iq_valid && iq_ready) begin
      int a;
      a = pending.pop_front();
      r_acc_cyc[a] = cyc;
      r_tag[a] = int'(iq.tag);
      tag_req[iq.tag] = a;
      tag_busy[iq.tag] = 1'b1;
      r_id[a] = int'($urandom % 256);
      tag_id[iq.tag] = r_id[a];
      r_counted[a] = 0;
      r_expect_err[a] = cfg.fatal ||
          (page_kind.exists(r_page[a]) &&
           ((page_kind[r_page[a]] == KIND_COLD && page_corrupt[r_page[a]]) ||
            page_kind[r_page[a]] == KIND_BAD));
      for (int l = r_lo[a]; l <= r_hi[a]; l++) begin
        if (r_write[a]) begin
          if (!r_expect_err[a]) ref_mem[longint'(r_page[a])*LINES+l] = a + 1;
        end else begin
          r_expect[a][l] = ref_mem.exists(longint'(r_page[a]) * LINES + l) ?
              ref_mem[longint'(r_page[a])*LINES+l] : 0;
        end
      end
      accepted++;
    end

    // cache requests
    if (mc_req_valid) begin
      cache_req_t cr;
      cr.cyc   = cyc;
      cr.req   = mc_req;
      cr.entry = mc_req_entry;
      cr.tag   = int'(u_dut.s1_r.tag);
      cache_q.push_back(cr);
    end

    // issue order: every older conflicting request is access done
    if (rd_req_valid) check_issue(tag_req[rd_req.ctx[TAG_W-1:0]]);
    if (wr_req_valid) check_issue(tag_req[wr_req.ctx[TAG_W-1:0]]);
    if (cpl_valid && cpl_zero) check_issue(tag_req[cpl_tag]);

    if (rd_req_valid && rd_req_ready) mem_accept(rd_req, 1'b0);
    if (wr_req_valid && wr_req_ready) begin
      mem_accept(wr_req, 1'b1);
      if (!wgrant_valid || wgrant_tag != wr_req.ctx[TAG_W-1:0]) fail("write grant missing");
    end else if (wgrant_valid) begin
      fail("write grant without a handshake");
    end

    // completions
    if (cpl_valid) begin
      int a;
      a = tag_req[cpl_tag];
      if (r_to_mem[a]) fail($sformatf("request %0d completed after a memory access", a));
      if (cpl_zero) begin
        for (int l = r_lo[a]; l <= r_hi[a]; l++) r_result[a][l] = 0;
      end
      complete(a, int'(cpl_resp));
    end
    if (rd_valid && rd_info.last) complete(tag_req[rd_info.ctx[TAG_W-1:0]], 0);

    // cold reads
    if (cold_valid) begin
      cold_op_t op;
      int a;
      a = tag_req[{1'b0, cold_tag}];
      check_issue(a);
      if (r_write[a] || page_kind[r_page[a]] != KIND_COLD) fail("cold read of a page that is not cold");
      if (int'(cold_line_lo) != r_lo[a] || int'(cold_line_hi) != r_hi[a])
        fail($sformatf("cold read %0d with the wrong line range", a));
      if (int'(cold_loc) != page_loc[r_page[a]] * UNITS_PER_FRAME)
        fail($sformatf("cold read %0d at the wrong extent", a));
      for (int b = 0; b < BLOCKS_PER_PAGE; b++) begin
        if (int'(cold_len[b]) != cold_block_len(r_page[a], b))
          fail($sformatf("cold read %0d with the wrong length of block %0d", a, b));
      end
      foreach (cold_q[i]) if (cold_q[i].acc == a) fail("cold read dispatched twice");
      op.acc = a;
      op.at  = cyc + rand_range(cold_lat_min, cold_lat_max);
      cold_q.push_back(op);
    end
    if (cold_done_valid) begin
      complete(tag_req[{1'b0, cold_done_tag}],
               cold_done_err ? int'(AXI_RESP_SLVERR) : int'(AXI_RESP_OKAY));
    end
    if (hot_valid) hot_hints++;
    if (wr_rsp_valid) complete(tag_req[wr_rsp.ctx[TAG_W-1:0]], 0);

    if (u_dut.backlog_any) backlog_cycles++;
    if (err_valid) begin
      string key;
      key = $sformatf("%s %0h %0d", err.cause.name(), err.addr, err.id);
      if (!err_seen.exists(key)) err_seen[key] = 0;
      err_seen[key]++;
      if (!err_count.exists(err.cause)) err_count[err.cause] = 0;
      err_count[err.cause]++;
    end
    for (int s = 0; s < STATS; s++) if (stat[s]) stat_count[s]++;

    sample_migration();
  endtask

  task automatic check_issue(int a);
    if (r_dispatched[a]) return;
    r_dispatched[a] = 1'b1;
    for (int b = 0; b < a; b++) begin
      if (!r_done[b] && overlap(a, b) && (r_write[a] || r_write[b])) begin
        fail($sformatf("request %0d issued while older conflicting %0d is not access done", a, b));
      end
    end
  endtask

  task automatic mem_accept(mem_req_t req, bit write);
    mem_op_t op;
    op.acc = tag_req[req.ctx[TAG_W-1:0]];
    op.write = write;
    op.line = longint'(req.addr >> LINE_OFS_W);
    op.len = int'(req.len);
    op.at = cyc + rand_range(mem_lat_min, mem_lat_max);
    if (op.write != r_write[op.acc]) fail("memory request of the wrong direction");
    if (op.len != r_hi[op.acc] - r_lo[op.acc]) fail("memory request of the wrong length");
    if (page_kind[r_page[op.acc]] != KIND_HOT) fail("memory request for a page that is not hot");
    else if (op.line != longint'(page_loc[r_page[op.acc]]) * LINES + r_lo[op.acc])
      fail($sformatf("memory request %0d at the wrong address", op.acc));
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] != SLOT_FREE && slot_host[s] && slot_page[s] == r_page[op.acc]) begin
        fail("memory request for a page under a host migration");
      end
    end
    r_mem_out[op.acc] = 1'b1;
    r_to_mem[op.acc]  = 1'b1;
    mem_q.push_back(op);
  endtask

  task automatic complete(int a, int resp);
    if (r_done[a]) begin
      fail($sformatf("request %0d completed twice", a));
      return;
    end
    r_done[a] = 1'b1;
    r_done_cyc[a] = cyc;
    r_mem_out[a] = 1'b0;
    r_resp[a] = resp;
    tag_busy[r_tag[a]] = 1'b0;
    tag_id[r_tag[a]] = int'($urandom % 256);
    if (r_counted[a] > 1) fail($sformatf("request %0d counted %0d times", a, r_counted[a]));
    if (resp == int'(AXI_RESP_OKAY) && !cfg.fatal && r_counted[a] != 1)
      fail($sformatf("request %0d answered without being counted", a));
    tag_free_cyc[r_tag[a]] = cyc + rand_range(1, 4);
    if (r_expect_err[a]) begin
      if (resp != int'(AXI_RESP_SLVERR)) fail($sformatf("request %0d expected SLVERR", a));
    end else if (!abort_fills && !fill_fails) begin
      if (resp != int'(AXI_RESP_OKAY)) fail($sformatf("request %0d got an error response", a));
      if (!r_write[a]) begin
        for (int l = r_lo[a]; l <= r_hi[a]; l++) begin
          if (r_result[a][l] != r_expect[a][l]) begin
            fail(
                $sformatf(
                "read %0d line %0d returned %0d, expected %0d", a, l, r_result[a][l], r_expect[a][l]
                ));
          end
        end
      end
    end
  endtask

  task automatic sample_migration();
    // host claims
    if (mg_claim_valid) begin
      int s;
      int p;
      s = int'(mg_claim_slot);
      p = int'(mg_claim_page);
      claims++;
      if (!claim_page_count.exists(p)) claim_page_count[p] = 0;
      claim_page_count[p]++;
      if (!mg_host_slot_ok || s != int'(mg_host_slot)) fail("claim of a slot not offered");
      if (!mc_s3_pin) fail("claim without a stage 3 pin");
      if (mg_claim_kind != (page_kind[p] == KIND_COLD ? MIG_KIND_WPROMO : MIG_KIND_ZFILL))
        fail("claim of the wrong kind");
      if (int'(mg_claim_block) != r_lo[tag_req[u_dut.s3_r.tag]] / 16) fail("claim of the wrong block");
      for (int t = 0; t < SLOTS; t++) begin
        if (slot_state[t] != SLOT_FREE && slot_page[t] == p) fail("second slot for one page");
      end
      slot_state[s] = SLOT_COPY;
      slot_page[s]  = p;
      slot_host[s]  = 1'b1;
      slot_promote[s] = page_kind[p] == KIND_COLD;
      slot_frame[s] = frame_next;
      frame_next++;
      slot_timer[s]   = cyc + mig_delay + rand_range(0, mig_delay);
      last_claim_slot = s;
    end

    // op handshake and responses
    if (mg_op_valid && mg_op_ready) op_pending = 1'b0;
    if (trace && mg_op_valid && mg_op_ready)
      $display("%0d op %s slot %0d page %0d", cyc, mg_op.op.name(), mg_op.slot, mg_op.page);
    if (trace && mg_release_valid) $display("%0d release slot %0d", cyc, mg_release_slot);
    if (trace && mg_claim_valid)
      $display("%0d claim slot %0d page %0d", cyc, mg_claim_slot, mg_claim_page);
    if (mg_op_rsp_valid) begin
      int s;
      s = int'(mg_op_rsp.slot);
      if (trace)
        $display(
            "%0d rsp slot %0d %s state %s", cyc, s, mg_op_rsp.status.name(), slot_state[s].name()
        );
      case (slot_state[s])
        SLOT_PIN_WAIT: begin
          if (mg_op_rsp.status == MC_HIT) begin
            slot_state[s]   = SLOT_HOLD;
            slot_visible[s] = cyc + 1;
            slot_early_writes[s].delete();
            for (int a = 0; a < accepted; a++) begin
              if (r_write[a] && r_mem_out[a] && r_page[a] == slot_page[s])
                slot_early_writes[s].push_back(a);
            end
          end else begin
            slot_state[s] = SLOT_FREE;
          end
        end
        SLOT_OP_WAIT: slot_state[s] = SLOT_RELEASE;
        default: fail("migration op response for an idle slot");
      endcase
    end
    if (mg_release_valid) begin
      slot_state[mg_release_slot] = SLOT_FREE;
      slot_drain[mg_release_slot] = 1'b0;
    end

    for (int s = 0; s < SLOTS; s++) begin
      case (slot_state[s])
        SLOT_HOLD: begin
          // frame reads of a demotion wait for writes issued before the slot existed
          if (mg_quiet[s] && cyc >= slot_visible[s]) begin
            foreach (slot_early_writes[s][i]) begin
              if (!r_done[slot_early_writes[s][i]]) fail("slot quiet with an earlier write open");
            end
            slot_state[s] = SLOT_COPY;
            slot_timer[s] = cyc + rand_range(1, mig_delay);
          end
        end
        SLOT_COPY: begin
          if (slot_timer[s] <= cyc) begin
            if (slot_host[s] && (abort_fills || page_corrupt[slot_page[s]])) begin
              slot_state[s] = SLOT_RELEASE;
            end else begin
              // a fill writes zeros and a promotion the decoded page
              if (slot_host[s]) begin
                for (int l = 0; l < LINES; l++)
                  dev_mem[longint'(slot_frame[s])*LINES+l] = slot_promote[s] ? cold_init(slot_page[s], l) : 0;
              end
              slot_state[s] = SLOT_DRAIN;
              slot_drain[s] = 1'b1;
              slot_timer[s] = cyc + 1;
            end
          end
        end
        SLOT_DRAIN: begin
          if (slot_timer[s] <= cyc && mg_quiet[s] && !op_pending) begin
            for (int a = 0; a < accepted; a++) begin
              if (r_page[a] == slot_page[s] && r_dispatched[a] && !r_done[a])
                fail("commit with an access of the page in flight");
            end
            op_pending = 1'b1;
            op_data = '0;
            op_data.slot = SLOT_W'(s);
            op_data.page = PAGE_W'(slot_page[s]);
            if (slot_host[s]) begin
              op_data.op = OP_MIG_WRITE;
              op_data.entry.tier = TIER_HOT;
              op_data.entry.loc = PTR_W'(slot_frame[s] * UNITS_PER_FRAME);
            end else begin
              op_data.op = OP_MIG_UNPIN;
            end
            slot_state[s] = SLOT_OP_WAIT;
          end
        end
        default: ;
      endcase
    end
  endtask

  // one test: run until every request completes or the watchdog fires
  task automatic run(string name, int limit, bit cut);
    int start;
    start = cyc;
    rst_n = 1'b0;
    drive();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cyc - start < limit) begin
      @(negedge clk);
      cyc++;
      drive();
      #2;
      sample ();
      if (pending.size() == 0 && accepted == req_count && all_done() && idle && slot_idle()) begin
        break;
      end
    end
    if (cut) return;
    if (cyc - start >= limit) fail($sformatf("watchdog after %0d cycles", limit));
    for (int a = 0; a < req_count; a++) begin
      if (!r_done[a]) begin
        fail($sformatf("request %0d never completed", a));
        break;
      end
    end
  endtask

  function automatic bit all_done();
    for (int a = 0; a < req_count; a++) if (!r_done[a]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit slot_idle();
    for (int s = 0; s < SLOTS; s++) if (slot_state[s] != SLOT_FREE) return 1'b0;
    return !op_pending;
  endfunction

  task automatic finish_test(string name);
    if (hot_hints != counted_hits)
      fail($sformatf("%0d hotness hints for %0d counted hits", hot_hints, counted_hits));
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s (%0d requests, %0d cycles)", name, req_count, cyc);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  // tests
  task automatic test_same_line();
    reset_env();
    mem_lat_min = 2;
    mem_lat_max = 30;
    ready_pct   = 70;
    add_page(5, KIND_HOT, 1'b1);
    for (int i = 0; i < 60; i++) begin
      int lo;
      lo = rand_range(3, 4);
      add_req(($urandom % 2) == 1, 5, lo, lo + rand_range(0, 1));
    end
    run("same_line", 5000, 1'b0);
    finish_test("same_line");
  endtask

  task automatic test_read_sharing();
    int first;
    int last;
    reset_env();
    mem_lat_min = 40;
    mem_lat_max = 40;
    add_page(6, KIND_HOT, 1'b1);
    for (int i = 0; i < 16; i++) add_req(1'b0, 6, 2, 2);
    run("read_sharing", 2000, 1'b0);
    first = 1 << 30;
    last  = 0;
    for (int a = 0; a < req_count; a++) begin
      if (r_done_cyc[a] < first) first = r_done_cyc[a];
      if (r_done_cyc[a] > last) last = r_done_cyc[a];
    end
    // sixteen reads of one line overlap in memory instead of waiting for each other
    if (last - first > 24)
      fail($sformatf("reads of one line serialized over %0d cycles", last - first));
    finish_test("read_sharing");
  endtask

  task automatic test_two_writes_zero_page();
    reset_env();
    add_page(9, KIND_ZERO, 1'b1);
    add_req(1'b1, 9, 0, 0);
    add_req(1'b1, 9, 1, 1);
    add_req(1'b0, 9, 0, 1);
    run("two_writes_zero_page", 2000, 1'b0);
    if (claims != 1) fail($sformatf("%0d claims for one zero page", claims));
    finish_test("two_writes_zero_page");
  endtask

  task automatic test_drain_deadlock();
    int commit_cyc;
    reset_env();
    mig_delay = 30;
    add_page(11, KIND_ZERO, 1'b1);
    add_req(1'b1, 11, 0, 0);
    add_req(1'b0, 11, 0, 0);
    add_req(1'b0, 11, 5, 5);
    run("drain_deadlock", 3000, 1'b0);
    // the zero read finishes first, the parked read after the fill commits
    if (!(r_done[2] && r_done[1] && r_done_cyc[2] < r_done_cyc[0] && r_done_cyc[0] < r_done_cyc[1]))
      fail("completion order of the fill scenario");
    finish_test("drain_deadlock");
  endtask

  task automatic test_abort();
    reset_env();
    abort_fills = 1'b1;
    mig_delay   = 20;
    add_page(13, KIND_ZERO, 1'b1);
    add_req(1'b1, 13, 2, 2);
    add_req(1'b1, 13, 7, 7);
    add_req(1'b0, 13, 2, 2);
    run("abort", 3000, 1'b0);
    if (claims != 1) fail($sformatf("%0d claims after an abort", claims));
    if (r_resp[0] != int'(AXI_RESP_SLVERR) || r_resp[1] != int'(AXI_RESP_SLVERR))
      fail("writes parked on an aborted fill did not get SLVERR");
    if (r_to_mem[0] || r_to_mem[1]) fail("aborted write replayed to memory");
    if (r_resp[2] != int'(AXI_RESP_OKAY) || r_result[2][2] != 0) fail("read after the abort");
    if (!err_count.exists(ERR_MIG_MEM) || err_count[ERR_MIG_MEM] != 2)
      fail("abort cause not logged once per write");
    finish_test("abort");
  endtask

  task automatic test_fill_error();
    reset_env();
    fill_fails = 1'b1;
    add_page(17, KIND_HOT, 1'b0);
    add_req(1'b0, 17, 0, 0);
    add_req(1'b1, 17, 1, 1);
    add_req(1'b0, 17, 9, 12);
    run("fill_error", 2000, 1'b0);
    for (int a = 0; a < 3; a++) begin
      if (r_resp[a] != int'(AXI_RESP_SLVERR) || r_to_mem[a]) fail("fill error not answered");
    end
    if (!err_count.exists(ERR_META_FILL) || err_count[ERR_META_FILL] != 3)
      fail("fill error not logged per request");
    finish_test("fill_error");
  endtask

  task automatic test_cold_and_fatal();
    reset_env();
    add_page(20, KIND_COLD, 1'b1);
    add_page(21, KIND_BAD, 1'b1);
    add_req(1'b0, 20, 0, 1);
    add_req(1'b1, 20, 2, 2);
    add_req(1'b0, 21, 0, 0);
    run("cold", 2000, 1'b0);
    if (stat_count[STAT_RD_COLD] != 1 || stat_count[STAT_WR_COLD] != 1) fail("cold statistics");
    if (!err_count.exists(ERR_META) || err_count[ERR_META] != 1) fail("metadata errors not logged");
    if (claims != 1) fail("cold write did not claim a promotion");
    finish_test("cold");

    reset_env();
    cfg.fatal = 1'b1;
    add_page(22, KIND_HOT, 1'b1);
    add_req(1'b0, 22, 0, 0);
    add_req(1'b1, 22, 0, 0);
    run("fatal", 2000, 1'b0);
    if (!err_count.exists(ERR_FATAL_STATE) || err_count[ERR_FATAL_STATE] != 2)
      fail("fatal state refusals not logged");
    finish_test("fatal");
  endtask

  // cold reads of good and corrupt pages mixed with writes, which promote the good page and
  // fail on the corrupt one
  task automatic test_cold_reads();
    reset_env();
    mem_lat_min = 2;
    mem_lat_max = 20;
    cold_lat_min = 5;
    cold_lat_max = 120;
    ready_pct = 80;
    add_page(50, KIND_COLD, 1'b1);
    add_page(51, KIND_COLD, 1'b1);
    add_page(52, KIND_HOT, 1'b1);
    add_page(53, KIND_COLD, 1'b0);
    page_corrupt[51] = 1'b1;
    for (int i = 0; i < 400; i++) begin
      int pick;
      int lo;
      int hi;
      pick = int'($urandom % 8);
      lo   = rand_range(0, 60);
      hi   = lo + ((($urandom % 3) == 0) ? rand_range(1, 63 - lo < 20 ? 63 - lo : 20) : 0);
      if (hi > 63) hi = 63;
      if (pick < 3) add_req(($urandom % 10) == 0, 50, lo, hi);
      else if (pick == 3) add_req(($urandom % 10) == 0, 51, lo, hi);
      else if (pick == 4) add_req(1'b0, 53, lo, hi);
      else add_req(($urandom % 2) == 1, 52, lo, hi);
    end
    run("cold_reads", 40000, 1'b0);
    for (int a = 0; a < req_count; a++) begin
      string key;
      err_cause_e cause;
      cause = ERR_NONE;
      if (r_page[a] == 51) cause = ERR_STREAM;
      if (cause != ERR_NONE) begin
        key = $sformatf("%s %0h %0d", cause.name(), (longint'(r_page[a]) * LINES + r_lo[a]) * 64,
                        r_id[a]);
        if (!err_want.exists(key)) err_want[key] = 0;
        err_want[key]++;
      end
    end
    foreach (err_want[k]) begin
      if (!err_seen.exists(k) || err_seen[k] != err_want[k])
        fail($sformatf("error record %s seen %0d times, expected %0d", k,
                       err_seen.exists(k) ? err_seen[k] : 0, err_want[k]));
    end
    foreach (err_seen[k]) begin
      if (!err_want.exists(k)) fail($sformatf("unexpected error record %s", k));
    end
    finish_test("cold_reads");
  endtask

  // a write parked on a long zero-page fill while many later requests pass, then a read of
  // its lines; intake must keep going unless the fillers reach half the sequence space
  task automatic test_seq_wrap(int fillers, int delay, bit stop);
    string name;
    int last;
    int age_limit;
    int age_floor;
    name = $sformatf("seq_wrap_%0d", fillers);
    reset_env();
    mig_delay = delay;
    age_limit = (1 << (SEQ_W - 1)) - 2;
    age_floor = 6 * (1 << (SEQ_W - 4)) + 1;
    add_page(30, KIND_ZERO, 1'b1);
    add_page(31, KIND_HOT, 1'b1);
    add_req(1'b1, 30, 0, 7);
    for (int i = 0; i < fillers; i++) add_req(1'b0, 31, i % LINES, i % LINES);
    add_req(1'b0, 30, 2, 4);
    last = req_count - 1;
    run(name, 8 * delay + 4 * fillers, 1'b0);
    if (!r_done[last] || r_done_cyc[last] <= r_done_cyc[0])
      fail("read finished before the older write to its lines");
    for (int l = 2; l <= 4; l++) begin
      if (r_result[last][l] != 1) fail($sformatf("read line %0d missed the parked write", l));
    end
    // the fill must outlast most of the fillers for the case to mean anything
    if (r_done_cyc[0] <= r_acc_cyc[(fillers<120)?fillers : 120])
      fail("write finished before the fillers passed it");
    if (!stop && r_acc_cyc[fillers] >= r_done_cyc[0])
      fail("intake stopped behind the parked write");
    if (stop && (fillers <= age_limit + 2 || r_acc_cyc[age_limit+2] <= r_done_cyc[0]))
      fail("intake ran past half the sequence space");
    if (stop && r_acc_cyc[age_floor] >= r_done_cyc[0])
      fail($sformatf("intake stopped before %0d loads behind the parked write", age_floor));
    finish_test(name);
  endtask

  // memory errors on host data collide with stage 3 errors in the log
  task automatic test_host_mem_errors();
    reset_env();
    mem_lat_min = 3;
    mem_lat_max = 6;
    add_page(40, KIND_HOT, 1'b1);
    add_page(41, KIND_HOT, 1'b1);
    add_page(42, KIND_BAD, 1'b1);
    for (int i = 0; i < 300; i++) begin
      int pick;
      int lo;
      int hi;
      pick = int'($urandom % 8);
      lo   = rand_range(0, 40);
      hi   = lo + ((($urandom % 3) == 0) ? rand_range(1, 5) : 0);
      if (pick == 0) begin
        add_req(($urandom % 2) == 1, 42, lo, hi);
      end else begin
        add_req(($urandom % 2) == 1, 40 + pick % 2, lo, hi);
        if (($urandom % 100) < 60) r_err_beat[req_count-1] = rand_range(0, hi - lo);
      end
    end
    run("host_mem_errors", 20000, 1'b0);
    for (int a = 0; a < req_count; a++) begin
      string key;
      err_cause_e cause;
      cause = ERR_NONE;
      if (r_page[a] == 42) cause = ERR_META;
      else if (r_err_beat[a] >= 0) cause = ERR_HOST_MEM;
      if (cause != ERR_NONE) begin
        key = $sformatf("%s %0h %0d", cause.name(), (longint'(r_page[a]) * LINES + r_lo[a]) * 64,
                        r_id[a]);
        if (!err_want.exists(key)) err_want[key] = 0;
        err_want[key]++;
      end
    end
    foreach (err_want[k]) begin
      if (!err_seen.exists(k) || err_seen[k] != err_want[k])
        fail($sformatf(
             "error record %s seen %0d times, expected %0d",
             k,
             err_seen.exists(
                 k
             ) ? err_seen[k] : 0,
             err_want[k]
             ));
    end
    foreach (err_seen[k]) begin
      if (!err_want.exists(k)) fail($sformatf("unexpected error record %s", k));
    end
    if (backlog_cycles == 0) fail("no records collided, the backlog was not exercised");
    finish_test("host_mem_errors");
  endtask

  task automatic setup_random(int seed, int count);
    reset_env();
    void'($urandom(seed));
    ready_pct = 60 + int'($urandom % 40);
    hold_pct = 5;
    retry_pct = 3;
    pin_no_pct = 10;
    evict_pct = 3;
    mem_lat_min = 1;
    mem_lat_max = 40;
    fill_lat = 10;
    policy_pct = 2;
    mig_delay = 20;
    for (int p = 0; p < 4; p++) add_page(100 + p, KIND_HOT, p < 2);
    for (int p = 0; p < 3; p++) add_page(200 + p, KIND_ZERO, p == 0);
    add_page(300, KIND_COLD, 1'b1);
    for (int i = 0; i < count; i++) begin
      int pick;
      int page;
      int lo;
      pick = int'($urandom % 16);
      page = (pick < 9) ? 100 + pick % 4 : (pick < 15) ? 200 + pick % 3 : 300;
      lo   = rand_range(0, 11);
      add_req(($urandom % 100) < 45, page, lo, lo + ((($urandom % 4) == 0) ? rand_range(1, 3) : 0));
    end
  endtask

  task automatic test_random(int seed, int count);
    string name;
    name = $sformatf("random_seed%0d", seed);
    setup_random(seed, count);
    run(name, 60000, 1'b0);
    finish_test(name);
  endtask

  // reset in mid-traffic, then traffic from the first cycle after reset
  task automatic test_reset_mid_traffic();
    int cut_errors;
    setup_random(11, 400);
    run("reset_cut", 300, 1'b1);
    cut_errors = test_errors;
    setup_random(12, 400);
    test_errors = cut_errors;
    run("reset_mid_traffic", 20000, 1'b0);
    finish_test("reset_mid_traffic");
  endtask

  initial begin
    trace  = $test$plusargs("trace");
    passed = 0;
    failed = 0;
    reset_env();
    drive();
    test_same_line();
    test_read_sharing();
    test_two_writes_zero_page();
    test_drain_deadlock();
    test_abort();
    test_fill_error();
    test_cold_and_fatal();
    test_cold_reads();
    test_seq_wrap(120, 300, 1'b0);
    test_seq_wrap(1500, 2500, 1'b0);
    test_seq_wrap((1 << (SEQ_W - 1)) + 250, (1 << (SEQ_W - 1)) + 1000, 1'b1);
    test_host_mem_errors();
    for (int seed = 1; seed <= 4; seed++) test_random(seed, 1500);
    test_reset_mid_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

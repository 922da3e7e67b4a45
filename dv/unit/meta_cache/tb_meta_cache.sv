`timescale 1ns / 1ps

module tb_meta_cache;
  import bic_pkg::*;

  localparam int META_BASE = 'h100;
  localparam int WATCHDOG = 20000;
  localparam int EPOCH_HISTORY = 16;

  typedef struct {
    int          id;
    pipe_op_e    op;
    int          page;
    logic        host_class;
    bit          count;
    meta_entry_t entry;
    bit          refuse;
    longint      issue_cycle;
  } op_t;

  typedef struct {
    longint           due;
    int               ctx;
    logic [DATA_W-1:0] data;
    logic             err;
  } read_t;

  typedef struct {
    longint      due;
    int          ctx;
    int          page;
    meta_entry_t data;
    logic        err;
  } write_t;

  typedef struct {
    longint addr;
    int     ctx;
  } aw_t;

  // design under test
  logic                       clk;
  logic                       rst_n;
  cfg_t                       cfg;
  logic         [EPOCH_W-1:0] epoch;
  logic         [EPOCH_W-1:0] epoch_drive;
  logic                       req_valid;
  mc_req_t                    req;
  meta_entry_t                req_entry;
  logic                       hold;
  logic                       hold_prev = 1'b0;
  logic                       rsp_valid;
  mc_rsp_t                    rsp;
  logic                       s3_pin;
  logic                       fill_valid;
  logic         [ MSHR_W-1:0] fill_mshr;
  logic                       fill_err;
  logic                       retry_wake;
  logic                       rd_req_valid;
  mem_req_t                   rd_req;
  logic                       rd_req_ready;
  logic                       wr_req_valid;
  mem_req_t                   wr_req;
  logic                       wr_req_ready;
  logic                       wd_valid;
  logic         [ DATA_W-1:0] wd_data;
  logic         [ STRB_W-1:0] wd_strb;
  logic                       wd_ready;
  logic                       rd_valid;
  mem_rd_info_t               rd_info;
  logic         [ DATA_W-1:0] rd_data;
  logic                       wr_rsp_valid;
  mem_wr_rsp_t                wr_rsp;
  logic                       init;
  logic                       init_done;
  logic                       flush;
  logic                       flush_done;
  logic                       clean;
  logic                       idle;
  logic                       err_valid;
  err_rec_t                   err;
  logic         [  STATS-1:0] stat;

  bic_meta_cache u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_epoch       (epoch_drive),
      .i_req_valid   (req_valid),
      .i_req         (req),
      .i_req_entry   (req_entry),
      .o_hold        (hold),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .i_s3_pin      (s3_pin),
      .o_fill_valid  (fill_valid),
      .o_fill_mshr   (fill_mshr),
      .o_fill_err    (fill_err),
      .o_retry_wake  (retry_wake),
      .o_rd_req_valid(rd_req_valid),
      .o_rd_req      (rd_req),
      .i_rd_req_ready(rd_req_ready),
      .o_wr_req_valid(wr_req_valid),
      .o_wr_req      (wr_req),
      .i_wr_req_ready(wr_req_ready),
      .o_wd_valid    (wd_valid),
      .o_wd_data     (wd_data),
      .o_wd_strb     (wd_strb),
      .i_wd_ready    (wd_ready),
      .i_rd_valid    (rd_valid),
      .i_rd_info     (rd_info),
      .i_rd_data     (rd_data),
      .i_wr_rsp_valid(wr_rsp_valid),
      .i_wr_rsp      (wr_rsp),
      .i_init        (init),
      .o_init_done   (init_done),
      .i_flush       (flush),
      .o_flush_done  (flush_done),
      .i_clean       (clean),
      .o_idle        (idle),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_stat        (stat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // testbench state
  longint cycle;
  int errors;
  int test_errors;
  int next_id;
  int passed;
  int soak;
  int trace_page;
  int failed;

  // memory model
  meta_entry_t dram[int];
  read_t read_q[$];
  write_t write_q[$];
  aw_t aw_q[$];
  bit read_err_page[int];
  bit write_err_page[int];
  int read_count[int];
  int read_latency_min;
  int read_latency_max;
  int write_latency_min;
  int write_latency_max;
  int ready_percent;
  bit stray_traffic;

  // reference model of the cache contents
  meta_entry_t model[int];
  bit model_dirty[int];
  meta_entry_t model_history[int][$];
  bit model_evicted[int];
  int model_pin[int];
  bit pin_busy[int];
  bit refused_page[int];
  bit flushing;
  bit clean_used;
  int mshr_page[MSHRS];
  bit mshr_live[MSHRS];
  logic [EPOCH_W-1:0] epoch_history[EPOCH_HISTORY];

  // host pipeline model
  op_t ready_q[$];
  op_t inflight_q[$];
  op_t park_mshr[MSHRS][$];
  op_t park_retry[$];
  int issue_percent;
  bit oldest_first;
  bit newer_on_fill;
  bit newer_on_wb;
  int newer_sets[$];
  int newer_tag;
  int newer_serial;
  int s3_pin_percent;
  int pin_refuse_percent;
  longint commit_cycle;
  longint refuse_gap;
  longint last_progress;
  longint prev_issue_cycle;
  int prev_set;
  bit prev_may_pin;

  // counters
  int expect_hit;
  int expect_miss;
  int expect_wb;
  int seen_hit;
  int seen_miss;
  int seen_wb;
  int expect_wb_err;
  int seen_wb_err;
  int count_bad;
  int count_pin_no;
  int count_retry;
  int count_s3_pin;
  int count_pin_refused;
  int count_held_off;

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (test_errors < 12) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int set_of(int page);
    return page % META_SETS;
  endfunction

  // independent entry validation
  function automatic bit entry_bad(meta_entry_t e);
    int units[POOLS] = '{8, 1, 2, 3, 4, 6};
    int class_size[5] = '{512, 1024, 1536, 2048, 3072};
    longint loc;
    longint base;
    longint limit;
    int sum;
    int pool;
    loc = longint'(e.loc);
    if (e.rsvd_hi != 0 || e.rsvd_mid != 0 || e.rsvd_lo != 0) return 1;
    if (e.tier == TIER_BAD) return 1;
    if (int'(e.mig) > 1) return 1;
    if (int'(e.size_class) > 4) return 1;
    if (e.tier == TIER_ZERO) begin
      if (loc != 0 || e.size_class != 0 || e.mig != 0) return 1;
      for (int b = 0; b < 4; b++) if (e.len[b] != 0) return 1;
      return 0;
    end
    if (e.tier == TIER_HOT) begin
      base  = longint'(cfg.pool[0].base);
      limit = longint'(cfg.pool[0].limit);
      if (loc < base || loc + 8 > limit || ((loc - base) % 8) != 0) return 1;
      if (e.size_class != 0) return 1;
      for (int b = 0; b < 4; b++) if (e.len[b] != 0) return 1;
      return 0;
    end
    // a cold page has no migration state of its own
    if (e.mig != MIG_NONE) return 1;
    pool  = int'(e.size_class) + 1;
    base  = longint'(cfg.pool[pool].base);
    limit = longint'(cfg.pool[pool].limit);
    if (loc < base || loc + units[pool] > limit) return 1;
    sum = 0;
    for (int b = 0; b < 4; b++) begin
      if (e.len[b] == 0 || e.len[b] > 1024) return 1;
      sum += int'(e.len[b]);
    end
    return sum > class_size[e.size_class];
  endfunction

  function automatic meta_entry_t valid_entry();
    meta_entry_t e;
    int units[POOLS] = '{8, 1, 2, 3, 4, 6};
    int class_size[5] = '{512, 1024, 1536, 2048, 3072};
    int kind;
    int pool;
    int span;
    int room;
    e = '0;
    e.hot = HOT_W'($urandom);
    e.epoch = EPOCH_W'($urandom);
    kind = $urandom_range(0, 2);
    if (kind == 1) begin
      e.tier = TIER_HOT;
      e.loc = cfg.pool[0].base + PTR_W'(8 * $urandom_range(0, 63));
      e.mig = ($urandom_range(0, 3) == 0) ? MIG_INCOMPRESSIBLE : MIG_NONE;
    end else if (kind == 2) begin
      e.tier = TIER_COLD;
      e.size_class = size_class_e'($urandom_range(0, 4));
      pool = int'(e.size_class) + 1;
      span = int'(cfg.pool[pool].limit) - int'(cfg.pool[pool].base) - units[pool];
      e.loc = cfg.pool[pool].base + PTR_W'($urandom_range(0, span));
      room = class_size[e.size_class];
      for (int b = 0; b < 4; b++) begin
        int most;
        most = room - (3 - b);
        if (most > 1024) most = 1024;
        e.len[b] = BLOCK_LEN_W'($urandom_range(1, (b == 3) ? most : most / 2 + 1));
        room -= int'(e.len[b]);
      end
    end
    return e;
  endfunction

  function automatic meta_entry_t hot_update(meta_entry_t e, logic [EPOCH_W-1:0] now);
    int passed_epochs;
    int value;
    passed_epochs = int'(EPOCH_W'(now - e.epoch));
    value = (passed_epochs >= HOT_W) ? 0 : (int'(e.hot) >> passed_epochs);
    value = (value >= 63) ? 63 : value + 1;
    e.hot = HOT_W'(value);
    e.epoch = now;
    return e;
  endfunction

  function automatic longint line_addr(int page);
    return ((longint'(META_BASE) * 512 + longint'(page) * 16) / 64) * 64;
  endfunction

  function automatic void set_entry(int page, meta_entry_t e);
    dram[page] = e;
    model[page] = e;
    model_dirty[page] = 0;
    model_evicted[page] = 0;
    model_history[page] = {e};
  endfunction

  // a cleaning write-back may carry any value the entry held since the last write-back
  function automatic void model_update(int page, meta_entry_t e);
    model[page] = e;
    model_history[page].push_back(e);
  endfunction

  function automatic int pins_in_set(int set, bit policy_only);
    int count;
    count = 0;
    foreach (model_pin[p]) begin
      if (set_of(p) == set && model_pin[p] != 0 && (!policy_only || model_pin[p] == 1)) count++;
    end
    return count;
  endfunction

  // The first host miss refused for want of a way reserves its set until its page is found, and
  // other pages of the set may not pin meanwhile. Any page refused and not yet found may hold it.
  function automatic bit held_off(int page);
    foreach (refused_page[p]) begin
      if (set_of(p) == set_of(page) && p != page) return 1;
    end
    return 0;
  endfunction

  function automatic void enqueue(pipe_op_e op, int page, logic host_class = 0,
                                  meta_entry_t entry = '0, bit count = 1, bit refuse = 0);
    op_t o;
    o.id = next_id++;
    o.op = op;
    o.page = page;
    o.host_class = host_class;
    o.count = count && (op == OP_HOST_READ || op == OP_HOST_WRITE);
    o.entry = entry;
    o.refuse = refuse;
    o.issue_cycle = 0;
    ready_q.push_back(o);
  endfunction

  // A miss of a new page of another set, queued ahead of every replay. Queued in the cycle
  // that a fill or a write-back B frees a miss register or slot, it reaches stage 2 first.
  function automatic void queue_newer();
    int page;
    page = page_at(newer_sets[newer_serial%newer_sets.size()],
                   newer_tag + newer_serial / newer_sets.size());
    newer_serial++;
    place(page);
    enqueue(OP_HOST_WRITE, page);
    ready_q.push_front(ready_q.pop_back());
  endfunction

  // a woken op goes behind every older ready op when replays are picked oldest first
  function automatic void make_ready(op_t o);
    int at;
    at = ready_q.size();
    if (oldest_first) begin
      for (int i = ready_q.size() - 1; i >= 0 && ready_q[i].id > o.id; i--) at = i;
    end
    ready_q.insert(at, o);
  endfunction

  function automatic bit is_host(pipe_op_e op);
    return op == OP_HOST_READ || op == OP_HOST_WRITE;
  endfunction

  // response checks against the reference model
  function automatic void check_response(op_t o);
    meta_entry_t expected;
    bit window;
    bit answered;
    int set;
    bit bad;
    set = set_of(o.page);
    // in the fatal state the host pipeline answers every host op in stage 3 and parks none
    answered = cfg.fatal && is_host(o.op);
    window = prev_may_pin && (prev_issue_cycle == o.issue_cycle - 1) && (prev_set == set);
    bad = model.exists(o.page) ? entry_bad(model[o.page]) : 0;
    s3_pin = 1'b0;
    last_progress = cycle;
    if (o.page == trace_page) begin
      $display("trace %0d: %s %s entry %h model %h ep %0d", cycle, o.op.name(), rsp.status.name(),
               rsp.entry, model[o.page], epoch_history[(o.issue_cycle+1)%EPOCH_HISTORY]);
    end
    if (!model.exists(o.page)) begin
      fail($sformatf("response for page %0h never placed in memory", o.page));
      return;
    end
    if (is_host(o.op)) begin
      if (rsp.status == MC_HIT || rsp.status == MC_BAD) expect_hit++;
      if (rsp.status == MC_MISS) expect_miss++;
      if (rsp.status == MC_HIT || rsp.status == MC_BAD || answered) refused_page.delete(o.page);
      else if (rsp.status == MC_RETRY) refused_page[o.page] = 1;
    end
    if (model_pin[o.page] != 0 && rsp.status != MC_HIT && rsp.status != MC_PIN_NO) begin
      fail($sformatf("pinned page %0h answered %s", o.page, rsp.status.name()));
    end
    case (rsp.status)
      MC_HIT: begin
        if (bad) fail($sformatf("page %0h with a bad entry answered HIT", o.page));
        if (model_evicted[o.page]) fail($sformatf("hit on page %0h after its write-back", o.page));
        case (o.op)
          OP_HOST_READ, OP_HOST_WRITE: begin
            // a lookup that does not count returns the stored count, and only a write dirties it
            expected = model[o.page];
            if (o.count) begin
              expected = hot_update(model[o.page], epoch_history[(o.issue_cycle+1)%EPOCH_HISTORY]);
            end
            // every write hit clears the incompressible mark
            if (o.op == OP_HOST_WRITE && expected.mig == MIG_INCOMPRESSIBLE) expected.mig = MIG_NONE;
            if (rsp.entry !== expected) begin
              fail($sformatf("page %0h entry %h expected %h", o.page, rsp.entry, expected));
            end
            model_update(o.page, expected);
            if (o.count || o.op == OP_HOST_WRITE) model_dirty[o.page] = 1;
            if (rsp.pin_ok) begin
              if (model_pin[o.page] != 0 || pins_in_set(set, 0) >= HOST_PIN_MAX) begin
                fail($sformatf("pin_ok on page %0h beyond the limits", o.page));
              end
            end else if (model_pin[o.page] == 0 && pins_in_set(set, 0) < HOST_PIN_MAX && !window) begin
              if (held_off(o.page)) count_held_off++;
              else fail($sformatf("pin_ok refused on page %0h within the limits", o.page));
            end
            if (rsp.pinned != (model_pin[o.page] != 0)) begin
              fail($sformatf("pinned flag wrong on page %0h", o.page));
            end
            if (rsp.pin_ok && o.op == OP_HOST_WRITE && $urandom_range(0, 99) < s3_pin_percent) begin
              s3_pin = 1'b1;
              model_pin[o.page] = 2;
              count_s3_pin++;
            end
          end
          OP_MIG_LOOKUP: begin
            if (rsp.entry !== model[o.page]) fail($sformatf("lookup of %0h wrong entry", o.page));
          end
          OP_MIG_PIN: begin
            if (rsp.entry !== model[o.page]) fail($sformatf("pin of %0h wrong entry", o.page));
            if (model_pin[o.page] != 0 || pins_in_set(set, 0) >= HOST_PIN_MAX ||
                (!o.host_class && pins_in_set(set, 1) >= POLICY_PIN_MAX)) begin
              fail($sformatf("pin of %0h granted beyond the limits", o.page));
            end
            if (!rsp.pinned) fail("pin granted without pinned flag");
            // stage 3 turns the pin away when a live slot still holds the page
            if (o.refuse || $urandom_range(0, 99) < pin_refuse_percent) begin
              count_pin_refused++;
              refuse_gap = o.issue_cycle - commit_cycle;
            end else begin
              s3_pin = 1'b1;
              model_pin[o.page] = o.host_class ? 2 : 1;
            end
          end
          OP_MIG_WRITE: begin
            if (model_pin[o.page] == 0) fail($sformatf("commit of unpinned page %0h", o.page));
            expected = o.entry;
            expected.hot = model[o.page].hot;
            expected.epoch = model[o.page].epoch;
            if (rsp.entry !== expected) fail($sformatf("commit of %0h wrong entry", o.page));
            model_update(o.page, expected);
            model_dirty[o.page] = 1;
            model_pin[o.page] = 0;
            pin_busy[o.page] = 0;
            commit_cycle = o.issue_cycle;
          end
          OP_MIG_UNPIN: begin
            if (model_pin[o.page] == 0) fail($sformatf("unpin of unpinned page %0h", o.page));
            model_pin[o.page] = 0;
            pin_busy[o.page] = 0;
          end
          default: fail("unknown op");
        endcase
      end
      MC_BAD: begin
        count_bad++;
        if (!bad) fail($sformatf("page %0h with a valid entry answered BAD", o.page));
        if (o.op == OP_MIG_WRITE || o.op == OP_MIG_UNPIN) fail("commit answered BAD");
      end
      MC_MISS: begin
        if (o.op == OP_MIG_WRITE || o.op == OP_MIG_UNPIN) fail("commit answered MISS");
        for (int m = 0; m < MSHRS; m++) begin
          if (mshr_live[m] && mshr_page[m] == o.page && m != int'(rsp.mshr)) begin
            fail($sformatf("page %0h in two miss registers", o.page));
          end
        end
        if (mshr_live[rsp.mshr] && mshr_page[rsp.mshr] != o.page) begin
          fail($sformatf("miss register %0d named for pages %0h and %0h", rsp.mshr,
                         mshr_page[rsp.mshr], o.page));
        end
        mshr_live[rsp.mshr] = 1;
        mshr_page[rsp.mshr] = o.page;
        if (!answered) park_mshr[rsp.mshr].push_back(o);
      end
      MC_RETRY: begin
        count_retry++;
        if (o.op == OP_MIG_WRITE || o.op == OP_MIG_UNPIN) fail("commit answered RETRY");
        if (!answered) park_retry.push_back(o);
      end
      MC_PIN_NO: begin
        count_pin_no++;
        if (o.op != OP_MIG_PIN) begin
          fail($sformatf("op %s on %0h answered PIN_NO", o.op.name(), o.page));
        end else if (model_pin[o.page] == 0 && pins_in_set(set, 0) < HOST_PIN_MAX &&
                     (o.host_class || pins_in_set(set, 1) < POLICY_PIN_MAX) && !window) begin
          if (held_off(o.page)) count_held_off++;
          else fail($sformatf("pin of %0h refused within the limits", o.page));
        end
      end
      default: fail("unknown status");
    endcase
    prev_issue_cycle = o.issue_cycle;
    prev_set = set;
    prev_may_pin = ((is_host(o.op) && rsp.pin_ok) || o.op == OP_MIG_PIN) && rsp.status == MC_HIT &&
        !s3_pin;
  endfunction

  function automatic void check_fill();
    int page;
    if (!mshr_live[fill_mshr]) begin
      fail($sformatf("fill of miss register %0d that no miss named", fill_mshr));
      return;
    end
    page = mshr_page[fill_mshr];
    mshr_live[fill_mshr] = 0;
    if (page == trace_page) $display("trace %0d: fill err %0d", cycle, fill_err);
    last_progress = cycle;
    if (fill_err) begin
      if (!(err_valid && err.cause == ERR_META_FILL && err.addr == {PAGE_W'(page), 12'h000})) begin
        fail($sformatf("fill error of %0h not logged", page));
      end
    end else begin
      model_evicted[page] = 0;
      if (entry_bad(model[page])) begin
        if (!(err_valid && err.cause == ERR_META && err.addr == {PAGE_W'(page), 12'h000})) begin
          fail($sformatf("bad entry of %0h not logged", page));
        end
      end else if (err_valid && err.cause != ERR_FATAL_WB) begin
        fail("error logged for a good fill");
      end
    end
    while (park_mshr[fill_mshr].size() != 0) make_ready(park_mshr[fill_mshr].pop_front());
    if (newer_on_fill) queue_newer();
  endfunction

  // memory model of the metadata region
  function automatic void memory_cycle();
    int pick;
    rd_req_ready = ($urandom_range(0, 99) < ready_percent);
    wr_req_ready = ($urandom_range(0, 99) < ready_percent);
    wd_ready = ($urandom_range(0, 99) < ready_percent);

    if (rd_req_valid && rd_req_ready) begin
      read_t r;
      int m;
      int page;
      m = int'(rd_req.ctx);
      page = mshr_page[m];
      if (m >= MSHRS || !mshr_live[m]) fail($sformatf("read for idle miss register %0d", m));
      if (longint'(rd_req.addr) != line_addr(page) || rd_req.len != 0 || rd_req.cls != CLS_HOST) begin
        fail($sformatf("read request %h for page %0h malformed", rd_req.addr, page));
      end
      foreach (write_q[i]) begin
        if (write_q[i].page == page) fail($sformatf("fill of %0h read before write-back B", page));
      end
      read_count[page] = read_count.exists(page) ? read_count[page] + 1 : 1;
      if (page == trace_page) $display("trace %0d: read %h", cycle, dram[page]);
      r.due = cycle + $urandom_range(read_latency_min, read_latency_max);
      r.ctx = m;
      for (int k = 0; k < ENTRIES_PER_LINE; k++) begin
        int neighbour;
        neighbour = (page & ~3) + k;
        r.data[ENTRY_W*k+:ENTRY_W] = dram.exists(neighbour) ? dram[neighbour] : {4{$urandom}};
      end
      r.err = read_err_page.exists(page);
      if (r.err) begin
        read_err_page.delete(page);
        r.data = {16{$urandom}};
      end
      read_q.push_back(r);
    end

    rd_valid = 1'b0;
    rd_info = '0;
    rd_data = '0;
    pick = -1;
    foreach (read_q[i]) begin
      if (read_q[i].due <= cycle && (pick < 0 || read_q[i].due < read_q[pick].due)) pick = i;
    end
    if (pick >= 0) begin
      rd_valid = 1'b1;
      rd_info.src = SRC_W'(RD_SRC_META);
      rd_info.ctx = CTX_W'(read_q[pick].ctx);
      rd_info.last = 1'b1;
      rd_info.err = read_q[pick].err;
      rd_data = read_q[pick].data;
      read_q.delete(pick);
    end else if (stray_traffic && $urandom_range(0, 9) == 0) begin
      rd_valid = 1'b1;
      rd_info.src = SRC_W'(RD_SRC_HOST);
      rd_info.ctx = CTX_W'($urandom);
      rd_info.last = 1'b1;
      rd_data = {16{$urandom}};
    end

    if (wr_req_valid && wr_req_ready) begin
      aw_t a;
      a.addr = longint'(wr_req.addr);
      a.ctx = int'(wr_req.ctx);
      if (wr_req.len != 0 || wr_req.cls != CLS_HOST) fail("write-back request malformed");
      aw_q.push_back(a);
      expect_wb++;
    end

    if (wd_valid && wd_ready) begin
      aw_t a;
      write_t w;
      int part;
      int page;
      if (aw_q.size() == 0) begin
        fail("write data before its request");
      end else begin
        a = aw_q.pop_front();
        part = -1;
        for (int k = 0; k < ENTRIES_PER_LINE; k++) begin
          if (wd_strb == (STRB_W'(16'hffff) << (16 * k))) part = k;
        end
        if (part < 0) begin
          fail($sformatf("write-back strobe %h", wd_strb));
        end else begin
          page = int'((a.addr + 16 * part - longint'(META_BASE) * 512) / 16);
          w.data = wd_data[ENTRY_W*part+:ENTRY_W];
          if (page == trace_page) $display("trace %0d: write-back %h", cycle, w.data);
          if (!model.exists(page)) begin
            fail($sformatf("write-back of unknown page %0h", page));
          end else begin
            foreach (write_q[i]) begin
              if (write_q[i].page == page) fail($sformatf("second write-back of %0h before the B", page));
            end
            if (clean || clean_used) begin
              int found;
              found = -1;
              foreach (model_history[page][i]) begin
                if (model_history[page][i] === w.data) found = i;
              end
              if (found < 0) begin
                fail($sformatf("cleaning write-back of %0h holds %h, never a value of the entry", page, w.data));
              end else begin
                model_history[page] = model_history[page][found:$];
              end
              if (!model_dirty[page] && w.data !== model[page]) begin
                fail($sformatf("write-back of clean page %0h", page));
              end
              model_dirty[page] = (w.data !== model[page]);
            end else begin
              if (!model_dirty[page]) fail($sformatf("write-back of clean page %0h", page));
              if (w.data !== model[page]) begin
                fail($sformatf("write-back of %0h holds %h expected %h", page, w.data, model[page]));
              end
              model_dirty[page] = 0;
              model_history[page] = {model[page]};
              if (!flushing) model_evicted[page] = 1;
            end
          end
          w.due = cycle + $urandom_range(write_latency_min, write_latency_max);
          w.ctx = a.ctx;
          w.page = page;
          w.err = write_err_page.exists(page);
          if (w.err) begin
            write_err_page.delete(page);
            expect_wb_err++;
          end
          write_q.push_back(w);
        end
      end
    end

    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    pick = -1;
    foreach (write_q[i]) begin
      if (write_q[i].due <= cycle && (pick < 0 || write_q[i].due < write_q[pick].due)) pick = i;
    end
    if (pick >= 0) begin
      wr_rsp_valid = 1'b1;
      wr_rsp.src = SRC_W'(WR_SRC_META);
      wr_rsp.ctx = CTX_W'(write_q[pick].ctx);
      wr_rsp.err = write_q[pick].err;
      // a failed write still lands, so the model stays comparable after the error
      dram[write_q[pick].page] = write_q[pick].data;
      write_q.delete(pick);
      if (newer_on_wb) queue_newer();
    end else if (stray_traffic && $urandom_range(0, 9) == 0) begin
      wr_rsp_valid = 1'b1;
      wr_rsp.src = SRC_W'(WR_SRC_HOST);
      wr_rsp.ctx = CTX_W'($urandom);
      wr_rsp.err = 1'b1;
    end
  endfunction

  // Checks and drives run once per cycle just before the falling edge, in one process, because
  // the store's RAMs take the request on that edge. Test sequences act a quarter period after
  // the rising edge, so the two never meet in one time step.
  always @(posedge clk) begin
    #0.9;
    cycle++;
    cycle_body();
    #0.2;
    sample_stats();
  end

  task automatic step();
    @(posedge clk);
    #0.5;
  endtask

  // the write-back statistic follows the ready driven in this cycle
  task automatic sample_stats();
    if (!rst_n) return;
    if (stat[STAT_META_HIT]) seen_hit++;
    if (stat[STAT_META_MISS]) seen_miss++;
    if (stat[STAT_META_WB]) seen_wb++;
  endtask

  task automatic cycle_body();
    if (!rst_n) begin
      hold_prev = 1'b0;
      return;
    end

    s3_pin = 1'b0;
    if (inflight_q.size() != 0 && inflight_q[0].issue_cycle == cycle - 2) begin
      op_t o;
      o = inflight_q.pop_front();
      if (!rsp_valid) fail("response missing two cycles after the request");
      else check_response(o);
    end else if (rsp_valid) begin
      fail("response without a request");
    end

    if (fill_valid) check_fill();
    if (err_valid && err.cause == ERR_FATAL_WB) seen_wb_err++;
    if (err_valid && !fill_valid) begin
      if (err.cause != ERR_FATAL_WB) fail($sformatf("unexpected error cause %s", err.cause.name()));
    end
    if (retry_wake) begin
      while (park_retry.size() != 0) make_ready(park_retry.pop_front());
    end
    if (clean) clean_used = 1;
    memory_cycle();

    req_valid = 1'b0;
    req = '0;
    req_entry = valid_entry();
    // the cache asks for its bubble one cycle ahead, as the pipeline loads stage 1
    if (!hold_prev && ready_q.size() != 0 && $urandom_range(0, 99) < issue_percent) begin
      op_t o;
      o = ready_q.pop_front();
      o.issue_cycle = cycle;
      req_valid = 1'b1;
      req.op = o.op;
      req.page = PAGE_W'(o.page);
      req.host_class = o.host_class;
      req.count = o.count;
      req_entry = o.entry;
      inflight_q.push_back(o);
    end
    epoch_drive = epoch;
    epoch_history[cycle%EPOCH_HISTORY] = epoch;
    hold_prev = hold;
  endtask

  function automatic int outstanding();
    int count;
    count = ready_q.size() + inflight_q.size() + park_retry.size();
    for (int m = 0; m < MSHRS; m++) count += park_mshr[m].size();
    return count;
  endfunction

  task automatic drain(string name);
    last_progress = cycle;
    while (outstanding() != 0 || !idle || read_q.size() != 0 || write_q.size() != 0) begin
      step();
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("%s: watchdog, %0d ops outstanding, idle %0d", name, outstanding(), idle));
        return;
      end
      if (outstanding() == 0) last_progress = cycle;
    end
  endtask

  task automatic do_flush();
    longint start;
    drain("before flush");
    flushing = 1;
    flush = 1'b1;
    step();
    flush = 1'b0;
    start = cycle;
    while (!flush_done) begin
      step();
      if (cycle - start > 4 * WATCHDOG) begin
        fail("flush never finished");
        break;
      end
    end
    if (write_q.size() != 0 || aw_q.size() != 0) fail("flush done before the last B");
    flushing = 0;
    if (!clean) clean_used = 0;
    foreach (model[p]) begin
      if (model_dirty[p]) fail($sformatf("page %0h still dirty after flush", p));
      if (dram[p] !== model[p]) fail($sformatf("page %0h: memory %h model %h", p, dram[p], model[p]));
    end
  endtask

  task automatic do_init();
    drain("before init");
    init = 1'b1;
    step();
    init = 1'b0;
    clean_used = 0;
    if (!init_done) fail("init done missing");
    foreach (model[p]) begin
      model[p] = dram[p];
      model_dirty[p] = 0;
      model_history[p] = {dram[p]};
      model_evicted[p] = 0;
      model_pin[p] = 0;
    end
    for (int m = 0; m < MSHRS; m++) mshr_live[m] = 0;
    refused_page.delete();
  endtask

  task automatic unpin_all();
    foreach (model_pin[p]) begin
      if (model_pin[p] != 0 && !pin_busy[p]) begin
        pin_busy[p] = 1;
        enqueue(OP_MIG_UNPIN, p);
      end
    end
    drain("unpin");
  endtask

  task automatic apply_reset(int first_page);
    rst_n = 1'b0;
    req_valid = 1'b0;
    s3_pin = 1'b0;
    init = 1'b0;
    flush = 1'b0;
    clean = 1'b0;
    rd_valid = 1'b0;
    wr_rsp_valid = 1'b0;
    rd_req_ready = 1'b0;
    wr_req_ready = 1'b0;
    wd_ready = 1'b0;
    repeat (4) step();
    read_q.delete();
    write_q.delete();
    aw_q.delete();
    ready_q.delete();
    inflight_q.delete();
    park_retry.delete();
    refused_page.delete();
    for (int m = 0; m < MSHRS; m++) begin
      park_mshr[m].delete();
      mshr_live[m] = 0;
    end
    foreach (model[p]) begin
      model[p] = dram[p];
      model_dirty[p] = 0;
      model_history[p] = {dram[p]};
      model_evicted[p] = 0;
      model_pin[p] = 0;
      pin_busy[p] = 0;
    end
    // the op is driven at the next falling edge and taken at the first edge out of reset
    rst_n = 1'b1;
    if (first_page >= 0) begin
      int keep;
      keep = issue_percent;
      issue_percent = 100;
      enqueue(OP_HOST_WRITE, first_page);
      step();
      if (ready_q.size() != 0 || inflight_q.size() != 1 || inflight_q[0].issue_cycle != cycle) begin
        fail("no op in the first cycle after reset");
      end
      issue_percent = keep;
    end
  endtask

  function automatic void defaults();
    read_latency_min = 2;
    read_latency_max = 30;
    write_latency_min = 1;
    write_latency_max = 40;
    ready_percent = 80;
    issue_percent = 90;
    s3_pin_percent = 0;
    pin_refuse_percent = 0;
    stray_traffic = 1;
    oldest_first = 0;
    newer_on_fill = 0;
    newer_on_wb = 0;
  endfunction

  function automatic int page_at(int set, int tag);
    return tag * META_SETS + set;
  endfunction

  function automatic void place(int page, bit bad = 0);
    meta_entry_t e;
    e = valid_entry();
    if (bad) begin
      e.rsvd_mid = 5'd1;
    end
    set_entry(page, e);
    model_pin[page] = 0;
    pin_busy[page] = 0;
  endfunction

  task automatic begin_test(string name, output int start_errors);
    $display("test %s", name);
    start_errors = errors;
    test_errors = 0;
    defaults();
  endtask

  task automatic end_test(string name, int start_errors);
    drain(name);
    if (seen_hit != expect_hit || seen_miss != expect_miss || seen_wb != expect_wb) begin
      fail($sformatf("statistics hit %0d/%0d miss %0d/%0d wb %0d/%0d", seen_hit, expect_hit,
                     seen_miss, expect_miss, seen_wb, expect_wb));
    end
    if (seen_wb_err != expect_wb_err) begin
      fail($sformatf("write-back errors %0d expected %0d", seen_wb_err, expect_wb_err));
    end
    if (errors == start_errors) begin
      passed++;
      $display("  pass %s", name);
    end else begin
      failed++;
      $display("  FAIL %s (%0d errors)", name, errors - start_errors);
    end
  endtask

  // directed tests
  task automatic test_hit_miss();
    int start;
    int page;
    begin_test("hit_miss", start);
    page = page_at(5, 3);
    place(page);
    read_count.delete();
    enqueue(OP_HOST_READ, page);
    drain("hit_miss first");
    enqueue(OP_HOST_WRITE, page);
    enqueue(OP_MIG_LOOKUP, page);
    enqueue(OP_HOST_READ, page);
    drain("hit_miss second");
    if (read_count[page] != 1) fail($sformatf("page read %0d times", read_count[page]));
    end_test("hit_miss", start);
  endtask

  task automatic test_merge();
    int start;
    int page;
    int other;
    begin_test("merge", start);
    page = page_at(9, 1);
    other = page_at(10, 1);
    place(page);
    place(other);
    read_count.delete();
    issue_percent = 100;
    read_latency_max = 60;
    for (int i = 0; i < 24; i++) begin
      enqueue((i % 2) ? OP_HOST_WRITE : OP_HOST_READ, page);
      if (i % 5 == 0) enqueue(OP_HOST_READ, other);
    end
    drain("merge");
    if (read_count[page] != 1 || read_count[other] != 1) begin
      fail($sformatf("reads %0d and %0d, expected one each", read_count[page], read_count[other]));
    end
    end_test("merge", start);
  endtask

  task automatic test_evict_refill();
    int start;
    int pages[6];
    begin_test("evict_refill", start);
    write_latency_max = 300;
    for (int t = 0; t < 6; t++) begin
      pages[t] = page_at(33, t + 1);
      place(pages[t]);
    end
    for (int t = 0; t < 4; t++) enqueue(OP_HOST_WRITE, pages[t]);
    drain("evict fill");
    for (int round = 0; round < 6; round++) begin
      for (int t = 0; t < 6; t++) enqueue(OP_HOST_WRITE, pages[(t+round)%6]);
    end
    drain("evict refill");
    if (expect_wb == 0) fail("no write-back happened");
    end_test("evict_refill", start);
  endtask

  task automatic test_pin_limits();
    int start;
    int pages[10];
    meta_entry_t e;
    begin_test("pin_limits", start);
    for (int t = 0; t < 10; t++) begin
      pages[t] = page_at(44, t + 2);
      place(pages[t]);
    end
    for (int t = 0; t < 4; t++) enqueue(OP_HOST_READ, pages[t]);
    drain("pin warm");
    enqueue(OP_MIG_PIN, pages[0]);
    enqueue(OP_MIG_PIN, pages[1]);
    drain("pin two");
    enqueue(OP_MIG_PIN, pages[2]);
    drain("pin third policy");
    if (model_pin[pages[2]] != 0) fail("third policy pin granted");
    enqueue(OP_MIG_PIN, pages[2], 1);
    drain("pin host");
    if (model_pin[pages[2]] != 2) fail("host pin refused");
    enqueue(OP_MIG_PIN, pages[3], 1);
    drain("pin fourth");
    if (model_pin[pages[3]] != 0) fail("fourth pin granted");
    // pressure on the one free way
    for (int round = 0; round < 5; round++) begin
      for (int t = 3; t < 10; t++) enqueue((t % 2) ? OP_HOST_WRITE : OP_HOST_READ, pages[t]);
      for (int t = 0; t < 3; t++) enqueue(OP_HOST_WRITE, pages[t]);
    end
    drain("pin pressure");
    e = valid_entry();
    pin_busy[pages[0]] = 1;
    enqueue(OP_MIG_WRITE, pages[0], 0, e);
    drain("pin commit");
    unpin_all();
    // host pins through stage 3
    s3_pin_percent = 100;
    for (int t = 0; t < 10; t++) enqueue(OP_HOST_WRITE, pages[t]);
    drain("s3 pin");
    if (pins_in_set(44, 0) != HOST_PIN_MAX) fail("stage 3 pins did not reach the limit");
    unpin_all();
    end_test("pin_limits", start);
  endtask

  // A pin of a page whose commit is one cycle ahead is turned away in stage 3, and must leave
  // no pin behind for the host write that follows.
  task automatic test_pin_refused();
    int start;
    int page;
    begin_test("pin_refused", start);
    page = page_at(88, 3);
    place(page);
    enqueue(OP_HOST_READ, page);
    drain("refused pin, fill");
    enqueue(OP_MIG_PIN, page);
    drain("refused pin, first pin");
    if (model_pin[page] == 0) fail("first pin not granted");
    issue_percent = 100;
    pin_busy[page] = 1;
    refuse_gap = -1;
    enqueue(OP_MIG_WRITE, page, 0, valid_entry());
    enqueue(OP_MIG_PIN, page, 0, '0, 1, 1);
    drain("refused pin behind the commit");
    if (refuse_gap != 1) fail($sformatf("pin issued %0d cycles after the commit, not 1", refuse_gap));
    enqueue(OP_HOST_WRITE, page);
    drain("refused pin, host write");
    enqueue(OP_MIG_PIN, page);
    drain("refused pin, next pin");
    if (model_pin[page] == 0) fail("pin refused after the turned-away pin");
    unpin_all();
    end_test("pin_refused", start);
  endtask

  task automatic test_write_flush();
    int start;
    int page;
    meta_entry_t e;
    begin_test("mig_write_flush", start);
    page = page_at(77, 5);
    place(page);
    enqueue(OP_MIG_PIN, page);
    drain("mw pin");
    enqueue(OP_MIG_PIN, page);
    drain("mw pin");
    if (model_pin[page] == 0) fail("pin not granted");
    e = valid_entry();
    pin_busy[page] = 1;
    enqueue(OP_MIG_WRITE, page, 0, e);
    drain("mw write");
    do_flush();
    if (dram[page].loc !== e.loc || dram[page].tier !== e.tier) fail("memory lacks the new entry");
    end_test("mig_write_flush", start);
  endtask

  task automatic test_init();
    int start;
    int pages[8];
    begin_test("init", start);
    for (int t = 0; t < 8; t++) begin
      pages[t] = page_at(120 + t, 7);
      place(pages[t]);
      enqueue(OP_HOST_WRITE, pages[t]);
    end
    drain("init warm");
    do_init();
    for (int t = 0; t < 8; t++) begin
      place(pages[t]);
      enqueue(OP_HOST_READ, pages[t]);
    end
    drain("init after");
    end_test("init", start);
  endtask

  task automatic test_hotness();
    int start;
    int page;
    meta_entry_t e;
    begin_test("hotness", start);
    page = page_at(200, 9);
    e = '0;
    e.hot = 6'd40;
    e.epoch = 8'd3;
    epoch = 8'd3;
    set_entry(page, e);
    model_pin[page] = 0;
    enqueue(OP_HOST_READ, page);
    drain("hot first");
    if (model[page].hot != 6'd41) fail("first access count");
    epoch = 8'd5;
    enqueue(OP_HOST_READ, page);
    drain("hot decay");
    if (model[page].hot != 6'd11) fail("decay over two epochs");
    for (int i = 0; i < 70; i++) enqueue(OP_HOST_WRITE, page);
    drain("hot saturate");
    if (model[page].hot != 6'd63) fail("count does not saturate");
    epoch = 8'd12;
    enqueue(OP_HOST_READ, page);
    drain("hot long");
    if (model[page].hot != 6'd1) fail("decay past six epochs");
    epoch = 8'd2;
    enqueue(OP_HOST_READ, page);
    drain("hot wrap");
    do_flush();
    end_test("hotness", start);
  endtask

  // count clear: a hit returns the stored count and neither updates nor dirties the entry
  task automatic test_no_count();
    int start;
    int page;
    int wb_before;
    meta_entry_t e;
    begin_test("no_count", start);
    do_flush();
    page = page_at(210, 4);
    e = '0;
    e.hot = 6'd40;
    e.epoch = 16'd100;
    epoch = 16'd102;
    set_entry(page, e);
    model_pin[page] = 0;
    enqueue(OP_HOST_READ, page, 0, '0, 0);
    enqueue(OP_HOST_READ, page, 0, '0, 0);
    drain("no count");
    if (model[page].hot != 6'd40 || model[page].epoch != 16'd100) fail("count or stamp changed");
    wb_before = expect_wb;
    do_flush();
    if (expect_wb != wb_before) fail("a read that does not count dirtied the entry");

    // a write that does not count dirties the entry for its written flag only
    enqueue(OP_HOST_WRITE, page, 0, '0, 0);
    drain("no count write");
    if (model[page].hot != 6'd40 || model[page].epoch != 16'd100) fail("count or stamp changed by a write");
    do_flush();
    enqueue(OP_HOST_READ, page);
    drain("count after");
    if (model[page].hot != 6'd11 || model[page].epoch != 16'd102) fail("stamp moved by a lookup that does not count");
    do_flush();
    end_test("no_count", start);
  endtask

  // a host write clears the incompressible mark, and a commit sets it again
  task automatic test_incompressible();
    int start;
    int page;
    meta_entry_t e;
    begin_test("incompressible", start);
    page = page_at(230, 6);
    e = '0;
    e.tier = TIER_HOT;
    e.mig = MIG_INCOMPRESSIBLE;
    e.loc = cfg.pool[0].base + PTR_W'(8 * 5);
    set_entry(page, e);
    model_pin[page] = 0;
    pin_busy[page] = 0;
    enqueue(OP_HOST_READ, page);
    drain("incompressible read");
    if (model[page].mig != MIG_INCOMPRESSIBLE) fail("a read cleared the mark");
    enqueue(OP_HOST_WRITE, page);
    enqueue(OP_MIG_LOOKUP, page);
    drain("incompressible write");
    do_flush();
    if (dram[page].mig != MIG_NONE) fail("a write left the mark in memory");
    enqueue(OP_MIG_PIN, page);
    drain("incompressible pin");
    if (model_pin[page] == 0) fail("pin not granted");
    pin_busy[page] = 1;
    enqueue(OP_MIG_WRITE, page, 0, e);
    enqueue(OP_HOST_READ, page);
    drain("incompressible commit");
    if (model[page].mig != MIG_INCOMPRESSIBLE) fail("the commit did not set the mark");
    do_flush();
    if (dram[page].mig != MIG_INCOMPRESSIBLE) fail("the mark of the commit is not in memory");
    enqueue(OP_HOST_WRITE, page);
    drain("incompressible second write");
    do_flush();
    if (dram[page].mig != MIG_NONE) fail("a write after the commit left the mark");
    end_test("incompressible", start);
  endtask

  // the cleaning walk writes dirty entries back in free cycles and keeps them cached
  task automatic test_clean();
    int start;
    int pages[12];
    int wb_before;
    begin_test("clean", start);
    do_flush();
    for (int t = 0; t < 12; t++) begin
      pages[t] = page_at(20 + 37 * t, 13);
      place(pages[t]);
      enqueue(OP_HOST_WRITE, pages[t]);
    end
    drain("clean warm");
    read_count.delete();
    wb_before = expect_wb;
    clean = 1'b1;
    repeat (3 * META_SETS) step();
    drain("clean walk");
    clean = 1'b0;
    if (expect_wb - wb_before != 12) fail($sformatf("%0d write-backs for 12 dirty entries", expect_wb - wb_before));
    foreach (pages[t]) begin
      if (model_dirty[pages[t]]) fail($sformatf("page %0h still dirty after the walk", pages[t]));
      if (dram[pages[t]] !== model[pages[t]]) fail($sformatf("page %0h not written back", pages[t]));
    end

    // the entries stay cached, and a write in the walk dirties them again
    clean = 1'b1;
    for (int round = 0; round < 4; round++) begin
      foreach (pages[t]) enqueue((t + round) % 2 ? OP_HOST_WRITE : OP_HOST_READ, pages[t]);
      repeat (40) step();
    end
    drain("clean traffic");
    clean = 1'b0;
    foreach (pages[t]) begin
      if (read_count.exists(pages[t])) fail($sformatf("page %0h was filled again after the walk", pages[t]));
    end
    do_flush();
    end_test("clean", start);
  endtask

  // idle times around the old 8-bit wrap and at the end of the 16-bit stamp
  task automatic test_epoch_wrap();
    int start;
    int idle[6] = '{255, 256, 257, 65535, 65536, 5};
    int stamp[6] = '{16'h0010, 16'h00F0, 16'h0001, 16'h8000, 16'h1234, 16'hFFFE};
    int expect_hot[6] = '{1, 1, 1, 1, 41, 2};
    int page;
    meta_entry_t e;
    begin_test("epoch_wrap", start);
    foreach (idle[i]) begin
      page = page_at(220 + i, 3);
      e = '0;
      e.hot = 6'd40;
      e.epoch = EPOCH_W'(stamp[i]);
      epoch = EPOCH_W'(stamp[i] + idle[i]);
      set_entry(page, e);
      model_pin[page] = 0;
      enqueue(OP_HOST_READ, page);
      drain("epoch wrap");
      if (int'(model[page].hot) != expect_hot[i] || model[page].epoch != epoch) begin
        fail($sformatf("idle of %0d epochs: count %0d stamp %h, expected %0d", idle[i],
                       model[page].hot, model[page].epoch, expect_hot[i]));
      end
    end
    do_flush();
    end_test("epoch_wrap", start);
  endtask

  task automatic test_fill_error();
    int start;
    int page;
    begin_test("fill_error", start);
    page = page_at(300, 2);
    place(page);
    read_err_page[page] = 1;
    read_count.delete();
    for (int i = 0; i < 4; i++) enqueue(OP_HOST_READ, page);
    drain("fill error");
    if (read_count[page] != 2) fail($sformatf("page read %0d times, expected 2", read_count[page]));
    end_test("fill_error", start);
  endtask

  task automatic test_validation();
    int start;
    int page;
    int tag;
    meta_entry_t cases[$];
    bit expect_bad[$];
    meta_entry_t e;
    begin_test("validation", start);
    // bad entries, one rule each
    e = '0; e.tier = TIER_BAD; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.mig = MIG_BAD2; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.mig = MIG_INCOMPRESSIBLE; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.rsvd_hi = 22'h1; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.rsvd_lo = 1'b1; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.loc = 27'h1; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.len[2] = 11'd1; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.size_class = CLASS_1K; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.hot = 6'd9; e.epoch = 8'd200; cases.push_back(e); expect_bad.push_back(0);
    e = '0; e.tier = TIER_HOT; e.loc = cfg.pool[0].base; cases.push_back(e); expect_bad.push_back(0);
    e = '0; e.tier = TIER_HOT; e.loc = cfg.pool[0].base + 4; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.tier = TIER_HOT; e.loc = cfg.pool[0].base - 8; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.tier = TIER_HOT; e.loc = PTR_W'(cfg.pool[0].limit - 8); cases.push_back(e); expect_bad.push_back(0);
    e = '0; e.tier = TIER_HOT; e.loc = PTR_W'(cfg.pool[0].limit); cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.tier = TIER_HOT; e.loc = cfg.pool[0].base; e.mig = MIG_INCOMPRESSIBLE; cases.push_back(e); expect_bad.push_back(0);
    e = '0; e.tier = TIER_HOT; e.loc = cfg.pool[0].base; e.len[0] = 11'd5; cases.push_back(e); expect_bad.push_back(1);
    e = '0; e.tier = TIER_HOT; e.loc = cfg.pool[0].base; e.size_class = CLASS_2K; cases.push_back(e); expect_bad.push_back(1);
    for (int c = 0; c < 5; c++) begin
      int size;
      int units;
      size = (c == 4) ? 3072 : 512 * (c + 1);
      units = (c == 4) ? 6 : c + 1;
      e = '0; e.tier = TIER_COLD; e.size_class = size_class_e'(c);
      e.loc = PTR_W'(cfg.pool[c+1].limit - units);
      e.len[0] = 11'(size / 4); e.len[1] = 11'(size / 4); e.len[2] = 11'(size / 4);
      e.len[3] = 11'(size - 3 * (size / 4));
      if (c == 3) begin
        e.len[0] = 11'd1024; e.len[1] = 11'd1022; e.len[2] = 11'd1; e.len[3] = 11'd1;
      end
      cases.push_back(e); expect_bad.push_back(0);
      e.len[3] = e.len[3] + 1; cases.push_back(e); expect_bad.push_back(1);
      e.len[3] = e.len[3] - 1;
      e.loc = e.loc + 1; cases.push_back(e); expect_bad.push_back(1);
      e.loc = cfg.pool[c+1].base - 1; cases.push_back(e); expect_bad.push_back(1);
      e.loc = cfg.pool[c+1].base; e.len[1] = 11'd0; cases.push_back(e); expect_bad.push_back(1);
    end
    e = '0; e.tier = TIER_COLD; e.size_class = CLASS_3K; e.loc = cfg.pool[5].base;
    e.len = '{11'd1025, 11'd1, 11'd1, 11'd1}; cases.push_back(e); expect_bad.push_back(1);
    e.size_class = size_class_e'(5); cases.push_back(e); expect_bad.push_back(1);
    e.size_class = CLASS_1K5; e.len = '{11'd1, 11'd1, 11'd1, 11'd1}; e.loc = cfg.pool[3].base;
    cases.push_back(e); expect_bad.push_back(0);
    tag = 1;
    foreach (cases[i]) begin
      page = page_at(400 + (i % 40), tag + i / 40);
      if (entry_bad(cases[i]) != expect_bad[i]) fail($sformatf("validation case %0d mislabelled", i));
      set_entry(page, cases[i]);
      model_pin[page] = 0;
      enqueue(OP_HOST_READ, page);
      enqueue(OP_HOST_WRITE, page);
      enqueue(OP_MIG_PIN, page);
    end
    drain("validation");
    if (count_bad == 0) fail("no access answered BAD");
    unpin_all();
    do_flush();
    end_test("validation", start);
  endtask

  task automatic test_wb_error();
    int start;
    int pages[6];
    begin_test("wb_error", start);
    for (int t = 0; t < 6; t++) begin
      pages[t] = page_at(500, t + 1);
      place(pages[t]);
      write_err_page[pages[t]] = 1;
    end
    for (int round = 0; round < 3; round++) begin
      for (int t = 0; t < 6; t++) enqueue(OP_HOST_WRITE, pages[t]);
    end
    drain("wb error");
    do_flush();
    write_err_page.delete();
    end_test("wb_error", start);
  endtask

  // In the fatal state the reserved page's request is answered without finding its entry. The
  // reservation must end there, or no other page of the set could be pinned until INIT.
  task automatic test_reserve_fatal();
    int start;
    int pages[7];
    bit refused;
    begin_test("reserve_fatal", start);
    for (int t = 0; t < 7; t++) begin
      pages[t] = page_at(130, t + 1);
      place(pages[t]);
    end
    issue_percent = 100;
    for (int t = 0; t < 4; t++) enqueue(OP_HOST_WRITE, pages[t]);
    drain("reserve fatal, fill");
    enqueue(OP_MIG_PIN, pages[0]);
    enqueue(OP_MIG_PIN, pages[1]);
    drain("reserve fatal, pins");

    // two fills held at the port leave the last page no way
    ready_percent = 0;
    for (int t = 4; t < 7; t++) enqueue(OP_HOST_READ, pages[t]);
    refused = 0;
    for (int i = 0; i < 100 && !refused; i++) begin
      step();
      refused = refused_page.exists(pages[6]);
    end
    if (!refused) fail("page of a set without a free way was not refused");

    cfg.fatal = 1'b1;
    pin_busy[pages[0]] = 1;
    enqueue(OP_MIG_UNPIN, pages[0]);
    ready_percent = 80;
    drain("reserve fatal, answer");

    enqueue(OP_MIG_PIN, pages[4], 1);
    drain("reserve fatal, pin");
    if (model_pin[pages[4]] == 0) fail("pin refused after the reserved page was answered");
    cfg.fatal = 1'b0;
    unpin_all();
    end_test("reserve_fatal", start);
  endtask

  // Misses of other sets take miss registers and write-back slots while a set is reserved, and
  // with write-backs slower than the wait bound the bound is not checked. Either way every
  // reserved page must still be served and every entry must reach memory.
  task automatic test_reserve_slow_wb(int seed, int write_max);
    int start;
    int pool[$];
    int target[$];
    int issued;
    string name;
    name = $sformatf("reserve_slow_wb_%0d", seed);
    begin_test(name, start);
    void'($urandom(seed));
    issue_percent = 100;
    ready_percent = 70 + $urandom_range(0, 30);
    read_latency_max = 200;
    write_latency_max = write_max;
    for (int t = 0; t < 8; t++) target.push_back(page_at(300, t));
    for (int s = 0; s < 48; s++) begin
      for (int t = 0; t < 6; t++) pool.push_back(page_at(s * 7 + 1, t));
    end
    foreach (target[i]) if (!model.exists(target[i])) place(target[i]);
    foreach (pool[i]) if (!model.exists(pool[i])) place(pool[i]);
    issued = 0;
    last_progress = cycle;
    while (issued < 5000) begin
      int page;
      int kind;
      if (outstanding() < 48) begin
        kind = $urandom_range(0, 99);
        if (kind < 65) begin
          enqueue(OP_HOST_WRITE, pool[$urandom_range(0, pool.size() - 1)]);
        end else begin
          page = target[$urandom_range(0, target.size() - 1)];
          if (kind < 80) enqueue(OP_HOST_WRITE, page);
          else if (kind < 88) enqueue(OP_HOST_READ, page);
          else enqueue(OP_MIG_PIN, page, kind < 94);
        end
        issued++;
      end
      if ($urandom_range(0, 19) == 0) begin
        foreach (model_pin[p]) begin
          if (model_pin[p] != 0 && !pin_busy[p] && $urandom_range(0, 2) == 0) begin
            pin_busy[p] = 1;
            if ($urandom_range(0, 1) == 0) enqueue(OP_MIG_UNPIN, p);
            else enqueue(OP_MIG_WRITE, p, 0, valid_entry());
            break;
          end
        end
      end
      step();
      if (cycle - last_progress > WATCHDOG) begin
        fail("slow write-back stream watchdog");
        break;
      end
    end
    drain(name);
    unpin_all();
    do_flush();
    do_init();
    end_test(name, start);
  endtask

  // pages 1 to 3 of the set pinned, page 4 cached dirty
  task automatic spare_pins(int set);
    for (int t = 1; t <= 6; t++) place(page_at(set, t));
    for (int t = 1; t <= 4; t++) enqueue(OP_HOST_WRITE, page_at(set, t));
    drain("spare warm");
    enqueue(OP_MIG_PIN, page_at(set, 1));
    enqueue(OP_MIG_PIN, page_at(set, 2));
    enqueue(OP_MIG_PIN, page_at(set, 3), 1);
    drain("spare pins");
    if (pins_in_set(set, 0) != 3) fail("three pins not granted");
  endtask

  // page 6 finds no way that it can take and reserves the set
  task automatic spare_reserve(int set);
    bit refused;
    enqueue(OP_HOST_READ, page_at(set, 6));
    refused = 0;
    for (int i = 0; i < 100 && !refused; i++) begin
      step();
      refused = refused_page.exists(page_at(set, 6));
    end
    if (!refused) fail("page of a set without a free way was not refused");
  endtask

  // the unpin ends a migration of the set, and the reserved page must then be found in time
  task automatic spare_stream(int set, int unpin_delay, int length, int limit = 2048,
                              bit unpin_ahead = 0);
    longint unpin_cycle;
    longint found_cycle;
    unpin_cycle = -1;
    found_cycle = -1;
    for (int i = 0; found_cycle < 0 && i < length + WATCHDOG; i++) begin
      if (i == unpin_delay) begin
        pin_busy[page_at(set, 1)] = 1;
        enqueue(OP_MIG_UNPIN, page_at(set, 1));
        if (unpin_ahead) ready_q.push_front(ready_q.pop_back());
      end
      if (i == length) begin
        newer_on_fill = 0;
        newer_on_wb = 0;
      end
      step();
      if (unpin_cycle < 0 && i >= unpin_delay && model_pin[page_at(set, 1)] == 0) begin
        unpin_cycle = cycle;
      end
      if (!refused_page.exists(page_at(set, 6))) found_cycle = cycle;
    end
    newer_on_fill = 0;
    newer_on_wb = 0;
    if (unpin_cycle < 0 || found_cycle < unpin_cycle) begin
      fail($sformatf("reserved page found in cycle %0d, unpin answered in cycle %0d", found_cycle,
                     unpin_cycle));
    end else begin
      $display("  reserved page found %0d cycles after the unpin", found_cycle - unpin_cycle);
      if (limit > 0 && found_cycle - unpin_cycle > limit) begin
        fail($sformatf("reserved page not found within %0d cycles", limit));
      end
    end
  endtask

  // Fifteen misses of other sets and page 5, which takes the fourth way, hold every miss
  // register. Reads take 150 to 240 cycles and each fill is followed by a newer miss.
  task automatic test_reserve_spare_mshr();
    int start;
    int set;
    begin_test("reserve_spare_mshr", start);
    void'($urandom(81));
    do_flush();
    do_init();
    set = 140;
    newer_sets.delete();
    for (int s = 0; s < META_SETS; s++) if (s != set) newer_sets.push_back(s);
    newer_tag = 20;
    newer_serial = 0;
    spare_pins(set);
    issue_percent = 100;
    ready_percent = 100;
    read_latency_min = 150;
    read_latency_max = 240;
    repeat (15) queue_newer();
    enqueue(OP_HOST_WRITE, page_at(set, 5));
    spare_reserve(set);
    newer_on_fill = 1;
    spare_stream(set, 0, 1400);
    drain("reserve spare mshr");
    unpin_all();
    do_flush();
    do_init();
    end_test("reserve_spare_mshr", start);
  endtask

  // Every way of 32 other sets is dirty, so each newer miss there writes back its victim.
  // Sixteen of them take every write-back slot, which leaves page 6 no way, because page 4
  // is dirty. Write-backs take 150 to 230 cycles and reads at most 20, and each B is followed
  // by a newer miss. The set has no clean way, which page 6 could take without a slot.
  task automatic test_reserve_spare_wb();
    int start;
    int set;
    begin_test("reserve_spare_wb", start);
    void'($urandom(82));
    do_flush();
    do_init();
    set = 150;
    newer_sets.delete();
    for (int s = 0; s < 32; s++) newer_sets.push_back(160 + 3 * s);
    newer_tag = 10;
    newer_serial = 0;
    foreach (newer_sets[i]) begin
      for (int t = 1; t <= 4; t++) begin
        place(page_at(newer_sets[i], t));
        enqueue(OP_HOST_WRITE, page_at(newer_sets[i], t));
      end
    end
    drain("spare dirty sets");
    spare_pins(set);
    issue_percent = 100;
    ready_percent = 100;
    write_latency_min = 150;
    write_latency_max = 230;
    read_latency_max = 20;
    repeat (16) queue_newer();
    spare_reserve(set);
    newer_on_wb = 1;
    spare_stream(set, 40, 1400);
    drain("reserve spare wb");
    unpin_all();
    do_flush();
    do_init();
    end_test("reserve_spare_wb", start);
  endtask

  // A hundred and twenty-five misses of other sets, accepted before page 6 and parked for a
  // retry, are replayed ahead of it after every wake, and reads take 150 to 250 cycles. The
  // unpin goes ahead of the replays, as it does in a gap between wakes. Page 6 must still take
  // the kept miss register at its first replay. Other pages wait for a retry, so the specified
  // bound does not apply and the wait is only reported.
  task automatic test_reserve_older_waiters();
    int start;
    int set;
    begin_test("reserve_older_waiters", start);
    void'($urandom(83));
    do_flush();
    do_init();
    set = 170;
    spare_pins(set);
    issue_percent = 100;
    ready_percent = 100;
    stray_traffic = 0;
    read_latency_min = 150;
    read_latency_max = 250;
    oldest_first = 1;
    for (int s = 0; s < 125; s++) begin
      place(page_at(200 + s, 30));
      enqueue(OP_HOST_WRITE, page_at(200 + s, 30));
    end
    while (ready_q.size() != 0) park_retry.push_back(ready_q.pop_front());
    enqueue(OP_HOST_WRITE, page_at(set, 5));
    spare_reserve(set);
    spare_stream(set, 0, 3000, 0, 1);
    drain("reserve older waiters");
    unpin_all();
    do_flush();
    do_init();
    end_test("reserve_older_waiters", start);
  endtask

  // random op streams on fixed seeds
  task automatic test_random(int seed, int ops, bit with_reset, bit with_clean = 0);
    int start;
    int pool[$];
    int issued;
    int sets[6] = '{0, 1, 77, 200, 256, 511};
    string name;
    name = $sformatf("random_%0d", seed);
    begin_test(name, start);
    void'($urandom(seed));
    s3_pin_percent = 25;
    pin_refuse_percent = 25;
    clean = with_clean;
    issue_percent = 60 + $urandom_range(0, 40);
    ready_percent = 50 + $urandom_range(0, 50);
    read_latency_max = 2 + $urandom_range(0, 60);
    write_latency_max = 1 + $urandom_range(0, 80);
    for (int s = 0; s < 6; s++) begin
      for (int t = 0; t < 12; t++) pool.push_back(page_at(sets[s], t));
    end
    for (int i = 0; i < 64; i++) pool.push_back($urandom_range(0, (1 << 20) - 1));
    foreach (pool[i]) begin
      if (!model.exists(pool[i])) place(pool[i], $urandom_range(0, 39) == 0);
    end
    issued = 0;
    last_progress = cycle;
    while (issued < ops) begin
      int page;
      int kind;
      if (outstanding() < 40) begin
        page = pool[$urandom_range(0, pool.size() - 1)];
        kind = $urandom_range(0, 99);
        if (kind < 40) enqueue(OP_HOST_READ, page, 0, '0, $urandom_range(0, 4) != 0);
        else if (kind < 80) enqueue(OP_HOST_WRITE, page, 0, '0, $urandom_range(0, 4) != 0);
        else if (kind < 88) enqueue(OP_MIG_LOOKUP, page);
        else if (kind < 96) enqueue(OP_MIG_PIN, page, 0);
        else enqueue(OP_MIG_PIN, page, 1);
        issued++;
        if ($urandom_range(0, 199) == 0 && !entry_bad(model[page])) read_err_page[page] = 1;
      end
      // migration engine releases pins
      if ($urandom_range(0, 9) == 0) begin
        foreach (model_pin[p]) begin
          if (model_pin[p] != 0 && !pin_busy[p] && $urandom_range(0, 3) == 0) begin
            pin_busy[p] = 1;
            if ($urandom_range(0, 1) == 0) enqueue(OP_MIG_UNPIN, p);
            else enqueue(OP_MIG_WRITE, p, 0, valid_entry());
            break;
          end
        end
      end
      if ($urandom_range(0, 299) == 0) epoch = epoch + EPOCH_W'($urandom_range(1, 3));
      if (with_reset && issued == ops / 2) begin
        apply_reset(pool[0]);
        clean = with_clean;
        issued++;
      end
      step();
      if (cycle - last_progress > WATCHDOG) begin
        fail("random stream watchdog");
        break;
      end
    end
    drain(name);
    unpin_all();
    clean = 1'b0;
    do_flush();
    do_init();
    end_test(name, start);
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b0;
    cfg.meta_base = PTR_W'(META_BASE);
    cfg.pool[POOL_FRAME].base = PTR_W'('h1000);
    cfg.pool[POOL_FRAME].limit = (PTR_W + 1)'('h1000 + 512);
    cfg.pool[POOL_E512].base = PTR_W'('h2000);
    cfg.pool[POOL_E512].limit = (PTR_W + 1)'('h2000 + 256);
    cfg.pool[POOL_E1K].base = PTR_W'('h3000);
    cfg.pool[POOL_E1K].limit = (PTR_W + 1)'('h3000 + 256);
    cfg.pool[POOL_E1K5].base = PTR_W'('h4000);
    cfg.pool[POOL_E1K5].limit = (PTR_W + 1)'('h4000 + 255);
    cfg.pool[POOL_E2K].base = PTR_W'('h5000);
    cfg.pool[POOL_E2K].limit = (PTR_W + 1)'('h5000 + 256);
    cfg.pool[POOL_E3K].base = PTR_W'('h6000);
    cfg.pool[POOL_E3K].limit = (PTR_W + 1)'('h6000 + 258);
    epoch = '0;
    trace_page = -1;
    void'($value$plusargs("trace=%h", trace_page));
    void'($urandom(1));
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    next_id = 0;
    flushing = 0;
    defaults();
    epoch_drive = '0;
    rst_n = 1'b0;
    apply_reset(-1);

    test_hit_miss();
    test_merge();
    test_evict_refill();
    test_pin_limits();
    test_pin_refused();
    test_write_flush();
    test_init();
    test_hotness();
    test_no_count();
    test_epoch_wrap();
    test_incompressible();
    test_clean();
    test_fill_error();
    test_validation();
    test_wb_error();
    test_reserve_fatal();
    test_reserve_slow_wb(71, 250);
    test_reserve_slow_wb(72, 3000);
    test_reserve_spare_mshr();
    test_reserve_spare_wb();
    test_reserve_older_waiters();
    test_random(11, 4000, 0);
    test_random(22, 4000, 0);
    test_random(33, 4000, 1);
    test_random(44, 6000, 0);
    test_random(55, 6000, 0, 1);
    test_random(66, 4000, 1, 1);
    // longer soak runs on request, outside the default test
    if ($value$plusargs("soak=%d", soak)) begin
      for (int i = 0; i < soak; i++) test_random(1000 + i, 6000, i % 3 == 0, i % 2 == 0);
    end

    $display("cycles %0d, retries %0d, pin refusals %0d, stage 3 pins %0d, pins turned away %0d, bad %0d",
             cycle, count_retry, count_pin_no, count_s3_pin, count_pin_refused, count_bad);
    $display("pins refused beside a refused page %0d", count_held_off);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

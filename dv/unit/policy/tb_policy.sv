`timescale 1ns / 1ps

module tb_policy;
  import bic_pkg::*;

  localparam int SLOTS_MODEL = 256;
  localparam int OFFERS_OUT = 8;
  localparam int SETTLE = 8;
  localparam int GATE_SETTLE = 40;
  localparam int META_BASE = 'h240;
  localparam int WATCHDOG = 200000;

  typedef struct {
    longint due;
    int     ctx;
    int     line;
    bit     err;
  } scan_rsp_t;

  typedef struct {
    longint due;
    int     page;
  } done_t;

  // design under test
  logic                       clk;
  logic                       rst_n;
  cfg_t                       cfg;
  logic         [EPOCH_W-1:0] epoch;
  logic                       init;
  logic                       hot_valid;
  logic         [ PAGE_W-1:0] hot_page;
  tier_e                      hot_tier;
  logic         [  HOT_W-1:0] hot_count;
  logic         [COUNT_W-1:0] frame_free;
  logic         [COUNT_W-1:0] ext_free;
  logic                       promo_valid;
  logic         [ PAGE_W-1:0] promo_page;
  logic                       promo_ready;
  logic                       done_valid;
  logic         [ PAGE_W-1:0] done_page;
  logic                       done_ok;
  logic                       demote_valid;
  logic         [ PAGE_W-1:0] demote_page;
  logic                       demote_ready;
  logic                       rd_req_valid;
  mem_req_t                   rd_req;
  logic                       rd_req_ready;
  logic                       rd_valid;
  mem_rd_info_t               rd_info;
  logic         [ DATA_W-1:0] rd_data;
  logic                       idle;
  logic                       scan_active;
  logic         [  STATS-1:0] stat;

  bic_policy dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_epoch           (epoch),
      .i_init            (init),
      .i_hot_valid       (hot_valid),
      .i_hot_page        (hot_page),
      .i_hot_tier        (hot_tier),
      .i_hot_count       (hot_count),
      .i_frame_free      (frame_free),
      .i_ext_free        (ext_free),
      .o_promo_valid     (promo_valid),
      .o_promo_page      (promo_page),
      .i_promo_ready     (promo_ready),
      .i_promo_done_valid(done_valid),
      .i_promo_done_page (done_page),
      .i_promo_done_ok   (done_ok),
      .o_demote_valid    (demote_valid),
      .o_demote_page     (demote_page),
      .i_demote_ready    (demote_ready),
      .o_rd_req_valid    (rd_req_valid),
      .o_rd_req          (rd_req),
      .i_rd_req_ready    (rd_req_ready),
      .i_rd_valid        (rd_valid),
      .i_rd_info         (rd_info),
      .i_rd_data         (rd_data),
      .o_scan_active     (scan_active),
      .o_idle            (idle),
      .o_stat            (stat)
  );

  int passed;
  int failed;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic result(input string name, input int errors);
    if (errors == 0) begin
      passed++;
      $display("test %-28s pass", name);
    end else begin
      failed++;
      $display("test %-28s FAIL (%0d errors)", name, errors);
    end
  endtask

  // reference model of the candidate rules
  int m_cand[$];
  int m_offered[$];
  bit m_in_flight[int];
  int m_thresh;

  function automatic bit m_gate();
    longint floor_count;
    floor_count = (cfg.frame_reserve > cfg.frame_low_wm) ? cfg.frame_reserve : cfg.frame_low_wm;
    return cfg.enable && !cfg.fatal && (cfg.cap_unlimited || cfg.cap_beats != 0) &&
        (longint'(frame_free) > floor_count);
  endfunction

  function automatic void m_clear();
    m_cand.delete();
    m_offered.delete();
    m_in_flight.delete();
  endfunction

  function automatic void m_settle();
    while (m_cand.size() > 0 && m_gate() && m_in_flight.num() < OFFERS_OUT) begin
      m_offered.push_back(m_cand[0]);
      m_in_flight[m_cand[0]] = 1;
      void'(m_cand.pop_front());
    end
  endfunction

  // a crossing is kept unless its page is a candidate or with the engine, or the table is full
  function automatic void m_hint(int page, int count);
    if (count < m_thresh || m_in_flight.exists(page) || m_cand.size() == SLOTS_MODEL) begin
      return;
    end
    foreach (m_cand[i]) begin
      if (m_cand[i] == page) return;
    end
    m_cand.push_back(page);
    m_settle();
  endfunction

  function automatic void m_done(int page);
    m_in_flight.delete(page);
    m_settle();
  endfunction

  // engine side: offers seen, dones queued
  int seen_offers[$];
  int seen_demotes[$];
  done_t done_queue[$];
  bit auto_done;
  int done_delay_max;

  always @(posedge clk) begin
    if (rst_n && promo_valid && promo_ready) begin
      seen_offers.push_back(int'(promo_page));
      if (auto_done) begin
        done_queue.push_back('{cycle + 1 + $urandom_range(done_delay_max), int'(promo_page)});
      end
    end
    if (rst_n && demote_valid && demote_ready) begin
      seen_demotes.push_back(int'(demote_page));
    end
  end

  // memory side of the scanner
  // entries are built from the field positions of the interface specification, not the
  // package struct, so that the layout is checked too
  logic [ENTRY_W-1:0] meta_mem[int];
  scan_rsp_t scan_pending[$];
  int scan_lines[$];
  int scan_expect_line;
  int scan_errors;
  int scan_err_pct;
  int scan_expected[$];
  bit scan_collect;

  function automatic int tb_decay(int hot, int stamp, int now);
    int passed_epochs;
    passed_epochs = (now - stamp) & 16'hffff;
    for (int i = 0; i < passed_epochs && i < 8; i++) hot = hot / 2;
    return hot;
  endfunction

  // scanner reads are migration class, and host class while the cap is zero
  function automatic mem_class_e scan_class();
    return (!cfg.cap_unlimited && cfg.cap_beats == 0) ? CLS_HOST : CLS_MIG;
  endfunction

  function automatic void scan_expect(int line, bit err);
    if (err || !scan_collect) return;
    for (int k = 0; k < 4; k++) begin
      int page;
      logic [ENTRY_W-1:0] entry;
      page  = line * 4 + k;
      entry = meta_mem.exists(page) ? meta_mem[page] : '0;
      if (page < int'(cfg.host_pages) && entry[1:0] == 2'd1 && entry[3:2] == 2'd0 && tb_decay(
              int'(entry[89:84]), int'(entry[105:90]), int'(epoch)
          ) <= int'(cfg.demote_thresh)) begin
        scan_expected.push_back(page);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      longint base;
      int line;
      base = longint'(cfg.meta_base) * 512;
      line = int'((longint'(rd_req.addr) - base) / 64);
      if (rd_req.len != 0 || rd_req.cls != scan_class() || rd_req.addr[5:0] != 0 ||
          line != scan_expect_line) begin
        scan_errors++;
        $display("ERROR scan request line %0d expected %0d len %0d cls %0d", line,
                 scan_expect_line, rd_req.len, rd_req.cls);
      end
      scan_lines.push_back(line);
      scan_expect_line = ((scan_expect_line + 1) * 4 >= int'(cfg.host_pages)) ? 0 :
          scan_expect_line + 1;
      scan_pending.push_back('{cycle + 2 + $urandom_range(30), int'(rd_req.ctx), line,
                             ($urandom_range(99) < scan_err_pct)});
    end
  end

  // drivers for the memory beats and the dones, one of each per cycle
  always @(posedge clk) begin
    #1;
    rd_valid = 1'b0;
    if (auto_done) done_valid = 1'b0;
    if (rst_n) begin
      for (int i = 0; i < scan_pending.size(); i++) begin
        if (scan_pending[i].due <= cycle) begin
          rd_valid = 1'b1;
          rd_info = '{
              src: SRC_W'(RD_SRC_SCAN),
              ctx: CTX_W'(scan_pending[i].ctx),
              beat: '0,
              last: 1'b1,
              err: scan_pending[i].err
          };
          for (int k = 0; k < 4; k++) begin
            int page;
            page = scan_pending[i].line * 4 + k;
            rd_data[k*ENTRY_W+:ENTRY_W] = meta_mem.exists(page) ? meta_mem[page] : '0;
          end
          scan_expect(scan_pending[i].line, scan_pending[i].err);
          scan_pending.delete(i);
          break;
        end
      end
      for (int i = 0; i < done_queue.size(); i++) begin
        if (auto_done && done_queue[i].due <= cycle) begin
          done_valid = 1'b1;
          done_page  = PAGE_W'(done_queue[i].page);
          done_ok    = 1'($urandom_range(1));
          done_queue.delete(i);
          break;
        end
      end
    end
  end

  // random readiness, switched per test
  int promo_ready_pct;
  int demote_ready_pct;
  int rd_ready_pct;

  always @(posedge clk) begin
    #1;
    promo_ready  = ($urandom_range(99) < promo_ready_pct);
    demote_ready = ($urandom_range(99) < demote_ready_pct);
    rd_req_ready = ($urandom_range(99) < rd_ready_pct);
  end

  // stimulus helpers
  task automatic hint(input int page, input int count, input tier_e tier = TIER_COLD);
    hot_valid = 1'b1;
    hot_page  = PAGE_W'(page);
    hot_count = HOT_W'(count);
    hot_tier  = tier;
    step();
    hot_valid = 1'b0;
  endtask

  task automatic send_done(input int page);
    done_valid = 1'b1;
    done_page  = PAGE_W'(page);
    done_ok    = 1'b1;
    @(posedge clk);
    #1;
    done_valid = 1'b0;
  endtask

  task automatic clear_all();
    init = 1'b1;
    step();
    init = 1'b0;
    m_clear();
    seen_offers.delete();
    scan_expect_line = 0;
    step(SETTLE);
  endtask

  task automatic set_gate(input bit open);
    frame_free = open ? 1000 : 40;
    m_settle();
  endtask

  function automatic int compare_table(input string where);
    int errors;
    int fill;
    int head;
    errors = 0;
    fill   = int'(dut.u_cand.fill_r);
    head   = int'(dut.u_cand.head_r);
    if (fill != m_cand.size()) begin
      $display("ERROR %s %0d candidates, model %0d", where, fill, m_cand.size());
      errors++;
    end else begin
      foreach (m_cand[i]) begin
        int slot;
        slot = (head + i) % SLOTS_MODEL;
        if (!dut.u_cand.valid_r[slot] || int'(dut.u_cand.page_r[slot]) != m_cand[i]) begin
          $display("ERROR %s candidate %0d slot %0d design %0b/%0d model %0d", where, i, slot,
                   dut.u_cand.valid_r[slot], dut.u_cand.page_r[slot], m_cand[i]);
          errors++;
          break;
        end
      end
    end
    if (seen_offers.size() != m_offered.size()) begin
      $display("ERROR %s %0d offers, model %0d", where, seen_offers.size(), m_offered.size());
      errors++;
    end else begin
      foreach (m_offered[i]) begin
        if (seen_offers[i] != m_offered[i]) begin
          $display("ERROR %s offer %0d page %0d, model %0d", where, i, seen_offers[i],
                   m_offered[i]);
          errors++;
        end
      end
    end
    return errors;
  endfunction

  // one checked operation of the candidate rules
  task automatic exact_hint(input int page, input int count, inout int errors);
    hint(page, count);
    m_hint(page, count);
    step(SETTLE);
    errors += compare_table($sformatf("hint %0d/%0d", page, count));
  endtask

  task automatic exact_done(input int page, inout int errors);
    send_done(page);
    m_done(page);
    step(SETTLE);
    errors += compare_table($sformatf("done %0d", page));
  endtask

  task automatic exact_gate(input bit open, inout int errors);
    set_gate(open);
    step(GATE_SETTLE);
    errors += compare_table($sformatf("gate %0b", open));
  endtask

  function automatic int pick_in_flight();
    int pages[$];
    foreach (m_in_flight[p]) pages.push_back(p);
    return pages[$urandom_range(pages.size()-1)];
  endfunction

  task automatic base_config();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.host_pages = 27'd1027;
    cfg.meta_base = PTR_W'(META_BASE);
    cfg.frame_reserve = 28'd50;
    cfg.frame_low_wm = 28'd100;
    cfg.frame_high_wm = 28'd200;
    cfg.ext_low_wm = 28'd10;
    cfg.promote_thresh = 6'd63;
    cfg.demote_thresh = 6'd8;
    cfg.cap_unlimited = 1'b1;
    cfg.cap_beats = 16'd4;
    cfg.cap_interval = 16'd1;
    m_thresh = 63;
    frame_free = 150;
    ext_free = 0;
    epoch = 16'd20;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    hot_valid = 1'b0;
    init = 1'b0;
    scan_pending.delete();
    done_queue.delete();
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    m_clear();
    seen_offers.delete();
    seen_demotes.delete();
    scan_expect_line = 0;
  endtask

  // tests of the candidate table
  task automatic test_insert_dedupe();
    int errors;
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd30;
    m_thresh = 30;
    set_gate(0);
    for (int i = 0; i < 300; i++) begin
      exact_hint(100 + $urandom_range(120), 1 + $urandom_range(61), errors);
    end
    exact_gate(1, errors);
    while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
    result("insert_dedupe", errors);
  endtask

  // crossings past a full table are dropped, and kept again once offers make room
  task automatic test_full_table();
    int errors;
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd2;
    m_thresh = 2;
    set_gate(0);
    for (int i = 0; i < SLOTS_MODEL + 20; i++) begin
      exact_hint(5000 + i, 2 + (i * 37) % 50, errors);
    end
    exact_hint(5003, 40, errors);
    exact_gate(1, errors);
    exact_gate(0, errors);
    for (int i = 0; i < 12; i++) begin
      exact_hint(5000 + SLOTS_MODEL + i, 9, errors);
    end
    exact_gate(1, errors);
    while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
    result("full_table", errors);
  endtask

  task automatic test_crossing_order();
    int errors;
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd10;
    m_thresh = 10;
    set_gate(0);
    // cross while closed, then open and drain in crossing order
    for (int i = 0; i < 40; i++) begin
      exact_hint(200 + i, 3, errors);
    end
    for (int i = 0; i < 12; i++) begin
      exact_hint(200 + ((i * 7) % 40), 10 + i, errors);
    end
    exact_gate(1, errors);
    while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
    // crossings while open are offered as they happen
    for (int i = 0; i < 30; i++) begin
      exact_hint(300 + (i % 9), 8 + (i % 5), errors);
      if (m_in_flight.num() > 5) exact_done(pick_in_flight(), errors);
    end
    while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
    result("crossing_order", errors);
  endtask

  // more crossings while closed than any queue before the table held
  task automatic test_many_crossings();
    int errors;
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd20;
    m_thresh = 20;
    set_gate(0);
    for (int i = 0; i < 40; i++) begin
      exact_hint(400 + 2 * i, 20 + (i % 30), errors);
    end
    exact_gate(1, errors);
    while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
    result("many_crossings", errors);
  endtask

  // a hint for a page with the engine is dropped, and kept again after its done
  task automatic test_engine_pages();
    int errors;
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd5;
    m_thresh = 5;
    set_gate(1);
    exact_hint(5000, 30, errors);
    exact_hint(5000, 31, errors);
    exact_gate(0, errors);
    exact_hint(5000, 32, errors);
    exact_done(5000, errors);
    exact_hint(5000, 31, errors);
    exact_hint(5000, 40, errors);
    exact_gate(1, errors);
    exact_done(5000, errors);
    result("engine_pages", errors);
  endtask

  // hints on every cycle: 40 crossings back to back with the gate open, then 300 with it
  // closed, of which the first 256 are kept
  task automatic test_hint_burst();
    int errors;
    int expected[$];
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd4;
    set_gate(1);
    promo_ready_pct = 100;
    auto_done = 1;
    done_delay_max = 30;
    for (int round = 1; round <= 4; round++) begin
      for (int i = 0; i < 40; i++) begin
        hot_valid = 1'b1;
        hot_page  = PAGE_W'(700 + 2 * i);
        hot_count = HOT_W'(round);
        hot_tier  = TIER_COLD;
        step();
      end
    end
    for (int i = 0; i < 40; i++) expected.push_back(700 + 2 * i);
    hot_valid = 1'b0;
    for (int i = 0; i < 2000 && seen_offers.size() < expected.size(); i++) step();
    step(100);
    set_gate(0);
    for (int i = 0; i < 300; i++) begin
      hot_valid = 1'b1;
      hot_page  = PAGE_W'(9000 + i);
      hot_count = HOT_W'(4 + i % 60);
      hot_tier  = TIER_COLD;
      step();
      if (i < SLOTS_MODEL) expected.push_back(9000 + i);
    end
    for (int i = 0; i < 64; i++) begin
      hot_valid = 1'b1;
      hot_page  = PAGE_W'(9000 + i);
      hot_count = HOT_W'(63);
      step();
    end
    hot_valid = 1'b0;
    step(SETTLE);
    if (int'(dut.u_cand.fill_r) != SLOTS_MODEL) begin
      $display("ERROR hint burst %0d candidates while closed, expected %0d", dut.u_cand.fill_r,
               SLOTS_MODEL);
      errors++;
    end
    set_gate(1);
    for (int i = 0; i < 20000 && seen_offers.size() < expected.size(); i++) step();
    step(200);
    if (seen_offers.size() != expected.size()) begin
      $display("ERROR hint burst %0d offers, expected %0d", seen_offers.size(), expected.size());
      errors++;
    end
    foreach (expected[i]) begin
      if (i < seen_offers.size() && seen_offers[i] != expected[i]) begin
        $display("ERROR hint burst offer %0d page %0d, expected %0d", i, seen_offers[i],
                 expected[i]);
        errors++;
        break;
      end
    end
    if (done_queue.size() != 0 || promo_valid || !idle || dut.u_cand.fill_r != 0) begin
      $display("ERROR hint burst did not drain");
      errors++;
    end
    auto_done  = 0;
    done_valid = 1'b0;
    result("hint_burst_order", errors);
  endtask

  // a hint on every cycle against the exact model, with the engine at random timing and the
  // gate closed now and then. Pages often come back within three cycles of their last hint
  // or their done.
  task automatic test_hint_every_cycle();
    int errors;
    int pool[$];
    int recent_hints[$];
    done_t recent_dones[$];
    done_t dones[$];
    longint crossed_at[$];
    string page_log[int][$];
    int taken;
    int peak;
    int again;
    bit diverged;
    longint now;
    errors = 0;
    base_config();
    clear_all();
    cfg.promote_thresh = 6'd30;
    m_thresh = 30;
    auto_done = 0;
    done_valid = 1'b0;
    promo_ready_pct = 70;
    for (int i = 0; i < 224; i++) pool.push_back(60000 + 3 * i);
    taken = 0;
    peak = 0;
    again = 0;
    diverged = 0;

    for (now = 0; now < 8000; now++) begin
      int page;
      int count;
      int choice;
      int done_page_model;
      tier_e tier;

      // gate closed for the first 1,200 cycles, then 150 of every 800
      frame_free = (now < 1200 || (now % 800 >= 600 && now % 800 < 750)) ? 40 : 1000;

      // page, count and tier
      while (recent_dones.size() > 0 && recent_dones[0].due < now - 3) begin
        void'(recent_dones.pop_front());
      end
      choice = $urandom_range(99);
      if (choice < 15 && recent_dones.size() > 0) begin
        page  = recent_dones[$urandom_range(recent_dones.size()-1)].page;
        count = 30 + $urandom_range(33);
      end else if (choice < 30 && recent_hints.size() > 0) begin
        page  = recent_hints[$urandom_range(recent_hints.size()-1)];
        count = 1 + $urandom_range(62);
      end else begin
        page  = pool[$urandom_range(pool.size()-1)];
        count = 1 + $urandom_range(62);
      end
      choice = $urandom_range(99);
      tier = (choice < 8) ? TIER_HOT : (choice < 12) ? TIER_ZERO : TIER_COLD;
      hot_valid = 1'b1;
      hot_page = PAGE_W'(page);
      hot_count = HOT_W'(count);
      hot_tier = tier;
      recent_hints.push_back(page);
      if (recent_hints.size() > 3) void'(recent_hints.pop_front());

      // a done waits while its page is hinted, because a crossing in the cycle of its page's
      // done has no defined outcome
      done_valid = 1'b0;
      done_page_model = -1;
      for (int i = 0; i < dones.size(); i++) begin
        if (dones[i].due <= now && dones[i].page != page) begin
          done_valid = 1'b1;
          done_page = PAGE_W'(dones[i].page);
          done_ok = 1'($urandom_range(1));
          done_page_model = dones[i].page;
          dones.delete(i);
          break;
        end
      end

      // model
      if (!diverged) begin
        int kept_before;
        kept_before = m_cand.size() + m_offered.size();
        if (tier == TIER_COLD) m_hint(page, count);
        if (m_cand.size() + m_offered.size() != kept_before) begin
          crossed_at.push_back(now);
          foreach (recent_dones[i]) begin
            if (recent_dones[i].page == page) again++;
          end
        end
        if (done_page_model >= 0) m_done(done_page_model);
        m_settle();
        if (m_cand.size() > peak) peak = m_cand.size();
      end
      page_log[page].push_back($sformatf("cycle %0d hint count %0d %s", now, count, tier.name()));
      if (done_page_model >= 0) begin
        recent_dones.push_back('{now, done_page_model});
        page_log[done_page_model].push_back($sformatf("cycle %0d done", now));
      end

      step();

      // offers taken at this edge
      while (taken < seen_offers.size()) begin
        int offered;
        offered = seen_offers[taken];
        page_log[offered].push_back($sformatf("cycle %0d taken as offer %0d", now, taken));
        if (!diverged && (taken >= m_offered.size() || offered != m_offered[taken])) begin
          $display("ERROR every cycle offer %0d at cycle %0d page %0d, model %0d", taken, now,
                   offered, (taken < m_offered.size()) ? m_offered[taken] : -1);
          if (taken < m_offered.size()) begin
            $display("- model page %0d kept at cycle %0d", m_offered[taken], crossed_at[taken]);
            foreach (page_log[m_offered[taken]][i]) begin
              $display("- page %0d %s", m_offered[taken], page_log[m_offered[taken]][i]);
            end
          end
          foreach (page_log[offered][i]) $display("- page %0d %s", offered, page_log[offered][i]);
          errors++;
          diverged = 1;
        end
        dones.push_back('{now + 1 + $urandom_range(40), offered});
        taken++;
      end
    end

    // drain with the gate open and the engine always ready
    hot_valid = 1'b0;
    frame_free = 1000;
    promo_ready_pct = 100;
    m_settle();
    for (int i = 0; i < 5000; i++) begin
      done_valid = 1'b0;
      if (dones.size() > 0 && dones[0].due <= now) begin
        done_valid = 1'b1;
        done_page = PAGE_W'(dones[0].page);
        done_ok = 1'($urandom_range(1));
        if (!diverged) m_done(dones[0].page);
        void'(dones.pop_front());
      end
      step();
      now++;
      while (taken < seen_offers.size()) begin
        dones.push_back('{now + 1 + $urandom_range(40), seen_offers[taken]});
        taken++;
      end
      if (dones.size() == 0 && !promo_valid && idle && (diverged || m_in_flight.num() == 0 &&
          m_cand.size() == 0 && taken == m_offered.size())) begin
        break;
      end
    end
    done_valid = 1'b0;
    step(SETTLE);
    if (!diverged) errors += compare_table("every cycle end");
    if (dones.size() != 0 || promo_valid || !idle || dut.u_cand.fill_r != 0) begin
      $display("ERROR every cycle did not drain");
      errors++;
    end

    // deep table and quick returns reached
    $display("- every cycle %0d crossings kept, %0d waiting at most, %0d soon after a done",
             crossed_at.size(), peak, again);
    if (!diverged && (crossed_at.size() < 1000 || peak < 150 || again < 20)) begin
      $display("ERROR every cycle stimulus too weak");
      errors++;
    end
    promo_ready_pct = 100;
    result("hint_every_cycle", errors);
  endtask

  task automatic test_gate();
    int errors;
    errors = 0;
    for (int combo = 0; combo < 96; combo++) begin
      int floor_count;
      clear_all();
      base_config();
      cfg.promote_thresh = 6'd4;
      m_thresh = 4;
      cfg.enable = combo[0];
      cfg.fatal = combo[1];
      cfg.cap_unlimited = combo[2];
      cfg.cap_beats = combo[3] ? 16'd0 : 16'd3;
      cfg.frame_reserve = combo[4] ? 28'd120 : 28'd30;
      floor_count = combo[4] ? 120 : 100;
      frame_free = COUNT_W'(floor_count - 1 + combo / 32);
      step(SETTLE);
      exact_hint(77, 9, errors);
      if ((promo_valid || seen_offers.size() != 0) != m_gate()) begin
        $display("ERROR gate combo %0d free %0d design %0b model %0b", combo, frame_free,
                 promo_valid, m_gate());
        errors++;
      end
      while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
    end
    base_config();
    result("promotion_gate", errors);
  endtask

  task automatic test_exact_random();
    int errors;
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd40;
    m_thresh = 40;
    set_gate(1);
    for (int i = 0; i < 2500; i++) begin
      int choice;
      choice = $urandom_range(99);
      if (choice < 75) begin
        exact_hint(20000 + $urandom_range(350), 1 + $urandom_range(62), errors);
      end else if (choice < 80) begin
        hint(20000 + $urandom_range(350), 50, ($urandom_range(1) != 0) ? TIER_HOT : TIER_ZERO);
        step(SETTLE);
        errors += compare_table("hot hint");
      end else if (choice < 92) begin
        if (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
      end else if (choice < 97) begin
        exact_gate($urandom_range(1), errors);
      end else begin
        cfg.promote_thresh = HOT_W'(30 + $urandom_range(20));
        m_thresh = int'(cfg.promote_thresh);
      end
    end
    set_gate(1);
    step(SETTLE);
    while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
    errors += compare_table("end");
    result("exact_random", errors);
  endtask

  // hints on most cycles, engine with random timing, checked against the crossings reported
  task automatic test_burst();
    int errors;
    bit crossed[int];
    errors = 0;
    clear_all();
    cfg.promote_thresh = 6'd45;
    set_gate(1);
    promo_ready_pct = 60;
    auto_done = 1;
    done_delay_max = 40;
    for (int i = 0; i < 6000; i++) begin
      int page;
      int count;
      page = 30000 + (($urandom_range(3) == 0) ? $urandom_range(20) : $urandom_range(600));
      count = 1 + $urandom_range(62);
      hot_valid = ($urandom_range(3) != 0);
      hot_page = PAGE_W'(page);
      hot_count = HOT_W'(count);
      hot_tier = ($urandom_range(9) == 0) ? TIER_HOT : TIER_COLD;
      if (hot_valid && hot_tier == TIER_COLD && count >= 45) crossed[page] = 1;
      if (i % 500 == 250) frame_free = 40;
      if (i % 500 == 400) frame_free = 1000;
      step();
    end
    hot_valid = 1'b0;
    frame_free = 1000;
    promo_ready_pct = 100;
    step(400);
    if (done_queue.size() != 0 || promo_valid) begin
      $display("ERROR burst did not drain");
      errors++;
    end
    foreach (seen_offers[i]) begin
      if (!crossed.exists(seen_offers[i])) begin
        $display("ERROR burst offered page %0d never reported at the threshold", seen_offers[i]);
        errors++;
      end
    end
    // every page that crossed was offered at least once, and the table has drained
    foreach (crossed[page]) begin
      bit found;
      found = 0;
      foreach (seen_offers[i]) begin
        if (seen_offers[i] == page) found = 1;
      end
      if (!found) begin
        $display("ERROR burst page %0d crossed and was never offered", page);
        errors++;
      end
    end
    if (dut.u_cand.fill_r != 0) begin
      $display("ERROR burst %0d candidates left", dut.u_cand.fill_r);
      errors++;
    end
    if (seen_offers.size() < 20) begin
      $display("ERROR burst only %0d offers", seen_offers.size());
      errors++;
    end
    if (!idle) begin
      $display("ERROR burst not idle");
      errors++;
    end
    auto_done = 0;
    done_valid = 1'b0;
    promo_ready_pct = 100;
    result("burst_dedupe", errors);
  endtask

  // tests of the demotion scanner
  task automatic fill_meta();
    meta_mem.delete();
    for (int page = 0; page < 1032; page++) begin
      logic [ENTRY_W-1:0] entry;
      int pick;
      entry = {$urandom, $urandom, $urandom, $urandom};
      pick = $urandom_range(9);
      entry[1:0] = (pick < 6) ? 2'd1 : (pick < 8) ? 2'd2 : (pick < 9) ? 2'd0 : 2'd3;
      entry[3:2] = ($urandom_range(5) == 0) ? 2'd1 : 2'($urandom_range(1) * 2);
      entry[89:84] = 6'($urandom_range(63));
      entry[105:90] = 16'(int'(epoch) - $urandom_range(9));
      meta_mem[page] = entry;
    end
  endtask

  function automatic int compare_demotes(input string where);
    int errors;
    int got[$];
    int want[$];
    errors = 0;
    got = seen_demotes;
    want = scan_expected;
    got.sort();
    want.sort();
    if (got.size() != want.size()) begin
      $display("ERROR %s %0d demotion offers, model %0d", where, got.size(), want.size());
      errors++;
    end else begin
      foreach (got[i]) begin
        if (got[i] != want[i]) begin
          $display("ERROR %s demotion offer %0d, model %0d", where, got[i], want[i]);
          errors++;
          break;
        end
      end
    end
    return errors;
  endfunction

  task automatic test_scan_decode();
    int errors;
    errors = 0;
    base_config();
    clear_all();
    fill_meta();
    ext_free = 500;
    scan_expected.delete();
    seen_demotes.delete();
    scan_lines.delete();
    scan_errors = 0;
    scan_err_pct = 0;
    scan_collect = 1;
    cfg.demote_thresh = 6'd12;
    rd_ready_pct = 70;
    demote_ready_pct = 50;
    scan_expect_line = 0;
    frame_free = 80;
    // over two passes of 257 lines, so the cursor wraps, then drain while still active
    wait (scan_lines.size() >= 600);
    rd_ready_pct = 0;
    step(3);
    while (scan_pending.size() != 0) step();
    step(100);
    errors += scan_errors;
    errors += compare_demotes("decode");
    scan_collect = 0;
    rd_ready_pct = 100;
    frame_free   = 500;
    step(3);
    while (scan_pending.size() != 0) step();
    step(10);
    if (!idle) begin
      $display("ERROR scanner not idle");
      errors++;
    end
    result("scan_decode_wrap", errors);
  endtask

  task automatic count_lines(input int cycles, output int lines);
    int start_lines;
    start_lines = scan_lines.size();
    step(cycles);
    lines = scan_lines.size() - start_lines;
  endtask

  // the cache cleans its entries exactly while the scanner may run
  task automatic check_active(input bit expected, inout int errors);
    if (scan_active !== expected) begin
      $display("ERROR scan active %0b, expected %0b with %0d free frames", scan_active, expected,
               frame_free);
      errors++;
    end
  endtask

  task automatic test_scan_watermarks();
    int errors;
    int lines;
    errors = 0;
    base_config();
    clear_all();
    fill_meta();
    ext_free = 500;
    scan_collect = 0;
    scan_err_pct = 10;
    rd_ready_pct = 80;
    demote_ready_pct = 80;
    scan_errors = 0;
    // between the watermarks nothing starts
    frame_free = 150;
    count_lines(100, lines);
    check_active(0, errors);
    if (lines != 0) begin
      $display("ERROR scan started between the watermarks");
      errors++;
    end
    frame_free = 99;
    step(4);
    count_lines(100, lines);
    check_active(1, errors);
    if (lines < 10) begin
      $display("ERROR scan did not start below the low watermark (%0d lines)", lines);
      errors++;
    end
    frame_free = 199;
    count_lines(100, lines);
    check_active(1, errors);
    if (lines < 10) begin
      $display("ERROR scan stopped below the high watermark");
      errors++;
    end
    frame_free = 200;
    step(4);
    count_lines(100, lines);
    check_active(0, errors);
    if (lines > 1) begin
      $display("ERROR scan ran at the high watermark (%0d lines)", lines);
      errors++;
    end
    frame_free = 150;
    count_lines(100, lines);
    check_active(0, errors);
    if (lines != 0) begin
      $display("ERROR scan restarted above the low watermark");
      errors++;
    end
    // 3 KB extents at the watermark, then one above
    frame_free = 20;
    ext_free   = 10;
    step(4);
    count_lines(100, lines);
    check_active(0, errors);
    if (lines > 1) begin
      $display("ERROR scan ran with extents at their watermark");
      errors++;
    end
    ext_free = 11;
    step(4);
    count_lines(100, lines);
    check_active(1, errors);
    if (lines < 10) begin
      $display("ERROR scan did not run with extents above their watermark");
      errors++;
    end
    // cap zero and disable stop it
    cfg.cap_unlimited = 1'b0;
    cfg.cap_beats = '0;
    step(4);
    count_lines(100, lines);
    check_active(0, errors);
    if (lines > 1) begin
      $display("ERROR scan ran at cap zero");
      errors++;
    end
    cfg.cap_beats = 16'd1;
    step(4);
    count_lines(100, lines);
    check_active(1, errors);
    if (lines < 10) begin
      $display("ERROR scan did not run with a small cap");
      errors++;
    end
    cfg.enable = 1'b0;
    step(4);
    count_lines(100, lines);
    check_active(0, errors);
    if (lines > 1) begin
      $display("ERROR scan ran while disabled");
      errors++;
    end
    cfg.enable = 1'b1;
    frame_free = 500;
    step(3);
    while (scan_pending.size() != 0) step();
    step(20);
    errors += scan_errors;
    result("scan_watermarks", errors);
  endtask

  // one test per epoch distance, with memory errors dropping their lines
  task automatic test_scan_epochs();
    int errors;
    errors = 0;
    for (int round = 0; round < 3; round++) begin
      base_config();
      epoch = EPOCH_W'(round * 100 + 3);
      clear_all();
      fill_meta();
      ext_free = 500;
      scan_expected.delete();
      seen_demotes.delete();
      scan_lines.delete();
      scan_errors = 0;
      scan_err_pct = 15;
      scan_collect = 1;
      cfg.demote_thresh = HOT_W'(round * 20);
      rd_ready_pct = 100;
      demote_ready_pct = 100;
      scan_expect_line = 0;
      frame_free = 10;
      wait (scan_lines.size() >= 257);
      rd_ready_pct = 0;
      step(3);
      while (scan_pending.size() != 0) step();
      step(100);
      errors += scan_errors;
      errors += compare_demotes($sformatf("epoch round %0d", round));
      scan_collect = 0;
      rd_ready_pct = 100;
      frame_free   = 500;
      step(3);
      while (scan_pending.size() != 0) step();
      step(10);
    end
    result("scan_epochs_errors", errors);
  endtask

  // each condition that closes the policy, applied and then lifted
  task automatic close_policy(input int condition, input bit close);
    case (condition)
      0: cfg.enable = !close;
      1: cfg.fatal = close;
      2: begin
        cfg.cap_unlimited = !close;
        cfg.cap_beats = close ? 16'd0 : 16'd4;
      end
      3: ext_free = close ? 28'd10 : 28'd500;
      default: begin
      end
    endcase
  endtask

  // an offer waiting for the engine is hidden from the cycle its gate closes
  task automatic test_offer_hold();
    int errors;
    int offers;
    errors = 0;
    base_config();
    clear_all();
    cfg.promote_thresh = 6'd5;
    m_thresh = 5;
    frame_free = 1000;
    promo_ready_pct = 0;
    step(2);
    hint(900, 9);
    step(SETTLE);
    if (!promo_valid || promo_page != PAGE_W'(900)) begin
      $display("ERROR hold no offer for page 900");
      errors++;
    end
    for (int condition = 0; condition < 5; condition++) begin
      offers = seen_offers.size();
      case (condition)
        3: frame_free = 100;
        4: begin
          cfg.frame_reserve = 28'd300;
          frame_free = 250;
        end
        default: close_policy(condition, 1);
      endcase
      promo_ready_pct = 100;
      #1;
      for (int i = 0; i < 20; i++) begin
        if (promo_valid) begin
          $display("ERROR hold offer shown while closed by condition %0d", condition);
          errors++;
          break;
        end
        step();
      end
      if (seen_offers.size() != offers) begin
        $display("ERROR hold offer taken while closed by condition %0d", condition);
        errors++;
      end
      promo_ready_pct = 0;
      step();
      close_policy(condition, 0);
      cfg.frame_reserve = 28'd50;
      frame_free = 1000;
      #1;
      if (!promo_valid || promo_page != PAGE_W'(900)) begin
        $display("ERROR hold offer not shown again after condition %0d", condition);
        errors++;
      end
    end
    promo_ready_pct = 100;
    step(2);
    if (seen_offers.size() != 1 || seen_offers[0] != 900) begin
      $display("ERROR hold %0d offers taken", seen_offers.size());
      errors++;
    end
    send_done(900);
    step(SETTLE);
    if (!idle || promo_valid) begin
      $display("ERROR hold not idle after the done");
      errors++;
    end
    result("offer_hidden_while_closed", errors);
  endtask

  // the same for a demotion offer, and the frame watermarks close it too
  task automatic test_demote_hold();
    int errors;
    int taken;
    int page;
    errors = 0;
    base_config();
    clear_all();
    fill_meta();
    ext_free = 500;
    scan_collect = 0;
    scan_err_pct = 0;
    rd_ready_pct = 100;
    demote_ready_pct = 0;
    seen_demotes.delete();
    frame_free = 80;
    for (int i = 0; i < 2000 && !demote_valid; i++) step();
    page = int'(demote_page);
    if (!demote_valid) begin
      $display("ERROR demote hold no offer");
      errors++;
    end
    for (int condition = 0; condition < 5; condition++) begin
      taken = seen_demotes.size();
      if (condition == 4) frame_free = 200;
      else close_policy(condition, 1);
      demote_ready_pct = 100;
      #1;
      for (int i = 0; i < 20; i++) begin
        if (demote_valid) begin
          $display("ERROR demote hold offer shown while closed by condition %0d", condition);
          errors++;
          break;
        end
        step();
      end
      if (seen_demotes.size() != taken) begin
        $display("ERROR demote hold offer taken while closed by condition %0d", condition);
        errors++;
      end
      demote_ready_pct = 0;
      step();
      close_policy(condition, 0);
      frame_free = 80;
      #1;
      if (!demote_valid || int'(demote_page) != page) begin
        $display("ERROR demote hold offer of page %0d not shown again after condition %0d", page,
                 condition);
        errors++;
      end
    end
    demote_ready_pct = 100;
    step(2);
    if (seen_demotes.size() == 0 || seen_demotes[0] != page) begin
      $display("ERROR demote hold offer not taken after the gates opened");
      errors++;
    end
    frame_free = 500;
    step(3);
    while (scan_pending.size() != 0) step();
    step(20);
    if (!idle || demote_valid) begin
      $display("ERROR demote hold not idle");
      errors++;
    end
    result("demote_hidden_while_closed", errors);
  endtask

  // a scan read waiting when the cap drops to zero goes out in the host class
  task automatic test_scan_cap_class();
    int errors;
    int lines;
    errors = 0;
    base_config();
    clear_all();
    fill_meta();
    ext_free = 500;
    scan_collect = 0;
    scan_err_pct = 0;
    scan_errors = 0;
    cfg.cap_unlimited = 1'b0;
    cfg.cap_beats = 16'd4;
    rd_ready_pct = 0;
    frame_free = 80;
    for (int i = 0; i < 100 && !rd_req_valid; i++) step();
    if (!rd_req_valid || rd_req.cls != CLS_MIG) begin
      $display("ERROR cap class no migration class read waiting");
      errors++;
    end
    cfg.cap_beats = 16'd0;
    #1;
    if (!rd_req_valid || rd_req.cls != CLS_HOST) begin
      $display("ERROR cap class waiting read not in the host class at cap zero");
      errors++;
    end
    step(10);
    rd_ready_pct = 100;
    count_lines(60, lines);
    if (lines != 1) begin
      $display("ERROR cap class %0d reads at cap zero, expected the waiting one", lines);
      errors++;
    end
    cfg.cap_beats = 16'd4;
    count_lines(60, lines);
    if (lines < 10) begin
      $display("ERROR cap class scan did not resume");
      errors++;
    end
    frame_free = 500;
    step(3);
    while (scan_pending.size() != 0) step();
    step(20);
    errors += scan_errors;
    result("scan_cap_zero_class", errors);
  endtask

  // reset under traffic of both parts, then the rules from an empty table
  task automatic test_reset();
    int errors;
    errors = 0;
    base_config();
    clear_all();
    fill_meta();
    ext_free = 500;
    scan_collect = 0;
    scan_err_pct = 0;
    cfg.promote_thresh = 6'd30;
    frame_free = 1000;
    auto_done = 1;
    done_delay_max = 20;
    promo_ready_pct = 70;
    rd_ready_pct = 70;
    demote_ready_pct = 70;
    for (int round = 0; round < 4; round++) begin
      int length;
      length = 200 + $urandom_range(400);
      frame_free = (round % 2 == 0) ? 1000 : 60;
      for (int i = 0; i < length; i++) begin
        hot_valid = 1'b1;
        hot_page  = PAGE_W'(40000 + $urandom_range(300));
        hot_count = HOT_W'(1 + $urandom_range(62));
        hot_tier  = TIER_COLD;
        step();
      end
      rst_n = 1'b0;
      hot_valid = 1'b0;
      scan_pending.delete();
      done_queue.delete();
      for (int i = 0; i < 3; i++) begin
        @(posedge clk);
        #1;
        if (i > 0 && (promo_valid || demote_valid || rd_req_valid)) begin
          $display("ERROR valid output during reset");
          errors++;
        end
      end
      auto_done = 0;
      done_valid = 1'b0;
      // a hint in the first cycle after reset is taken
      rst_n = 1'b1;
      m_clear();
      seen_offers.delete();
      seen_demotes.delete();
      scan_expect_line = 0;
      frame_free = 1000;
      m_thresh = 30;
      promo_ready_pct = 100;
      hint(41000, 35);
      m_hint(41000, 35);
      step(SETTLE);
      errors += compare_table("first cycle after reset");
      if (!idle) begin
        $display("ERROR not idle after reset");
        errors++;
      end
      for (int i = 0; i < 60; i++) begin
        exact_hint(41000 + $urandom_range(40), 1 + $urandom_range(62), errors);
        if (m_in_flight.num() > 4) exact_done(pick_in_flight(), errors);
      end
      while (m_in_flight.num() > 0) exact_done(pick_in_flight(), errors);
      auto_done = 1;
      promo_ready_pct = 70;
    end
    auto_done = 0;
    done_valid = 1'b0;
    promo_ready_pct = 100;
    frame_free = 1000;
    step(100);
    result("reset_mid_traffic", errors);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle  = 0;
    base_config();
    hot_valid = 1'b0;
    hot_page = '0;
    hot_tier = TIER_COLD;
    hot_count = '0;
    done_valid = 1'b0;
    done_page = '0;
    done_ok = 1'b0;
    rd_valid = 1'b0;
    rd_info = '0;
    rd_data = '0;
    init = 1'b0;
    promo_ready_pct = 100;
    demote_ready_pct = 100;
    rd_ready_pct = 100;
    auto_done = 0;
    done_valid = 1'b0;
    done_delay_max = 10;
    scan_collect = 0;
    scan_err_pct = 0;
    do_reset(4);
    step(4);

    test_insert_dedupe();
    test_full_table();
    test_crossing_order();
    test_many_crossings();
    test_engine_pages();
    test_gate();
    test_exact_random();
    test_burst();
    test_hint_burst();
    test_hint_every_cycle();
    base_config();
    test_scan_decode();
    test_scan_watermarks();
    test_scan_epochs();
    test_offer_hold();
    test_demote_hold();
    test_scan_cap_class();
    test_reset();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

class bic_test;
  bic_env env;
  host_agent host;
  mem_agent mem;
  apb_agent apb;
  bic_layout layout;
  bit finished;
  int unsigned error_percent;
  int unsigned unaligned_percent = 20;

  function new(bic_env env);
    this.env = env;
    host = env.host;
    mem = env.mem;
    apb = env.apb;
    layout = env.layout;
  endfunction

  // transaction helpers

  function automatic host_txn make_write(bit [37:0] addr, int unsigned len = 0, int unsigned burst = BURST_INCR,
                                         int id = -1, bit partial = 0);
    host_txn txn = new();
    txn.write = 1;
    txn.addr = addr;
    txn.len = len;
    txn.burst = burst;
    txn.id = id < 0 ? $urandom_range(15, 0) : id;
    for (int i = 0; i <= len; i++) begin
      txn.data.push_back(random_line());
      txn.strobe.push_back(partial ? {$urandom(), $urandom()} : '1);
    end
    return txn;
  endfunction

  function automatic host_txn make_read(bit [37:0] addr, int unsigned len = 0, int unsigned burst = BURST_INCR,
                                        int id = -1);
    host_txn txn = new();
    txn.write = 0;
    txn.addr = addr;
    txn.len = len;
    txn.burst = burst;
    txn.id = id < 0 ? $urandom_range(15, 0) : id;
    return txn;
  endfunction

  function automatic bit [37:0] line_addr(longint unsigned page, int unsigned line);
    return 38'(page * 4096 + line * 64);
  endfunction

  task automatic wait_txn(host_txn txn);
    while (!txn.done && !txn.dropped && !stop_requested) @(posedge env.host_vif.clk);
  endtask

  task automatic write_now(bit [37:0] addr, int unsigned len = 0, int unsigned burst = BURST_INCR, int id = -1);
    host_txn txn = make_write(addr, len, burst, id);
    host.submit(txn);
    wait_txn(txn);
  endtask

  task automatic read_now(bit [37:0] addr, int unsigned len = 0, int unsigned burst = BURST_INCR, int id = -1);
    host_txn txn = make_read(addr, len, burst, id);
    host.submit(txn);
    wait_txn(txn);
  endtask

  function automatic host_txn random_txn(longint unsigned page_low, int unsigned pages, int unsigned write_percent,
                                         int unsigned max_len = 63, int unsigned ids = 16,
                                         int unsigned lines = 64);
    longint unsigned page = page_low + $urandom_range(pages - 1, 0);
    int unsigned len;
    int unsigned line;
    int unsigned burst = BURST_INCR;
    bit write = percent_roll() < write_percent;
    int unsigned roll = percent_roll();
    host_txn txn;
    if (roll < 25 && max_len >= 1 && lines >= 2) begin
      int unsigned beats = 2 << $urandom_range(3, 0);
      while (beats > max_len + 1 || beats > lines) beats = beats / 2;
      len = beats - 1;
      burst = BURST_WRAP;
      line = $urandom_range(lines / beats - 1, 0) * beats + $urandom_range(beats - 1, 0);
    end else begin
      roll = percent_roll();
      if (roll < 50 || max_len == 0) len = 0;
      else if (roll < 75) len = $urandom_range(3, 1);
      else if (roll < 90) len = $urandom_range(15, 4);
      else len = $urandom_range(63, 16);
      if (len > max_len) len = max_len;
      if (len > lines - 1) len = lines - 1;
      line = $urandom_range(lines - 1 - len, 0);
    end
    if (write) txn = make_write(line_addr(page, line), len, burst, $urandom_range(ids - 1, 0), percent_roll() < 20);
    else txn = make_read(line_addr(page, line), len, burst, $urandom_range(ids - 1, 0));

    // the low six address bits are ignored, so an INCR burst may start anywhere in its first line
    if (burst == BURST_INCR && percent_roll() < unaligned_percent) txn.addr[5:0] = 6'($urandom_range(63, 1));

    // unsupported bursts and addresses beyond the host size, mixed into good traffic on purpose
    if (error_percent > 0 && percent_roll() < error_percent) begin
      case ($urandom_range(2, 0))
        0: txn.size = $urandom_range(5, 0);
        1: txn.burst = BURST_FIXED;
        default: txn.addr = line_addr(layout.host_pages + $urandom_range(1000, 0), line);
      endcase
    end
    return txn;
  endfunction

  task automatic random_traffic(int unsigned count, longint unsigned page_low, int unsigned pages,
                                int unsigned write_percent, int unsigned max_len = 63, int unsigned window = 96,
                                int unsigned ids = 16, int unsigned lines = 64);
    for (int unsigned i = 0; i < count && !stop_requested; i++) begin
      while (host.pending >= window && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(random_txn(page_low, pages, write_percent, max_len, ids, lines));
    end
    env.wait_host_idle();
  endtask

  // writes one line of every page in a range, many in flight
  task automatic materialize(longint unsigned page_low, int unsigned pages, int unsigned window = 96);
    for (int unsigned i = 0; i < pages && !stop_requested; i++) begin
      while (host.pending >= window && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(make_write(line_addr(page_low + i, $urandom_range(63, 0)), 0, BURST_INCR, $urandom_range(63, 0)));
    end
    env.wait_host_idle();
  endtask

  function automatic void busy_knobs();
    host.gap_percent = 30;
    host.rready_percent = 70;
    host.bready_percent = 70;
    mem.extra_percent = 30;
    mem.ar_ready_percent = 80;
    mem.aw_ready_percent = 80;
    mem.w_ready_percent = 80;
    mem.r_gap_percent = 10;
  endfunction

  function automatic void quiet_knobs();
    host.gap_percent = 0;
    host.rready_percent = 100;
    host.bready_percent = 100;
    mem.extra_percent = 0;
    mem.ar_ready_percent = 100;
    mem.aw_ready_percent = 100;
    mem.w_ready_percent = 100;
    mem.r_gap_percent = 0;
    mem.reorder = 0;
  endfunction

  task automatic expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] data;
    apb.read(addr, data);
    if ((data & mask) != (value & mask)) tb_error($sformatf("%s: register %h is %h, expected %h under mask %h", what,
                                                             addr, data, value, mask));
  endtask

  task automatic read_stat(int n, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    apb.read(REG_STAT_LO + 12'(8 * n), low);
    apb.read(REG_STAT_HI + 12'(8 * n), high);
    value = {high[15:0], low};
  endtask

  task automatic expect_last_error(int cause, int unsigned id, bit [37:0] addr, string what, bit check_addr = 1);
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    apb.read(REG_ERR_LAST_INFO, info);
    apb.read(REG_ERR_LAST_ADDR_LO, low);
    apb.read(REG_ERR_LAST_ADDR_HI, high);
    if (info[4:0] != 5'(cause) || info[31:16] != 16'(id) || (check_addr && {high[5:0], low} != addr))
      tb_error($sformatf("%s: last error cause %0d id %0d addr %h, expected cause %0d id %0d addr %h", what, info[4:0],
                         info[31:16], {high[5:0], low}, cause, id, addr));
  endtask

  task automatic read_record(bit last, output int cause, output int unsigned id, output bit [37:0] addr,
                             output bit valid);
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    bit [11:0] base = last ? REG_ERR_LAST_INFO : REG_ERR_FIRST_INFO;
    apb.read(base, info);
    apb.read(base + 12'h4, low);
    apb.read(base + 12'h8, high);
    cause = int'(info[4:0]);
    id = info[31:16];
    valid = info[8];
    addr = {high[5:0], low};
  endtask

  task automatic expect_record(bit last, int cause, int unsigned id, bit [37:0] addr, string what,
                               bit check_addr = 1);
    int seen_cause;
    int unsigned seen_id;
    bit [37:0] seen_addr;
    bit valid;
    read_record(last, seen_cause, seen_id, seen_addr, valid);
    if (!valid || seen_cause != cause || seen_id != id || (check_addr && seen_addr != addr))
      tb_error($sformatf("%s: %s record valid %0d cause %0d id %0d addr %h, expected cause %0d id %0d addr %h", what,
                         last ? "last" : "first", valid, seen_cause, seen_id, seen_addr, cause, id, addr));
  endtask

  task automatic expect_error_count(int unsigned count, bit overflow, string what);
    bit [31:0] value;
    apb.read(REG_ERR_COUNT, value);
    if (value[15:0] != 16'(count) || value[31] != overflow)
      tb_error($sformatf("%s: ERR_COUNT %h, expected count %0d overflow %0d", what, value, count, overflow));
  endtask

  // for records whose ID and address the specification leaves open
  task automatic expect_last_cause(int cause, string what);
    bit [31:0] info;
    apb.read(REG_ERR_LAST_INFO, info);
    if (info[4:0] != 5'(cause)) tb_error($sformatf("%s: last error cause %0d, expected %0d", what, info[4:0], cause));
  endtask

  task automatic check_txn_resp(host_txn txn, bit [1:0] resp, string what);
    foreach (txn.resp_seen[i])
      if (txn.resp_seen[i] != resp) begin
        tb_error($sformatf("%s: %s response %0d, expected %0d", what, txn.describe(), txn.resp_seen[i], resp));
        break;
      end
  endtask

  // dispatch

  task automatic run(string name);
    void'($value$plusargs("unaligned=%d", unaligned_percent));
    case (name)
      "smoke": smoke();
      "hot_directed": hot_directed();
      "hot_random": hot_random();
      "zero_page": zero_page();
      "zero_two_writes": zero_two_writes();
      "zero_fill_race": zero_fill_race();
      "rw_collide": rw_collide();
      "meta_miss_many": meta_miss_many();
      "meta_writeback": meta_writeback();
      "full_tags": full_tags();
      "mem_outstanding": mem_outstanding();
      "frame_exhaust": frame_exhaust();
      "cap_zero": cap_test(0);
      "cap_unlimited": cap_test(1);
      "cmd_while_busy": cmd_while_busy();
      "reset_mid_traffic": reset_mid_traffic();
      "reset_first_cycle": reset_first_cycle();
      "zero_random": zero_random();
      "o2_drain_order": o2_drain_order();
      "err_burst": err_burst();
      "narrow_long": narrow_long();
      "mem_error": mem_error();
      "meta_fill_error": meta_fill_error();
      "fatal_wb": fatal_wb();
      "mem_split": mem_split();
      "demote_write_race": demote_write_race();
      "proto_two_writes": proto_two_writes();
      "proto_replay_pass": proto_replay_pass();
      "cmd_refused_inflight": cmd_refused_inflight();
      "enable_edge": enable_edge();
      "err_log": err_log();
      "reject_order": reject_order();
      "regs_header": regs_header();
      "regs_access": regs_access();
      "init_bad_layout": init_bad_layout();
      "fatal_spill": fatal_spill();
      "fatal_refill": fatal_refill();
      "meta_invalid": meta_invalid();
      "irq_causes": irq_causes();
      "stats_basic": stats_basic();
      "epoch_stamp": epoch_stamp();
      "fill_burst": fill_burst();
      "mig_race": mig_race();
      "perf_latency": perf_latency();
      "perf_write_queue": perf_write_queue();
      "perf_hot_random": perf_hot_random(2048, "cached footprint", 1);
      "perf_hot_large": perf_hot_random(4096, "large footprint", 1);
      "perf_write_tags_full": perf_write_tags_full();
      default: begin
        bit known;
        run_cold(name, known);
        if (!known) run_mig(name, known);
        if (!known) run_regs(name, known);
        if (!known) run_space(name, known);
        if (!known) run_cov(name, known);
        if (!known) run_meet(name, known);
        if (!known) tb_error($sformatf("unknown test %s", name));
      end
    endcase
    ownership_after(name);
    finished = 1;
  endtask

  // tests

  task automatic smoke();
    layout.place(1024, 64);
    env.start();
    write_now(line_addr(1, 0));
    read_now(line_addr(1, 0));
    write_now(line_addr(2, 4), 3);
    read_now(line_addr(2, 5), 3, BURST_WRAP);
    read_now(line_addr(3, 0), 7);
    env.flush_and_check();
  endtask

  task automatic hot_directed();
    layout.place(1024, 64);
    env.start();
    for (int page = 1; page <= 4; page++) write_now(line_addr(page, 0), 63, BURST_INCR, page);
    for (int page = 1; page <= 4; page++) begin
      for (int len = 0; len < 64; len += 7) read_now(line_addr(page, 63 - len), len);
      for (int beats = 2; beats <= 16; beats *= 2)
        for (int line = 0; line < 64; line += 5) read_now(line_addr(page, line), beats - 1, BURST_WRAP);
    end
    for (int i = 0; i < 64; i++) begin
      host_txn txn = make_write(line_addr(1 + i % 4, $urandom_range(60, 0)), $urandom_range(3, 0), BURST_INCR, -1, 1);
      host.submit(txn);
    end
    env.wait_host_idle();
    for (int page = 1; page <= 4; page++) read_now(line_addr(page, 0), 63);
    for (int i = 0; i < 200; i++) host.submit(random_txn(1, 4, 50, 15, 4));
    env.wait_host_idle();
    env.flush_and_check();
  endtask

  task automatic hot_random();
    layout.place(2048, 256);
    env.start();
    materialize(40, 96);
    busy_knobs();
    error_percent = 3;
    random_traffic(1500, 40, 96, 50);
    env.flush_and_check();
    mem.interleave = 1;
    random_traffic(1500, 30, 120, 60);
    env.flush_and_check();
  endtask

  task automatic zero_page();
    longint unsigned meta;
    layout.place(1024, 64);
    env.start();
    meta = longint'(layout.meta_base) * 512;
    mem.set_watch(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    for (int page = 10; page < 20; page++) begin
      read_now(line_addr(page, 0), 63);
      read_now(line_addr(page, 9), 7, BURST_WRAP);
    end
    if (mem.watch_reads != 0 || mem.watch_writes != 0) tb_error("reads of zero pages touched the frame pool");

    // with the entries cached, the metadata lines of these pages are not touched either
    mem.set_watch(meta + 10 * 16, 10 * 16);
    for (int page = 10; page < 20; page++) for (int i = 0; i < 4; i++) read_now(line_addr(page, $urandom_range(63, 0)));
    if (mem.watch_reads != 0 || mem.watch_writes != 0)
      tb_error("reads of zero pages with cached entries accessed their metadata");

    // first writes, then the rest of each page still reads as zero
    for (int page = 10; page < 20; page++) write_now(line_addr(page, page), 0, BURST_INCR, -1);
    for (int page = 10; page < 20; page++) read_now(line_addr(page, 0), 63);
    for (int page = 20; page < 30; page++) write_now(line_addr(page, 5), 3, BURST_WRAP);
    for (int page = 20; page < 30; page++) read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  // two or more writes to different lines of one zero page close together start exactly one fill
  task automatic zero_two_writes();
    bit [31:0] free_count;
    layout.place(1024, 256);
    env.start();
    for (int gap = 0; gap < 4; gap++) begin
      for (int i = 0; i < 16; i++) begin
        longint unsigned page = 100 + gap * 16 + i;
        if (i % 2 == 0) read_now(line_addr(page, 9));
        host.submit(make_write(line_addr(page, 0), 0, BURST_INCR, 1));
        env.wait_cycles(gap);
        host.submit(make_write(line_addr(page, 1), 0, BURST_INCR, 2));
        if (i % 4 == 3) host.submit(make_write(line_addr(page, 2), 0, BURST_INCR, 3));
        env.wait_host_idle();
      end
    end
    for (int i = 0; i < 16; i++) begin
      for (int line = 0; line < 4; line++) host.submit(make_write(line_addr(200 + i, line * 3), 0, BURST_INCR, line));
      env.wait_host_idle();
    end
    for (int page = 100; page < 216; page++) read_now(line_addr(page, 0), 3);
    env.flush_and_check();
    apb.read(REG_FREE_COUNT, free_count);
    if (free_count != bm_free_frames())
      tb_error($sformatf("free frames %0d after 80 pages were written, expected %0d", free_count, bm_free_frames()));
  endtask

  // the fill's zero beats are held back in memory while the replayed host writes are short
  task automatic zero_fill_race();
    layout.place(1024, 128);
    env.start();
    mem.long_burst_extra = 150;
    mem.reorder = 1;
    for (int page = 300; page < 340; page++) begin
      if (page % 2 == 0) read_now(line_addr(page, 20));
      for (int line = 0; line < 4; line++) host.submit(make_write(line_addr(page, line), 0, BURST_INCR, line + page % 3));
      host.submit(make_read(line_addr(page, 0), 3, BURST_WRAP, 7));
      if (page % 4 == 0) env.wait_host_idle();
    end
    env.wait_host_idle();
    mem.long_burst_extra = 0;
    for (int page = 300; page < 340; page++) read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  task automatic rw_collide();
    layout.place(1024, 64);
    env.start();
    busy_knobs();
    host.gap_percent = 10;
    materialize(5, 2);
    random_traffic(2500, 5, 2, 50, 3, 64, 8, 4);
    random_traffic(800, 7, 1, 50, 1, 64, 8, 2);
    env.flush_and_check();
  endtask

  // pages that share a cache set evict each other, and bursts of requests land on a missing entry
  task automatic meta_miss_many();
    layout.place(16384, 512);
    env.start();
    busy_knobs();
    for (int k = 0; k < 16; k++) write_now(line_addr(7 + 512 * k, 0));
    for (int round = 0; round < 48 && !stop_requested; round++) begin
      longint unsigned page = 7 + 512 * (round % 16);
      for (int i = 0; i < 40; i++) host.submit(random_txn(page, 1, 50, 3, 16));
      if (round % 4 == 3) env.wait_host_idle();
    end
    env.wait_host_idle();

    // more than 2,048 pages, mostly zero-page reads so that the run stays short
    for (int i = 0; i < 3000 && !stop_requested; i++) begin
      longint unsigned page = 1000 + i;
      while (host.pending >= 96) @(posedge env.host_vif.clk);
      if (i % 16 == 0) host.submit(make_write(line_addr(page, i % 64)));
      else host.submit(make_read(line_addr(page, i % 64), $urandom_range(3, 0)));
    end
    env.wait_host_idle();
    for (int i = 0; i < 3000; i += 16) read_now(line_addr(1000 + i, i % 64));
    env.flush_and_check();
  endtask

  // one dirty entry is evicted and refilled while its write-back is held in memory
  task automatic meta_writeback();
    layout.place(4096, 64);
    env.start();
    for (int round = 0; round < 6; round++) begin
      longint unsigned page = 33 + round;
      write_now(line_addr(page, 3), 1);
      mem.write_extra = round % 2 ? 200 : 0;
      for (int k = 1; k <= 4; k++) host.submit(make_read(line_addr(page + 512 * k, 0)));
      env.wait_host_idle();
      read_now(line_addr(page, 3), 1);
      write_now(line_addr(page, 4));
      for (int k = 1; k <= 4; k++) host.submit(make_read(line_addr(page + 512 * k, 1)));
      host.submit(make_read(line_addr(page, 4)));
      host.submit(make_write(line_addr(page, 5)));
      host.submit(make_read(line_addr(page, 3), 2));
      env.wait_host_idle();
      mem.write_extra = 0;
    end
    env.flush_and_check();
  endtask

  // responses held back until the tags and buffers fill, then released
  task automatic full_tags();
    layout.place(1024, 64);
    env.start();
    materialize(1, 8);
    for (int pass = 0; pass < 3; pass++) begin
      int unsigned read_len = pass == 0 ? 0 : (pass == 1 ? 3 : 15);
      int unsigned write_len = pass == 0 ? 0 : (pass == 1 ? 1 : 63);
      host.hold_responses = 1;
      for (int i = 0; i < 80; i++) host.submit(make_read(line_addr(1 + i % 8, 0), read_len, BURST_INCR, i % 5));
      for (int i = 0; i < (pass == 2 ? 4 : 80); i++)
        host.submit(make_write(line_addr(1 + i % 8, 0), write_len, BURST_INCR, i % 3));
      env.wait_cycles(1500);
      tb_note($sformatf("pass %0d: %0d reads and %0d writes accepted while responses are held", pass,
                        host.reads_accepted, host.writes_accepted));
      if (host.reads_accepted == 0 || host.writes_accepted == 0) tb_error("nothing accepted while responses are held");
      if (pass == 0 && (host.reads_accepted < TAGS || host.writes_accepted < TAGS))
        tb_error($sformatf("%0d single-beat reads and %0d writes accepted with every response held, expected at least %0d of each",
                           host.reads_accepted, host.writes_accepted, TAGS));
      last_progress = cycle;
      host.hold_responses = 0;
      env.wait_host_idle();
    end
    busy_knobs();
    host.rready_percent = 5;
    host.bready_percent = 5;
    mem.interleave = 1;
    random_traffic(400, 1, 8, 50, 15);
    env.flush_and_check();
  endtask

  bit outstanding_watch_on;
  int unsigned outstanding_both_max;

  // the most memory reads and writes outstanding in one cycle, counting the lesser of the two
  task automatic outstanding_watch();
    outstanding_both_max = 0;
    while (outstanding_watch_on && !stop_requested) begin
      int unsigned both;
      @(posedge env.host_vif.clk);
      both = mem.reads_outstanding < mem.writes_outstanding ? mem.reads_outstanding : mem.writes_outstanding;
      if (both > outstanding_both_max) outstanding_both_max = both;
    end
  endtask

  // The DRAM model answers nothing for 1,500 cycles while single-beat reads and writes to distinct lines of cached
  // hot pages are offered, 80 of each, first reads alone, then writes alone, then both. Every one of them is a memory
  // transfer of its own, so the memory port must reach 64 reads and 64 writes outstanding, also at once.
  task automatic mem_outstanding();
    localparam int unsigned HOLD = 1500;
    localparam int unsigned REQUESTS = 80;
    string labels[3] = '{"reads alone", "writes alone", "together"};
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    materialize(1, 16);
    for (int phase = 0; phase < 3 && !stop_requested; phase++) begin
      mem.reads_outstanding_max = 0;
      mem.writes_outstanding_max = 0;
      outstanding_watch_on = 1;
      fork
        outstanding_watch();
      join_none
      mem.latency = DRAM_LATENCY + HOLD;
      for (int i = 0; i < REQUESTS; i++) begin
        if (phase != 1) host.submit(make_read(line_addr(1 + i % 16, i / 16), 0, BURST_INCR, i % 64));
        if (phase != 0) host.submit(make_write(line_addr(1 + i % 16, 32 + i / 16), 0, BURST_INCR, i % 64));
      end
      env.wait_cycles(HOLD / 2);
      tb_note($sformatf("%s: %0d reads and %0d writes accepted and %0d and %0d outstanding in memory, %0d cycles into the hold",
                        labels[phase], host.reads_accepted, host.writes_accepted, mem.reads_outstanding,
                        mem.writes_outstanding, HOLD / 2));
      mem.latency = DRAM_LATENCY;
      env.wait_host_idle();
      outstanding_watch_on = 0;
      if (phase != 1)
        print_figure({"memory reads outstanding, ", labels[phase]}, real'(mem.reads_outstanding_max), real'(MEM_IDS), 0,
                     "transfers");
      if (phase != 0)
        print_figure({"memory writes outstanding, ", labels[phase]}, real'(mem.writes_outstanding_max), real'(MEM_IDS),
                     0, "transfers");
      if (phase == 2)
        print_figure("memory reads and writes outstanding at once", real'(outstanding_both_max), real'(MEM_IDS), 0,
                     "each");
    end
    env.flush_and_check();
  endtask

  // An allocation failure is logged by the migration (page address, slot as ID) and by the write that waited on it.
  // When both arrive in one cycle only one is recorded, so either record may stand in both places.
  task automatic alloc_records_check(longint unsigned page, host_txn write);
    int cause[2];
    int unsigned id[2];
    bit [37:0] addr[2];
    bit valid[2];
    bit is_slot[2];
    bit is_write[2];
    for (int last = 0; last < 2; last++) begin
      read_record(last, cause[last], id[last], addr[last], valid[last]);
      is_slot[last] = valid[last] && cause[last] == CAUSE_ALLOC && id[last] < 8 && addr[last] == line_addr(page, 0);
      is_write[last] = valid[last] && cause[last] == CAUSE_ALLOC && id[last] == write.id &&
          addr[last] == {write.addr[37:6], 6'd0};
      if (!is_slot[last] && !is_write[last])
        tb_error($sformatf("allocation failure: %s record valid %0d cause %0d id %0d addr %h is neither the migration's (page %h) nor the write's (id %0d addr %h)",
                           last ? "last" : "first", valid[last], cause[last], id[last], addr[last],
                           line_addr(page, 0), write.id, {write.addr[37:6], 6'd0}));
    end
    if (is_write[0] && !is_write[1]) tb_error("allocation failure: the write was recorded before its migration");
  endtask

  // the frame pool runs dry above the reserve
  task automatic frame_exhaust();
    host_txn first;
    host_txn second;
    longint unsigned refusals;
    layout.place(256, 16);
    layout.frame_reserve = 2;
    env.start();
    apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_ALLOC_FAIL);
    for (int page = 0; page < 14; page++) write_now(line_addr(page, page));
    if (apb.vif.irq) tb_error("IRQ high before the pool ran dry");
    expect_reg(REG_FREE_COUNT, '1, 2, "free frames at the reserve");

    apb.write(REG_ERR_CLEAR, 1);
    first = make_write(line_addr(14, 3) | 38'h9, 1, BURST_INCR, 1);
    host.submit(first);
    wait_txn(first);
    if (first.resp_seen.size() == 0 || first.resp_seen[0] != RESP_SLVERR) tb_error("write without a frame did not fail");
    env.wait_cycles(4);
    if (!apb.vif.irq) tb_error("IRQ not raised on allocation failure");
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL, 32'(1) << IRQ_ALLOC_FAIL, "ALLOC_FAIL");
    expect_error_count(2, 0, "one refused fill with one write");
    alloc_records_check(14, first);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL);
    env.wait_cycles(2);
    if (apb.vif.irq) tb_error("IRQ still high after ALLOC_FAIL was cleared");

    // back-to-back writes to one page both fail, and the page still reads as zero
    first = make_write(line_addr(15, 0), 0, BURST_INCR, 2);
    second = make_write(line_addr(15, 1), 0, BURST_INCR, 3);
    host.submit(first);
    host.submit(second);
    host.submit(make_read(line_addr(15, 0), 1, BURST_INCR, 4));
    env.wait_host_idle();
    read_now(line_addr(14, 0), 63);
    for (int page = 0; page < 14; page++) write_now(line_addr(page, 63 - page));
    for (int page = 0; page < 14; page++) read_now(line_addr(page, 0), 63);
    read_stat(STAT_ALLOC_REFUSED, refusals);
    if (refusals == 0) tb_error("allocation refusal counter is zero");
    expect_reg(REG_FREE_COUNT, '1, 32'(bm_free_frames()), "free frames after the failures");
    env.flush_and_check();
  endtask

  task automatic cap_test(bit unlimited);
    layout.place(2048, 256);
    layout.cap = unlimited ? 32'h8000_0000 : 32'h0;
    layout.cap_interval = 16;
    env.start();
    busy_knobs();
    mem.interleave = !unlimited;
    random_traffic(1500, 64, 160, 50, 15);
    env.flush_and_check();
    random_traffic(600, 200, 40, 70, 15);
    env.flush_and_check();
  endtask

  // INIT and FLUSH are refused while traffic is in flight or the block is not idle
  task automatic cmd_while_busy();
    host_txn reads[$];
    host_txn writes[$];
    bit [31:0] status;
    bit [31:0] irq;
    bit [31:0] count_before;
    bit [31:0] count_after;
    layout.place(1024, 128);
    env.start();
    materialize(1, 32);
    busy_knobs();

    // enabled and busy
    for (int i = 0; i < 200; i++) host.submit(random_txn(1, 32, 50, 7));
    env.wait_cycles(100);
    apb.read(REG_ERR_COUNT, count_before);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE);
    apb.write(REG_CMD, 32'(1) << CMD_INIT);
    apb.read(REG_STATUS, status);
    if (status[ST_INIT_BUSY]) tb_error("INIT accepted while enabled");
    expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << CMD_INIT, 0, "INIT while enabled", 0);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    apb.read(REG_STATUS, status);
    if (status[ST_FLUSH_BUSY]) tb_error("FLUSH accepted while enabled");
    apb.read(REG_ERR_COUNT, count_after);
    if (count_after[15:0] < count_before[15:0] + 2) tb_error("refused commands were not counted");
    env.wait_host_idle();

    // disabled but not idle: responses held so that accepted requests stay outstanding
    quiet_knobs();
    host.hold_responses = 1;
    for (int i = 0; i < 8; i++) begin
      host_txn txn = make_read(line_addr(1 + i, 0), 3);
      reads.push_back(txn);
      host.submit(txn);
      txn = make_write(line_addr(1 + i, 8), 1);
      writes.push_back(txn);
      host.submit(txn);
    end
    env.wait_cycles(200);
    foreach (reads[i]) if (!reads[i].accepted) tb_error("read not accepted while responses are held");
    foreach (writes[i]) if (!writes[i].accepted) tb_error("write not accepted while responses are held");
    env.set_enable(0);
    apb.read(REG_STATUS, status);
    if (status[ST_IDLE]) tb_error("STATUS.IDLE set with requests outstanding");
    apb.write(REG_CMD, 32'(1) << CMD_INIT);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    env.wait_cycles(50);
    apb.read(REG_STATUS, status);
    if (status[ST_INIT_BUSY] || status[ST_FLUSH_BUSY]) tb_error("command accepted while not idle");
    apb.read(REG_IRQ_STATUS, irq);
    if (irq[IRQ_CMD_DONE]) tb_error("CMD_DONE set by a refused command");
    expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << CMD_FLUSH, 0, "FLUSH while not idle", 0);
    last_progress = cycle;
    host.hold_responses = 0;
    env.wait_host_idle();

    // requests while disabled are rejected and change nothing
    for (int page = 1; page < 5; page++) begin
      host_txn txn = make_write(line_addr(page, 8), 1);
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, "write while disabled");
      writes.push_back(txn);
    end
    expect_last_error(CAUSE_DISABLED, writes[$].id, line_addr(4, 8), "write while disabled");
    env.set_enable(1);
    for (int page = 1; page < 33; page++) read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  task automatic reset_mid_traffic();
    layout.place(1024, 128);
    for (int round = 0; round < 3; round++) begin
      env.start();
      materialize(1, 16);
      busy_knobs();
      for (int i = 0; i < 400; i++) host.submit(random_txn(1, 40, 50, 15));
      env.wait_cycles($urandom_range(1500, 200));
      tb_note($sformatf("reset with %0d requests pending", host.pending));
      env.pulse_reset($urandom_range(6, 2));
      env.wait_cycles($urandom_range(5, 0));
      quiet_knobs();
    end
    env.start();
    busy_knobs();
    random_traffic(600, 1, 40, 50, 15);
    env.flush_and_check();
  endtask

  // random traffic straight after INIT, so that many zero-page fills are in flight at once
  task automatic zero_random();
    layout.place(1024, 128);
    env.start();
    busy_knobs();
    random_traffic(600, 1, 40, 50, 15);
    env.flush_and_check();
    random_traffic(600, 100, 60, 50, 15);
    env.flush_and_check();
  endtask

  // a host read and write and an APB access presented in the first cycle after reset ends, after traffic
  task automatic reset_first_cycle();
    host_txn read;
    host_txn write;
    bit [31:0] data;
    bit slverr;
    int rounds = 5;
    layout.place(1024, 64);
    for (int round = 0; round < rounds && !stop_requested; round++) begin
      bit apb_write = round % 2;
      if (round > 0) begin
        env.start();
        materialize(1, 8);
        busy_knobs();
        for (int i = 0; i < 150; i++) host.submit(random_txn(1, 8, 50, 7));
        env.wait_cycles($urandom_range(400, 40));
        tb_note($sformatf("reset with %0d requests pending", host.pending));
      end
      @(negedge env.host_vif.clk);
      env.host_vif.rst_n = 0;
      env.reset();
      apb.reset();
      repeat ($urandom_range(5, 2)) @(negedge env.host_vif.clk);
      quiet_knobs();
      read = make_read(line_addr(1, 0), 1, BURST_INCR, 5);
      write = make_write(line_addr(1, 0), 0, BURST_INCR, 6);
      read.check_resp = 0;
      write.check_resp = 0;
      host.submit(read);
      host.submit(write);
      env.host_vif.rst_n = 1;
      env.drive();
      if (apb_write) begin
        apb.transfer(1, REG_IRQ_ENABLE, 32'h1b, data, slverr, 1);
        if (slverr) tb_error("IRQ_ENABLE write in the first cycle after reset got PSLVERR");
      end else begin
        apb.transfer(0, REG_ID, 0, data, slverr, 1);
        if (slverr || data != ID_VALUE)
          tb_error($sformatf("ID read in the first cycle after reset: %h, error %0d", data, slverr));
      end
      wait_txn(read);
      wait_txn(write);
      if (read.accept_cycle < 0 || write.accept_cycle < 0) tb_error("request after reset not accepted");
      check_txn_resp(read, RESP_SLVERR, "read in the first cycle after reset");
      check_txn_resp(write, RESP_SLVERR, "write in the first cycle after reset");
      if (read.resp_seen.size() != 2) tb_error($sformatf("read after reset answered with %0d beats",
                                                         read.resp_seen.size()));
      expect_reg(REG_STATUS, 32'h7f, 32'h1, "STATUS after reset");
      expect_reg(REG_CAP, '1, 32'h8000_0000, "CAP after reset");
      expect_reg(REG_IRQ_ENABLE, '1, apb_write ? 32'h1b : 32'h0, "IRQ_ENABLE after reset");
      expect_error_count(2, 0, "two requests rejected after reset");
      if (read.accept_cycle != write.accept_cycle) begin
        host_txn later = read.accept_cycle > write.accept_cycle ? read : write;
        expect_record(1, CAUSE_DISABLED, later.id, {later.addr[37:6], 6'd0}, "last request after reset");
      end
      apb.write(REG_IRQ_ENABLE, 0);
    end
    env.start();
    busy_knobs();
    random_traffic(300, 1, 8, 50, 7);
    env.flush_and_check();
  endtask

  // a write parks on a fill, a read of its line on the write, and a second read of the same ID gets zeros
  task automatic o2_drain_order();
    layout.place(1024, 64);
    env.start();
    for (int i = 0; i < 24; i++) begin
      longint unsigned page = 50 + i;
      if (i % 2 == 0) read_now(line_addr(page, 30));
      host.rready_percent = i % 3 == 0 ? 30 : 100;
      host.submit(make_write(line_addr(page, 0), 0, BURST_INCR, 1));
      host.submit(make_read(line_addr(page, 0), 0, BURST_INCR, 2));
      host.submit(make_read(line_addr(page, 5), i % 4 == 1 ? 3 : 0, BURST_INCR, 2));
      if (i % 3 == 2) host.submit(make_read(line_addr(page, 0), 1, BURST_WRAP, 2));
      env.wait_host_idle();
    end
    host.rready_percent = 100;
    env.flush_and_check();
  endtask

  // unsupported bursts and addresses beyond the host size are rejected without effect
  task automatic err_burst();
    host_txn txn;
    longint unsigned rejected_before;
    longint unsigned rejected_after;
    int unsigned expected = 0;
    layout.place(1024, 64);
    env.start();
    materialize(1, 4);
    read_stat(STAT_REJECTED, rejected_before);
    for (int write = 0; write < 2; write++) begin
      for (int kind = 0; kind < 9; kind++) begin
        bit [37:0] addr = line_addr(1 + kind % 4, 8);
        int unsigned len = 0;
        int unsigned size = 6;
        int unsigned burst = BURST_INCR;
        bit [1:0] resp = RESP_SLVERR;
        int cause = CAUSE_BURST;
        case (kind)
          0: size = 2;
          1: begin
            size = 5;
            len = 1;
          end
          2: burst = BURST_FIXED;
          3: burst = 3;
          4: begin
            burst = BURST_WRAP;
            len = 2;
          end
          5: begin
            burst = BURST_WRAP;
            len = 31;
            addr = line_addr(2, 0);
          end
          6: begin
            addr = line_addr(3, 60);
            len = 7;
          end
          7: begin
            addr = line_addr(layout.host_pages, 0);
            resp = RESP_DECERR;
            cause = CAUSE_RANGE;
          end
          default: begin
            addr = 38'h3f_ffff_ffc0;
            resp = RESP_DECERR;
            cause = CAUSE_RANGE;
          end
        endcase
        txn = write ? make_write(addr, len, burst, 9 + kind) : make_read(addr, len, burst, 9 + kind);
        txn.size = size;
        host.submit(txn);
        if (kind % 3 == 0) host.submit(random_txn(1, 4, 50, 3));
        wait_txn(txn);
        check_txn_resp(txn, resp, "rejected burst");
        if (!write && txn.beats_seen != len + 1) tb_error($sformatf("%s answered with %0d beats", txn.describe(),
                                                                    txn.beats_seen));
        expected++;
        env.wait_host_idle();
        expect_last_error(cause, 9 + kind, addr, txn.describe());
      end
    end
    read_stat(STAT_REJECTED, rejected_after);
    if (rejected_after - rejected_before != expected)
      tb_error($sformatf("rejection counter moved by %0d, expected %0d", rejected_after - rejected_before, expected));
    for (int page = 1; page < 5; page++) read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  // the first rejection condition that applies decides the response and the cause
  task automatic reject_order();
    host_txn txn;

    // out of reset HOST_PAGES is zero, so every page is also out of range
    env.wait_cycles(20);
    for (int kind = 0; kind < 2; kind++) begin
      txn = kind ? make_write(line_addr(1, 2), 0, BURST_INCR, 17) : make_read(line_addr(1, 2), 0, BURST_INCR, 16);
      host.submit(txn);
      wait_txn(txn);
      env.wait_cycles(4);
      check_txn_resp(txn, RESP_SLVERR, "request after reset, long after the first cycle");
      expect_last_error(CAUSE_DISABLED, txn.id, line_addr(1, 2), txn.describe());
    end

    layout.place(512, 32);
    env.start();
    materialize(1, 2);
    for (int enable = 0; enable < 2; enable++) begin
      env.set_enable(enable);
      for (int kind = 0; kind < 4; kind++) begin
        bit write = kind % 2;
        bit [37:0] addr = kind < 2 ? line_addr(layout.host_pages + 5, 3) : line_addr(1, 3);
        txn = write ? make_write(addr, 0, BURST_INCR, 20 + kind) : make_read(addr, 0, BURST_INCR, 20 + kind);
        if (kind >= 2 || enable) txn.burst = BURST_FIXED;
        host.submit(txn);
        wait_txn(txn);
        env.wait_cycles(4);
        if (!enable) begin
          check_txn_resp(txn, RESP_SLVERR, "request while disabled");
          expect_last_error(CAUSE_DISABLED, txn.id, addr, txn.describe());
        end else if (kind < 2) begin
          check_txn_resp(txn, RESP_SLVERR, "unsupported burst beyond the host size");
          expect_last_error(CAUSE_BURST, txn.id, addr, txn.describe());
        end else begin
          check_txn_resp(txn, RESP_SLVERR, "unsupported burst");
          expect_last_error(CAUSE_BURST, txn.id, addr, txn.describe());
        end
      end
    end
    read_now(line_addr(1, 0), 63);
    env.flush_and_check();
  endtask

  // a legal narrow burst longer than the write buffer is rejected, not hung
  task automatic narrow_long();
    host_txn narrow[$];
    host_txn behind[$];
    layout.place(1024, 64);
    env.start();
    materialize(1, 4);
    for (int i = 0; i < 4; i++) begin
      host_txn txn = make_write(line_addr(1 + i, 16 * (i % 4)), 255, BURST_INCR, 3);
      txn.size = 2;
      host.submit(txn);
      narrow.push_back(txn);
      txn = make_write(line_addr(1 + i, 1), 0, BURST_INCR, 4);
      host.submit(txn);
      behind.push_back(txn);
      txn = make_read(line_addr(1 + i, 16 * (i % 4)), 255, BURST_INCR, 3);
      txn.size = 2;
      host.submit(txn);
      narrow.push_back(txn);
      txn = make_read(line_addr(1 + i, 1), 0, BURST_INCR, 4);
      host.submit(txn);
      behind.push_back(txn);
      for (int k = 0; k < 3; k++) begin
        txn = make_write(line_addr(1 + i, 20 + k), k, BURST_INCR, 6 + k);
        host.submit(txn);
        behind.push_back(txn);
        txn = make_read(line_addr(1 + i, 20 + k), k, BURST_INCR, 9 + k);
        host.submit(txn);
        behind.push_back(txn);
      end
      if (i == 2) begin
        txn = make_write(line_addr(2, 0), 255, BURST_INCR, 5);
        txn.size = 0;
        host.submit(txn);
        narrow.push_back(txn);
      end
    end

    // every request behind the narrow bursts completes with OKAY within a bound
    foreach (behind[i]) begin
      longint limit = cycle + 4000;
      while (!behind[i].done && !stop_requested && cycle < limit) @(posedge env.host_vif.clk);
      if (!behind[i].done) begin
        tb_error($sformatf("%s behind the narrow bursts did not complete", behind[i].describe()));
        break;
      end
      check_txn_resp(behind[i], RESP_OKAY, "request behind a narrow burst");
    end
    env.wait_host_idle();
    foreach (narrow[i]) begin
      check_txn_resp(narrow[i], RESP_SLVERR, "narrow burst");
      if (narrow[i].resp_seen.size() != (narrow[i].write ? 1 : 256))
        tb_error($sformatf("%s answered with %0d responses", narrow[i].describe(), narrow[i].resp_seen.size()));
    end
    busy_knobs();
    random_traffic(200, 1, 4, 50, 15);
    env.flush_and_check();
  endtask

  // memory errors on the data of a hot page
  task automatic mem_error();
    host_txn txn;
    longint unsigned frame;
    layout.place(1024, 64);
    env.start();
    write_now(line_addr(9, 0), 63);
    env.flush_and_check();
    frame = longint'(bm_dram_entry_loc(9)) * 512;
    mem.inject_read_error(frame + 3 * 64, 64);
    txn = make_read(line_addr(9, 0) | 38'h21, 7, BURST_INCR, 2);
    txn.check_resp = 0;
    host.submit(txn);
    wait_txn(txn);
    foreach (txn.resp_seen[i])
      if (txn.resp_seen[i] != (i == 3 ? RESP_SLVERR : RESP_OKAY))
        tb_error($sformatf("read with a memory error on beat 3: beat %0d response %0d", i, txn.resp_seen[i]));
    expect_last_error(CAUSE_HOST_MEM, 2, line_addr(9, 0), "read memory error");

    // a wrap burst starting at line 14 covers lines 12 to 15 and is logged with line 12
    mem.clear_errors();
    mem.inject_read_error(frame + 13 * 64, 64);
    txn = make_read(line_addr(9, 14), 3, BURST_WRAP, 6);
    txn.check_resp = 0;
    host.submit(txn);
    wait_txn(txn);
    foreach (txn.resp_seen[i])
      if (txn.resp_seen[i] != (i == 3 ? RESP_SLVERR : RESP_OKAY))
        tb_error($sformatf("wrap read with a memory error on line 13: beat %0d response %0d", i, txn.resp_seen[i]));
    expect_last_error(CAUSE_HOST_MEM, 6, line_addr(9, 12), "wrap read memory error");
    mem.clear_errors();

    mem.inject_write_error(frame + 5 * 64, 64);
    txn = make_write(line_addr(9, 5), 0, BURST_INCR, 3);
    txn.check_resp = 0;
    txn.poison_on_error = 1;
    host.submit(txn);
    wait_txn(txn);
    if (txn.resp_seen.size() == 0 || txn.resp_seen[0] != RESP_SLVERR) tb_error("write with a memory error got OKAY");
    expect_last_error(CAUSE_HOST_MEM, 3, line_addr(9, 5), "write memory error");
    mem.clear_errors();
    read_now(line_addr(9, 0), 63);
    write_now(line_addr(9, 5));
    read_now(line_addr(9, 0), 63);
    busy_knobs();
    random_traffic(200, 8, 4, 50, 15);
    env.flush_and_check();
  endtask

  // the fill record carries ID 0 and the host address of the page
  task automatic fill_record_check(longint unsigned page_addr);
    int cause;
    int unsigned id;
    bit [37:0] addr;
    bit valid;
    read_record(0, cause, id, addr, valid);
    if (!valid || cause != CAUSE_META_FILL || id != 0 || addr != page_addr)
      tb_error($sformatf("fill record: valid %0d cause %0d id %0d addr %h, expected cause %0d id 0 addr %h", valid,
                         cause, id, addr, CAUSE_META_FILL, page_addr));
  endtask

  // a metadata fill error fails the requests parked on it and leaves the entry uncached
  task automatic meta_fill_error();
    host_txn txn;
    longint unsigned entry;
    layout.place(1024, 64);
    entry = longint'(layout.meta_base) * 512 + 40 * 16;
    env.start();
    mem.inject_read_error(entry & ~64'h3f, 64);

    // logged once at the fill with ID 0 and once for the request, with the first line of its range
    apb.write(REG_ERR_CLEAR, 1);
    txn = make_read(line_addr(40, 2) | 38'h13, 1, BURST_INCR, 1);
    txn.force_error = 1;
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "read on a failed metadata fill");
    env.wait_cycles(4);
    expect_error_count(2, 0, "read on a failed metadata fill");
    fill_record_check(line_addr(40, 0));
    expect_record(1, CAUSE_META_FILL, 1, line_addr(40, 2), "read on a failed metadata fill");

    apb.write(REG_ERR_CLEAR, 1);
    txn = make_write(line_addr(40, 5), 3, BURST_WRAP, 2);
    txn.force_error = 1;
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "write on a failed metadata fill");
    env.wait_cycles(4);
    expect_error_count(2, 0, "write on a failed metadata fill");
    fill_record_check(line_addr(40, 0));
    expect_record(1, CAUSE_META_FILL, 2, line_addr(40, 4), "write on a failed metadata fill");
    mem.clear_errors();
    read_now(line_addr(40, 0), 3);
    write_now(line_addr(40, 1));
    read_now(line_addr(40, 0), 3);
    env.flush_and_check();
  endtask

  // a write-back error puts the block in the fatal state until INIT
  task automatic fatal_wb();
    host_txn txn;
    bit [31:0] status;
    longint unsigned entry;
    layout.place(4096, 64);
    env.start();
    write_now(line_addr(70, 0));
    entry = longint'(layout.meta_base) * 512 + 70 * 16;
    mem.inject_write_error(entry & ~64'h3f, 64);
    for (int k = 1; k <= 7; k++) begin
      txn = make_read(line_addr(70 + 512 * k, 0));
      txn.allow_error = 1;
      host.submit(txn);
    end
    env.wait_host_idle();
    env.wait_cycles(200);
    apb.read(REG_STATUS, status);
    if (!status[ST_FATAL]) tb_error("STATUS.FATAL not set after a write-back error");
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_FATAL, 32'(1) << IRQ_FATAL, "IRQ FATAL");
    bm_set_fatal(1);
    for (int i = 0; i < 8; i++) host.submit(random_txn(70, 2, 50, 3));
    env.wait_host_idle();
    mem.clear_errors();
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    env.init_block();
    apb.read(REG_STATUS, status);
    if (status[ST_FATAL]) tb_error("INIT did not clear the fatal state");
    env.set_enable(1);
    busy_knobs();
    random_traffic(200, 60, 20, 50, 7);
    env.flush_and_check();
  endtask

  // regions placed across 4 KB boundaries; the DRAM model checks every burst
  task automatic mem_split();
    layout.place(4096 + 768, 512);
    env.start();
    materialize(0, 300);
    busy_knobs();
    mem.interleave = 1;
    random_traffic(600, 0, 300, 50, 63);
    env.flush_and_check();
  endtask

  // host writes race a demotion's frame reads; write B held long so that a copy read could overtake it
  task automatic demote_write_race();
    layout.place(1024, 64, 64);
    layout.frame_low_wm = 64;
    layout.frame_high_wm = 64;
    layout.demote_threshold = 4;
    layout.epoch_len = 200;
    env.strict_tier = 0;
    env.start();
    materialize(1, 16);
    busy_knobs();
    mem.write_extra = 60;
    random_traffic(800, 1, 16, 60, 3);
    mem.write_extra = 0;
    env.wait_cycles(2000);
    for (int page = 1; page < 17; page++) read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  // two writes to lines 0 and 1 of a zero page accepted in consecutive cycles, on one ID and on two IDs
  task automatic proto_two_writes();
    bit [31:0] free_before;
    bit [31:0] free_after;
    int unsigned adjacent = 0;
    int unsigned rounds = 24;
    layout.place(1024, 128);
    env.start();
    quiet_knobs();
    for (int round = 0; round < rounds && !stop_requested; round++) begin
      longint unsigned page = 40 + round;
      host_txn first;
      host_txn second;
      if (round % 4 >= 2) read_now(line_addr(page, 9), 0, BURST_INCR, 3);
      apb.read(REG_FREE_COUNT, free_before);
      first = make_write(line_addr(page, 0), 0, BURST_INCR, 1);
      second = make_write(line_addr(page, 1), 0, BURST_INCR, round % 2 ? 2 : 1);
      host.submit(first);
      host.submit(second);
      wait_txn(first);
      wait_txn(second);
      if (second.accept_cycle == first.accept_cycle + 1) adjacent++;
      check_txn_resp(first, RESP_OKAY, "first write");
      check_txn_resp(second, RESP_OKAY, "second write");
      apb.read(REG_FREE_COUNT, free_after);
      if (free_before - free_after != 1)
        tb_error($sformatf("page %0d: free frames went from %0d to %0d after two writes", page, free_before, free_after));
    end
    tb_note($sformatf("%0d of %0d write pairs accepted in consecutive cycles", adjacent, rounds));
    if (adjacent < rounds / 2) tb_error("too few write pairs were accepted in consecutive cycles");
    for (int round = 0; round < rounds; round++) read_now(line_addr(40 + round, 0), 1);
    env.flush_and_check();
    expect_reg(REG_FREE_COUNT, '1, 32'(layout.pool_count[0] - rounds), "free frames after FLUSH");
  endtask

  // read line 0, write line 0 and write line 1 of a zero page, back to back on ID 0
  task automatic proto_replay_pass();
    bit [31:0] free_before;
    bit [31:0] free_after;
    layout.place(1024, 128);
    env.start();
    quiet_knobs();
    for (int round = 0; round < 24 && !stop_requested; round++) begin
      longint unsigned page = 60 + round;
      host_txn read;
      host_txn writes[2];
      if (round % 2) read_now(line_addr(page, 30), 0, BURST_INCR, 0);
      apb.read(REG_FREE_COUNT, free_before);
      read = make_read(line_addr(page, 0), 0, BURST_INCR, 0);
      host.submit(read);
      while (!read.accepted && !stop_requested) @(negedge env.host_vif.clk);
      for (int i = 0; i < 2; i++) begin
        writes[i] = make_write(line_addr(page, i), 0, BURST_INCR, 0);
        host.submit(writes[i]);
      end
      env.wait_host_idle();
      if (writes[0].accept_cycle > read.accept_cycle + 2 || writes[1].accept_cycle > writes[0].accept_cycle + 1)
        tb_note($sformatf("page %0d: accepted in cycles %0d, %0d and %0d", page, read.accept_cycle,
                          writes[0].accept_cycle, writes[1].accept_cycle));
      apb.read(REG_FREE_COUNT, free_after);
      if (free_before - free_after != 1)
        tb_error($sformatf("page %0d: free frames went from %0d to %0d", page, free_before, free_after));
      read_now(line_addr(page, 0), 1, BURST_INCR, 0);
    end
    env.flush_and_check();
    expect_reg(REG_FREE_COUNT, '1, 32'(layout.pool_count[0] - 24), "free frames after FLUSH");
  endtask

  // INIT and FLUSH while a zero-page fill and host traffic are in flight are refused and change nothing
  task automatic cmd_refused_inflight();
    host_txn fill_write;
    host_txn held_read;
    bit [31:0] status;
    bit [31:0] free_before[4];
    bit [31:0] free_after[4];
    int unsigned refused = 0;
    layout.place(1024, 128);
    env.start();
    materialize(1, 16);
    quiet_knobs();
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE);

    // enabled: the fill's memory writes are held so that the migration stays in flight
    mem.write_extra = 600;
    fill_write = make_write(line_addr(50, 3), 0, BURST_INCR, 4);
    host.submit(fill_write);
    env.wait_cycles(80);
    for (int c = 0; c < 4; c++) apb.read(REG_FREE_COUNT + 12'(4 * c), free_before[c]);
    for (int which = 1; which <= 3; which++) begin
      apb.write(REG_CMD, 32'(which));
      apb.read(REG_STATUS, status);
      if (status[ST_INIT_BUSY] || status[ST_FLUSH_BUSY]) tb_error($sformatf("command %0d accepted while enabled", which));
      refused++;
      expect_record(1, CAUSE_CMD_REFUSED, which, 0, $sformatf("command %0d while enabled", which), 0);
    end
    if (fill_write.done) tb_error("the zero-page fill finished before the commands were tried");

    // disabled, with the fill and a held read still outstanding
    host.hold_responses = 1;
    held_read = make_read(line_addr(2, 0), 3, BURST_INCR, 5);
    host.submit(held_read);
    while (!held_read.accepted && !stop_requested) @(posedge env.host_vif.clk);
    env.set_enable(0);
    apb.read(REG_STATUS, status);
    if (status[ST_IDLE]) tb_error("STATUS.IDLE set with a fill in flight");
    for (int which = 1; which <= 3; which++) begin
      apb.write(REG_CMD, 32'(which));
      apb.read(REG_STATUS, status);
      if (status[ST_INIT_BUSY] || status[ST_FLUSH_BUSY]) tb_error($sformatf("command %0d accepted while busy", which));
      refused++;
      expect_record(1, CAUSE_CMD_REFUSED, which, 0, $sformatf("command %0d while busy", which), 0);
    end
    for (int c = 0; c < 4; c++) apb.read(REG_FREE_COUNT + 12'(4 * c), free_after[c]);
    if (free_after != free_before)
      tb_error($sformatf("frame pool registers changed by refused commands: %p, then %p", free_before, free_after));
    expect_record(0, CAUSE_CMD_REFUSED, 1, 0, "first refused command", 0);
    expect_error_count(refused, 0, "refused commands");
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE, 0, "CMD_DONE after refused commands");
    last_progress = cycle;
    host.hold_responses = 0;
    wait_txn(fill_write);
    env.wait_host_idle();
    mem.write_extra = 0;
    expect_reg(REG_STATUS, 32'h7e, 32'h2, "STATUS after refused commands");
    expect_reg(REG_FREE_COUNT, '1, 32'(bm_free_frames()), "free frames after the fill");

    // data written before the refused INIT is still there
    env.set_enable(1);
    for (int page = 1; page < 17; page++) read_now(line_addr(page, 0), 63);
    read_now(line_addr(50, 0), 63);
    env.flush_and_check();
  endtask

  // requests stream on every cycle while ENABLE is toggled; the model applies each write in the cycle after its
  // access phase
  bit streaming;
  bit stream_stopped;
  host_txn stream[$];

  task automatic enable_edge();
    longint toggles[$];
    int unsigned at_edge = 0;
    int unsigned after_edge = 0;
    streaming = 1;
    stream_stopped = 0;
    layout.place(512, 32);
    env.start();
    materialize(1, 4);
    quiet_knobs();
    stream.delete();
    fork
      begin
        while (streaming && !stop_requested) begin
          if (host.pending < 48) begin
            host_txn txn = percent_roll() < 50 ? make_read(line_addr($urandom_range(8, 1), $urandom_range(63, 0))) :
                make_write(line_addr($urandom_range(4, 1), $urandom_range(63, 0)));
            host.submit(txn);
            stream.push_back(txn);
          end
          @(negedge env.host_vif.clk);
        end
        stream_stopped = 1;
      end
    join_none
    for (int toggle = 0; toggle < 24 && !stop_requested; toggle++) begin
      env.wait_cycles($urandom_range(30, 3));
      env.set_enable(toggle % 2);
      toggles.push_back(env.enable_cycle);
    end
    streaming = 0;
    while (!stream_stopped) @(posedge env.host_vif.clk);
    env.wait_host_idle();

    // the boundary is only tested when requests were accepted in the access phase and in the cycle after it
    foreach (toggles[i]) begin
      bit at = 0;
      bit next = 0;
      foreach (stream[j]) begin
        at |= stream[j].accept_cycle == toggles[i];
        next |= stream[j].accept_cycle == toggles[i] + 1;
      end
      at_edge += at;
      after_edge += next;
    end
    tb_note($sformatf("%0d of %0d ENABLE writes saw an acceptance in their access phase and %0d in the cycle after",
                      at_edge, toggles.size(), after_edge));
    if (at_edge < toggles.size() / 2 || after_edge < toggles.size() / 2)
      tb_error("too few acceptances next to the ENABLE writes");
    stream.delete();
    env.flush_and_check();
  endtask

  // first and last error records under a burst of rejections, and saturation of the count
  task automatic err_log();
    host_txn first;
    host_txn last;
    longint unsigned rejected;
    int unsigned count = 0;
    int cause;
    int unsigned id;
    bit [37:0] addr;
    bit valid;
    layout.place(512, 32);
    env.start();
    quiet_knobs();
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_STAT_LO + 12'(8 * STAT_REJECTED), 32'h1234_5678);
    read_stat(STAT_REJECTED, rejected);
    if (rejected != 0) tb_error($sformatf("rejection counter %0d after a write to STAT_LO", rejected));
    expect_error_count(0, 0, "after ERR_CLEAR");
    read_record(0, cause, id, addr, valid);
    if (valid) tb_error("first error record valid after ERR_CLEAR");

    // alone, then a burst, then alone again
    first = make_read(line_addr(layout.host_pages + 3, 17), 2, BURST_INCR, 8'h5a);
    host.submit(first);
    wait_txn(first);
    count++;
    env.wait_cycles(20);
    for (int i = 0; i < 300 && !stop_requested; i++) begin
      host_txn txn;
      while (host.pending >= 64 && !stop_requested) @(posedge env.host_vif.clk);
      if (i % 2) txn = make_read(line_addr(layout.host_pages + i, i % 64), i % 4, BURST_INCR, $urandom_range(255, 0));
      else txn = make_write(line_addr(1 + i % 8, i % 64), 0, BURST_FIXED, $urandom_range(255, 0));
      host.submit(txn);
      count++;
    end
    env.wait_host_idle();
    env.wait_cycles(20);
    last = make_write(line_addr(7, 9), 3, BURST_INCR, 8'ha7);
    last.size = 4;
    host.submit(last);
    wait_txn(last);
    count++;
    env.wait_cycles(10);
    expect_error_count(count, 0, "after a burst of rejections");
    expect_record(0, CAUSE_RANGE, 8'h5a, line_addr(layout.host_pages + 3, 17), "burst of rejections");
    expect_record(1, CAUSE_BURST, 8'ha7, line_addr(7, 9), "burst of rejections");
    read_stat(STAT_REJECTED, rejected);
    if (rejected != count) tb_error($sformatf("rejection counter %0d, expected %0d", rejected, count));

    // exactly 65,535 errors, then past the top of the count
    for (int i = 0; count < 32'h1_0010 && !stop_requested; i++) begin
      host_txn txn;
      while (host.pending >= 96 && !stop_requested) @(posedge env.host_vif.clk);
      if (i % 2) txn = make_read(line_addr(layout.host_pages + 1, 0), 0, BURST_INCR, i % 256);
      else txn = make_write(line_addr(2, 0), 0, BURST_FIXED, i % 256);
      host.submit(txn);
      count++;
      if (count == 32'hffff) begin
        bit [31:0] value;
        env.wait_host_idle();
        env.wait_cycles(20);
        apb.read(REG_ERR_COUNT, value);
        if (value != 32'h0000_ffff) tb_error($sformatf("after 65,535 errors: ERR_COUNT %h, expected 0000ffff", value));
        read_stat(STAT_REJECTED, rejected);
        if (rejected != count) tb_error($sformatf("rejection counter %0d, expected %0d", rejected, count));
      end
    end
    env.wait_host_idle();
    env.wait_cycles(20);
    last = make_read(line_addr(layout.host_pages + 9, 5), 0, BURST_INCR, 8'h3c);
    host.submit(last);
    wait_txn(last);
    count++;
    env.wait_cycles(10);
    expect_error_count(16'hffff, 1, "after saturation");
    expect_record(0, CAUSE_RANGE, 8'h5a, line_addr(layout.host_pages + 3, 17), "after saturation");
    expect_record(1, CAUSE_RANGE, 8'h3c, line_addr(layout.host_pages + 9, 5), "after saturation");
    read_stat(STAT_REJECTED, rejected);
    if (rejected != count) tb_error($sformatf("rejection counter %0d, expected %0d", rejected, count));

    // ERR_CLEAR empties both records, then the next error is first and last
    apb.write(REG_ERR_CLEAR, 1);
    expect_error_count(0, 0, "after the second ERR_CLEAR");
    for (int which = 0; which < 2; which++) begin
      read_record(which, cause, id, addr, valid);
      if (valid || cause != 0 || id != 0 || addr != 0)
        tb_error($sformatf("%s record not cleared: valid %0d cause %0d id %0d addr %h", which ? "last" : "first",
                           valid, cause, id, addr));
    end
    write_now(line_addr(3, 2), 2, BURST_WRAP, 8'h11);
    env.wait_cycles(10);
    expect_error_count(1, 0, "one more rejection");
    expect_record(0, CAUSE_BURST, 8'h11, line_addr(3, 2), "one more rejection");
    expect_record(1, CAUSE_BURST, 8'h11, line_addr(3, 2), "one more rejection");
    env.flush_and_check();
  endtask

  // registers

  task automatic regs_header();
    struct {
      string name;
      int value;
    } expected[$];
    expected = '{'{"ID", REG_ID}, '{"CTRL", REG_CTRL}, '{"CMD", REG_CMD}, '{"STATUS", REG_STATUS},
                 '{"HOST_PAGES", REG_HOST_PAGES}, '{"DRAM_PAGES", REG_DRAM_PAGES}, '{"META_BASE", REG_META_BASE},
                 '{"FRAME_RESERVE", REG_FRAME_RESERVE}, '{"FRAME_LOW_WM", REG_FRAME_LOW_WM},
                 '{"FRAME_HIGH_WM", REG_FRAME_HIGH_WM}, '{"EXT_LOW_WM", REG_EXT_LOW_WM},
                 '{"EPOCH_LEN", REG_EPOCH_LEN}, '{"THRESH", REG_THRESH}, '{"CAP", REG_CAP},
                 '{"CAP_INTERVAL", REG_CAP_INTERVAL}, '{"POOL_BASE", REG_POOL_BASE},
                 '{"POOL_COUNT", REG_POOL_COUNT}, '{"STACK_BASE", REG_STACK_BASE},
                 '{"FREE_COUNT", REG_FREE_COUNT}, '{"STACK_DEPTH", REG_STACK_DEPTH}, '{"BUMP", REG_BUMP},
                 '{"CACHED", REG_CACHED}, '{"POOL_STRIDE", 16}, '{"STAT_LO", REG_STAT_LO},
                 '{"STAT_HI", REG_STAT_HI}, '{"STAT_STRIDE", 8}, '{"ERR_COUNT", REG_ERR_COUNT},
                 '{"ERR_CLEAR", REG_ERR_CLEAR}, '{"ERR_FIRST_INFO", REG_ERR_FIRST_INFO},
                 '{"ERR_FIRST_ADDR_LO", REG_ERR_FIRST_ADDR_LO}, '{"ERR_FIRST_ADDR_HI", REG_ERR_FIRST_ADDR_HI},
                 '{"ERR_LAST_INFO", REG_ERR_LAST_INFO}, '{"IRQ_STATUS", REG_IRQ_STATUS},
                 '{"IRQ_ENABLE", REG_IRQ_ENABLE}, '{"ID_VALUE", ID_VALUE}, '{"ID_PART", ID_PART},
                 '{"ID_PART_MASK", 32'hffff_ff00}, '{"ID_PART_SHIFT", 8}, '{"ID_MAJOR", ID_MAJOR},
                 '{"ID_MAJOR_MASK", 32'h0000_00f0}, '{"ID_MAJOR_SHIFT", 4}, '{"ID_MINOR", ID_MINOR},
                 '{"ID_MINOR_MASK", 32'h0000_000f}, '{"ID_MINOR_SHIFT", 0}, '{"STATUS_IDLE", 1 << ST_IDLE},
                 '{"STATUS_INITIALIZED", 1 << ST_INITIALIZED}, '{"STATUS_INIT_BUSY", 1 << ST_INIT_BUSY},
                 '{"STATUS_FLUSH_BUSY", 1 << ST_FLUSH_BUSY}, '{"STATUS_FATAL", 1 << ST_FATAL},
                 '{"STATUS_INIT_CFG_ERR", 1 << ST_INIT_CFG_ERR}, '{"STATUS_INIT_MEM_ERR", 1 << ST_INIT_MEM_ERR},
                 '{"REFUSED_ENABLE", 1 << REFUSED_ENABLE}, '{"ERR_INIT_CFG", CAUSE_INIT_CFG},
                 '{"IRQ_ALLOC_FAIL", 1 << IRQ_ALLOC_FAIL}, '{"IRQ_ERROR", 1 << IRQ_ERROR},
                 '{"IRQ_FATAL", 1 << IRQ_FATAL}, '{"IRQ_CMD_DONE", 1 << IRQ_CMD_DONE},
                 '{"IRQ_DECODE", 1 << IRQ_DECODE}, '{"ERR_ALLOC", CAUSE_ALLOC},
                 '{"ERR_FATAL_STATE", CAUSE_FATAL_STATE}, '{"STAT_HOST_ERR", STAT_REJECTED},
                 '{"STAT_UNIT_BYTES", 64}, '{"ERR_LAST_ADDR_LO", REG_ERR_LAST_ADDR_LO},
                 '{"ERR_LAST_ADDR_HI", REG_ERR_LAST_ADDR_HI}, '{"CTRL_ENABLE", 1}, '{"CMD_INIT", 1 << CMD_INIT},
                 '{"CMD_FLUSH", 1 << CMD_FLUSH}, '{"HOST_PAGES_MASK", 32'h07ff_ffff},
                 '{"DRAM_PAGES_MASK", 32'h01ff_ffff}, '{"PTR_MASK", 32'h07ff_ffff}, '{"COUNT_MASK", 32'h0fff_ffff},
                 '{"HOST_PAGES_MIN", 256}, '{"HOST_PAGES_MAX", 1 << 26}, '{"DRAM_PAGES_MIN", 256},
                 '{"DRAM_PAGES_MAX", 1 << 24}, '{"FRAMES_MIN", 16}, '{"THRESH_PROMOTE", 32'h0000_003f},
                 '{"THRESH_PROMOTE_SHIFT", 0}, '{"THRESH_DEMOTE", 32'h0000_3f00}, '{"THRESH_DEMOTE_SHIFT", 8},
                 '{"CAP_BEATS", 32'h0000_ffff}, '{"CAP_UNLIMITED", 32'h8000_0000},
                 '{"CAP_INTERVAL_MASK", 32'h0000_ffff}, '{"ERR_COUNT_MASK", 32'h0000_ffff},
                 '{"ERR_COUNT_OVERFLOW", 32'h8000_0000}, '{"ERR_CLEAR_ALL", 1}, '{"ERR_INFO_CAUSE", 32'h0000_001f},
                 '{"ERR_INFO_VALID", 32'h0000_0100}, '{"ERR_INFO_ID", 32'hffff_0000}, '{"ERR_INFO_ID_SHIFT", 16},
                 '{"ERR_ADDR_HI_MASK", 32'h0000_003f}, '{"ERR_BURST", CAUSE_BURST}, '{"ERR_RANGE", CAUSE_RANGE},
                 '{"ERR_DISABLED", CAUSE_DISABLED}, '{"ERR_META", CAUSE_META}, '{"ERR_META_FILL", CAUSE_META_FILL},
                 '{"ERR_HOST_MEM", CAUSE_HOST_MEM}, '{"ERR_STREAM", 7}, '{"ERR_CMD_REFUSED", CAUSE_CMD_REFUSED},
                 '{"ERR_MIG_MEM", CAUSE_MIG_MEM}, '{"ERR_FATAL_WB", CAUSE_FATAL_WB},
                 '{"ERR_FATAL_SPILL", CAUSE_FATAL_SPILL}, '{"ERR_FATAL_REFILL", CAUSE_FATAL_REFILL},
                 '{"REFUSED_INIT", 1}, '{"REFUSED_FLUSH", 2}, '{"INIT_CFG_HOST_SIZE", 1}, '{"INIT_CFG_DRAM_SIZE", 2},
                 '{"INIT_CFG_FRAME_ALIGN", 4}, '{"INIT_CFG_FRAME_COUNT", 8}, '{"INIT_CFG_META", 16},
                 '{"INIT_CFG_POOL", 32}, '{"INIT_CFG_STACK", 64}, '{"INIT_CFG_CLEAR", 1 << 15},
                 '{"IRQ_ALL", 32'h0000_001f}, '{"POOLS", POOLS}, '{"POOL_FRAME", 0}, '{"POOL_E512", 1},
                 '{"POOL_E1K", 2}, '{"POOL_E1K5", 3}, '{"POOL_E2K", 4}, '{"POOL_E3K", 5},
                 '{"STAT_RD_ZERO", STAT_READ_ZERO}, '{"STAT_RD_HOT", STAT_READ_HOT}, '{"STAT_RD_COLD", STAT_READ_COLD},
                 '{"STAT_WR_ZERO", STAT_WRITE_ZERO}, '{"STAT_WR_HOT", STAT_WRITE_HOT},
                 '{"STAT_WR_COLD", STAT_WRITE_COLD}, '{"STAT_META_HIT", STAT_META_HIT},
                 '{"STAT_META_MISS", STAT_META_MISS}, '{"STAT_META_WB", STAT_META_WRITEBACK},
                 '{"STAT_ZERO_FILL", STAT_ZERO_FILL}, '{"STAT_PROMOTE", STAT_PROMOTE}, '{"STAT_DEMOTE", STAT_DEMOTE},
                 '{"STAT_ABORT_WRITE", STAT_DEMOTE_ABORT}, '{"STAT_ABORT_ERROR", STAT_MIG_ERROR},
                 '{"STAT_ALLOC_FAIL", STAT_ALLOC_REFUSED}, '{"STAT_ENC_IN", 15}, '{"STAT_ENC_OUT", 16},
                 '{"STAT_DEC_IN", 17}, '{"STAT_DEC_OUT", 18}, '{"STAT_DEC_ERR", 19}, '{"STAT_MIG_BEATS", 20},
                 '{"STATS", STATS}, '{"STAT_HI_MASK", 32'h0000_ffff}};
    foreach (expected[i])
      if (regs_header_value(expected[i].name) != expected[i].value)
        tb_error($sformatf("register header %s is %h, the specification gives %h", expected[i].name,
                           regs_header_value(expected[i].name), expected[i].value));
  endtask

  // reset values, field widths, access types and unmapped addresses
  task automatic regs_access();
    struct {
      bit [11:0] addr;
      bit [31:0] mask;
    } rw[$];
    bit [11:0] unmapped[$];
    bit [31:0] data;
    bit slverr;
    expect_reg(REG_ID, '1, ID_VALUE, "ID");
    expect_reg(REG_CTRL, '1, 0, "CTRL reset");
    expect_reg(REG_STATUS, 32'h7f, 32'h1, "STATUS reset");
    expect_reg(REG_CAP, '1, 32'h8000_0000, "CAP reset");
    expect_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS reset");
    expect_reg(REG_ERR_COUNT, '1, 0, "ERR_COUNT reset");
    rw = '{'{REG_HOST_PAGES, 32'h07ff_ffff}, '{REG_DRAM_PAGES, 32'h01ff_ffff}, '{REG_META_BASE, 32'h07ff_ffff},
           '{REG_FRAME_RESERVE, 32'h0fff_ffff}, '{REG_FRAME_LOW_WM, 32'h0fff_ffff},
           '{REG_FRAME_HIGH_WM, 32'h0fff_ffff}, '{REG_EXT_LOW_WM, 32'h0fff_ffff}, '{REG_EPOCH_LEN, 32'hffff_ffff},
           '{REG_THRESH, 32'h0000_3f3f}, '{REG_CAP, 32'h8000_ffff}, '{REG_CAP_INTERVAL, 32'h0000_ffff},
           '{REG_IRQ_ENABLE, 32'h0000_001f}};
    for (int c = 0; c < POOLS; c++) begin
      rw.push_back('{REG_POOL_BASE + 12'(16 * c), 32'h07ff_ffff});
      rw.push_back('{REG_POOL_COUNT + 12'(16 * c), 32'h0fff_ffff});
      rw.push_back('{REG_STACK_BASE + 12'(16 * c), 32'h07ff_ffff});
    end
    foreach (rw[i]) begin
      if (rw[i].addr == REG_CAP_INTERVAL) expect_reg(rw[i].addr, '1, 1, "reset value");
      else if (rw[i].addr != REG_CAP) expect_reg(rw[i].addr, '1, 0, "reset value");
      apb.write(rw[i].addr, '1);
      expect_reg(rw[i].addr, '1, rw[i].mask, "all ones written");
      apb.write(rw[i].addr, 32'h5a5a_a5a5);
      expect_reg(rw[i].addr, '1, 32'h5a5a_a5a5 & rw[i].mask, "pattern written");
      apb.write(rw[i].addr, 0);
    end

    // read-only and command registers ignore plain writes
    apb.write(REG_ID, 0);
    expect_reg(REG_ID, '1, ID_VALUE, "ID after write");
    apb.write(REG_FREE_COUNT, '1);
    expect_reg(REG_FREE_COUNT, '1, 0, "FREE_COUNT after write");
    expect_reg(REG_CMD, '1, 0, "CMD reads zero");

    // byte strobes
    apb.write(REG_HOST_PAGES, 32'h0123_4567);
    apb.transfer(1, REG_HOST_PAGES, 32'h0789_abcd, data, slverr, 0, 4'b0101);
    expect_reg(REG_HOST_PAGES, '1, 32'h0189_45cd, "HOST_PAGES after a strobed write");
    apb.write(REG_HOST_PAGES, 0);

    // ENABLE cannot be set before INIT, and FLUSH needs a successful INIT
    apb.write(REG_CTRL, 1);
    expect_reg(REG_CTRL, '1, 0, "CTRL.ENABLE before INIT");
    expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << REFUSED_ENABLE, 0, "ENABLE before INIT", 0);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    env.wait_cycles(20);
    expect_reg(REG_STATUS, 32'h0c, 0, "FLUSH before INIT");
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE, 0, "CMD_DONE after FLUSH before INIT");
    expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << CMD_FLUSH, 0, "FLUSH before INIT", 0);

    // unmapped addresses
    unmapped = '{12'h01C, 12'h0A0, 12'h0FC, 12'h160, 12'h2B0, 12'h308, 12'h330, 12'h348, 12'h800, 12'hFFC};
    foreach (unmapped[i]) begin
      bit [11:0] addr = unmapped[i];
      apb.transfer(1, addr, '1, data, slverr);
      if (!slverr) tb_error($sformatf("write to unmapped %h without PSLVERR", addr));
      apb.transfer(0, addr, 0, data, slverr);
      if (!slverr || data != 0) tb_error($sformatf("read of unmapped %h: data %h PSLVERR %0d", addr, data, slverr));
    end

    // a working configuration still comes up afterwards, and then holds its layout while enabled
    layout.place(512, 32);
    env.program_layout();
    apb.write(REG_CMD, 32'(1) << CMD_INIT | 32'(1) << CMD_FLUSH);
    env.wait_cycles(20);
    expect_reg(REG_STATUS, 32'h0e, 0, "both command bits");
    expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << CMD_INIT | 32'(1) << CMD_FLUSH, 0, "both command bits", 0);
    env.start();
    expect_reg(REG_CTRL, '1, 1, "CTRL.ENABLE after INIT");
    apb.write(REG_HOST_PAGES, 300);
    apb.write(REG_POOL_COUNT, 20);
    expect_reg(REG_HOST_PAGES, '1, layout.host_pages, "HOST_PAGES written while enabled");
    expect_reg(REG_POOL_COUNT, '1, layout.pool_count[0], "POOL_COUNT(0) written while enabled");
    write_now(line_addr(3, 3));
    read_now(line_addr(3, 0), 7);
    env.flush_and_check();
  endtask

  // INIT refuses layouts outside the specification's limits
  task automatic init_bad_layout();
    bit [31:0] status;
    host_txn txn;
    int unsigned check_bit[6] = '{1 << 0, 1 << 2, 1 << 3, 1 << 1, 1 << 6, 1 << 4};
    for (int bad = 0; bad < 6; bad++) begin
      layout.place(512, 32);
      case (bad)
        0: layout.host_pages = 255;
        1: layout.pool_base[0] = layout.pool_base[0] + 4;
        2: layout.pool_count[0] = 15;
        3: layout.dram_pages = 255;
        4: layout.stack_base[3] = layout.dram_pages * 8;
        default: layout.meta_base = layout.dram_pages * 8 - 2;
      endcase
      env.program_layout();
      apb.write(REG_CMD, 32'(1) << CMD_INIT);
      env.wait_status(ST_INIT_BUSY, 0);
      apb.read(REG_STATUS, status);
      if (!status[ST_INIT_CFG_ERR] || status[ST_INITIALIZED])
        tb_error($sformatf("bad layout %0d: STATUS %h after INIT", bad, status));
      expect_last_error(CAUSE_INIT_CFG, check_bit[bad], 0, $sformatf("bad layout %0d", bad), 0);
      apb.write(REG_CTRL, 1);
      expect_reg(REG_CTRL, '1, 0, "CTRL.ENABLE after a failed INIT");
      expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << REFUSED_ENABLE, 0, "ENABLE after a failed INIT", 0);
      txn = make_read(line_addr(1, 0));
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, "read after a failed INIT");
      expect_last_error(CAUSE_DISABLED, txn.id, line_addr(1, 0), "read after a failed INIT");
    end
    layout.place(512, 32);
    env.start();
    apb.read(REG_STATUS, status);
    if (status[ST_INIT_CFG_ERR]) tb_error("INIT_CFG_ERR still set after a good INIT");
    write_now(line_addr(2, 0));
    read_now(line_addr(2, 0), 1);
    env.flush_and_check();
  endtask

  // demotions and promotions of one footprint while the host reads and writes it
  task automatic mig_race();
    longint unsigned base[3];
    longint unsigned count[3];
    layout.place(1024, 64, 64);
    layout.demote_threshold = 63;
    layout.promote_threshold = 3;
    layout.epoch_len = 400;
    env.strict_tier = 0;
    env.start();
    busy_knobs();
    materialize(1, 32);

    // the scanner reads metadata from DRAM, so the new entries are written back first
    env.flush_and_check();
    read_stat(STAT_PROMOTE, base[0]);
    read_stat(STAT_DEMOTE, base[1]);
    read_stat(STAT_DEMOTE_ABORT, base[2]);

    // demotions with writes racing them, then policy promotions of the cold pages read
    apb.write(REG_FRAME_LOW_WM, 200);
    apb.write(REG_FRAME_HIGH_WM, 200);
    random_traffic(1500, 1, 32, 30, 3);
    env.wait_cycles(5000);
    random_traffic(1500, 1, 32, 30, 3);
    apb.write(REG_FRAME_LOW_WM, 0);
    apb.write(REG_FRAME_HIGH_WM, 0);
    random_traffic(2000, 1, 32, 5, 3);
    env.wait_cycles(5000);

    read_stat(STAT_PROMOTE, count[0]);
    read_stat(STAT_DEMOTE, count[1]);
    read_stat(STAT_DEMOTE_ABORT, count[2]);
    tb_note($sformatf("%0d demotions, %0d abandoned by a write, %0d promotions", count[1] - base[1],
                      count[2] - base[2], count[0] - base[0]));
    if (count[1] == base[1]) tb_error("no demotion was committed");
    if (count[2] == base[2]) tb_error("no demotion was abandoned by a write");
    if (count[0] == base[0]) tb_error("no promotion was committed");
    for (int page = 1; page < 33; page++) read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  // eight zero-page fills at once, each with reads parked behind its write, while reads of
  // pages never touched keep the metadata cache filling, so that the fills' metadata
  // operations meet replays and fill bubbles in the pipeline
  task automatic fill_burst();
    host_txn txns[$];
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < 8; p++) begin
        longint unsigned page = 16 + round * 8 + p;
        txns.push_back(make_write(line_addr(page, 0), 1, BURST_INCR, p));
        for (int r = 0; r < 6; r++) txns.push_back(make_read(line_addr(page, r % 2), 0, BURST_INCR, 8 + r));
      end
      for (int q = 0; q < 160; q++)
        txns.push_back(make_read(line_addr(64 + round * 160 + q, q % 64), 0, BURST_INCR, 16 + q % 8));
      foreach (txns[i]) host.submit(txns[i]);
      foreach (txns[i]) wait_txn(txns[i]);
      txns.delete();
    end
    for (int p = 16; p < 48; p++) read_now(line_addr(p, 0), 1);
    env.flush_and_check();
  endtask

  // the epoch counter advances every EPOCH_LEN cycles, and a hit stamps the entry with it
  task automatic epoch_stamp();
    host_txn first;
    host_txn second;
    bit [511:0] line;
    int unsigned stamp[2];
    int unsigned expected;
    int unsigned seen;
    layout.place(1024, 64);
    layout.epoch_len = 16;
    env.start();
    quiet_knobs();
    write_now(line_addr(3, 0));
    write_now(line_addr(5, 0));
    first = make_read(line_addr(3, 1), 0, BURST_INCR, 1);
    host.submit(first);
    wait_txn(first);
    env.wait_cycles(3000);
    second = make_read(line_addr(5, 1), 0, BURST_INCR, 1);
    host.submit(second);
    wait_txn(second);
    env.flush_and_check();
    foreach (stamp[i]) begin
      longint unsigned addr = longint'(layout.meta_base) * 512 + 16 * (i == 0 ? 3 : 5);
      dram_read_line(addr & ~64'h3f, line);
      stamp[i] = int'(line[8*int'(addr&63)+90+:16]);
    end
    expected = int'((second.accept_cycle - first.accept_cycle) / 16) % 65536;
    seen = (stamp[1] - stamp[0]) % 65536;
    if (seen + 1 < expected || seen > expected + 1)
      tb_error($sformatf("epoch stamps %0d and %0d are %0d epochs apart, expected %0d", stamp[0], stamp[1], seen,
                         expected));
  endtask

  // measurements

  function automatic void print_figure(string what, real value, real target, bit at_most, string unit);
    bit pass = at_most ? value <= target : value >= target;
    $display("MEASURE %-44s %8.2f %s (target %s %0.2f) %s", what, value, unit, at_most ? "<=" : ">=", target,
             pass ? "PASS" : "MISS");
    if (!pass) tb_error($sformatf("%s missed its target", what));
  endfunction

  task automatic perf_latency();
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    materialize(1, 4);
    for (int i = 0; i < 16; i++) read_now(line_addr(1 + i % 4, i));
    host.measure_latency = 1;
    for (int i = 0; i < 64; i++) begin
      read_now(line_addr(1 + i % 4, $urandom_range(63, 0)));
      env.wait_cycles(i % 3);
    end
    for (int i = 0; i < 64; i++) begin
      write_now(line_addr(1 + i % 4, $urandom_range(63, 0)));
      env.wait_cycles(i % 3);
    end
    host.measure_latency = 0;
    if (host.read_latency_count == 0 || host.write_latency_count == 0) tb_error("no latency samples");
    else begin
      print_figure("hot read hit added latency, worst", real'(host.read_latency_max), 6.0, 1, "cycles");
      print_figure("hot read hit added latency, mean", real'(host.read_latency_sum) / host.read_latency_count, 6.0, 1,
                   "cycles");
      print_figure("hot write hit added latency, worst", real'(host.write_latency_max), 6.0, 1, "cycles");
      print_figure("hot write hit added latency, mean", real'(host.write_latency_sum) / host.write_latency_count, 6.0,
                   1, "cycles");
    end
    env.flush_and_check();
  endtask

  // Hot writes to distinct lines a few cycles apart, so that several are accepted before the
  // first one is granted. Each still finds the W channel idle at its grant, so each must meet
  // the hot-hit target on its own.
  task automatic perf_write_queue();
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    materialize(1, 4);
    for (int i = 0; i < 16; i++) read_now(line_addr(1 + i % 4, i));
    host.measure_latency = 1;
    for (int round = 0; round < 32; round++) begin
      for (int i = 0; i < 4; i++) begin
        host.submit(make_write(line_addr(1 + i, (8 * round + i) % 64)));
        env.wait_cycles(2 + round % 3);
      end
      env.wait_host_idle();
    end
    host.measure_latency = 0;
    if (host.write_latency_count == 0) tb_error("no latency samples");
    else begin
      print_figure("queued hot write added latency, worst", real'(host.write_latency_max), 6.0, 1, "cycles");
      print_figure("queued hot write added latency, mean",
                   real'(host.write_latency_sum) / host.write_latency_count, 6.0, 1, "cycles");
    end
    env.flush_and_check();
  endtask

  task automatic perf_hot_random(int unsigned pages, string label, bit targeted);
    longint start_cycle;
    longint start_beats;
    real rate;
    layout.place(pages * 2, pages + 64);
    env.start();
    quiet_knobs();
    materialize(0, pages, 128);
    for (int i = 0; i < 30000 && !stop_requested; i++) begin
      while (host.pending >= 160 && !stop_requested) @(posedge env.host_vif.clk);
      if (i == 4000) begin
        start_cycle = cycle;
        start_beats = host.r_beats + host.w_beats;
      end
      host.submit(random_txn(0, pages, 50, 0, 64));
    end
    rate = real'(host.r_beats + host.w_beats - start_beats) / real'(cycle - start_cycle);
    env.wait_host_idle();
    if (targeted) print_figure($sformatf("hot random 64 B, %0d pages (%s)", pages, label), 100.0 * rate, 90.0, 0, "%");
    else $display("MEASURE %-44s %8.2f %% (reported only)", $sformatf("hot random 64 B, %0d pages (%s)", pages, label),
                  100.0 * rate);
    env.flush_and_check();
  endtask

  // Random single-beat hot reads and writes over 256 cached pages while BREADY is mostly low,
  // so every write tag stays busy and the last W beat of each write waits for one. AR and W
  // are kept fed separately, so the read rate shows how far reads are held behind writes.
  task automatic perf_write_tags_full();
    localparam int unsigned PAGES = 256;
    localparam int unsigned WARM = 2000;
    localparam int unsigned SPAN = 20000;
    longint start_r;
    longint start_w;
    int unsigned full_cycles = 0;
    layout.place(PAGES * 2, PAGES + 64);
    env.start();
    quiet_knobs();
    materialize(0, PAGES, 128);
    host.bready_percent = 5;
    for (int unsigned i = 0; i < WARM + SPAN && !stop_requested; i++) begin
      if (i == WARM) begin
        start_r = host.r_beats;
        start_w = host.w_beats;
        host.measure_latency = 1;
      end
      if (i >= WARM && host.writes_accepted >= TAGS) full_cycles++;
      if (host.ar_queue.size() < 4) host.submit(random_txn(0, PAGES, 0, 0, 64));
      if (host.aw_queue.size() < 4) host.submit(random_txn(0, PAGES, 100, 0, 64));
      @(posedge env.host_vif.clk);
    end
    host.measure_latency = 0;
    $display("MEASURE %-44s %8.2f %% (reported only)", "cycles with every write tag busy",
             100.0 * full_cycles / SPAN);
    $display("MEASURE %-44s %8.2f %% (reported only)", "hot read beats, write tags exhausted",
             100.0 * real'(host.r_beats - start_r) / SPAN);
    $display("MEASURE %-44s %8.2f %% (reported only)", "hot write beats, write tags exhausted",
             100.0 * real'(host.w_beats - start_w) / SPAN);
    if (host.read_latency_count == 0) tb_error("no read latency samples");
    else $display("MEASURE %-44s %8.2f cycles (reported only)", "hot read added latency, mean, tags exhausted",
                  real'(host.read_latency_sum) / host.read_latency_count);
    host.bready_percent = 100;
    env.wait_host_idle();
    env.flush_and_check();
  endtask

  // fatal state

  task automatic read_pool(int c, output bit [31:0] value[4]);
    apb.read(REG_FREE_COUNT + 12'(16 * c), value[0]);
    apb.read(REG_STACK_DEPTH + 12'(16 * c), value[1]);
    apb.read(REG_BUMP + 12'(16 * c), value[2]);
    apb.read(REG_CACHED + 12'(16 * c), value[3]);
    tb_note($sformatf("pool %0d: free %0d, stack depth %0d, bump %0d, cached %0d", c, value[0], value[1], value[2],
                      value[3]));
  endtask

  // fills whose frame writes fail are aborted and give their frames back
  task automatic abort_fills(longint unsigned page_low, int unsigned count);
    mem.inject_write_error(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    for (int i = 0; i < count; i++) begin
      host_txn txn = make_write(line_addr(page_low + i, i % 64), 0, BURST_INCR, 30 + i % 8);
      txn.force_error = 1;
      host.submit(txn);
    end
    env.wait_host_idle();
    mem.clear_errors();
  endtask

  // STATUS, IRQ and the first record after the error on a free stack
  task automatic expect_fatal(int cause, longint unsigned low, longint unsigned bytes, bit write, string what);
    bit [31:0] status;
    int seen_cause;
    int unsigned seen_id;
    bit [37:0] seen_addr;
    bit valid;
    longint when;
    if (mem.first_failure(write, low, bytes, when) < 0) begin
      tb_error($sformatf("%s: the DRAM model sent no error in the free stack", what));
      return;
    end
    env.wait_cycles(20);
    apb.read(REG_STATUS, status);
    if (!status[ST_FATAL]) tb_error($sformatf("%s: STATUS %h without FATAL", what, status));
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_FATAL, 32'(1) << IRQ_FATAL, what);
    if (!apb.vif.irq) tb_error($sformatf("%s: IRQ low with FATAL enabled", what));
    read_record(0, seen_cause, seen_id, seen_addr, valid);
    if (!valid || seen_cause != cause || seen_id != 0 || !mem.failed_address(write, longint'(seen_addr)))
      tb_error($sformatf("%s: first record valid %0d cause %0d id %0d addr %h, expected cause %0d id 0 and the address of a failed %s",
                         what, valid, seen_cause, seen_id, seen_addr, cause, write ? "spill" : "refill"));
  endtask

  // every new request is rejected at acceptance, counted and logged with its own address and ID
  task automatic fatal_requests(string what);
    longint unsigned count_before;
    longint unsigned count_after;
    bm_set_fatal(1);
    read_stat(STAT_REJECTED, count_before);
    for (int i = 0; i < 6 && !stop_requested; i++) begin
      bit [37:0] addr = line_addr(1 + i, 8 + i) | 38'(5 * i + 1);
      host_txn txn = i % 2 ? make_read(addr, i, BURST_INCR, 60 + i) : make_write(addr, i, BURST_INCR, 60 + i);
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, what);
      if (txn.resp_seen.size() != (txn.write ? 1 : i + 1))
        tb_error($sformatf("%s: %s answered with %0d responses", what, txn.describe(), txn.resp_seen.size()));
      env.wait_cycles(4);
      expect_last_error(CAUSE_FATAL_STATE, txn.id, addr, what);
    end
    read_stat(STAT_REJECTED, count_after);
    if (count_after - count_before != 6)
      tb_error($sformatf("%s: rejection counter moved by %0d, expected 6", what, count_after - count_before));
  endtask

  // INIT leaves the fatal state and traffic works again
  task automatic leave_fatal();
    bit [31:0] status;
    mem.clear_errors();
    mem.slow.delete();
    mem.slow_extra = 0;
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    env.init_block();
    apb.read(REG_STATUS, status);
    if (status[ST_FATAL]) tb_error("INIT did not clear STATUS.FATAL");
    env.set_enable(1);
    materialize(1, 8);
    busy_knobs();
    random_traffic(300, 1, 12, 50, 15);
    env.flush_and_check();
  endtask

  // FLUSH spills every cached free pointer, and the spill gets a BRESP error
  task automatic fatal_spill();
    bit [31:0] pool[4];
    longint unsigned stack_low;
    longint unsigned stack_bytes;
    layout.place(512, 32);
    layout.frame_reserve = 0;
    env.start();
    materialize(1, 6);
    read_pool(0, pool);
    if (pool[3] == 0) begin
      abort_fills(100, 8);
      read_pool(0, pool);
    end
    if (pool[3] == 0) begin
      tb_error("no free frame pointer is held on chip, so FLUSH has nothing to spill");
      return;
    end

    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    stack_low = longint'(layout.stack_base[0]) * 512;
    stack_bytes = longint'(layout.pool_count[0]) * 4;
    mem.clear_failures();
    mem.inject_write_error(stack_low, stack_bytes);
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_FATAL);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    env.wait_status(ST_FLUSH_BUSY, 0);
    env.wait_status(ST_IDLE, 1);
    expect_fatal(CAUSE_FATAL_SPILL, stack_low, stack_bytes, 1, "spill error");
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE, 32'(1) << IRQ_CMD_DONE, "CMD_DONE after the failed FLUSH");
    fatal_requests("request after a spill error");

    // setting ENABLE does not leave the fatal state
    apb.write(REG_CTRL, 1);
    fatal_requests("request after a spill error with ENABLE written");
    leave_fatal();
  endtask

  // after FLUSH has put free frames into the DRAM stack, an allocation refills from it and gets an RRESP error
  task automatic fatal_refill();
    bit [31:0] pool[4];
    host_txn pending_ops[$];
    longint unsigned stack_low;
    longint unsigned stack_bytes;
    longint fatal_cycle = -1;
    int unsigned unanswered = 0;
    bit [31:0] count;
    layout.place(512, 24);
    layout.frame_reserve = 0;
    env.start();
    materialize(1, 4);
    env.flush_and_check();
    read_pool(0, pool);
    if (pool[1] == 0) begin
      abort_fills(100, 8);
      env.flush_and_check();
      read_pool(0, pool);
    end
    if (pool[1] == 0) begin
      tb_error("FLUSH left no free frame pointer in the DRAM stack, so no refill can be provoked");
      return;
    end

    // page 1 answers slowly, so requests to it are still unanswered when the refill fails
    mem.slow_extra = 3000;
    mem.add_slow(longint'(bm_dram_entry_loc(1)) * 512, 4096);
    stack_low = longint'(layout.stack_base[0]) * 512;
    stack_bytes = longint'(layout.pool_count[0]) * 4;
    mem.clear_failures();
    mem.inject_read_error(stack_low, stack_bytes);
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_FATAL);
    for (int i = 0; i < layout.pool_count[0] + 2 && fatal_cycle < 0 && !stop_requested; i++) begin
      host_txn txn = make_write(line_addr(1, 2 * i), 0, BURST_INCR, 64 + i);
      txn.allow_error = 1;
      host.submit(txn);
      pending_ops.push_back(txn);
      txn = make_read(line_addr(1, 2 * i + 1), 0, BURST_INCR, 96 + i);
      txn.allow_error = 1;
      host.submit(txn);
      pending_ops.push_back(txn);
      txn = make_write(line_addr(200 + i, i % 64), 0, BURST_INCR, 7);
      txn.allow_error = 1;
      host.submit(txn);
      pending_ops.push_back(txn);
      wait_txn(txn);
      env.wait_cycles(30);
      void'(mem.first_failure(0, stack_low, stack_bytes, fatal_cycle));
    end
    env.wait_host_idle();
    if (fatal_cycle < 0) begin
      read_pool(0, pool);
      tb_error("the frame pool was used up without a refill read of the free stack");
      return;
    end
    tb_note($sformatf("refill error at %0d", fatal_cycle));
    expect_fatal(CAUSE_FATAL_REFILL, stack_low, stack_bytes, 0, "refill error");

    // requests not answered when the refill failed complete with SLVERR; those already past
    // the pipeline have no record of their own
    foreach (pending_ops[i])
      if (pending_ops[i].done_cycle > fatal_cycle + 50) begin
        unanswered++;
        check_txn_resp(pending_ops[i], RESP_SLVERR, "request unanswered when the refill failed");
      end
    if (unanswered == 0) tb_error("no request was outstanding when the refill failed");
    apb.read(REG_ERR_COUNT, count);
    if (count[15:0] < 1) tb_error($sformatf("ERR_COUNT %0d after a refill error", count[15:0]));
    fatal_requests("request after a refill error");
    leave_fatal();
  endtask

  // invalid metadata

  function automatic bit [127:0] entry_bits(int unsigned tier, int unsigned mig, int unsigned cls, longint unsigned loc,
                                            int unsigned len0 = 0, int unsigned len1 = 0, int unsigned len2 = 0,
                                            int unsigned len3 = 0);
    bit [127:0] entry = '0;
    entry[1:0] = 2'(tier);
    entry[3:2] = 2'(mig);
    entry[6:4] = 3'(cls);
    entry[34:8] = 27'(loc);
    entry[50:40] = 11'(len0);
    entry[61:51] = 11'(len1);
    entry[72:62] = 11'(len2);
    entry[83:73] = 11'(len3);
    return entry;
  endfunction

  task automatic meta_invalid();
    bit [127:0] entries[$];
    string rules[$];
    longint unsigned frames;
    longint unsigned pages[$];
    bit [31:0] count;
    layout.place(1024, 128);
    env.start();
    frames = layout.pool_base[0];
    entries.push_back(entry_bits(3, 0, 0, 0));
    rules.push_back("tier 3");
    entries.push_back(entry_bits(0, 2, 0, 0));
    rules.push_back("zero page with MIG 2");
    entries.push_back(entry_bits(1, 3, 0, frames));
    rules.push_back("hot page with MIG 3");
    entries.push_back(entry_bits(2, 0, 5, layout.pool_base[5], 100, 100, 100, 100));
    rules.push_back("cold page with class 5");
    entries.push_back(entry_bits(1, 0, 7, frames));
    rules.push_back("hot page with class 7");
    entries.push_back(entry_bits(0, 0, 0, 0) | 128'(1) << 7);
    rules.push_back("zero page with bit 7");
    entries.push_back(entry_bits(1, 0, 0, frames) | 128'(1) << 37);
    rules.push_back("hot page with bit 37");
    entries.push_back(entry_bits(1, 0, 0, frames) | 128'(1) << 106);
    rules.push_back("hot page with bit 106");
    entries.push_back(entry_bits(0, 0, 0, 0) | 128'(1) << 127);
    rules.push_back("zero page with bit 127");
    entries.push_back(entry_bits(0, 0, 0, frames));
    rules.push_back("zero page with LOC");
    entries.push_back(entry_bits(0, 0, 2, 0));
    rules.push_back("zero page with CLASS");
    entries.push_back(entry_bits(0, 0, 0, 0, 0, 0, 5, 0));
    rules.push_back("zero page with LEN2");
    entries.push_back(entry_bits(1, 0, 0, frames - 8));
    rules.push_back("hot page below the frame pool");
    entries.push_back(entry_bits(1, 0, 0, frames + 4));
    rules.push_back("hot page not on a frame boundary");
    entries.push_back(entry_bits(1, 0, 0, frames + 8 * layout.pool_count[0]));
    rules.push_back("hot page past the end of the frame pool");
    entries.push_back(entry_bits(1, 0, 1, frames));
    rules.push_back("hot page with CLASS");
    entries.push_back(entry_bits(1, 0, 0, frames, 1));
    rules.push_back("hot page with LEN0");
    entries.push_back(entry_bits(2, 0, 4, layout.pool_base[5], 100, 0, 100, 100));
    rules.push_back("cold page with a zero length");
    entries.push_back(entry_bits(2, 0, 0, layout.pool_base[1], 200, 200, 200, 1));
    rules.push_back("cold 512 B page with 601 bytes");
    entries.push_back(entry_bits(2, 0, 4, layout.pool_base[5], 1025, 1, 1, 1));
    rules.push_back("cold page with a length of 1025");
    entries.push_back(entry_bits(2, 0, 1, layout.pool_base[2] + 2 * layout.pool_count[2], 100, 100, 100, 100));
    rules.push_back("cold page past the end of its pool");
    entries.push_back(entry_bits(2, 0, 1, layout.pool_base[2] - 2, 100, 100, 100, 100));
    rules.push_back("cold page below its pool");
    entries.push_back(entry_bits(2, 1, 1, layout.pool_base[2], 100, 100, 100, 100));
    rules.push_back("cold page with MIG 1");

    // each invalid entry opens its own metadata line, with a hot and a zero page beside it
    foreach (entries[k]) begin
      longint unsigned page = 40 + 4 * k;
      env.write_entry(page, entries[k]);
      env.planted_pages.push_back(page);
      pages.push_back(page);
    end
    foreach (entries[k]) begin
      longint unsigned page = pages[k];
      host_txn txn;
      string what = rules[k];
      write_now(line_addr(page + 1, 3), 0, BURST_INCR, 3);

      apb.write(REG_ERR_CLEAR, 1);
      txn = make_read(line_addr(page, 5) | 38'h11, 1, BURST_INCR, 5);
      txn.force_error = 1;
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, what);
      if (txn.resp_seen.size() != 2) tb_error($sformatf("%s: read answered with %0d beats", what, txn.resp_seen.size()));
      env.wait_cycles(4);
      expect_error_count(2, 0, {what, ", first read"});
      expect_record(0, CAUSE_META, 0, line_addr(page, 0), {what, ", fill"});
      expect_record(1, CAUSE_META, 5, line_addr(page, 5), {what, ", read"});

      // a later access is logged again, and the fill may be logged again when the entry was not kept
      apb.write(REG_ERR_CLEAR, 1);
      txn = make_write(line_addr(page, 6), 3, BURST_WRAP, 6);
      txn.force_error = 1;
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, what);
      env.wait_cycles(4);
      apb.read(REG_ERR_COUNT, count);
      if (count[15:0] == 2) expect_record(0, CAUSE_META, 0, line_addr(page, 0), {what, ", second fill"});
      else if (count[15:0] != 1) tb_error($sformatf("%s: ERR_COUNT %h after the write", what, count));
      expect_record(1, CAUSE_META, 6, line_addr(page, 4), {what, ", write"});

      read_now(line_addr(page + 1, 0), 7, BURST_INCR, 8);
      read_now(line_addr(page + 2, 0), 3, BURST_INCR, 9);
      if (k % 2) write_now(line_addr(page - 1, 63), 0, BURST_INCR, 10);
    end

    // mixed traffic over the invalid pages and their neighbours
    busy_knobs();
    for (int i = 0; i < 400 && !stop_requested; i++) begin
      host_txn txn = random_txn(40, 4 * entries.size(), 50, 15);
      if (txn.size == 6 && txn.burst != BURST_FIXED && txn.addr[37:12] >= 40 && (txn.addr[37:12] - 40) % 4 == 0 &&
          (txn.addr[37:12] - 40) / 4 < entries.size())
        txn.force_error = 1;
      while (host.pending >= 48 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(txn);
    end
    env.wait_host_idle();
    env.flush_and_check();
  endtask

  // interrupts

  task automatic irq_status_expect(bit [4:0] mask, bit [4:0] value, string what);
    bit [31:0] status;
    bit [31:0] enable;
    apb.read(REG_IRQ_STATUS, status);
    apb.read(REG_IRQ_ENABLE, enable);
    if ((status[4:0] & mask) != (value & mask))
      tb_error($sformatf("%s: IRQ_STATUS %h, expected %h under mask %h", what, status, value, mask));
    if (status[31:5] != 0) tb_error($sformatf("%s: IRQ_STATUS %h has bits above 4", what, status));
    env.wait_cycles(2);
    if (apb.vif.irq != |(status[4:0] & enable[4:0]))
      tb_error($sformatf("%s: IRQ %0d with status %h and enable %h", what, apb.vif.irq, status, enable));
  endtask

  // with a status bit set: every enable value, writes of 0 and of other bits, then the clear
  task automatic irq_bit_check(int b, string what);
    bit [31:0] status;
    apb.write(REG_IRQ_ENABLE, 0);
    irq_status_expect(5'(1 << b), 5'(1 << b), {what, ", raised"});
    apb.read(REG_IRQ_STATUS, status);
    for (int e = 0; e < 32; e++) begin
      apb.write(REG_IRQ_ENABLE, e);
      env.wait_cycles(2);
      if (apb.vif.irq != |(status[4:0] & 5'(e)))
        tb_error($sformatf("%s: IRQ %0d with status %h and enable %h", what, apb.vif.irq, status, e));
    end
    apb.write(REG_IRQ_ENABLE, 32'(1) << b);
    apb.write(REG_IRQ_STATUS, 0);
    irq_status_expect(5'(1 << b), 5'(1 << b), {what, ", after writing 0"});
    apb.write(REG_IRQ_STATUS, 32'h1f & ~(32'(1) << b));
    irq_status_expect(5'h1f, 5'(1 << b), {what, ", after clearing the other bits"});
    apb.write(REG_IRQ_STATUS, 32'(1) << b);
    irq_status_expect(5'(1 << b), 0, {what, ", after its clear"});
    if (apb.vif.irq) tb_error($sformatf("%s: IRQ high after the clear", what));
    apb.write(REG_IRQ_ENABLE, 0);
  endtask

  task automatic set_reserve(int unsigned reserve);
    layout.frame_reserve = reserve;
    apb.write(REG_FRAME_RESERVE, reserve);
    bm_set_layout(layout.host_pages, layout.meta_base, reserve);
  endtask

  // A refused fill raises ALLOC_FAIL at a fixed delay after the write is accepted. The clear is moved one cycle at
  // a time across that point: a clear before the event gives a low pulse on IRQ, one after it leaves IRQ low, and
  // one in the same cycle must leave IRQ high throughout. The migration and the waiting write may each raise the
  // bit, so only the last of them is judged: the clear position just before the first low outcome must be held.
  task automatic irq_clear_race();
    int outcome[$];
    longint distance[$];
    bit [31:0] free;
    int first_low = -1;
    int last_pulse = -1;
    quiet_knobs();
    apb.read(REG_FREE_COUNT, free);
    set_reserve(free);
    read_now(line_addr(300, 0));
    apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_ALLOC_FAIL);
    for (int delay = 0; delay < 200 && !stop_requested; delay++) begin
      host_txn txn;
      longint clear_cycle;
      longint sample_cycle[$];
      bit sample_irq[$];
      bit fell = 0;
      bit rose = 0;
      if (!apb.vif.irq) write_now(line_addr(300, 1), 0, BURST_INCR, 3);
      env.wait_cycles(10);
      if (!apb.vif.irq) begin
        tb_error("a refused fill did not raise IRQ with ALLOC_FAIL enabled");
        break;
      end
      txn = make_write(line_addr(300, 1), 0, BURST_INCR, 3);
      host.submit(txn);
      fork
        begin
          env.wait_cycles(delay);
          apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL);
        end
        for (int i = 0; i < delay + 200; i++) begin
          @(posedge env.host_vif.clk);
          sample_cycle.push_back(cycle);
          sample_irq.push_back(apb.vif.irq);
        end
      join
      wait_txn(txn);
      clear_cycle = apb.last_cycle;
      foreach (sample_cycle[i])
        if (sample_cycle[i] > clear_cycle) begin
          if (!sample_irq[i]) fell = 1;
          else if (fell) rose = 1;
        end
      outcome.push_back(!fell ? 1 : (rose ? 2 : 0));
      distance.push_back(clear_cycle - txn.accept_cycle);
      if (outcome.size() >= 3 && outcome[$] == 0 && outcome[$-1] == 0 && outcome[$-2] == 0) break;
    end
    foreach (outcome[i]) begin
      if (outcome[i] == 2) last_pulse = i;
      if (outcome[i] == 0 && first_low < 0) first_low = i;
      if (i > 0 && distance[i] != distance[i-1] + 1)
        tb_error($sformatf("clear race: trial %0d moved the clear by %0d cycles, not 1", i, distance[i] - distance[i-1]));
    end
    tb_note($sformatf("clear race: outcomes %p (0 stays low, 1 held, 2 pulse)", outcome));
    if (outcome.size() == 0 || outcome[0] != 2) tb_error("clear race: the first clear did not come before the event");
    else if (first_low < 0) tb_error("clear race: no clear came after the event");
    else if (last_pulse > first_low) tb_error("clear race: a clear after the event was followed by a pulse");
    else if (outcome[first_low-1] != 1) tb_error("clear race: an ALLOC_FAIL event in the cycle of its clear was lost");
    set_reserve(0);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_IRQ_ENABLE, 0);
  endtask

  task automatic irq_causes();
    host_txn txn;
    bit [31:0] free;
    bit [31:0] status;
    bit completed;
    layout.place(512, 32);
    layout.frame_reserve = 0;
    env.start();
    materialize(1, 4);
    irq_status_expect(5'h17, 0, "after INIT");
    apb.write(REG_IRQ_STATUS, 32'h1f);
    irq_status_expect(5'h1f, 0, "all cleared");

    // ALLOC_FAIL: a fill refused at the reserve
    apb.read(REG_FREE_COUNT, free);
    set_reserve(free);
    txn = make_write(line_addr(40, 2), 0, BURST_INCR, 4);
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "write refused at the reserve");
    set_reserve(0);
    env.wait_cycles(4);
    irq_status_expect(5'h1d, 5'h01, "refused fill");
    irq_bit_check(IRQ_ALLOC_FAIL, "ALLOC_FAIL");

    // ERROR: a logged error, here a rejected burst
    apb.write(REG_IRQ_STATUS, 32'h1f);
    txn = make_read(line_addr(2, 0), 0, BURST_FIXED, 5);
    host.submit(txn);
    wait_txn(txn);
    env.wait_cycles(4);
    irq_status_expect(5'h1f, 5'h02, "rejected burst");
    irq_bit_check(IRQ_ERROR, "ERROR");

    // CMD_DONE: FLUSH, then INIT
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    env.wait_status(ST_FLUSH_BUSY, 0);
    irq_status_expect(5'h1d, 5'h08, "FLUSH done");
    irq_bit_check(IRQ_CMD_DONE, "CMD_DONE after FLUSH");
    env.init_block();
    irq_status_expect(5'h1d, 5'h08, "INIT done");
    irq_bit_check(IRQ_CMD_DONE, "CMD_DONE after INIT");
    env.set_enable(1);

    // an event in the cycle of its clear
    materialize(1, 4);
    irq_clear_race();

    // FATAL: a BRESP error on the write-back of a dirty entry at FLUSH
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_ERR_CLEAR, 1);
    mem.inject_write_error(longint'(layout.meta_base) * 512, longint'(layout.host_pages) * 16);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    env.wait_status(ST_FLUSH_BUSY, 0);
    env.wait_cycles(10);
    irq_status_expect(5'h05, 5'h04, "write-back error");
    irq_bit_check(IRQ_FATAL, "FATAL");
    apb.read(REG_STATUS, status);
    if (!status[ST_FATAL]) tb_error("STATUS.FATAL cleared with IRQ_STATUS.FATAL");
    expect_record(0, CAUSE_FATAL_WB, 0, 0, "write-back error", 0);
    mem.clear_errors();
    env.init_block();
    env.set_enable(1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    write_now(line_addr(3, 0));
    read_now(line_addr(3, 0), 3);
    irq_status_expect(5'h1f, 0, "traffic after INIT");
    env.flush_and_check();
    irq_status_expect(5'h10, 0, "DECODE never raised");
  endtask

  // statistics

  task automatic expect_stat(int n, longint unsigned base, longint unsigned low, longint high, string what);
    longint unsigned value;
    read_stat(n, value);
    value -= base;
    if (value < low || (high >= 0 && value > longint'(high)))
      tb_error($sformatf("counter %0d (%s) moved by %0d, expected %0d to %0d", n, what, value, low, high));
  endtask

  task automatic stats_basic();
    longint unsigned base[STATS];
    longint unsigned value;
    bit [31:0] free;
    host_txn txn;
    int unsigned requests = 0;
    int unsigned pages = 0;
    layout.place(4096, 64);
    layout.frame_reserve = 0;
    env.start();
    quiet_knobs();
    for (int n = 0; n < STATS; n++) apb.write(REG_STAT_LO + 12'(8 * n), 0);
    for (int n = 0; n < STATS; n++) begin
      read_stat(n, base[n]);
      if (base[n] != 0) tb_error($sformatf("counter %0d is %0d after its clear", n, base[n]));
    end

    // zero pages read, one entry twice; pages four apart so that no two share a metadata line
    read_now(line_addr(8, 0));
    read_now(line_addr(8, 5), 3);
    read_now(line_addr(12, 2), 3, BURST_WRAP);
    requests += 3;
    pages += 2;

    // first writes fill, later ones are hot
    write_now(line_addr(16, 0));
    write_now(line_addr(16, 1), 1);
    read_now(line_addr(16, 0), 7);
    write_now(line_addr(20, 9));
    write_now(line_addr(20, 10));
    read_now(line_addr(20, 9));
    requests += 6;
    pages += 2;

    // rejected at acceptance, no lookup
    txn = make_read(line_addr(8, 0), 0, BURST_FIXED);
    host.submit(txn);
    txn = make_write(line_addr(8, 0), 1);
    txn.size = 2;
    host.submit(txn);
    host.submit(make_read(line_addr(layout.host_pages + 2, 0)));
    env.wait_host_idle();

    // a refused fill and a fill aborted by a memory error, each page read afterwards
    apb.read(REG_FREE_COUNT, free);
    set_reserve(free);
    write_now(line_addr(24, 0));
    set_reserve(0);
    mem.inject_write_error(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    txn = make_write(line_addr(28, 0));
    txn.force_error = 1;
    host.submit(txn);
    wait_txn(txn);
    mem.clear_errors();
    read_now(line_addr(24, 0));
    read_now(line_addr(28, 0));
    requests += 4;
    pages += 2;

    // eight dirty entries that share a cache set when the set is the page number modulo 512
    for (int k = 0; k < 8; k++) write_now(line_addr(100 + 512 * k, k));
    read_now(line_addr(100, 0));
    requests += 9;
    pages += 8;

    env.set_enable(0);
    host.submit(make_read(line_addr(8, 0)));
    env.wait_host_idle();
    env.set_enable(1);

    expect_stat(STAT_READ_ZERO, base[STAT_READ_ZERO], 5, 5, "reads of zero pages");
    expect_stat(STAT_READ_HOT, base[STAT_READ_HOT], 3, 3, "reads of hot pages");
    expect_stat(STAT_WRITE_ZERO, base[STAT_WRITE_ZERO], 12, 12, "writes to zero pages");
    expect_stat(STAT_WRITE_HOT, base[STAT_WRITE_HOT], 2, 2 + 10, "writes to hot pages, with up to one replay a fill");
    expect_stat(STAT_META_HIT, base[STAT_META_HIT], 3, -1, "metadata hits");
    expect_stat(STAT_META_MISS, base[STAT_META_MISS], pages, pages + 1, "metadata misses");
    read_stat(STAT_META_HIT, value);
    begin
      longint unsigned misses;
      read_stat(STAT_META_MISS, misses);
      if (value + misses < requests)
        tb_error($sformatf("%0d hits and %0d misses for %0d requests", value, misses, requests));
      expect_stat(STAT_META_WRITEBACK, base[STAT_META_WRITEBACK], 1, longint'(misses), "metadata write-backs");
    end
    expect_stat(STAT_ZERO_FILL, base[STAT_ZERO_FILL], 10, 10, "zero-page fills");
    expect_stat(STAT_MIG_ERROR, base[STAT_MIG_ERROR], 1, 1, "migrations aborted by an error");
    expect_stat(STAT_ALLOC_REFUSED, base[STAT_ALLOC_REFUSED], 1, 1, "allocation refusals");
    expect_stat(STAT_REJECTED, base[STAT_REJECTED], 4, 4, "requests rejected at acceptance");

    for (int n = 0; n < STATS; n++) begin
      read_stat(n, value);
      tb_note($sformatf("counter %0d: %0d", n, value - base[n]));
    end

    // STAT_HI holds the high bits latched by the last STAT_LO read
    apb.read(REG_STAT_HI + 12'(8 * STAT_ZERO_FILL), free);
    if (free != 0) tb_error($sformatf("STAT_HI of counter %0d is %h", STAT_ZERO_FILL, free));
    env.flush_and_check();
  endtask

  `include "bic_tests_cold.svh"
  `include "bic_tests_mig.svh"
  `include "bic_tests_regs.svh"
  `include "bic_tests_space.svh"
  `include "bic_tests_meet.svh"
  `include "bic_tests_cov.svh"
endclass

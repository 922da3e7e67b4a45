  // dispatch of the allocator and space tests
  task automatic run_space(string name, output bit found);
    found = 1;
    case (name)
      "refill_ar_held": refill_ar_held();
      "demote_repin": demote_repin();
      "parked_migration_throughput": parked_migration_throughput();
      "mig_port_hold": mig_port_hold();
      default: found = 0;
    endcase
  endtask

  function automatic int stack_of(longint unsigned addr);
    for (int c = 0; c < POOLS; c++)
      if (addr >= longint'(layout.stack_base[c]) * 512 &&
          addr < longint'(layout.stack_base[c]) * 512 + longint'(layout.pool_count[c]) * 4)
        return c;
    return -1;
  endfunction

  // a page whose blocks come from different corpora, to reach a chosen extent class
  task automatic write_mixed_page(longint unsigned page, int kinds[4], int unsigned seed);
    int lz4_class = cold_pack_blocks(kinds[0], kinds[1], kinds[2], kinds[3], seed);
    tb_note($sformatf("page %0d: class %0d with liblz4", page, lz4_class));
    env.write_image(page, page % 16);
    demote_pages.push_back(page);
    demote_kind[page] = CORPUS_SPARSE;
  endtask

  // Demotions and write-back promotions leave extents of several classes on their DRAM stacks, and aborted fills
  // leave frames on the frame stack. Zero-page fills then make several pools refill while the memory AR channel is
  // held, so one refill read waits at the port while the others are picked.
  task automatic refill_ar_held();
    bit [31:0] pool[4];
    int unsigned stacked = 0;
    bit [31:0] depth[POOLS];
    int unsigned refill_reads[POOLS];
    longint unsigned pages[$];
    host_txn writes[$];
    bit watching = 1;
    demote_start(1024, 64, 24);
    for (int n = 0; n < 2; n++)
      for (int kind = CORPUS_ZERO; kind <= CORPUS_POINTER; kind++)
        write_corpus_page(100 + 4 * n + kind, kind, 700 + 16 * n + kind);
    for (int n = 0; n < 2; n++) begin
      write_mixed_page(110 + 8 * n, '{CORPUS_ZERO, CORPUS_ZERO, CORPUS_ZERO, CORPUS_SPARSE}, 740 + n);
      write_mixed_page(111 + 8 * n, '{CORPUS_SPARSE, CORPUS_SPARSE, CORPUS_ZERO, CORPUS_TEXT}, 750 + n);
      write_mixed_page(112 + 8 * n, '{CORPUS_RANDOM, CORPUS_ZERO, CORPUS_ZERO, CORPUS_ZERO}, 760 + n);
      write_mixed_page(113 + 8 * n, '{CORPUS_ZERO, CORPUS_RANDOM, CORPUS_TEXT, CORPUS_ZERO}, 770 + n);
      write_mixed_page(114 + 8 * n, '{CORPUS_RANDOM, CORPUS_ZERO, CORPUS_RANDOM, CORPUS_ZERO}, 780 + n);
    end
    demote_cycle("extents of every class");
    abort_fills(300, 12);
    expect_last_cause(CAUSE_MIG_MEM, "fills whose frame writes failed");
    ownership_check("pointers on the stacks");
    for (int c = 0; c < POOLS; c++) begin
      read_pool(c, pool);
      depth[c] = pool[1];
      if (pool[1] != 0) stacked++;
    end
    if (stacked < 4) tb_error($sformatf("only %0d pools hold pointers on their DRAM stacks", stacked));

    // metadata of the pages to fill is cached first, because no fill read can pass the held channel
    for (int i = 0; i < 16; i++) pages.push_back(500 + 3 * i);
    foreach (pages[i]) read_now(line_addr(pages[i], i));

    // fills with the read channel held
    foreach (refill_reads[c]) refill_reads[c] = 0;
    fork
      while (watching && !stop_requested) begin
        @(posedge env.host_vif.clk);
        if (mem.vif.arvalid && mem.vif.arready && stack_of(mem.vif.araddr) >= 0)
          refill_reads[stack_of(mem.vif.araddr)]++;
      end
    join_none
    mem.ar_ready_percent = 0;
    foreach (pages[i]) begin
      host_txn txn = make_write(line_addr(pages[i], 63 - i), 0, BURST_INCR, i);
      host.submit(txn);
      writes.push_back(txn);
    end
    env.wait_cycles(400);
    mem.ar_ready_percent = 100;
    env.wait_host_idle();
    watching = 0;
    foreach (writes[i]) check_txn_resp(writes[i], RESP_OKAY, "fill write with the read channel held");
    foreach (refill_reads[c]) begin
      tb_note($sformatf("pool %0d: %0d refill reads", c, refill_reads[c]));
      if (depth[c] != 0 && refill_reads[c] == 0)
        tb_error($sformatf("pool %0d holds %0d pointers on its stack and was never refilled", c, depth[c]));
    end
    foreach (pages[i]) read_now(line_addr(pages[i], 0), 63);
    ownership_check("after the refills");
    for (int c = 0; c < POOLS; c++) read_pool(c, pool);
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // Zero writes keep all-zero pages flipping between zero pages and hot frames while the scanner demotes them, and
  // the scanner reads DRAM lines that the cleaning walk has not written back yet. A page can then be offered again
  // while its last commit is in flight. A pin left behind by that refused offer keeps a hot page from ever being
  // demoted again, and keeps a write to a zero page retrying until the watchdog fires.
  task automatic demote_repin();
    host_txn txns[$];
    longint unsigned count_base;
    longint unsigned moved;
    demote_start(1024, 64, 24);
    for (int i = 0; i < 24; i++) write_corpus_page(40 + i, (i % 6 == 5) ? CORPUS_SPARSE : CORPUS_ZERO, 900 + i);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    busy_knobs();
    demotion_on();
    for (int i = 0; i < 1500 && !stop_requested; i++) begin
      longint unsigned page = demote_pages[$urandom_range(demote_pages.size() - 1, 0)];
      host_txn txn = make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, $urandom_range(7, 0));
      if (demote_kind[page] == CORPUS_ZERO) txn.data[0] = '0;
      while (host.pending >= 8 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(txn);
      txns.push_back(txn);
      env.wait_cycles($urandom_range(160, 0));
    end
    env.wait_host_idle();
    foreach (txns[i]) check_txn_resp(txns[i], RESP_OKAY, "write during repeated demotion");

    // with the writes stopped every all-zero page must demote once more
    demotion_settle(count_base, moved);
    demotion_off();
    quiet_knobs();
    tb_note($sformatf("%0d demotions of %0d pages under %0d writes", moved, demote_pages.size(), txns.size()));
    if (moved < 2 * demote_pages.size()) tb_error($sformatf("only %0d demotions, pages were not demoted again", moved));
    ownership_check("repeated demotion");
    foreach (demote_pages[i])
      if (demote_kind[demote_pages[i]] == CORPUS_ZERO && entry_tier(demote_pages[i]) != 0)
        tb_error($sformatf("all-zero page %0d is in tier %0d after the last demotion pass", demote_pages[i],
                           entry_tier(demote_pages[i])));
    read_every_line(demote_pages);
    write_back_hot("repeated demotion, written back");
    ownership_check("repeated demotion, written back");
  endtask

  // traffic shared with forked processes
  bit hot_traffic_on;
  bit cold_readers_on;
  bit cold_readers_paused;
  bit port_hold_on;
  host_txn hot_traffic[$];
  host_txn cold_reader_open[$];
  longint first_extent_aw;

  // single-beat hot reads and writes with IDs 0 to 47, up to 160 requests pending
  task automatic hot_traffic_run(int unsigned pages);
    while (hot_traffic_on && !stop_requested) begin
      host_txn txn;
      while (host.pending >= 160 && !stop_requested) @(posedge env.host_vif.clk);
      txn = random_txn(0, pages, 50, 0, 48);
      host.submit(txn);
      hot_traffic.push_back(txn);
    end
  endtask

  // cold reads of one line or one block with IDs 48 to 55, up to 24 open
  task automatic cold_readers_run();
    while (cold_readers_on && !stop_requested) begin
      longint unsigned page = cold_pages[$urandom_range(cold_pages.size() - 1, 0)];
      host_txn txn;
      while (cold_reader_open.size() > 0 && cold_reader_open[0].done) void'(cold_reader_open.pop_front());
      if (cold_readers_paused || cold_reader_open.size() >= 24) begin
        @(posedge env.host_vif.clk);
        continue;
      end
      if ($urandom_range(1, 0)) txn = make_read(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR,
                                                48 + $urandom_range(7, 0));
      else txn = make_read(line_addr(page, 16 * $urandom_range(3, 0)), 15, BURST_INCR, 48 + $urandom_range(7, 0));
      host.submit(txn);
      cold_reader_open.push_back(txn);
    end
  endtask

  // the reader process pops finished reads meanwhile, so a copy is walked
  task automatic cold_readers_accepted();
    host_txn open[$] = cold_reader_open;
    foreach (open[i]) while (!open[i].accepted && !open[i].dropped && !stop_requested) @(posedge env.host_vif.clk);
  endtask

  // hot beats completed in a window, and the longest gap between hot completions inside it
  function automatic void hot_window(longint start, longint stop, output real rate, output longint stall);
    longint done[$];
    longint beats = 0;
    longint last = start;
    foreach (hot_traffic[i])
      if (hot_traffic[i].done && hot_traffic[i].done_cycle >= start && hot_traffic[i].done_cycle <= stop) begin
        done.push_back(hot_traffic[i].done_cycle);
        beats += hot_traffic[i].len + 1;
      end
    done.sort();
    stall = 0;
    foreach (done[i]) begin
      if (done[i] - last > stall) stall = done[i] - last;
      last = done[i];
    end
    if (stop - last > stall) stall = stop - last;
    rate = stop > start ? real'(beats) / real'(stop - start) : 0.0;
  endfunction

  task automatic report_parked(string what, longint start, longint stop, longint wait_cycles);
    real rate;
    longint stall;
    hot_window(start, stop, rate, stall);
    $display("MEASURE %-44s %8.2f cycles (reported only)", {what, ", longest wait"}, real'(wait_cycles));
    $display("MEASURE %-44s %8.2f %% (at least 50)", {what, ", hot rate"}, 100.0 * rate);
    $display("MEASURE %-44s %8.2f cycles (at most 1000)", {what, ", hot stall"}, real'(stall));
    if (stall > 1000 || rate < 0.5)
      tb_error($sformatf("%s: hot traffic stalled for %0d cycles, %0.1f%% of port bandwidth over %0d cycles", what,
                         stall, 100.0 * rate, stop - start));
  endtask

  task automatic extent_aw_watch();
    first_extent_aw = -1;
    while (first_extent_aw < 0 && hot_traffic_on && !stop_requested) begin
      @(posedge env.host_vif.clk);
      if (mem.vif.awvalid && mem.vif.awready && in_extent_pools(longint'(mem.vif.awaddr))) first_extent_aw = cycle;
    end
  endtask

  // Random single-beat hot traffic runs over 1,024 pages while a host write waits on a migration of another page.
  // In the first phase the write parks on a policy promotion whose decode competes with a steady stream of host cold
  // reads and whose frame writes are answered 4,000 cycles late. In the second phase a demotion's extent writes are
  // answered 4,000 cycles late, reads of the page run during it and a write lands at its commit drain.
  task automatic parked_migration_throughput();
    int unsigned pages = 1024;
    longint unsigned promoted = 3100;
    longint unsigned demoted = 3200;
    longint unsigned slow_low;
    longint unsigned count_base;
    longint unsigned count_now;
    longint probe_worst = 0;
    longint due;
    longint baseline_start;
    longint baseline_stall;
    real baseline_rate;
    bit [31:0] pool[4];
    bit [31:0] free_before;
    bit [31:0] free_now;
    host_txn trigger;
    host_txn parked;
    host_txn probes[$];
    layout.place(4096, pages + 96, 48);
    layout.hold_tiers();
    env.strict_tier = 0;
    env.start();
    quiet_knobs();
    env.watchdog_cycles = 30000;
    cold_pages.delete();
    cold_labels.delete();
    for (int n = 0; n < 3; n++) preload_corpora(3000 + 10 * n, 60 + n);
    void'(cold_pack_corpus(CORPUS_TEXT, 90));
    if (env.place_cold(promoted) < 0) tb_error("testbench: the promoted page does not fit 3 KB");
    materialize(0, pages, 128);

    // frames from the bump index on have never been used, so only the promotion writes them
    read_pool(0, pool);
    slow_low = longint'(layout.pool_base[0]) * 512 + longint'(pool[2]) * 4096;
    mem.add_slow(slow_low, longint'(layout.pool_count[0] - pool[2]) * 4096);
    mem.slow_extra = 4000;

    hot_traffic.delete();
    hot_traffic_on = 1;
    cold_readers_on = 1;
    cold_readers_paused = 0;
    fork
      hot_traffic_run(pages);
      cold_readers_run();
    join_none
    env.wait_cycles(2000);

    // the same traffic with no write parked, as the baseline of the first phase
    baseline_start = cycle;
    env.wait_cycles(8000);
    hot_window(baseline_start, cycle, baseline_rate, baseline_stall);
    $display("MEASURE %-44s %8.2f %% (reported only)", "cold reads without a parked write, hot rate",
             100.0 * baseline_rate);
    $display("MEASURE %-44s %8.2f cycles (reported only)", "cold reads without a parked write, hot stall",
             real'(baseline_stall));

    // A threshold of zero promotes the next cold page read, so no reader read may be in the pipeline meanwhile.
    cold_readers_paused = 1;
    cold_readers_accepted();
    env.wait_cycles(300);
    apb.read(REG_FREE_COUNT, free_before);
    apb.write(REG_THRESH, {18'd0, 6'(layout.demote_threshold), 2'd0, 6'd0});
    trigger = make_read(line_addr(promoted, 5), 0, BURST_INCR, 56);
    host.submit(trigger);
    free_now = free_before;
    for (int waited = 0; waited < 400 && free_now >= free_before && !stop_requested; waited++)
      apb.read(REG_FREE_COUNT, free_now);
    apb.write(REG_THRESH, {18'd0, 6'(layout.demote_threshold), 2'd0, 6'd63});
    if (free_now >= free_before) tb_error("no frame was taken after the read of the page at a threshold of zero");
    parked = make_write(line_addr(promoted, 9), 0, BURST_INCR, 60);
    host.submit(parked);
    cold_readers_paused = 0;
    wait_txn(parked);
    check_txn_resp(parked, RESP_OKAY, "write parked on a policy promotion");
    report_parked("promotion with a parked write", parked.accept_cycle, parked.done_cycle,
                  parked.done_cycle - parked.accept_cycle);

    // counts stop moving, and every hot page but the demoted one is written twice more
    cold_readers_on = 0;
    hot_traffic_on = 0;
    env.wait_host_idle();
    mem.slow.delete();
    apb.write(REG_EPOCH_LEN, 0);
    materialize(0, pages, 128);
    materialize(0, pages, 128);
    write_now(line_addr(promoted, 1));
    write_now(line_addr(promoted, 2));
    void'(cold_pack_corpus(CORPUS_POINTER, 91));
    env.write_image(demoted, 3);
    for (int c = 1; c < POOLS; c++)
      mem.add_slow(longint'(layout.pool_base[c]) * 512, longint'(layout.pool_count[c]) * POOL_UNITS[c] * 512);
    read_stat(STAT_DEMOTE, count_base);

    hot_traffic_on = 1;
    fork
      hot_traffic_run(pages);
      extent_aw_watch();
    join_none
    env.wait_cycles(1000);
    demotion_on(1);
    for (int waited = 0; first_extent_aw < 0 && waited < 100000 && !stop_requested; waited++)
      @(posedge env.host_vif.clk);
    if (first_extent_aw < 0) begin
      tb_error("no demotion wrote an extent within 100,000 cycles");
      first_extent_aw = cycle;
    end
    env.wait_cycles(120);
    due = extent_b_due();
    while (cycle < due - 2 && !stop_requested) begin
      host_txn probe = make_read(line_addr(demoted, $urandom_range(63, 0)), 0, BURST_INCR, 57);
      host.submit(probe);
      probes.push_back(probe);
      env.wait_cycles(100);
    end
    parked = make_write(line_addr(demoted, 11), 0, BURST_INCR, 61);
    host.submit(parked);
    probes.push_back(parked);
    wait_txn(parked);
    demotion_off();
    foreach (probes[i]) begin
      wait_txn(probes[i]);
      check_txn_resp(probes[i], RESP_OKAY, "request to the page under demotion");
      if (probes[i].done_cycle - probes[i].accept_cycle > probe_worst)
        probe_worst = probes[i].done_cycle - probes[i].accept_cycle;
    end
    read_stat(STAT_DEMOTE, count_now);
    tb_note($sformatf("%0d demotions, %0d requests to page %0d, write at the drain took %0d cycles",
                      count_now - count_base, probes.size(), demoted, parked.done_cycle - parked.accept_cycle));
    report_parked("demotion with requests to its page", first_extent_aw, parked.done_cycle, probe_worst);

    hot_traffic_on = 0;
    env.wait_host_idle();
    mem.slow.delete();
    mem.slow_extra = 0;

    // the walk does not know the extents preloaded from the top of each pool, so the DRAM image check stands alone
    ownership_check("end of test", 1, 0);
    read_every_line(cold_pages);
    read_now(line_addr(promoted, 0), 63);
    read_now(line_addr(demoted, 0), 63);
    ownership_check("read back", 1, 0);
  endtask

  // AW, W and AR of the memory port are each held low for stretches of 100 to 1,500 cycles, and are random between
  task automatic port_hold_run();
    while (port_hold_on && !stop_requested) begin
      int unsigned held = $urandom_range(7, 1);
      if (held[0]) mem.aw_ready_percent = 0;
      if (held[1]) mem.w_ready_percent = 0;
      if (held[2]) mem.ar_ready_percent = 0;
      env.wait_cycles($urandom_range(1500, 100));
      mem.aw_ready_percent = $urandom_range(100, 30);
      mem.w_ready_percent = $urandom_range(100, 30);
      mem.ar_ready_percent = $urandom_range(100, 30);
      env.wait_cycles($urandom_range(800, 100));
    end
    mem.aw_ready_percent = 100;
    mem.w_ready_percent = 100;
    mem.ar_ready_percent = 100;
  endtask

  // Demotions of every corpus, then policy promotions and write-triggered promotions, several in flight at a time,
  // while the memory port holds its request channels. Reads are checked against the model, and the demoted tiers
  // against liblz4.
  task automatic mig_port_hold();
    longint unsigned count_base;
    longint unsigned moved;
    longint unsigned promotions;
    longint unsigned cold[$];
    demote_start(1024, 128, 24);
    write_corpora(100, 3, 1700);
    ownership_check("before demotion");
    env.watchdog_cycles = 60000;
    port_hold_on = 1;
    fork
      port_hold_run();
    join_none

    // demotions
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved, 800000, 200000);
    demotion_off();
    tb_note($sformatf("%0d demotions with the port held", moved));
    if (moved == 0) tb_error("no demotion was committed");
    read_every_line(demote_pages);
    ownership_check("demoted");
    expect_demoted_tiers("demoted with the port held");
    foreach (demote_pages[i]) if (entry_tier(demote_pages[i]) == TIER_COLD) cold.push_back(demote_pages[i]);
    if (cold.size() < 8) tb_error($sformatf("only %0d pages went cold", cold.size()));

    // policy promotions of the first half, write-triggered ones of the rest, all started together
    read_stat(STAT_PROMOTE, promotions);
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd3});
    foreach (cold[i])
      if (i < cold.size() / 2)
        for (int n = 0; n < 4; n++) host.submit(make_read(line_addr(cold[i], 13 * n), 0, BURST_INCR, i % 8));
      else host.submit(make_write(line_addr(cold[i], $urandom_range(63, 0)), 0, BURST_INCR, 8 + i % 8, 1));
    env.wait_host_idle();
    env.wait_cycles(20000);
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd63});
    read_stat(STAT_PROMOTE, count_base);
    tb_note($sformatf("%0d promotions with the port held", count_base - promotions));
    if (count_base - promotions < cold.size() / 2)
      tb_error($sformatf("%0d promotions of %0d cold pages", count_base - promotions, cold.size()));
    read_every_line(demote_pages);
    ownership_check("promoted");

    // a second round of demotions and host writes that promote or abandon them
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    for (int i = 0; i < 60 && !stop_requested; i++) begin
      longint unsigned page = demote_pages[$urandom_range(demote_pages.size() - 1, 0)];
      host.submit(make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, 16 + i % 8, 1));
      env.wait_cycles($urandom_range(400, 20));
    end
    env.wait_host_idle();
    demotion_settle(count_base, moved, 800000, 200000);
    demotion_off();
    tb_note($sformatf("second round: %0d demotions", moved));
    port_hold_on = 0;
    env.wait_cycles(2000);
    read_every_line(demote_pages);
    ownership_check("second round");
    write_back_hot("written back");
    ownership_check("end of test");
  endtask

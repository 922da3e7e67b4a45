  // dispatch of the tests of requests that meet on one page, line or command
  task automatic run_meet(string name, output bit found);
    found = 1;
    case (name)
      "rw_same_cycle": rw_same_cycle();
      "parked_write_pair": parked_write_pair();
      "init_wb_pending": init_wb_pending();
      "demote_write_incompressible": demote_write_incompressible();
      default: found = 0;
    endcase
  endtask

  // A write and a read of one line are accepted in one cycle, and the read must then see the write. The read is
  // handed to the port 0 to 3 cycles after the write, because the write is accepted only with its last W beat.
  // Hot pages take partial strobes, and every zero page is new, so its write starts a fill that the read waits on.
  task automatic rw_same_cycle();
    localparam int unsigned TRIALS = 160;
    int unsigned together = 0;
    int unsigned offsets[int];
    host_txn write;
    host_txn read;
    layout.place(1024, 256);
    env.start();
    materialize(10, 8);
    quiet_knobs();
    for (int t = 0; t < TRIALS && !stop_requested; t++) begin
      longint unsigned page = t % 2 ? 300 + t : 10 + t % 8;
      int unsigned line = $urandom_range(63, 0);
      write = make_write(line_addr(page, line), 0, BURST_INCR, t % 4, t % 2 == 0);
      read = make_read(line_addr(page, line), 0, BURST_INCR, 4 + t % 4);
      host.submit(write);
      env.wait_cycles(t / 2 % 4);
      host.submit(read);
      wait_txn(write);
      wait_txn(read);
      if (write.accept_cycle == read.accept_cycle) together++;
      offsets[int'(read.accept_cycle - write.accept_cycle)]++;
      check_txn_resp(write, RESP_OKAY, "write beside a read");
      check_txn_resp(read, RESP_OKAY, "read beside a write");
    end
    foreach (offsets[d]) tb_note($sformatf("read accepted %0d cycles after the write: %0d pairs", d, offsets[d]));
    if (together < TRIALS / 8)
      tb_error($sformatf("only %0d of %0d write and read pairs were accepted in one cycle", together, TRIALS));
    env.flush_and_check();
  endtask

  // A write to a zero page waits for its fill, which the DRAM model slows, while younger writes to hot pages on
  // other IDs are granted to the memory port. Every burst must land whole on its own page.
  task automatic parked_write_pair();
    longint unsigned pages[$];
    layout.place(1024, 128);
    env.start();
    materialize(10, 8);
    for (int p = 10; p < 18; p++) pages.push_back(p);
    mem.add_slow(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    mem.slow_extra = 150;
    mem.reorder = 1;
    for (int r = 0; r < 48 && !stop_requested; r++) begin
      longint unsigned zero_page = 200 + r;
      int unsigned len = r % 4;
      pages.push_back(zero_page);
      host.submit(make_write(line_addr(zero_page, $urandom_range(63 - len, 0)), len, BURST_INCR, 1));
      env.wait_cycles(r % 6);
      for (int k = 0; k < 2; k++) begin
        int unsigned hot_len = $urandom_range(3, 0);
        host.submit(make_write(line_addr(10 + (r + k) % 8, $urandom_range(63 - hot_len, 0)), hot_len, BURST_INCR,
                               2 + k, r % 3 == 0));
      end
      if (r % 4 == 3) env.wait_host_idle();
    end
    env.wait_host_idle();
    mem.slow.delete();
    read_every_line(pages);
    env.flush_and_check();
  endtask

  // Dirty entries of pages that share a metadata set are cleaned, dirtied again and evicted while the DRAM model
  // holds every metadata write 400 cycles, so write-backs are still outstanding when the host side is quiet. INIT
  // is then written until it is taken, and must not be taken while any memory transfer is outstanding.
  task automatic init_wb_pending();
    longint unsigned pages[$];
    longint busy_time[$];
    int unsigned busy_count[$];
    bit [31:0] status;
    bit [31:0] irq;
    bit watching;
    int unsigned attempts;
    int unsigned checked = 0;
    demote_start(8192, 64);
    for (int k = 0; k < 6; k++) pages.push_back(7 + 512 * k);
    mem.add_slow(longint'(layout.meta_base) * 512, longint'(layout.host_pages) * 16);
    mem.slow_extra = 400;
    watching = 1;
    fork
      while (watching && !stop_requested) begin
        @(negedge env.host_vif.clk);
        busy_time.push_back($time);
        busy_count.push_back(mem.reads_outstanding + mem.writes_outstanding);
        if (busy_time.size() > 64) begin
          void'(busy_time.pop_front());
          void'(busy_count.pop_front());
        end
      end
    join_none

    for (int round = 0; round < 6 && !stop_requested; round++) begin
      bit accepted = 0;
      longint access_time;

      // the threshold of 0 keeps every written page out of the scanner, which still runs the cleaning walk
      foreach (pages[i]) write_now(line_addr(pages[i], round));
      demotion_on(0);
      env.wait_cycles(200 + 100 * round);
      write_now(line_addr(pages[0], 10 + round));
      foreach (pages[i]) if (i > 0) read_now(line_addr(pages[i], 20 + round));
      demotion_off();
      env.set_enable(0);
      env.wait_host_idle();

      apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE);
      env.command_busy = 1;
      env.initialized = 0;
      for (attempts = 0; attempts < 4000 && !accepted && !stop_requested; attempts++) begin
        apb.write(REG_CMD, 32'(1) << CMD_INIT);
        access_time = $time;
        apb.read(REG_STATUS, status);
        apb.read(REG_IRQ_STATUS, irq);
        accepted = status[ST_INIT_BUSY] || irq[IRQ_CMD_DONE];
      end
      if (!accepted) begin
        tb_error($sformatf("round %0d: INIT never taken", round));
        break;
      end

      // The write returns at the falling edge after its access phase, so the sample one clock earlier holds the
      // transfers outstanding when the access phase began.
      foreach (busy_time[i])
        if (i > 0 && busy_time[i] == access_time - (busy_time[1] - busy_time[0])) begin
          checked++;
          if (busy_count[i] != 0)
            tb_error($sformatf("round %0d: INIT taken after %0d attempts with %0d memory transfers outstanding",
                               round, attempts, busy_count[i]));
        end
      tb_note($sformatf("round %0d: INIT taken at attempt %0d", round, attempts));
      env.wait_status(ST_INIT_BUSY, 0, 400000);
      env.command_busy = 0;

      // INIT cleared the whole metadata region, so no late write-back may have landed after it
      foreach (pages[i])
        if (dram_entry(pages[i]) != '0)
          tb_error($sformatf("round %0d: page %0d has entry %h in DRAM after INIT", round, pages[i],
                             dram_entry(pages[i])));
      mem.slow_extra = 0;
      env.start();
      foreach (pages[i]) read_now(line_addr(pages[i], 0), 63);
      mem.slow_extra = 400;
    end
    watching = 0;
    if (checked == 0) tb_error("the memory port was never sampled before an INIT access");
    mem.slow.delete();
    mem.slow_extra = 0;
    env.flush_and_check();
  endtask

  // One random page is demoted alone. It is over 3 KB, so its demotion ends by marking it incompressible. A write
  // is placed a chosen delay after the last frame beat. A write that meets the demotion abandons it. Either way the
  // written page must end hot with MIG 0, and no demotion commits.
  task automatic incompressible_round(int unsigned round, int unsigned delay, output bit abandoned);
    longint unsigned page = 20 + round;
    longint unsigned demoted[2];
    longint unsigned aborted[2];
    host_txn txn;
    string what = $sformatf("write %0d cycles after the last frame beat", delay);
    abandoned = 0;
    write_corpus_page(page, CORPUS_RANDOM, 1700 + round);
    ownership_check({what, ", before demotion"});
    read_stat(STAT_DEMOTE, demoted[0]);
    read_stat(STAT_DEMOTE_ABORT, aborted[0]);
    phase_watch_on = 1;
    fork
      phase_watch(longint'(dram_entry(page) >> 8 & 128'h7ff_ffff) * 512);
    join_none
    demotion_on(1);
    for (int waited = 0; phase_cycle[PHASE_COMPRESS] < 0 && waited < 80000 && !stop_requested; waited++)
      @(posedge env.host_vif.clk);
    if (phase_cycle[PHASE_COMPRESS] < 0) tb_error($sformatf("%s: page %0d was never read for demotion", what, page));
    env.wait_cycles(delay);

    txn = make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, round % 8, 1);
    host.submit(txn);
    apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'(layout.promote_threshold)});
    demotion_off();
    wait_txn(txn);
    check_txn_resp(txn, RESP_OKAY, what);
    env.wait_cycles(2000);
    phase_watch_on = 0;
    read_stat(STAT_DEMOTE, demoted[1]);
    read_stat(STAT_DEMOTE_ABORT, aborted[1]);
    if (demoted[1] != demoted[0]) tb_error($sformatf("%s: %0d demotions committed", what, demoted[1] - demoted[0]));
    abandoned = aborted[1] != aborted[0];
    tb_note($sformatf("%s: %0d demotions abandoned", what, aborted[1] - aborted[0]));
    read_every_line('{page});
    ownership_check(what);
    if (entry_tier(page) != TIER_HOT || dram_entry(page) >> 2 & 128'h3)
      tb_error($sformatf("%s: page %0d has tier %0d and MIG %0d, expected hot and unmarked", what, page,
                         entry_tier(page), dram_entry(page) >> 2 & 128'h3));
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'(layout.promote_threshold)});
  endtask

  // Coarse delays find where a write stops meeting the demotion, a bisection narrows that to one cycle, and the
  // last rounds place writes on each cycle around it, where the demotion is in its last steps.
  task automatic demote_write_incompressible();
    int unsigned round = 0;
    int unsigned low = 0;
    int unsigned high = 0;
    bit met = 0;
    bit missed = 0;
    bit abandoned;
    demote_start(256, 48, 24);
    for (int unsigned delay = 0; delay <= 600 && !missed && !stop_requested; delay += 100) begin
      incompressible_round(round++, delay, abandoned);
      if (abandoned) begin
        met = 1;
        low = delay;
      end else begin
        missed = 1;
        high = delay;
      end
    end
    if (!met || !missed) begin
      tb_error($sformatf("writes 0 to 600 cycles after the last frame beat %s the demotion", met ? "all met" :
                         "never met"));
      return;
    end
    while (high - low > 1 && !stop_requested) begin
      int unsigned middle = (low + high) / 2;
      incompressible_round(round++, middle, abandoned);
      if (abandoned) low = middle;
      else high = middle;
    end
    for (int unsigned delay = low > 3 ? low - 3 : 0; delay <= high + 3 && !stop_requested; delay++)
      incompressible_round(round++, delay, abandoned);
    tb_note($sformatf("writes up to %0d cycles after the last frame beat abandoned the demotion, %0d rounds", low,
                      round));
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // dispatch of the tests of requests that meet on one page, line or command
  task automatic run_meet(string name, output bit found);
    found = 1;
    case (name)
      "rw_same_cycle": rw_same_cycle();
      "parked_write_pair": parked_write_pair();
      "init_wb_pending": init_wb_pending();
      "demote_write_incompressible": demote_write_incompressible();
      "reject_pair_same_cycle": reject_pair_same_cycle();
      "cmd_after_rejected": cmd_after_rejected();
      "fill_race_exhaust": fill_race_exhaust();
      "demote_read_phase": demote_read_phase();
      "disable_mid_migration": disable_mid_migration();
      "fatal_mid_fill": fatal_mid_fill();
      "policy_refused_write": policy_refused_write();
      "reset_mid_demotion": reset_mid_demotion();
      "read_behind_failed_write": read_behind_failed_write();
      "disable_pending_write": disable_pending_write();
      "promotion_meets_offer": promotion_meets_offer();
      "meta_fill_shared": meta_fill_shared();
      "reset_mid_command": reset_mid_command();
      "flush_in_fatal": flush_in_fatal();
      "reserve_raised_pending": reserve_raised_pending();
      "same_id_write_order": same_id_write_order();
      "policy_reserve_race": policy_reserve_race();
      "policy_abort_write": policy_abort_write();
      "demote_filled_zero": demote_filled_zero();
      "policy_promote_write": policy_promote_write();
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

  meet_cg meet_cover = new();

  // A rejected write and a rejected read accepted in one cycle are logged write first, so the first record is the
  // write's and the last the read's. Pairs accepted in different cycles are logged in acceptance order. Causes and
  // addresses differ between the two, and the addresses keep their low bits, which a record made at acceptance keeps.
  task automatic reject_pair_same_cycle();
    localparam int unsigned TRIALS = 160;
    int unsigned together = 0;
    longint unsigned rejected[2];
    host_txn write;
    host_txn read;
    host_txn earlier;
    host_txn later;
    int write_cause;
    int read_cause;
    string what;
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    read_stat(STAT_REJECTED, rejected[0]);
    for (int t = 0; t < TRIALS && !stop_requested; t++) begin
      apb.write(REG_ERR_CLEAR, 1);
      write = make_write(line_addr(layout.host_pages + t, t % 64) | 38'(t % 61), 0, BURST_INCR, t % 8);
      read = make_read(line_addr(1 + t % 64, 7 * t % 64) | 38'(t % 53), 0, BURST_INCR, 8 + t % 8);
      if (t % 2) begin
        write.addr = line_addr(1 + t % 64, t % 64) | 38'(t % 61);
        write.size = 5;
        read.addr = line_addr(layout.host_pages + 3 * t, 7 * t % 64) | 38'(t % 53);
        write_cause = CAUSE_BURST;
        read_cause = CAUSE_RANGE;
      end else begin
        read.burst = BURST_FIXED;
        write_cause = CAUSE_RANGE;
        read_cause = CAUSE_BURST;
      end
      host.submit(write);
      env.wait_cycles(t / 2 % 4);
      host.submit(read);
      wait_txn(write);
      wait_txn(read);
      if (write.accept_cycle == read.accept_cycle) begin
        together++;
        meet_cover.sample(MEET_REJECT_PAIR);
      end
      earlier = write.accept_cycle <= read.accept_cycle ? write : read;
      later = earlier == write ? read : write;
      what = $sformatf("trial %0d, %s accepted at %0d and %s at %0d", t, write.describe(), write.accept_cycle,
                       read.describe(), read.accept_cycle);
      expect_record(0, earlier == write ? write_cause : read_cause, earlier.id, earlier.addr, {what, ", first record"});
      expect_record(1, later == write ? write_cause : read_cause, later.id, later.addr, {what, ", last record"});
      expect_error_count(2, 0, what);
    end
    read_stat(STAT_REJECTED, rejected[1]);
    if (rejected[1] - rejected[0] != 2 * TRIALS)
      tb_error($sformatf("counter 21 moved by %0d for %0d rejected requests", rejected[1] - rejected[0], 2 * TRIALS));
    tb_note($sformatf("%0d of %0d rejected pairs accepted in one cycle", together, TRIALS));
    if (together < TRIALS / 8)
      tb_error($sformatf("only %0d of %0d rejected pairs were accepted in one cycle", together, TRIALS));
    env.flush_and_check();
  endtask

  // With ENABLE clear, a request rejected after STATUS.IDLE was read as set keeps the block busy while its
  // response is held, so INIT or FLUSH written then is refused, logged and changes nothing. Once the response is
  // taken, the same command is accepted.
  task automatic cmd_after_rejected();
    host_txn txn;
    bit [31:0] status;
    bit completed;
    int which;
    layout.place(1024, 64);
    env.start();
    materialize(1, 8);
    quiet_knobs();
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    for (int round = 0; round < 8 && !stop_requested; round++) begin
      which = round == 7 ? CMD_INIT : CMD_FLUSH;
      apb.write(REG_ERR_CLEAR, 1);
      apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE);
      apb.read(REG_STATUS, status);
      if (!status[ST_IDLE]) tb_error($sformatf("round %0d: STATUS %h without IDLE before the request", round, status));
      host.hold_responses = 1;
      txn = round % 2 ? make_write(line_addr(1 + round, 3) | 38'(round), round % 4, BURST_INCR, 20 + round) :
          make_read(line_addr(1 + round, 3) | 38'(round), round % 4, BURST_INCR, 20 + round);
      host.submit(txn);
      while (!txn.accepted && !stop_requested) @(posedge env.host_vif.clk);
      env.wait_cycles(round % 3);
      meet_cover.sample(MEET_COMMAND_REJECTED);

      apb.write(REG_CMD, 32'(1) << which);
      apb.read(REG_STATUS, status);
      if (status[ST_INIT_BUSY] || status[ST_FLUSH_BUSY] || status[ST_IDLE])
        tb_error($sformatf("round %0d: STATUS %h with a rejected request unanswered", round, status));
      expect_record(0, CAUSE_DISABLED, txn.id, txn.addr, $sformatf("round %0d, first record", round));
      expect_record(1, CAUSE_CMD_REFUSED, 32'(1) << which, 0, $sformatf("round %0d, last record", round), 0);
      expect_error_count(2, 0, $sformatf("round %0d", round));
      expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE, 0, $sformatf("round %0d, CMD_DONE", round));
      last_progress = cycle;
      host.hold_responses = 0;
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, $sformatf("round %0d", round));

      env.wait_status(ST_IDLE, 1);
      if (which == CMD_INIT) env.start();
      else begin
        env.command(CMD_FLUSH, completed);
        if (!completed) tb_error($sformatf("round %0d: FLUSH not accepted once the response was taken", round));
      end
    end
    for (int page = 1; page < 9; page++) read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  // Fills of several zero pages in flight together when fewer frames are above the reserve than there are writes.
  // Which writes are refused is free, so the writes bypass the model and are judged by count: exactly the frames
  // above the reserve are granted, each refusal counts once in counter 14, and the granted writes are then given to
  // the model, which checks every read and the DRAM image.
  task automatic fill_race_exhaust();
    localparam int unsigned FRAMES = 24;
    localparam int unsigned RESERVE = 4;
    localparam int unsigned ROUNDS = 12;
    host_txn race[$];
    host_txn txn;
    longint unsigned refused[2];
    int unsigned above;
    int unsigned writes;
    int unsigned granted;
    int unsigned met = 0;
    bit round_met;
    bit [31:0] free;
    layout.place(1024, FRAMES);
    layout.frame_reserve = RESERVE;
    layout.hold_tiers();
    env.start();
    quiet_knobs();
    for (int round = 0; round < ROUNDS && !stop_requested; round++) begin
      above = 1 + round % 4;
      writes = above + 1 + 2 * (round / 4);
      if (round > 0) begin
        env.set_enable(0);
        env.wait_status(ST_IDLE, 1);
        env.start();
      end
      materialize(1, FRAMES - RESERVE - above);
      apb.read(REG_FREE_COUNT, free);
      if (free != RESERVE + above) tb_error($sformatf("round %0d: %0d frames free before the race", round, free));
      read_stat(STAT_ALLOC_REFUSED, refused[0]);
      apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL);

      race.delete();
      for (int i = 0; i < writes; i++) begin
        txn = make_write(line_addr(100 + 10 * round + i, $urandom_range(60, 0)), $urandom_range(3, 0), BURST_INCR, i,
                         i % 2);
        txn.force_error = 1;
        txn.check_resp = 0;
        race.push_back(txn);
        host.submit(txn);
      end
      foreach (race[i]) wait_txn(race[i]);

      granted = 0;
      foreach (race[i]) begin
        if (race[i].resp_seen.size() == 0) continue;
        if (race[i].resp_seen[0] == RESP_OKAY) begin
          granted++;
          for (int b = 0; b <= race[i].len; b++)
            bm_write_line(race[i].beat_addr(b), race[i].data[b], race[i].strobe[b]);
          bm_sync_tier(longint'(race[i].addr >> 12), TIER_HOT);
        end else if (race[i].resp_seen[0] != RESP_SLVERR) begin
          tb_error($sformatf("round %0d: %s answered %0d", round, race[i].describe(), race[i].resp_seen[0]));
        end
      end
      round_met = 0;
      foreach (race[i])
        foreach (race[j])
          if (race[i].resp_seen.size() > 0 && race[j].resp_seen.size() > 0 && race[i].resp_seen[0] == RESP_SLVERR && race[j].resp_seen[0] == RESP_OKAY &&
              race[i].accept_cycle < race[j].done_cycle)
            round_met = 1;
      if (round_met) begin
        met++;
        meet_cover.sample(MEET_FILL_RACE);
      end
      tb_note($sformatf("round %0d: %0d frames above the reserve, %0d writes, %0d granted", round, above, writes,
                        granted));
      if (granted != above)
        tb_error($sformatf("round %0d: %0d of %0d fills granted with %0d frames above the reserve", round, granted,
                           writes, above));
      read_stat(STAT_ALLOC_REFUSED, refused[1]);
      if (refused[1] - refused[0] != writes - granted)
        tb_error($sformatf("round %0d: counter 14 moved by %0d for %0d refused fills", round, refused[1] - refused[0],
                           writes - granted));
      expect_reg(REG_FREE_COUNT, '1, RESERVE, $sformatf("round %0d, free frames", round));
      expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL, 32'(1) << IRQ_ALLOC_FAIL,
                 $sformatf("round %0d, ALLOC_FAIL", round));
      foreach (race[i]) read_now(line_addr(longint'(race[i].addr >> 12), 0), 63);
      env.flush_and_check();
    end
    tb_note($sformatf("%0d of %0d rounds had a refused write accepted before the B of a granted one", met, ROUNDS));
    if (met < ROUNDS / 2)
      tb_error($sformatf("only %0d of %0d rounds had a refusal while a granted fill was in flight", met, ROUNDS));
  endtask

  // One page at a time is demoted, as in demote_write_phase, and a read of it is placed in a chosen phase of the
  // demotion. A read never abandons a demotion, so every round must commit one. A read accepted before the first
  // extent write must be served from the frame (counter 1), and a read after the commit from the extent (counter 2).
  // The read fetches a frame line as well, so the compressor's beats are not checked here, and the image check
  // decodes the extent instead.
  task automatic demote_read_phase();
    int phases[$] = '{PHASE_FRAME_READ, PHASE_FRAME_READ, PHASE_COMPRESS, PHASE_COMPRESS, PHASE_EXTENT_WRITE,
                      PHASE_EXTENT_WRITE, PHASE_DRAIN, PHASE_DRAIN, PHASE_DRAIN, PHASE_DRAIN, PHASE_DRAIN,
                      PHASE_DRAIN};
    int delays[$] = '{0, 24, 0, 60, 0, 12, -12, -5, -2, 0, 2, 6};
    int counters[4] = '{STAT_READ_HOT, STAT_READ_COLD, STAT_DEMOTE, STAT_DEMOTE_ABORT};
    longint unsigned page;
    longint unsigned frame_addr;
    longint unsigned start[4];
    longint unsigned now[4];
    longint due;
    int unsigned during = 0;
    int unsigned aimed = 0;
    bit early;
    string what;
    host_txn txn;
    demote_start(256, 32, 24);
    foreach (phases[k]) begin
      page = 20 + k;
      what = phases[k] == PHASE_DRAIN ? $sformatf("read accepted %0d cycles from the last extent B", delays[k]) :
          $sformatf("read %0d cycles into the %s", delays[k], PHASE_NAMES[phases[k]]);
      write_corpus_page(page, k % 2 ? CORPUS_POINTER : CORPUS_TEXT, 1900 + k);
      ownership_check({what, ", before demotion"});
      frame_addr = longint'(dram_entry(page) >> 8 & 128'h7ff_ffff) * 512;
      foreach (counters[i]) read_stat(counters[i], start[i]);
      if (phases[k] == PHASE_DRAIN) begin
        for (int c = 1; c < POOLS; c++)
          mem.add_slow(longint'(layout.pool_base[c]) * 512, longint'(layout.pool_count[c]) * POOL_UNITS[c] * 512);
        mem.slow_extra = 300;
      end
      phase_watch_on = 1;
      fork
        phase_watch(frame_addr);
      join_none
      demotion_on(1);
      for (int waited = 0; phase_cycle[phases[k]] < 0 && waited < 80000 && !stop_requested; waited++) begin
        if (phases[k] == PHASE_DRAIN && phase_cycle[PHASE_EXTENT_WRITE] >= 0) break;
        @(posedge env.host_vif.clk);
      end
      if (phases[k] == PHASE_DRAIN ? phase_cycle[PHASE_EXTENT_WRITE] < 0 : phase_cycle[phases[k]] < 0) begin
        tb_error($sformatf("%s: the demotion of page %0d never reached that phase", what, page));
        phase_watch_on = 0;
        mem.slow.delete();
        demotion_off();
        continue;
      end

      // the read is accepted about two cycles after it is submitted
      if (phases[k] == PHASE_DRAIN) begin
        env.wait_cycles(120);
        due = extent_b_due();
        while (cycle < due + delays[k] - 2 && !stop_requested) @(posedge env.host_vif.clk);
      end else env.wait_cycles(delays[k]);
      txn = make_read(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, k % 8);
      host.submit(txn);
      if (phases[k] != PHASE_DRAIN || delays[k] < 0) aimed++;
      demotion_off();
      wait_txn(txn);
      check_txn_resp(txn, RESP_OKAY, what);
      for (int waited = 0; waited < 40000 && !stop_requested; waited += 500) begin
        read_stat(STAT_DEMOTE, now[2]);
        read_stat(STAT_DEMOTE_ABORT, now[3]);
        if (now[2] + now[3] != start[2] + start[3]) break;
        env.wait_cycles(500);
      end
      env.wait_cycles(2000);
      phase_watch_on = 0;
      mem.slow.delete();
      early = txn.accept_cycle < phase_cycle[PHASE_EXTENT_WRITE] || phase_cycle[PHASE_EXTENT_WRITE] < 0;
      if (txn.accept_cycle >= phase_cycle[PHASE_FRAME_READ] && (last_extent_b < 0 || txn.accept_cycle <= last_extent_b))
      begin
        during++;
        meet_cover.sample(MEET_READ_DEMOTION);
      end

      // a second read once the demotion has committed
      read_now(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, k % 8);
      foreach (counters[i]) read_stat(counters[i], now[i]);
      tb_note($sformatf("%s: phase at %0d, read accepted at %0d, last extent B at %0d, %0d committed, %0d abandoned, %0d hot and %0d cold reads",
                        what, phase_cycle[phases[k]], txn.accept_cycle, last_extent_b, now[2] - start[2],
                        now[3] - start[3], now[0] - start[0], now[1] - start[1]));
      if (now[2] - start[2] != 1 || now[3] != start[3])
        tb_error($sformatf("%s: %0d demotions committed and %0d abandoned, expected one committed", what,
                           now[2] - start[2], now[3] - start[3]));
      if (now[0] - start[0] + now[1] - start[1] != 2 || now[1] == start[1] || (early && now[0] - start[0] != 1))
        tb_error($sformatf("%s: %0d hot and %0d cold reads counted for a read during the demotion and one after it",
                           what, now[0] - start[0], now[1] - start[1]));
      ownership_check(what);
      if (entry_tier(page) != TIER_COLD)
        tb_error($sformatf("%s: page %0d has tier %0d after its demotion", what, page, entry_tier(page)));
    end
    tb_note($sformatf("%0d of %0d reads accepted between the first frame read and the last extent B, %0d aimed there",
                      during, phases.size(), aimed));
    if (during + 1 < aimed) tb_error($sformatf("only %0d of the %0d reads aimed at a demotion met it", during, aimed));
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  longint aw_seen_at;
  bit aw_watching;

  // the cycle of the first memory write to a range, while aw_watching is set
  task automatic first_aw_watch(longint unsigned low, longint unsigned bytes);
    aw_seen_at = -1;
    while (aw_watching && !stop_requested) begin
      @(posedge env.host_vif.clk);
      if (aw_seen_at < 0 && mem.vif.awvalid && mem.vif.awready && longint'(mem.vif.awaddr) >= low &&
          longint'(mem.vif.awaddr) < low + bytes)
        aw_seen_at = cycle;
    end
  endtask

  // ENABLE is cleared while a demotion has its extent writes held in memory, and later while a policy promotion has
  // its frame writes held. Each must finish and commit: STATUS.IDLE stays clear until it has, nothing is abandoned,
  // and no migration starts while ENABLE is clear although the watermarks and thresholds still call for them.
  task automatic disable_mid_migration();
    int counters[4] = '{STAT_DEMOTE, STAT_PROMOTE, STAT_DEMOTE_ABORT, STAT_MIG_ERROR};
    longint unsigned start[4];
    longint unsigned now[4];
    longint unsigned settled[4];
    longint unsigned extent_low;
    longint unsigned extent_bytes;
    longint unsigned cold_page;
    longint unsigned watch_low;
    longint unsigned watch_bytes;
    bit found;
    bit [31:0] status;
    string what;
    demote_start(256, 32, 24);
    for (int i = 0; i < 8; i++) write_corpus_page(30 + i, CORPUS_TEXT, 1950 + i);
    ownership_check("before demotion");
    extent_low = longint'(layout.pool_base[1]) * 512;
    extent_bytes = longint'(layout.pool_base[0]) * 512 - extent_low;

    for (int phase = 0; phase < 2 && !stop_requested; phase++) begin
      what = phase == 0 ? "demotion" : "policy promotion";
      watch_low = phase == 0 ? extent_low : longint'(layout.pool_base[0]) * 512;
      watch_bytes = phase == 0 ? extent_bytes : longint'(layout.pool_count[0]) * 4096;
      foreach (counters[i]) read_stat(counters[i], start[i]);
      mem.slow.delete();
      mem.add_slow(watch_low, watch_bytes);
      mem.slow_extra = 800;
      aw_watching = 1;
      fork
        first_aw_watch(watch_low, watch_bytes);
      join_none
      env.wait_cycles(2);
      if (phase == 0) demotion_on();
      else begin
        found = 0;
        for (int i = 0; i < 8 && !found; i++)
          if (entry_tier(30 + i) == TIER_COLD) begin
            cold_page = 30 + i;
            found = 1;
          end
        if (!found) begin
          tb_error("no page went cold in the first phase");
          aw_watching = 0;
          break;
        end
        apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd0});
        read_now(line_addr(cold_page, 5), 0, BURST_INCR, 3);
      end
      for (int waited = 0; aw_seen_at < 0 && waited < 100000 && !stop_requested; waited++)
        @(posedge env.host_vif.clk);
      if (aw_seen_at < 0) begin
        tb_error($sformatf("no %s wrote within 100,000 cycles", what));
        aw_watching = 0;
        break;
      end

      // the writes are held 800 cycles, so a clear up to 40 cycles later still finds the migration in flight
      env.wait_cycles($urandom_range(40, 0));
      env.set_enable(0);
      apb.read(REG_STATUS, status);
      if (status[ST_IDLE]) tb_error($sformatf("STATUS.IDLE set with a %s in flight", what));
      meet_cover.sample(phase == 0 ? MEET_DISABLE_DEMOTION : MEET_DISABLE_PROMOTION);
      env.wait_status(ST_IDLE, 1);
      foreach (counters[i]) read_stat(counters[i], now[i]);
      env.wait_cycles(20000);
      foreach (counters[i]) read_stat(counters[i], settled[i]);
      tb_note($sformatf("%s written at %0d, ENABLE cleared at %0d: %0d demotions and %0d promotions committed by IDLE, %0d and %0d after 20,000 more cycles",
                        what, aw_seen_at, env.enable_cycle, now[0] - start[0], now[1] - start[1],
                        settled[0] - start[0], settled[1] - start[1]));
      if (now[phase] == start[phase]) tb_error($sformatf("the %s in flight when ENABLE was cleared did not commit", what));
      if (now[2] != start[2] || now[3] != start[3])
        tb_error($sformatf("%0d demotions and %0d migrations abandoned after ENABLE was cleared", now[2] - start[2],
                           now[3] - start[3]));
      if (settled != now) tb_error($sformatf("migrations ran with ENABLE clear: %p, then %p", now, settled));
      aw_watching = 0;

      demotion_off();
      apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd63});
      mem.slow.delete();
      mem.slow_extra = 0;
      env.set_enable(1);
      ownership_check($sformatf("after the %s", what));
      if (phase == 1 && entry_tier(cold_page) != TIER_HOT)
        tb_error($sformatf("page %0d has tier %0d after its promotion", cold_page, entry_tier(cold_page)));
    end
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // A zero-page fill has its frame and its zero beats on the way to memory, answered 3,000 cycles late, when a
  // write-back error enters the fatal state. The write waiting on the fill and a read queued behind it must get
  // SLVERR without a hang, the block must become idle once the fill's writes are answered, and INIT must then
  // leave the fatal state with the memory cleared.
  task automatic fatal_mid_fill();
    host_txn fill_write;
    host_txn behind;
    host_txn txn;
    longint unsigned line;
    longint when;
    bit [31:0] status;
    layout.place(4096, 64);
    layout.hold_tiers();
    env.start();
    quiet_knobs();
    materialize(1, 8);
    for (int round = 0; round < 3 && !stop_requested; round++) begin
      apb.write(REG_ERR_CLEAR, 1);
      apb.write(REG_IRQ_STATUS, 32'h1f);
      write_now(line_addr(70, round));
      line = (longint'(layout.meta_base) * 512 + 70 * 16) & ~64'h3f;
      mem.clear_failures();
      mem.inject_write_error(line, 64);
      mem.add_slow(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
      mem.slow_extra = 3000;

      aw_watching = 1;
      fork
        first_aw_watch(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
      join_none
      env.wait_cycles(2);
      fill_write = make_write(line_addr(300 + round, 9), 0, BURST_INCR, 5, 1);
      fill_write.allow_error = 1;
      host.submit(fill_write);
      while (!fill_write.accepted && !stop_requested) @(posedge env.host_vif.clk);
      behind = make_read(line_addr(300 + round, 9), 0, BURST_INCR, 6);
      behind.allow_error = 1;
      host.submit(behind);
      for (int waited = 0; aw_seen_at < 0 && waited < 2000 && !stop_requested; waited++) @(posedge env.host_vif.clk);
      aw_watching = 0;
      if (aw_seen_at < 0) tb_error($sformatf("round %0d: the fill wrote no frame within 2,000 cycles", round));

      // pages of the set of page 70 evict its dirty entry, whose write-back fails
      for (int k = 1; k <= 7; k++) begin
        txn = make_read(line_addr(70 + 512 * k, round));
        txn.allow_error = 1;
        host.submit(txn);
      end
      for (int waited = 0; mem.first_failure(1, line, 64, when) < 0 && waited < 2000 && !stop_requested; waited++)
        @(posedge env.host_vif.clk);
      if (mem.first_failure(1, line, 64, when) < 0) tb_error($sformatf("round %0d: no write-back error", round));
      else if (fill_write.done || behind.done)
        tb_error($sformatf("round %0d: the fill's requests were answered before the fatal state", round));
      else meet_cover.sample(MEET_FATAL_FILL);
      bm_set_fatal(1);

      wait_txn(fill_write);
      wait_txn(behind);
      check_txn_resp(fill_write, RESP_SLVERR, $sformatf("round %0d, write waiting on the fill", round));
      check_txn_resp(behind, RESP_SLVERR, $sformatf("round %0d, read behind the write", round));
      env.wait_host_idle();
      apb.read(REG_STATUS, status);
      if (!status[ST_FATAL]) tb_error($sformatf("round %0d: STATUS %h without FATAL", round, status));
      tb_note($sformatf("round %0d: fill wrote at %0d, write-back error at %0d, write answered at %0d", round,
                        aw_seen_at, when, fill_write.done_cycle));

      mem.clear_errors();
      mem.slow.delete();
      mem.slow_extra = 0;
      env.set_enable(0);
      env.wait_status(ST_IDLE, 1);
      bm_set_fatal(0);
      env.start();
      apb.read(REG_STATUS, status);
      if (status[ST_FATAL]) tb_error($sformatf("round %0d: INIT left STATUS %h", round, status));
      read_now(line_addr(300 + round, 0), 63);
      materialize(1, 8);
    end
    env.flush_and_check();
  endtask

  // A host write reaches a cold page whose policy promotion is fetching its extent, held 1,500 cycles in memory,
  // while a fill takes the last frame above FRAME_RESERVE. The fill is handed to the port first, 0 to 40 cycles
  // after the read that started the promotion, and the write right after it. The policy promotion's frame request may then be refused,
  // and the specification does not say what the write waiting on it gets, so both writes bypass the model and only
  // what it does say is checked: each write is answered, the fill is refused only if the promotion took the frame,
  // and the data of every write answered OKAY, and of no other, is read back. The outcome of each round is printed.
  task automatic policy_refused_write();
    localparam int unsigned ROUNDS = 6;
    longint unsigned cold[$];
    longint unsigned count_base;
    longint unsigned moved;
    longint unsigned page;
    longint unsigned extent;
    longint unsigned start[3];
    longint unsigned now[3];
    int counters[3] = '{STAT_PROMOTE, STAT_ALLOC_REFUSED, STAT_MIG_ERROR};
    int unsigned delays[ROUNDS] = '{0, 1, 2, 4, 8, 40};
    int unsigned fetches;
    int unsigned refused_rounds = 0;
    bit [31:0] free;
    bit [31:0] irq;
    host_txn reader;
    host_txn write;
    host_txn fill;
    host_txn both[2];
    demote_start(512, 48, 24);
    for (int i = 0; i < 12; i++) write_corpus_page(40 + i, CORPUS_TEXT, 2000 + i);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    ownership_check("demoted");
    foreach (demote_pages[i]) if (entry_tier(demote_pages[i]) == TIER_COLD) cold.push_back(demote_pages[i]);
    if (cold.size() < ROUNDS) begin
      tb_error($sformatf("only %0d pages went cold", cold.size()));
      return;
    end

    for (int round = 0; round < ROUNDS && !stop_requested; round++) begin
      page = cold[round];
      extent = longint'(dram_entry(page) >> 8 & 128'h7ff_ffff) * 512;
      apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd63});
      apb.read(REG_FREE_COUNT, free);
      apb.write(REG_FRAME_RESERVE, free - 1);
      apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL);
      foreach (counters[i]) read_stat(counters[i], start[i]);
      mem.add_slow(extent, 3072);
      mem.slow_extra = 1500;
      mem.set_watch(extent, 3072);

      // the read takes the count to the threshold of 0, and the policy promotion fetches the whole extent
      apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd0});
      reader = make_read(line_addr(page, 0), 0, BURST_INCR, 1);
      host.submit(reader);
      while (!reader.accepted && !stop_requested) @(posedge env.host_vif.clk);
      env.wait_cycles(delays[round]);
      write = make_write(line_addr(page, 20 + round), 0, BURST_INCR, 2, 1);
      fill = make_write(line_addr(300 + round, round), 0, BURST_INCR, 3);
      both = '{fill, write};
      foreach (both[i]) begin
        both[i].force_error = 1;
        both[i].check_resp = 0;
        host.submit(both[i]);
      end
      wait_txn(reader);
      wait_txn(write);
      wait_txn(fill);
      apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd63});
      env.wait_cycles(3000);
      fetches = mem.watch_reads;
      mem.slow.delete();
      mem.slow_extra = 0;
      foreach (counters[i]) read_stat(counters[i], now[i]);
      apb.read(REG_IRQ_STATUS, irq);
      tb_note($sformatf("round %0d: writes %0d cycles after the read, page %0d write %0d at %0d, fill %0d at %0d, %0d extent reads, %0d promotions, %0d refusals counted, ALLOC_FAIL %0d",
                        round, delays[round], page, write.resp_seen[0], write.accept_cycle, fill.resp_seen[0],
                        fill.accept_cycle, fetches, now[0] - start[0],
                        now[1] - start[1], irq[IRQ_ALLOC_FAIL]));
      if (write.resp_seen[0] != RESP_OKAY) refused_rounds++;

      // the fill may lose the last frame above the reserve only to the promotion
      if (fill.resp_seen[0] != RESP_OKAY && now[0] == start[0])
        tb_error($sformatf("round %0d: the fill was refused and no promotion committed", round));
      if (now[2] != start[2]) tb_error($sformatf("round %0d: %0d migrations aborted by an error", round, now[2] - start[2]));
      foreach (both[i])
        if (both[i].resp_seen[0] == RESP_OKAY) begin
          bm_write_line(both[i].beat_addr(0), both[i].data[0], both[i].strobe[0]);
          if (both[i] == fill) bm_sync_tier(longint'(both[i].addr >> 12), TIER_HOT);
        end
      apb.write(REG_FRAME_RESERVE, layout.frame_reserve);
      ownership_check($sformatf("round %0d", round));
      read_now(line_addr(page, 0), 63);
      read_now(line_addr(300 + round, 0), 63);
    end
    tb_note($sformatf("%0d of %0d writes to a page under a policy promotion were answered with an error", refused_rounds,
                      ROUNDS));
    if (refused_rounds > 0) meet_cover.sample(MEET_POLICY_REFUSED);
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // Reset is asserted in mid-traffic while demotions have their extent writes held 600 cycles in memory. The
  // environment checks that every READY and VALID output is low during reset, a read in the first cycles after it
  // must be rejected with DISABLED, and after INIT the pages read as zeros, take writes and demotions again and pass
  // the DRAM image check.
  task automatic reset_mid_demotion();
    longint unsigned extent_low;
    longint unsigned extent_bytes;
    longint unsigned count_base;
    longint unsigned moved;
    host_txn txn;
    demote_start(256, 32, 24);
    extent_low = longint'(layout.pool_base[1]) * 512;
    extent_bytes = longint'(layout.pool_base[0]) * 512 - extent_low;
    for (int round = 0; round < 3 && !stop_requested; round++) begin
      if (round > 0) env.start();
      demote_pages.delete();
      for (int i = 0; i < 6; i++) write_corpus_page(30 + i, CORPUS_TEXT, 2100 + 8 * round + i);
      ownership_check($sformatf("round %0d, before demotion", round));
      mem.add_slow(extent_low, extent_bytes);
      mem.slow_extra = 600;
      aw_watching = 1;
      fork
        first_aw_watch(extent_low, extent_bytes);
      join_none
      env.wait_cycles(2);
      demotion_on();
      for (int waited = 0; aw_seen_at < 0 && waited < 100000 && !stop_requested; waited++)
        @(posedge env.host_vif.clk);
      aw_watching = 0;
      if (aw_seen_at < 0) begin
        tb_error($sformatf("round %0d: no demotion wrote an extent within 100,000 cycles", round));
        break;
      end
      for (int i = 0; i < 40; i++) host.submit(random_txn(30, 6, 50, 3));
      env.wait_cycles($urandom_range(60, 0));
      // the extent writes come in bursts, so wait for one to be outstanding
      for (int waited = 0; mem.writes_outstanding == 0 && waited < 2000; waited++)
        @(posedge env.host_vif.clk);
      tb_note($sformatf("round %0d: reset with %0d host requests pending, %0d memory writes outstanding", round,
                        host.pending, mem.writes_outstanding));
      if (mem.writes_outstanding > 0) meet_cover.sample(MEET_RESET_DEMOTION);
      else tb_error($sformatf("round %0d: no memory write outstanding at the reset", round));
      env.pulse_reset($urandom_range(6, 2));
      mem.slow.delete();
      mem.slow_extra = 0;
      txn = make_read(line_addr(30 + round, 0), 0, BURST_INCR, 9);
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, $sformatf("round %0d, read after reset", round));
      env.wait_cycles(4);
      expect_last_error(CAUSE_DISABLED, 9, line_addr(30 + round, 0), $sformatf("round %0d, read after reset", round));
    end
    env.start();
    demote_pages.delete();
    for (int page = 30; page < 36; page++) read_now(line_addr(page, 0), 63);
    for (int i = 0; i < 6; i++) write_corpus_page(30 + i, CORPUS_TEXT, 2200 + i);
    ownership_check("after the last reset");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    if (moved == 0) tb_error("no demotion after the resets");
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // A read of one line is accepted right behind a write of that line whose migration then fails: a fill refused at
  // the reserve, a fill whose frame write fails, a promotion stopped by a broken block elsewhere in the page, and a
  // promotion whose extent read fails on beats that the read does not need. The write changes nothing, so the read
  // must be answered OKAY with what the line held before, and it adds no error record.
  task automatic read_behind_failed_write();
    localparam int unsigned ROUNDS = 3;
    string names[4] = '{"refused fill", "fill with a failed frame write", "promotion of a broken page",
                        "promotion with a failed extent read"};
    int blocks[$];
    int unsigned met = 0;
    int unsigned trials = 0;
    bit [31:0] free;
    cold_start(1024, 64, 48);
    preload_corrupt(300, 3, blocks);
    preload_corpora(100, 11);
    quiet_knobs();
    for (int round = 0; round < ROUNDS && !stop_requested; round++)
      for (int kind = 0; kind < 4 && !stop_requested; kind++) begin
        longint unsigned page;
        int unsigned line = 3 + 5 * round;
        int unsigned length;
        longint unsigned low;
        longint unsigned high;
        host_txn write;
        host_txn read;
        string what = $sformatf("round %0d, %s", round, names[kind]);

        apb.write(REG_ERR_CLEAR, 1);
        case (kind)
          0: begin
            page = 400 + round;
            apb.read(REG_FREE_COUNT, free);
            set_reserve(free);
          end
          1: begin
            page = 410 + round;
            low = longint'(layout.pool_base[0]) * 512;
            mem.inject_write_error(low, longint'(layout.pool_count[0]) * 4096);
            mem.add_slow(low, longint'(layout.pool_count[0]) * 4096);
            mem.slow_extra = 200;
          end
          2: begin
            page = 300 + CORRUPT_OFFSET + 2 * round;
            line = 16 * ((blocks[page-300-1] + 2) % 4) + line;
          end
          default: begin
            // the failed beats start after the last beat of block 0, which the read needs
            page = cold_pages[CORRUPT_ENDS_WITH_MATCH+1+round];
            low = env.block_addr(page, 0, length);
            low = ((low + length - 1) | 64'h3f) + 1;
            high = env.block_addr(page, 3, length) + length;
            if (high <= low) tb_error($sformatf("testbench: %s, page %0d ends in the beat of block 0", what, page));
            mem.inject_read_error(low, high - low);
          end
        endcase

        write = make_write(line_addr(page, line), 0, BURST_INCR, 5, 1);
        write.force_error = kind % 2;
        read = make_read(line_addr(page, line), 0, BURST_INCR, 5 + round % 2);
        host.submit(write);
        while (!write.accepted && !stop_requested) @(posedge env.host_vif.clk);
        host.submit(read);
        wait_txn(write);
        wait_txn(read);
        trials++;
        if (write.expect_resp != RESP_SLVERR) tb_error($sformatf("testbench: %s, the model expects the write to pass", what));
        if (!write.done || !read.done) tb_error($sformatf("%s: write done %0d, read done %0d", what, write.done, read.done));
        check_txn_resp(write, RESP_SLVERR, what);
        check_txn_resp(read, RESP_OKAY, {what, ", read behind the write"});
        if (read.accept_cycle < write.done_cycle) met++;
        tb_note($sformatf("%s: write accepted at %0d and answered at %0d, read accepted at %0d and answered at %0d",
                          what, write.accept_cycle, write.done_cycle, read.accept_cycle, read.done_cycle));
        env.wait_cycles(10);
        expect_error_count(2, 0, what);

        mem.clear_errors();
        mem.slow.delete();
        mem.slow_extra = 0;
        if (kind == 0) set_reserve(0);
        if (kind != 2) read_now(line_addr(page, 0), 63);
        else read_now(line_addr(page, line), 0);
      end
    tb_note($sformatf("%0d of %0d reads accepted before the B of the failed write", met, trials));
    if (met != trials) tb_error($sformatf("only %0d of %0d reads met the failed write", met, trials));
    env.flush_and_check();
  endtask

  // Writes to a zero page and to a cold page are accepted with ENABLE set, and ENABLE is cleared while their
  // metadata reads are held 300 cycles in memory, so the fill or promotion that each write needs is asked for with
  // ENABLE clear. It is still started, and both writes must be answered OKAY after the clear.
  task automatic disable_pending_write();
    cold_start(1024, 64, 48);
    preload_corpora(100, 13);
    quiet_knobs();
    for (int round = 0; round < 4 && !stop_requested; round++) begin
      longint unsigned pages[2];
      host_txn writes[2];
      pages[0] = 450 + 4 * round;
      pages[1] = cold_pages[round];
      apb.write(REG_ERR_CLEAR, 1);
      mem.add_slow(longint'(layout.meta_base) * 512, longint'(layout.host_pages) * 16);
      mem.slow_extra = 300;
      foreach (pages[i]) begin
        writes[i] = make_write(line_addr(pages[i], 5 + round), round % 2, BURST_INCR, 3 + i, 1);
        host.submit(writes[i]);
      end
      while (!writes[1].accepted && !stop_requested) @(posedge env.host_vif.clk);
      env.set_enable(0);
      foreach (writes[i]) wait_txn(writes[i]);
      mem.slow.delete();
      mem.slow_extra = 0;
      env.wait_status(ST_IDLE, 1);
      foreach (writes[i]) begin
        string what = $sformatf("round %0d, write to the %s page %0d", round, i ? "cold" : "zero", pages[i]);
        if (!writes[i].done) tb_error($sformatf("%s: not answered", what));
        check_txn_resp(writes[i], RESP_OKAY, what);
        if (writes[i].done_cycle <= env.enable_cycle + 100)
          tb_error($sformatf("%s: answered at %0d, before its metadata read with ENABLE cleared at %0d", what,
                             writes[i].done_cycle, env.enable_cycle));
      end
      expect_error_count(0, 0, $sformatf("round %0d", round));
      env.set_enable(1);
      foreach (pages[i]) read_now(line_addr(pages[i], 0), 63);
    end
    env.flush_and_check();
  endtask

  // A write-triggered promotion and policy offers for the same page, in both orders: reads at a promotion threshold
  // of 0 while the write's promotion fetches its extent, held 600 cycles in memory, and a write to a page whose
  // policy promotion is fetching, with reads after it. Each page must be promoted exactly once.
  task automatic promotion_meets_offer();
    longint unsigned pages[$];
    int unsigned rounds = 0;
    cold_start(1024, 64, 48);
    for (int set = 0; set < 3; set++) begin
      preload_corpora(100 + 10 * set, 21 + set);
      for (int k = 1; k <= 3; k++) pages.push_back(cold_pages[8*set+k]);
    end
    quiet_knobs();
    apb.write(REG_THRESH, 32'h0);
    foreach (pages[p]) begin
      longint unsigned page = pages[p];
      longint unsigned promoted[2];
      longint unsigned aborted[2];
      int unsigned length;
      longint unsigned extent = env.block_addr(page, 0, length);
      bit write_first = p % 2 == 0;
      host_txn write;
      host_txn reads[$];
      string what = $sformatf("page %0d, %s first", page, write_first ? "write" : "read");
      if (stop_requested) break;
      read_stat(STAT_PROMOTE, promoted[0]);
      read_stat(STAT_MIG_ERROR, aborted[0]);
      apb.write(REG_ERR_CLEAR, 1);
      mem.add_slow(extent, CLASS_BYTES[env.cold_class_of[page]]);
      mem.slow_extra = 600;
      // the extent is slowed only after the read, so that the promotion's later fetches are held
      if (!write_first) begin
        mem.slow.delete();
        read_now(line_addr(page, 1), 0, BURST_INCR, 8);
        mem.add_slow(extent, CLASS_BYTES[env.cold_class_of[page]]);
      end
      write = make_write(line_addr(page, 40 + p % 8), 0, BURST_INCR, 7, 1);
      host.submit(write);
      for (int k = 0; k < 6; k++) begin
        host_txn read = make_read(line_addr(page, 9 * k + 2), 0, BURST_INCR, 9 + k);
        env.wait_cycles(40);
        host.submit(read);
        reads.push_back(read);
      end
      wait_txn(write);
      foreach (reads[i]) wait_txn(reads[i]);
      check_txn_resp(write, RESP_OKAY, what);
      if (reads[$].accept_cycle < write.done_cycle) rounds++;
      mem.slow.delete();
      mem.slow_extra = 0;
      env.wait_cycles(4000);
      read_stat(STAT_PROMOTE, promoted[1]);
      read_stat(STAT_MIG_ERROR, aborted[1]);
      if (promoted[1] - promoted[0] != 1)
        tb_error($sformatf("%s: %0d promotions committed", what, promoted[1] - promoted[0]));
      if (aborted[1] != aborted[0]) tb_error($sformatf("%s: %0d migrations aborted", what, aborted[1] - aborted[0]));
      expect_error_count(0, 0, what);
      read_now(line_addr(page, 0), 63);
    end
    tb_note($sformatf("%0d of %0d pages had every read accepted before the write's B", rounds, pages.size()));
    if (rounds != pages.size()) tb_error("a write was answered before the last read of its page was accepted");
    env.flush_and_check();
    foreach (pages[p])
      if (entry_tier(pages[p]) != TIER_HOT) tb_error($sformatf("page %0d has tier %0d", pages[p], entry_tier(pages[p])));
  endtask

  // Reads and writes of one zero page and of its neighbour in the metadata line, accepted while the read of that
  // line is held 200 cycles and then fails. Every request waiting on it gets SLVERR with cause META_FILL, and the
  // page works once the line reads again.
  task automatic meta_fill_shared();
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    for (int round = 0; round < 4 && !stop_requested; round++) begin
      longint unsigned page = 40 + 4 * round;
      longint unsigned line = (longint'(layout.meta_base) * 512 + page * 16) & ~64'h3f;
      host_txn txns[$];
      longint first_done = -1;
      longint last_accept = 0;
      bit [31:0] count;
      int cause;
      int unsigned id;
      bit [37:0] addr;
      bit valid;
      string what = $sformatf("round %0d", round);
      apb.write(REG_ERR_CLEAR, 1);
      mem.inject_read_error(line, 64);
      mem.add_slow(line, 64);
      mem.slow_extra = 200;
      for (int i = 0; i < 7; i++) begin
        longint unsigned target = i == 6 ? page + 1 : page;
        host_txn txn = i % 2 ? make_write(line_addr(target, i / 2), i % 3, BURST_INCR, i) :
            make_read(line_addr(target, i % 4), i % 3, BURST_INCR, i);
        txn.force_error = 1;
        host.submit(txn);
        txns.push_back(txn);
      end
      foreach (txns[i]) begin
        wait_txn(txns[i]);
        check_txn_resp(txns[i], RESP_SLVERR, {what, ", request on the failed line"});
        if (first_done < 0 || txns[i].done_cycle < first_done) first_done = txns[i].done_cycle;
        if (txns[i].accept_cycle > last_accept) last_accept = txns[i].accept_cycle;
      end
      if (first_done <= last_accept)
        tb_error($sformatf("%s: a request was answered at %0d, before the last was accepted at %0d", what, first_done,
                           last_accept));
      env.wait_cycles(10);
      apb.read(REG_ERR_COUNT, count);
      tb_note($sformatf("%s: ERR_COUNT %0d for 7 requests", what, count[15:0]));
      if (count[15:0] < 8 || count[15:0] > 14)
        tb_error($sformatf("%s: ERR_COUNT %0d, expected 7 request records and 1 to 7 fill records", what, count[15:0]));
      for (int last = 0; last < 2; last++) begin
        read_record(last, cause, id, addr, valid);
        if (!valid || cause != CAUSE_META_FILL)
          tb_error($sformatf("%s: record %0d valid %0d cause %0d", what, last, valid, cause));
      end
      mem.clear_errors();
      mem.slow.delete();
      mem.slow_extra = 0;
      read_now(line_addr(page, 0), 63);
      write_now(line_addr(page, 7), 2);
      write_now(line_addr(page + 1, 9));
      read_now(line_addr(page, 0), 63);
      read_now(line_addr(page + 1, 0), 63);
    end
    env.flush_and_check();
  endtask

  // Reset is asserted while INIT clears a metadata region of 1 MB and while FLUSH has its metadata writes held 400
  // cycles in memory, each after a second command written during it has been refused. After reset the registers read their reset values, a request is rejected with DISABLED, and a
  // new INIT brings the block back.
  task automatic reset_mid_command();
    bit [31:0] status;
    host_txn txn;
    layout.place(65536, 64);
    for (int round = 0; round < 4 && !stop_requested; round++) begin
      string what = $sformatf("round %0d, %s", round, round % 2 ? "FLUSH" : "INIT");
      if (round % 2 == 0) begin
        env.program_layout();
        env.wait_status(ST_IDLE, 1);
        apb.write(REG_CMD, 32'(1) << CMD_INIT);
        env.wait_cycles($urandom_range(3000, 20));
        apb.read(REG_STATUS, status);
        if (!status[ST_INIT_BUSY]) tb_error($sformatf("%s: STATUS %h, INIT not busy at the reset", what, status));
        apb.write(REG_CMD, 32'(1) << CMD_INIT);
        expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << CMD_INIT, 0, {what, ", INIT during INIT"}, 0);
      end else begin
        env.start();
        materialize(1, 40);
        env.set_enable(0);
        env.wait_status(ST_IDLE, 1);
        mem.add_slow(longint'(layout.meta_base) * 512, longint'(layout.host_pages) * 16);
        mem.slow_extra = 400;
        apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
        env.wait_cycles($urandom_range(300, 20));
        apb.read(REG_STATUS, status);
        if (!status[ST_FLUSH_BUSY]) tb_error($sformatf("%s: STATUS %h, FLUSH not busy at the reset", what, status));
        if (mem.writes_outstanding == 0) tb_error($sformatf("%s: no metadata write outstanding at the reset", what));
        apb.write(REG_CMD, 32'(1) << CMD_INIT);
        expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << CMD_INIT, 0, {what, ", INIT during FLUSH"}, 0);
        apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
        expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << CMD_FLUSH, 0, {what, ", FLUSH during FLUSH"}, 0);
        apb.write(REG_HOST_PAGES, layout.host_pages + 8);
        expect_reg(REG_HOST_PAGES, '1, layout.host_pages, {what, ", HOST_PAGES written during FLUSH"});
      end
      env.pulse_reset($urandom_range(6, 2));
      mem.slow.delete();
      mem.slow_extra = 0;

      expect_reg(REG_STATUS, '1, 32'h1, {what, ", STATUS after reset"});
      expect_reg(REG_CTRL, '1, 0, {what, ", CTRL after reset"});
      expect_reg(REG_IRQ_STATUS, '1, 0, {what, ", IRQ_STATUS after reset"});
      expect_reg(REG_ERR_COUNT, '1, 0, {what, ", ERR_COUNT after reset"});
      expect_reg(REG_HOST_PAGES, '1, 0, {what, ", HOST_PAGES after reset"});
      expect_reg(REG_FREE_COUNT, '1, 0, {what, ", FREE_COUNT after reset"});
      txn = make_write(line_addr(3, 3), 0, BURST_INCR, 4);
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, {what, ", write after reset"});
      env.wait_cycles(4);
      expect_last_error(CAUSE_DISABLED, 4, line_addr(3, 3), {what, ", write after reset"});
    end
    env.start();
    for (int page = 1; page < 41; page += 7) read_now(line_addr(page, 0), 63);
    busy_knobs();
    random_traffic(400, 1, 40, 50, 15);
    env.flush_and_check();
  endtask

  // A FLUSH written in the fatal state, with ENABLE clear and the block idle, is accepted, runs to its end and sets
  // CMD_DONE without a record, and the block stays in the fatal state until INIT. ENABLE can then be set, and
  // requests are still refused.
  task automatic flush_in_fatal();
    host_txn txn;
    bit [31:0] status;
    longint unsigned line;
    layout.place(4096, 64);
    env.start();
    materialize(1, 8);
    write_now(line_addr(70, 0));
    line = (longint'(layout.meta_base) * 512 + 70 * 16) & ~64'h3f;
    mem.inject_write_error(line, 64);
    for (int k = 1; k <= 7; k++) begin
      txn = make_read(line_addr(70 + 512 * k, 0));
      txn.allow_error = 1;
      host.submit(txn);
    end
    env.wait_host_idle();
    env.wait_cycles(200);
    apb.read(REG_STATUS, status);
    if (!status[ST_FATAL]) tb_error("STATUS.FATAL not set after a write-back error");
    bm_set_fatal(1);
    mem.clear_errors();
    for (int page = 1; page < 9; page++) write_now(line_addr(page, 5));
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);

    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    apb.read(REG_STATUS, status);
    if (!status[ST_FLUSH_BUSY] || !status[ST_FATAL] || status[ST_IDLE])
      tb_error($sformatf("STATUS %h right after FLUSH in the fatal state", status));
    env.wait_status(ST_FLUSH_BUSY, 0);
    env.wait_status(ST_IDLE, 1);
    apb.read(REG_STATUS, status);
    if (!status[ST_FATAL]) tb_error($sformatf("STATUS %h after FLUSH, the fatal state was left", status));
    if (!status[ST_INITIALIZED]) tb_error($sformatf("STATUS %h after FLUSH in the fatal state, INITIALIZED clear", status));
    irq_status_expect(5'h1f, 5'(1 << IRQ_CMD_DONE), "FLUSH in the fatal state");
    expect_error_count(0, 0, "FLUSH in the fatal state");
    fatal_requests("after FLUSH in the fatal state");

    // ENABLE can be set in the fatal state, and requests are still refused with FATAL_STATE
    env.set_enable(1);
    fatal_requests("with ENABLE set in the fatal state");
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);

    bm_set_fatal(0);
    env.start();
    read_now(line_addr(1, 0), 63);
    materialize(1, 8);
    env.flush_and_check();
  endtask

  // FRAME_RESERVE is raised to the free count while writes to zero pages wait 300 cycles for their metadata reads,
  // and lowered again while the next ones wait. A fill's frame request is judged against the reserve when it is
  // made, so the first writes are refused with ALLOC and the next ones granted.
  task automatic reserve_raised_pending();
    bit [31:0] free;
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    materialize(1, 8);
    for (int round = 0; round < 6 && !stop_requested; round++) begin
      host_txn writes[3];
      bit raise = round % 2 == 0;
      string what = $sformatf("round %0d, reserve %s", round, raise ? "raised" : "lowered");
      // the model judges a fill at acceptance, so it keeps a reserve of 0 until the lowering has been written
      apb.read(REG_FREE_COUNT, free);
      if (!raise) apb.write(REG_FRAME_RESERVE, free);
      apb.write(REG_ERR_CLEAR, 1);
      mem.add_slow(longint'(layout.meta_base) * 512, longint'(layout.host_pages) * 16);
      mem.slow_extra = 300;
      foreach (writes[i]) begin
        writes[i] = make_write(line_addr(200 + 4 * (3 * round + i), 9 + i), i, BURST_INCR, 2 + i, 1);
        writes[i].force_error = raise;
        host.submit(writes[i]);
      end
      while (!writes[2].accepted && !stop_requested) @(posedge env.host_vif.clk);
      if (raise) set_reserve(free);
      else set_reserve(0);
      foreach (writes[i]) begin
        wait_txn(writes[i]);
        if (!writes[i].done) tb_error($sformatf("%s: %s not answered", what, writes[i].describe()));
        check_txn_resp(writes[i], raise ? RESP_SLVERR : RESP_OKAY, what);
      end
      mem.slow.delete();
      mem.slow_extra = 0;
      env.wait_cycles(10);
      if (raise) begin
        expect_last_cause(CAUSE_ALLOC, what);
        set_reserve(0);
      end else expect_error_count(0, 0, what);
      foreach (writes[i]) read_now(line_addr(longint'(writes[i].addr >> 12), 0), 63);
    end
    env.flush_and_check();
  endtask

  // Writes on one ID alternate between writes that fail late (the promotion of a broken page, or a fill refused once
  // its metadata read, held 300 cycles, returns) and hot writes that could finish at once. B carries no address, so
  // the alternating responses are what make the per-ID order visible: every B must match the model's response for
  // the oldest open write of the ID, and the Bs of the ID must come in acceptance order.
  task automatic same_id_write_order();
    int blocks[$];
    bit [31:0] free;
    int unsigned slow_first = 0;
    cold_start(1024, 64, 48);
    preload_corrupt(300, 4, blocks);
    quiet_knobs();
    materialize(10, 4);
    apb.read(REG_FREE_COUNT, free);
    set_reserve(free);
    mem.add_slow(longint'(layout.meta_base) * 512, longint'(layout.host_pages) * 16);
    mem.slow_extra = 300;
    for (int round = 0; round < 6 && !stop_requested; round++) begin
      host_txn txns[$];
      for (int k = 0; k < 6; k++) begin
        host_txn txn;
        longint unsigned broken = 300 + CORRUPT_OFFSET + round;
        if (k == 0) txn = make_write(line_addr(broken, 16 * ((blocks[broken-301] + 1) % 4) + k), 0, BURST_INCR, 5);
        else if (k % 2 == 0) txn = make_write(line_addr(500 + 8 * round + k, 3), k / 2, BURST_INCR, 5);
        else txn = make_write(line_addr(10 + k % 4, 8 * round + k), k % 3, BURST_INCR, 5, 1);
        host.submit(txn);
        txns.push_back(txn);
      end
      foreach (txns[i]) begin
        string what = $sformatf("round %0d, write %0d on ID 5", round, i);
        wait_txn(txns[i]);
        if (!txns[i].done) tb_error($sformatf("%s: not answered", what));
        check_txn_resp(txns[i], i % 2 ? RESP_OKAY : RESP_SLVERR, what);
        if (i > 0 && txns[i].done_cycle <= txns[i-1].done_cycle)
          tb_error($sformatf("%s: B at %0d, not after the B of the write before at %0d", what, txns[i].done_cycle,
                             txns[i-1].done_cycle));
      end
      if (txns[1].done_cycle - txns[1].accept_cycle > 200) slow_first++;
      tb_note($sformatf("round %0d: B of writes 0, 1 and 5 at %0d, %0d and %0d cycles after acceptance", round,
                        txns[0].done_cycle - txns[0].accept_cycle, txns[1].done_cycle - txns[1].accept_cycle,
                        txns[5].done_cycle - txns[5].accept_cycle));
    end
    mem.slow.delete();
    mem.slow_extra = 0;
    set_reserve(0);
    if (slow_first < 6) tb_error($sformatf("the first hot write waited on the failing write in only %0d of 6 rounds",
                                           slow_first));
    env.flush_and_check();
  endtask

  // One read of a cold page at a promotion threshold of 0 starts its policy promotion, FRAME_RESERVE is raised to the
  // free count 0 to 47 cycles after that read is accepted, and a write to the page follows at once. Depending on the
  // delay the promotion is not started, takes its frame, or has its frame request refused and leaves the page to the
  // write's own promotion. In every case the write is OKAY, the page is promoted once, and nothing is logged.
  task automatic policy_reserve_race();
    localparam int unsigned ROUNDS = 48;
    longint unsigned pages[$];
    string latency = "";
    bit [31:0] free;
    cold_start(1024, 96, 48);
    for (int set = 0; set < 6; set++) preload_corpora(100 + 10 * set, 41 + set);
    foreach (cold_pages[i]) pages.push_back(cold_pages[i]);
    quiet_knobs();
    apb.write(REG_THRESH, 32'h0);
    for (int round = 0; round < ROUNDS && !stop_requested; round++) begin
      longint unsigned page = pages[round];
      longint unsigned promoted[2];
      longint unsigned aborted[2];
      host_txn read;
      host_txn write;
      string what = $sformatf("round %0d, page %0d", round, page);
      read_stat(STAT_PROMOTE, promoted[0]);
      read_stat(STAT_MIG_ERROR, aborted[0]);
      apb.write(REG_ERR_CLEAR, 1);
      apb.read(REG_FREE_COUNT, free);
      read = make_read(line_addr(page, 20), 0, BURST_INCR, 3);
      write = make_write(line_addr(page, 33), 0, BURST_INCR, 4, 1);
      host.submit(read);
      while (!read.accepted && !stop_requested) @(posedge env.host_vif.clk);
      env.wait_cycles(round);
      apb.write(REG_FRAME_RESERVE, free);
      host.submit(write);
      wait_txn(read);
      wait_txn(write);
      if (!write.done) tb_error($sformatf("%s: write not answered", what));
      check_txn_resp(write, RESP_OKAY, what);
      latency = {latency, $sformatf(" %0d", write.done_cycle - write.accept_cycle)};
      env.wait_cycles(1500);
      apb.write(REG_FRAME_RESERVE, 0);
      read_stat(STAT_PROMOTE, promoted[1]);
      read_stat(STAT_MIG_ERROR, aborted[1]);
      if (promoted[1] - promoted[0] != 1)
        tb_error($sformatf("%s: %0d promotions committed", what, promoted[1] - promoted[0]));
      if (aborted[1] != aborted[0]) tb_error($sformatf("%s: %0d migrations aborted", what, aborted[1] - aborted[0]));
      expect_error_count(0, 0, what);
      read_now(line_addr(page, 0), 63);
    end
    tb_note({"write latencies by delay of the reserve write:", latency});
    env.flush_and_check();
  endtask

  // A read of a good block of a broken cold page, at a promotion threshold of 0 and with the extent reads held 400
  // cycles, starts a policy promotion that will fail validation. A write of that good block follows, and a read of
  // the written line behind it. The write waits on the promotion, or starts its own once that has aborted, and gets
  // SLVERR with cause STREAM either way. The read behind it is answered OKAY with the decoded data. On seed 1 one
  // migration aborted per page, so every write waited on the policy promotion.
  task automatic policy_abort_write();
    int blocks[$];
    longint unsigned aborted[2];
    cold_start(1024, 64, 48);
    preload_corrupt(300, 5, blocks);
    quiet_knobs();
    apb.write(REG_THRESH, 32'h0);
    for (int kind = CORRUPT_OFFSET; kind <= CORRUPT_ENDS_WITH_MATCH && !stop_requested; kind++) begin
      longint unsigned page = 300 + kind;
      int unsigned line = 16 * ((blocks[kind-1] + 2) % 4) + 5;
      int unsigned length;
      longint unsigned extent = env.block_addr(page, 0, length);
      host_txn write;
      host_txn read;
      bit [31:0] count;
      string what = $sformatf("page %0d, broken block %0d", page, blocks[kind-1]);
      read_stat(STAT_MIG_ERROR, aborted[0]);
      apb.write(REG_ERR_CLEAR, 1);
      mem.add_slow(extent, CLASS_BYTES[env.cold_class_of[page]]);
      mem.slow_extra = 400;
      mem.set_watch(extent, CLASS_BYTES[env.cold_class_of[page]]);
      read_now(line_addr(page, line), 0, BURST_INCR, 2);

      // the read's own fetch and the promotion's first fetch must both be out before the write
      write = make_write(line_addr(page, line), 0, BURST_INCR, 3, 1);
      read = make_read(line_addr(page, line), 0, BURST_INCR, 4);
      host.submit(write);
      while (!write.accepted && !stop_requested) @(posedge env.host_vif.clk);
      if (mem.watch_reads < 2) tb_error($sformatf("%s: %0d extent reads before the write, no policy promotion", what,
                                                  mem.watch_reads));
      host.submit(read);
      wait_txn(write);
      wait_txn(read);
      if (!write.stream_fail) tb_error($sformatf("testbench: %s, the model does not expect the write to fail", what));
      if (!write.done || !read.done) tb_error($sformatf("%s: write done %0d, read done %0d", what, write.done, read.done));
      check_txn_resp(write, RESP_SLVERR, what);
      check_txn_resp(read, RESP_OKAY, {what, ", read behind the write"});
      if (read.accept_cycle >= write.done_cycle) tb_error($sformatf("%s: the read was accepted after the write's B", what));
      mem.slow.delete();
      mem.slow_extra = 0;
      env.wait_cycles(200);
      read_stat(STAT_MIG_ERROR, aborted[1]);
      apb.read(REG_ERR_COUNT, count);
      tb_note($sformatf("%s: write accepted at %0d and answered at %0d, %0d migrations aborted, ERR_COUNT %0d", what,
                        write.accept_cycle, write.done_cycle, aborted[1] - aborted[0], count[15:0]));
      if (aborted[1] == aborted[0]) tb_error($sformatf("%s: no migration aborted", what));
      if (count[15:0] < 2) tb_error($sformatf("%s: ERR_COUNT %0d, expected the migration's and the write's records", what,
                                              count[15:0]));
    end
    apb.write(REG_THRESH, 32'h3f);
    for (int kind = CORRUPT_OFFSET; kind <= CORRUPT_ENDS_WITH_MATCH; kind++) read_now(line_addr(300 + kind, 0), 63);
    env.flush_and_check();
  endtask

  bit filled_watch_on;
  longint filled_scans[$];
  longint filled_frame_read;

  // Records each R beat of the page's metadata line that shows the page hot, and the first read of more than one
  // beat from the frame pool. No host request of the test reads more than one beat of a frame.
  task automatic filled_watch(longint unsigned page);
    longint unsigned entry_addr = longint'(layout.meta_base) * 512 + 16 * page;
    longint unsigned line = entry_addr & ~64'h3f;
    longint unsigned frame_low = longint'(layout.pool_base[0]) * 512;
    longint unsigned frame_high = frame_low + longint'(layout.pool_count[0]) * 4096;
    int unsigned beats_to_line[int unsigned];
    while (filled_watch_on && !stop_requested) begin
      @(posedge env.host_vif.clk);
      if (mem.vif.rvalid && mem.vif.rready && beats_to_line.exists(int'(mem.vif.rid))) begin
        int unsigned id = int'(mem.vif.rid);
        if (beats_to_line[id] == 0) begin
          bit [127:0] entry = mem.vif.rdata[8*int'(entry_addr&63)+:128];
          if (entry[1:0] == 2'(TIER_HOT)) filled_scans.push_back(cycle);
          beats_to_line.delete(id);
        end else if (mem.vif.rlast) beats_to_line.delete(id);
        else beats_to_line[id]--;
      end
      if (mem.vif.arvalid && mem.vif.arready) begin
        longint unsigned addr = longint'(mem.vif.araddr);
        if (line >= addr && line <= addr + 64 * longint'(mem.vif.arlen))
          beats_to_line[int'(mem.vif.arid)] = int'((line - addr) / 64);
        if (filled_frame_read < 0 && addr >= frame_low && addr < frame_high && mem.vif.arlen != 0)
          filled_frame_read = cycle;
      end
    end
  endtask

  // A zero page is written on lines 0 and 1 while the scanner runs, and the DRAM model holds the B of that write,
  // replayed into the new frame after the fill, for 3,000 to 6,000 cycles. Meanwhile the cleaning walk writes the entry back
  // and the scanner reads it with the page hot and offers the page. The demotion must not read the frame before the
  // held B, so the page goes cold with the written data and is never committed as a zero page. A read of line 1 is
  // sent once the scanner has seen the page hot. The meeting counts when a scan before the B showed the page hot and
  // none came between the B and the demotion's first frame read.
  task automatic demote_filled_zero();
    localparam int unsigned ROUNDS = 4;
    int counters[3] = '{STAT_ZERO_FILL, STAT_DEMOTE, STAT_DEMOTE_ABORT};
    longint unsigned start[3];
    longint unsigned now[3];
    longint held_aw;
    longint held_b;
    longint first_scan;
    int unsigned scans_between;
    int unsigned met = 0;
    host_txn write;
    host_txn read;
    string what;
    demote_start(256, 32, 24);
    quiet_knobs();
    for (int round = 0; round < ROUNDS && !stop_requested; round++) begin
      longint unsigned page = 40 + 9 * round;
      what = $sformatf("round %0d, page %0d", round, page);
      foreach (counters[i]) read_stat(counters[i], start[i]);
      mem.hold_data_write(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096,
                          $urandom_range(6000, 3000));
      filled_scans.delete();
      filled_frame_read = -1;
      filled_watch_on = 1;
      fork
        filled_watch(page);
      join_none
      demotion_on();

      write = make_write(line_addr(page, 0), 1, BURST_INCR, $urandom_range(15, 1));
      host.submit(write);
      for (int waited = 0; mem.held_write == null && waited < 4000 && !stop_requested; waited++)
        @(posedge env.host_vif.clk);
      if (mem.held_write == null) tb_error($sformatf("%s: the written lines never reached the frame", what));
      held_aw = mem.held_write == null ? -1 : mem.held_write.aw_cycle;
      while (filled_scans.size() == 0 && mem.held_write != null && mem.held_b_cycle < 0 && !stop_requested)
        @(posedge env.host_vif.clk);
      read = make_read(line_addr(page, 1), 0, BURST_INCR, 0);
      host.submit(read);
      wait_txn(write);
      wait_txn(read);
      check_txn_resp(write, RESP_OKAY, what);
      check_txn_resp(read, RESP_OKAY, what);

      for (int waited = 0; waited < 40000 && !stop_requested; waited += 500) begin
        read_stat(STAT_DEMOTE, now[1]);
        read_stat(STAT_DEMOTE_ABORT, now[2]);
        if (now[1] + now[2] != start[1] + start[2]) break;
        env.wait_cycles(500);
      end
      demotion_off();
      env.wait_cycles(2000);
      filled_watch_on = 0;
      foreach (counters[i]) read_stat(counters[i], now[i]);
      held_b = mem.held_b_cycle;
      mem.hold_range = null;

      first_scan = -1;
      scans_between = 0;
      foreach (filled_scans[i]) begin
        if (first_scan < 0 && filled_scans[i] < held_b) first_scan = filled_scans[i];
        if (filled_scans[i] >= held_b && filled_scans[i] < filled_frame_read) scans_between++;
      end
      tb_note($sformatf("%s: write accepted at %0d, its frame AW at %0d and B at %0d, read accepted at %0d, first scan with the page hot at %0d (%0d in all), %0d between the B and the first demotion frame read at %0d, %0d fills, %0d demotions committed and %0d abandoned",
                        what, write.accept_cycle, held_aw, held_b, read.accept_cycle, first_scan, filled_scans.size(),
                        scans_between, filled_frame_read, now[0] - start[0], now[1] - start[1], now[2] - start[2]));
      if (held_b >= 0 && filled_frame_read >= 0 && filled_frame_read < held_b)
        tb_error($sformatf("%s: the demotion read the frame at %0d, before the B of the write at %0d", what,
                           filled_frame_read, held_b));
      if (now[0] - start[0] != 1) tb_error($sformatf("%s: %0d zero-page fills, expected one", what, now[0] - start[0]));
      if (now[1] - start[1] != 1 || now[2] != start[2])
        tb_error($sformatf("%s: %0d demotions committed and %0d abandoned, expected one committed", what,
                           now[1] - start[1], now[2] - start[2]));
      if (first_scan >= 0 && held_b >= 0 && filled_frame_read >= held_b && scans_between == 0) begin
        met++;
        meet_cover.sample(MEET_FILLED_DEMOTION);
      end

      ownership_check(what);
      if (entry_tier(page) != TIER_COLD)
        tb_error($sformatf("%s: page %0d has tier %0d after its demotion, expected cold", what, page, entry_tier(page)));
      read_every_line('{page});
    end
    tb_note($sformatf("%0d of %0d demotions were offered while the write into the filled frame had no B", met, ROUNDS));
    if (met < ROUNDS)
      tb_error($sformatf("the demotion met the held write in only %0d of %0d rounds", met, ROUNDS));
    ownership_check("end of test");
  endtask

  localparam int CLAIM_NONE = 0;
  localparam int CLAIM_WRITE = 1;
  localparam int CLAIM_POLICY = 2;
  localparam string CLAIM_NAMES[3] = '{"nothing", "the write", "the policy admission"};

  bit fetch_watch_on;
  longint fetch_first[2];
  longint unsigned policy_pages[$];
  longint policy_delays[$];
  int policy_claims[$];

  // first fetch of block 0 and of block 3 of one extent
  task automatic fetch_watch(longint unsigned block0_line, longint unsigned block3_line);
    fetch_first = '{-1, -1};
    while (fetch_watch_on && !stop_requested) begin
      @(posedge env.host_vif.clk);
      if (mem.vif.arvalid && mem.vif.arready) begin
        if (longint'(mem.vif.araddr) == block0_line && fetch_first[0] < 0) fetch_first[0] = cycle;
        if (longint'(mem.vif.araddr) == block3_line && fetch_first[1] < 0) fetch_first[1] = cycle;
      end
    end
  endtask

  // One cold page per round is read in block 1 at a promotion threshold of 0, which starts its policy promotion, and
  // written in block 3 at the given offset from the read, negative for a write sent first.
  // A promotion fetches its critical block first, block 0 for a policy promotion and the written block for a write
  // that claims the page, so the first of blocks 0 and 3 fetched tells which request claimed it.
  task automatic policy_write_round(int offset, output int claim);
    int counters[4] = '{STAT_PROMOTE, STAT_WRITE_COLD, STAT_WRITE_HOT, STAT_MIG_ERROR};
    longint unsigned start[4];
    longint unsigned now[4];
    longint unsigned page;
    int unsigned length;
    bit [31:0] free[2];
    host_txn read;
    host_txn write;
    string what;
    claim = CLAIM_NONE;
    if (policy_pages.size() == 0) begin
      tb_error("testbench: no cold page left for another round");
      return;
    end
    page = policy_pages.pop_front();
    what = $sformatf("offset %0d, page %0d", offset, page);
    apb.read(REG_FREE_COUNT, free[0]);
    foreach (counters[i]) read_stat(counters[i], start[i]);
    fetch_watch_on = 1;
    fork
      fetch_watch(env.block_addr(page, 0, length) & ~64'h3f, env.block_addr(page, 3, length) & ~64'h3f);
    join_none

    apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd0});
    read = make_read(line_addr(page, $urandom_range(31, 16)), 0, BURST_INCR, $urandom_range(7, 0));
    write = make_write(line_addr(page, $urandom_range(63, 48)), 0, BURST_INCR, $urandom_range(15, 8), 1);
    if (offset >= 0) begin
      host.submit(read);
      env.wait_cycles(offset);
      host.submit(write);
    end else begin
      host.submit(write);
      env.wait_cycles(-offset);
      host.submit(read);
    end
    wait_txn(read);
    wait_txn(write);
    apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd63});
    now[0] = start[0];
    for (int waited = 0; now[0] == start[0] && waited < 20000 && !stop_requested; waited += 200) begin
      env.wait_cycles(200);
      read_stat(STAT_PROMOTE, now[0]);
    end
    env.wait_cycles(1000);
    fetch_watch_on = 0;
    apb.read(REG_FREE_COUNT, free[1]);
    foreach (counters[i]) read_stat(counters[i], now[i]);

    if (fetch_first[0] >= 0 && (fetch_first[1] < 0 || fetch_first[0] < fetch_first[1])) claim = CLAIM_POLICY;
    else if (fetch_first[1] >= 0) claim = CLAIM_WRITE;
    policy_delays.push_back(write.accept_cycle - read.accept_cycle);
    policy_claims.push_back(claim);
    tb_note($sformatf("%s: read accepted at %0d, write at %0d (%0d cycles later), block 0 fetched at %0d and block 3 at %0d, claimed by %s, %0d promotions, %0d cold and %0d hot writes counted, free frames %0d then %0d",
                      what, read.accept_cycle, write.accept_cycle, write.accept_cycle - read.accept_cycle,
                      fetch_first[0], fetch_first[1], CLAIM_NAMES[claim], now[0] - start[0], now[1] - start[1],
                      now[2] - start[2], free[0], free[1]));
    check_txn_resp(read, RESP_OKAY, what);
    check_txn_resp(write, RESP_OKAY, what);
    if (claim == CLAIM_NONE) tb_error($sformatf("%s: no promotion fetched block 0 or block 3", what));
    if (now[0] - start[0] != 1) tb_error($sformatf("%s: %0d promotions of the page, expected one", what, now[0] - start[0]));
    if (int'(free[0]) - int'(free[1]) != 1)
      tb_error($sformatf("%s: free frames fell from %0d to %0d, expected by one", what, free[0], free[1]));
    if (now[3] != start[3]) tb_error($sformatf("%s: %0d migrations aborted by an error", what, now[3] - start[3]));
    if (claim == CLAIM_POLICY && now[2] == start[2])
      tb_error($sformatf("%s: the write behind the policy promotion was not counted as a hot write", what));
  endtask

  // Coarse steps of the offset find where the policy admission first claims the page ahead of the write, a bisection
  // narrows that to one cycle, and the last rounds try each offset from two below to two above the change.
  task automatic policy_promote_write();
    localparam int unsigned PAGES = 28;
    longint unsigned used[$];
    int claim;
    int low;
    int high;
    bit have_low = 0;
    bit have_high = 0;
    bit met = 0;
    layout.place(1024, 64, 48);
    layout.epoch_len = 0;
    layout.promote_threshold = 63;
    layout.demote_threshold = 0;
    layout.frame_low_wm = 0;
    layout.frame_high_wm = 0;
    layout.ext_low_wm = 0;
    env.strict_tier = 0;
    env.start();
    quiet_knobs();
    policy_pages.delete();
    policy_delays.delete();
    policy_claims.delete();
    for (int i = 0; i < PAGES; i++)
      if (env.preload_corpus(400 + i, CORPUS_TEXT, $urandom()) < 0)
        tb_error($sformatf("testbench: page %0d does not fit 3 KB", 400 + i));
      else policy_pages.push_back(400 + i);
    used = policy_pages;

    for (int offset = -4; offset <= 92 && !have_high && !stop_requested; offset += 8) begin
      policy_write_round(offset, claim);
      if (claim == CLAIM_POLICY) begin
        high = offset;
        have_high = 1;
      end else if (claim == CLAIM_WRITE) begin
        low = offset;
        have_low = 1;
      end
    end
    if (!have_high) tb_error("the write claimed every promotion, up to an offset of 92 cycles after the read");
    else if (!have_low) tb_error("the policy admission claimed the page with the write sent 4 cycles before the read");
    else begin
      while (high - low > 1 && !stop_requested) begin
        int middle = (low + high) >>> 1;
        policy_write_round(middle, claim);
        if (claim == CLAIM_POLICY) high = middle;
        else if (claim == CLAIM_WRITE) low = middle;
        else break;
      end
      for (int offset = low - 2; offset <= high + 2 && !stop_requested; offset++) policy_write_round(offset, claim);
    end

    foreach (policy_claims[i])
      foreach (policy_claims[j])
        if (policy_claims[i] == CLAIM_WRITE && policy_claims[j] == CLAIM_POLICY &&
            policy_delays[j] - policy_delays[i] <= 1 && policy_delays[i] - policy_delays[j] <= 1)
          met = 1;
    tb_note($sformatf("%0d rounds: the write claimed the page up to an offset of %0d, the policy admission from %0d, writes on both sides within one cycle of acceptance: %s",
                      policy_claims.size(), low, high, met ? "yes" : "no"));
    if (met) meet_cover.sample(MEET_POLICY_WRITE);
    else if (have_low && have_high)
      tb_error("no write claimed the page within one cycle of a write that parked on the policy promotion");

    while (used.size() > policy_claims.size()) void'(used.pop_back());
    ownership_check("after the rounds", 1, 0);
    foreach (used[i])
      if (entry_tier(used[i]) != TIER_HOT)
        tb_error($sformatf("page %0d has tier %0d after its promotion", used[i], entry_tier(used[i])));
    read_every_line(used);
    ownership_check("end of test", 1, 0);
  endtask

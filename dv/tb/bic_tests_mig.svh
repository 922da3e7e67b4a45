  // dispatch of the review-finding, demotion and policy tests
  task automatic run_mig(string name, output bit found);
    found = 1;
    case (name)
      "epoch_idle": epoch_idle('{255, 256, 257});
      "epoch_wrap": epoch_idle('{65536});
      "hot_count_once": hot_count_once();
      "err_storm_ids": err_storm_ids();
      "parked_throughput": parked_throughput();
      "refill_frames": refill_frames();
      "write_queue_latency": write_queue_latency();
      "refill_many_pools": refill_many_pools();
      "demote_corpus": demote_corpus();
      "demote_write_mid": demote_write_mid();
      "demote_evict_pressure": demote_evict_pressure();
      "demote_ext_full": demote_ext_full();
      "demote_incompressible": demote_incompressible();
      "demote_zero_pages": demote_zero_pages();
      "demote_small_hot": demote_small_hot();
      "demote_one_mb": demote_one_mb();
      "demote_limits": demote_limits();
      "demote_cap": demote_cap();
      "demote_cap_rate": demote_cap(1);
      "demote_write_phase": demote_write_phase();
      "demote_watermarks": demote_watermarks();
      "demote_enc_rate": demote_enc_rate();
      "policy_promote": policy_promote();
      "policy_promote_limits": policy_promote_limits();
      "policy_hint_burst": policy_hint_burst(0);
      "policy_hint_burst_epoch": policy_hint_burst(100000);
      "policy_cross_many": policy_cross_many();
      "mig_rotation": mig_rotation();
      "meta_pinned_set": meta_pinned_set();
      "meta_reserve_fatal": meta_reserve_fatal();
      "meta_reserve_slow_wb": meta_reserve_slow_wb();
      default: found = 0;
    endcase
  endtask

  // the existing tests that take frames end with the ownership walk as well
  task automatic ownership_after(string name);
    string names[$] = '{"smoke", "hot_directed", "hot_random", "zero_page", "zero_two_writes", "zero_fill_race",
                        "proto_two_writes", "proto_replay_pass", "rw_collide", "meta_miss_many", "meta_writeback",
                        "full_tags", "frame_exhaust", "cap_zero", "cap_unlimited", "zero_random", "o2_drain_order",
                        "mem_split", "fill_burst", "mem_error", "meta_invalid", "demote_write_race",
                        "reset_mid_traffic", "perf_hot_random", "mem_outstanding"};
    foreach (names[i])
      if (names[i] == name && !stop_requested && env.initialized) begin
        ownership_check($sformatf("end of %s", name));
        return;
      end
  endtask

  // DRAM image access

  function automatic bit [127:0] dram_entry(longint unsigned page);
    longint unsigned addr = longint'(layout.meta_base) * 512 + 16 * page;
    bit [511:0] line;
    dram_read_line(addr & ~64'h3f, line);
    return line[8*int'(addr&63)+:128];
  endfunction

  function automatic int unsigned entry_hot(longint unsigned page);
    bit [127:0] entry = dram_entry(page);
    return int'(entry[89:84]);
  endfunction

  function automatic int unsigned entry_epoch(longint unsigned page);
    bit [127:0] entry = dram_entry(page);
    return int'(entry[105:90]);
  endfunction

  function automatic int unsigned entry_tier(longint unsigned page);
    bit [127:0] entry = dram_entry(page);
    return int'(entry[1:0]);
  endfunction

  // ownership of every frame and extent after FLUSH

  // Owners are kept per pool item: 0 none, a page as page + 1, the DRAM stack as -1 and the never-allocated range
  // as -2. Runs on the DRAM image only, so FLUSH must have completed with the block idle.
  task automatic ownership_walk(string what, output int unsigned errors);
    bit [31:0] status[4];
    int owner[];
    int unsigned reported = 0;
    errors = 0;
    for (int c = 0; c < POOLS; c++) begin
      int unsigned base = layout.pool_base[c];
      int unsigned count = layout.pool_count[c];
      int unsigned unit = POOL_UNITS[c];
      int unsigned owned_free = 0;
      owner = new[count];
      apb.read(REG_FREE_COUNT + 12'(16 * c), status[0]);
      apb.read(REG_STACK_DEPTH + 12'(16 * c), status[1]);
      apb.read(REG_BUMP + 12'(16 * c), status[2]);
      apb.read(REG_CACHED + 12'(16 * c), status[3]);
      if (status[3] != 0) begin
        errors++;
        tb_error($sformatf("%s: pool %0d holds %0d pointers on chip after FLUSH", what, c, status[3]));
      end
      if (status[2] > count) begin
        errors++;
        tb_error($sformatf("%s: pool %0d BUMP %0d above POOL_COUNT %0d", what, c, status[2], count));
        continue;
      end
      if (status[0] != status[1] + status[3] + count - status[2]) begin
        errors++;
        tb_error($sformatf("%s: pool %0d FREE_COUNT %0d with STACK_DEPTH %0d, CACHED %0d, BUMP %0d of %0d", what, c,
                           status[0], status[1], status[3], status[2], count));
      end

      // pages
      for (longint unsigned page = 0; page < layout.host_pages; page++) begin
        bit [127:0] entry = dram_entry(page);
        int unsigned item;
        int unsigned pool;
        if (entry[1:0] == 1) pool = 0;
        else if (entry[1:0] == 2 && entry[6:4] <= 4) pool = int'(entry[6:4]) + 1;
        else continue;
        if (pool != c) continue;
        if (entry[34:8] < base || (entry[34:8] - base) % unit != 0 || (entry[34:8] - base) / unit >= count) begin
          errors++;
          if (reported++ < 10)
            tb_error($sformatf("%s: page %0d points at %h, outside pool %0d", what, page, entry[34:8], c));
          continue;
        end
        item = (int'(entry[34:8]) - base) / unit;
        if (owner[item] != 0) begin
          errors++;
          if (reported++ < 10)
            tb_error($sformatf("%s: pool %0d item %0d owned by page %0d and by %0d", what, c, item, page,
                               owner[item]));
        end else owner[item] = int'(page) + 1;
      end

      // free stack in DRAM
      for (int unsigned i = 0; i < status[1] && i < count; i++) begin
        bit [31:0] word = dram_get_word(longint'(layout.stack_base[c]) * 512 + 4 * i);
        int unsigned pointer = word[26:0];
        int unsigned item;
        if (word[31:27] != 0 || pointer < base || (pointer - base) % unit != 0 || (pointer - base) / unit >= count) begin
          errors++;
          if (reported++ < 10) tb_error($sformatf("%s: pool %0d stack entry %0d is %h", what, c, i, word));
          continue;
        end
        item = (pointer - base) / unit;
        if (item >= status[2]) begin
          errors++;
          if (reported++ < 10)
            tb_error($sformatf("%s: pool %0d stack entry %0d holds item %0d, never allocated", what, c, i, item));
        end
        if (owner[item] != 0) begin
          errors++;
          if (reported++ < 10)
            tb_error($sformatf("%s: pool %0d item %0d on the free stack and owned by %0d", what, c, item, owner[item]));
        end else begin
          owner[item] = -1;
          owned_free++;
        end
      end
      if (status[1] > count) begin
        errors++;
        tb_error($sformatf("%s: pool %0d STACK_DEPTH %0d above POOL_COUNT %0d", what, c, status[1], count));
      end

      // never allocated
      for (int unsigned item = status[2]; item < count; item++) begin
        if (owner[item] != 0) begin
          errors++;
          if (reported++ < 10)
            tb_error($sformatf("%s: pool %0d item %0d past BUMP is owned by %0d", what, c, item, owner[item]));
        end else begin
          owner[item] = -2;
          owned_free++;
        end
      end

      for (int unsigned item = 0; item < count; item++)
        if (owner[item] == 0) begin
          errors++;
          if (reported++ < 10) tb_error($sformatf("%s: pool %0d item %0d is owned by nothing", what, c, item));
        end
      if (owned_free != status[0]) begin
        errors++;
        tb_error($sformatf("%s: pool %0d FREE_COUNT %0d, free list holds %0d items", what, c, status[0], owned_free));
      end
    end
  endtask

  // Quiesce, FLUSH, the model's image check, then the ownership walk. The walk counts every item past BUMP as never
  // allocated, so it is left out where the testbench preloaded cold pages and only the model's check runs.
  task automatic ownership_check(string what, bit reenable = 1, bit walk = 1);
    int unsigned errors;
    bit was_enabled = env.enabled;
    env.flush_and_check(0);
    if (stop_requested) return;
    if (walk) begin
      ownership_walk(what, errors);
      tb_note($sformatf("%s: ownership walk after FLUSH, %0d errors", what, errors));
    end

    // pages that the block demoted or promoted on its own take their tier from DRAM
    if (!env.strict_tier)
      for (longint unsigned page = 0; page < layout.host_pages; page++) begin
        int unsigned tier = entry_tier(page);
        if (tier <= 2 && bm_page_tier(page) != int'(tier)) bm_sync_tier(page, tier);
      end
    if (reenable && was_enabled) env.set_enable(1);
  endtask

  // hotness

  function automatic int unsigned decayed(int unsigned hot, int unsigned passed);
    int unsigned value = passed >= 6 ? 0 : hot >> passed;
    return value >= 63 ? 63 : value + 1;
  endfunction

  // One page per idle time. The count is built with the epoch counter stopped, the counter then runs for the idle
  // time and the page is read once, half an epoch away from a counter step. The stamps before and after are read
  // from DRAM, so the decay is checked against the epochs that the block itself counted.
  task automatic epoch_idle(int unsigned idle_epochs[$]);
    int unsigned epoch_len = 8;
    layout.place(256, 32);
    layout.epoch_len = 0;
    env.start();
    quiet_knobs();
    env.watchdog_cycles = 600000;
    foreach (idle_epochs[k]) begin
      longint unsigned page = 10 + k;
      int unsigned hot_before;
      int unsigned stamp_before;
      int unsigned hot_after;
      int unsigned stamp_after;
      int unsigned passed;
      int unsigned expected;
      longint start_cycle;
      longint target;
      host_txn txn;

      apb.write(REG_EPOCH_LEN, 0);
      write_now(line_addr(page, 0), 0, BURST_INCR, 1);
      for (int i = 0; i < 20; i++) read_now(line_addr(page, i), 0, BURST_INCR, 2);
      ownership_check($sformatf("page %0d before idling", page));
      hot_before = entry_hot(page);
      stamp_before = entry_epoch(page);
      if (hot_before < 16) tb_error($sformatf("page %0d: HOT %0d after 21 accesses with the epoch counter stopped", page,
                                              hot_before));

      apb.write(REG_EPOCH_LEN, epoch_len);
      start_cycle = apb.last_cycle + 1;
      target = start_cycle + longint'(idle_epochs[k]) * epoch_len + epoch_len / 2;
      while (cycle < target - 1 && !stop_requested) @(posedge env.host_vif.clk);
      txn = make_read(line_addr(page, 40), 0, BURST_INCR, 3);
      host.submit(txn);
      wait_txn(txn);
      apb.write(REG_EPOCH_LEN, 0);
      ownership_check($sformatf("page %0d after idling", page));
      hot_after = entry_hot(page);
      stamp_after = entry_epoch(page);
      passed = (stamp_after - stamp_before) % 65536;
      expected = int'((txn.accept_cycle - start_cycle) / epoch_len) % 65536;
      tb_note($sformatf("page %0d: %0d epochs idle (read %0d cycles after the counter started), stamps %0d and %0d, HOT %0d then %0d",
                        page, idle_epochs[k], txn.accept_cycle - start_cycle, stamp_before, stamp_after, hot_before,
                        hot_after));
      if (passed != expected && (passed + 1) % 65536 != expected && passed != (expected + 1) % 65536)
        tb_error($sformatf("page %0d: stamps %0d and %0d are %0d epochs apart, expected %0d give or take one", page,
                           stamp_before, stamp_after, passed, expected));
      if (passed != expected) tb_note($sformatf("page %0d: the counter stepped %0d epochs, not %0d", page, passed,
                                                expected));
      if (hot_after != decayed(hot_before, passed))
        tb_error($sformatf("page %0d: HOT %0d after %0d epochs from %0d, expected %0d", page, hot_after, passed,
                           hot_before, decayed(hot_before, passed)));
    end
    ownership_check("end of test");
  endtask

  // Reads that follow a write to the same line wait for it, and writes to a zero page wait for the fill, so many
  // of these requests park and replay. Each must still count once.
  task automatic hot_count_once();
    int unsigned counts[$] = '{40, 80, 30, 12};
    host_txn pair[2];
    layout.place(256, 32);
    layout.epoch_len = 0;
    env.start();
    quiet_knobs();

    // directed: a lone write to a zero page, then a write and a read of one line back to back on a hot page
    write_now(line_addr(30, 3), 0, BURST_INCR, 1);
    write_now(line_addr(31, 3), 0, BURST_INCR, 1);
    mem.write_extra = 40;
    pair[0] = make_write(line_addr(31, 5), 0, BURST_INCR, 2);
    pair[1] = make_read(line_addr(31, 5), 0, BURST_INCR, 3);
    host.submit(pair[0]);
    host.submit(pair[1]);
    env.wait_host_idle();
    ownership_check("directed cases", 1);
    if (entry_hot(30) != 1) tb_error($sformatf("page 30: HOT %0d after one write to a zero page, expected 1",
                                               entry_hot(30)));
    if (entry_hot(31) != 3)
      tb_error($sformatf("page 31: HOT %0d after a fill write, then a write and a read of one line (read accepted %0d cycles after the write), expected 3",
                         entry_hot(31), pair[1].accept_cycle - pair[0].accept_cycle));
    mem.write_extra = 40;
    foreach (counts[k]) begin
      longint unsigned page = 20 + k;
      int unsigned issued = 0;
      host_txn txns[$];
      while (issued < counts[k] && !stop_requested) begin
        int unsigned line = $urandom_range(60, 0);
        int unsigned kind = k == 2 && issued > 0 ? 2 : $urandom_range(3, 0);
        host_txn group[$];
        case (kind)
          0: begin
            group.push_back(make_write(line_addr(page, line), 0, BURST_INCR, 1));
            group.push_back(make_read(line_addr(page, line), 0, BURST_INCR, 2));
            group.push_back(make_read(line_addr(page, line), 1, BURST_INCR, 3));
          end
          1: begin
            group.push_back(make_write(line_addr(page, line), 1, BURST_INCR, 4, 1));
            group.push_back(make_write(line_addr(page, line + 1), 0, BURST_INCR, 5, 1));
            group.push_back(make_read(line_addr(page, line), 3, BURST_WRAP, 6));
          end
          2: group.push_back(make_read(line_addr(page, line), 0, BURST_INCR, 7));
          default: begin
            group.push_back(make_write(line_addr(page, line), 0, BURST_INCR, 8));
            group.push_back(make_write(line_addr(page, line + 2), 0, BURST_INCR, 8));
            group.push_back(make_read(line_addr(page, line + 2), 0, BURST_INCR, 9));
            group.push_back(make_write(line_addr(page, line + 2), 0, BURST_INCR, 10, 1));
          end
        endcase
        foreach (group[i]) begin
          if (issued == counts[k]) break;
          host.submit(group[i]);
          txns.push_back(group[i]);
          issued++;
        end
        if ($urandom_range(3, 0) == 0) env.wait_host_idle();
      end
      env.wait_host_idle();
      foreach (txns[i]) check_txn_resp(txns[i], RESP_OKAY, "hotness traffic");
    end
    mem.write_extra = 0;
    ownership_check("after the counted accesses", 0);
    foreach (counts[k]) begin
      int unsigned expected = counts[k] > 63 ? 63 : counts[k];
      int unsigned seen = entry_hot(20 + k);
      tb_note($sformatf("page %0d: %0d accesses, HOT %0d", 20 + k, counts[k], seen));
      if (seen != expected) tb_error($sformatf("page %0d: HOT %0d after %0d accesses, expected %0d", 20 + k, seen,
                                               counts[k], expected));
    end
  endtask

  // error log under a storm of errors

  class storm_error;
    int cause;
    int unsigned id;
    bit [37:0] addr;
    longint unsigned page;
    host_txn txn;
  endclass

  function automatic bit [37:0] range_start(host_txn txn);
    bit [37:0] line = {txn.addr[37:6], 6'd0};
    if (txn.burst == BURST_WRAP) return line & ~38'((txn.len + 1) * 64 - 1);
    return line;
  endfunction

  // one failing request of a chosen kind; the record address is AxADDR for a rejection and the first line of the
  // range otherwise
  function automatic storm_error make_error(int kind, int unsigned id, longint unsigned meta_page,
                                            longint unsigned error_page, int unsigned error_line);
    storm_error error = new();
    bit [37:0] addr;
    host_txn txn;
    case (kind)
      0, 1: begin
        addr = line_addr(layout.host_pages + $urandom_range(5000, 0), $urandom_range(60, 0)) | 38'($urandom_range(63, 0));
        txn = kind ? make_write(addr, $urandom_range(3, 0), BURST_INCR, id) : make_read(addr, 0, BURST_INCR, id);
        error.cause = CAUSE_RANGE;
      end
      2, 3: begin
        addr = line_addr($urandom_range(30, 1), $urandom_range(60, 0)) | 38'($urandom_range(63, 0));
        txn = kind == 3 ? make_write(addr, 1, BURST_INCR, id) : make_read(addr, 2, BURST_INCR, id);
        txn.size = $urandom_range(5, 0);
        error.cause = CAUSE_BURST;
      end
      4, 5: begin
        addr = line_addr(meta_page, $urandom_range(60, 0)) | 38'($urandom_range(63, 0));
        txn = kind == 5 ? make_write(addr, 0, BURST_INCR, id) : make_read(addr, 3, BURST_WRAP, id);
        txn.force_error = 1;
        error.cause = CAUSE_META;
        error.page = meta_page;
      end
      6: begin
        txn = make_read(line_addr(error_page, error_line), 0, BURST_INCR, id);
        txn.force_error = 1;
        error.cause = CAUSE_HOST_MEM;
      end
      default: begin
        txn = make_write(line_addr(error_page, error_line), 0, BURST_INCR, id);
        txn.force_error = 1;
        error.cause = CAUSE_HOST_MEM;
      end
    endcase
    error.txn = txn;
    error.id = id;
    error.addr = error.cause == CAUSE_RANGE || error.cause == CAUSE_BURST ? txn.addr : range_start(txn);
    return error;
  endfunction

  task automatic match_record(bit last, storm_error errors[$], string what);
    int cause;
    int unsigned id;
    bit [37:0] addr;
    bit valid;
    bit matched = 0;
    bit same_address = 0;
    read_record(last, cause, id, addr, valid);
    foreach (errors[i]) begin
      if (errors[i].cause == cause && errors[i].addr == addr) begin
        same_address = 1;
        if (errors[i].id == id) matched = 1;
      end
      // the fill of an invalid entry is logged with the page address and ID 0
      if (cause == CAUSE_META && errors[i].cause == CAUSE_META && id == 0 && addr == line_addr(errors[i].page, 0))
        matched = 1;
    end
    if (!valid || !matched)
      tb_error($sformatf("%s: %s record cause %0d id %0d addr %h valid %0d belongs to no failed request%s", what,
                         last ? "last" : "first", cause, id, addr, valid,
                         same_address ? " (a request with that cause and address has another ID)" : ""));
  endtask

  // Hot pages 1 to 8 carry good traffic, pages 40 to 47 have invalid entries, and lines 5 and 6 of pages 1 to 4
  // answer with memory errors.
  task automatic err_storm_ids();
    longint unsigned meta_pages[$];
    int unsigned low;
    int unsigned high;
    bit [31:0] count;
    layout.place(512, 64);
    env.start();
    materialize(1, 8);
    for (int p = 1; p <= 4; p++) write_now(line_addr(p, 5), 1, BURST_INCR, 1);
    env.flush_and_check();
    for (int p = 1; p <= 4; p++) begin
      longint unsigned frame = longint'(bm_dram_entry_loc(p)) * 512;
      if (p <= 2) mem.inject_read_error(frame + 5 * 64, 64);
      else mem.inject_write_error(frame + 6 * 64, 64);
    end
    for (int p = 40; p < 48; p++) begin
      env.write_entry(p, entry_bits(3, 0, 0, 0));
      env.planted_pages.push_back(p);
      meta_pages.push_back(p);
    end

    // one error at a time, the last record checked after each
    apb.write(REG_ERR_CLEAR, 1);
    low = 0;
    high = 0;
    for (int i = 0; i < 120 && !stop_requested; i++) begin
      int kind = $urandom_range(7, 0);
      int unsigned error_page = kind == 6 ? $urandom_range(2, 1) : $urandom_range(4, 3);
      storm_error error = make_error(kind, $urandom_range(255, 0), meta_pages[$urandom_range(7, 0)], error_page,
                                     kind == 6 ? 5 : 6);
      host.submit(error.txn);
      for (int j = $urandom_range(3, 0); j > 0; j--) host.submit(random_txn(5, 4, 50, 3, 64));
      wait_txn(error.txn);
      env.wait_host_idle();
      env.wait_cycles(4);
      low++;
      high += error.cause == CAUSE_META ? 2 : 1;
      expect_last_error(error.cause, error.id, error.addr, $sformatf("error %0d alone, %s", i, error.txn.describe()));
    end
    apb.read(REG_ERR_COUNT, count);
    if (count[15:0] < low || count[15:0] > high || count[31])
      tb_error($sformatf("ERR_COUNT %h after %0d errors one at a time, expected %0d to %0d without overflow", count, low,
                         low, high));

    // storms: many IDs, tags reused as fast as the port allows
    busy_knobs();
    host.rready_percent = 90;
    host.bready_percent = 90;
    for (int round = 0; round < 12 && !stop_requested; round++) begin
      storm_error errors[$];
      storm_error first;
      apb.write(REG_ERR_CLEAR, 1);
      first = make_error(round % 2, $urandom_range(255, 0), 0, 0, 0);
      host.submit(first.txn);
      wait_txn(first.txn);
      env.wait_cycles(4);
      errors.push_back(first);
      low = 1;
      high = 1;
      for (int i = 0; i < 150 && !stop_requested; i++) begin
        int kind = round % 3 == 0 ? 4 + $urandom_range(3, 0) : $urandom_range(7, 0);
        int unsigned error_page = kind == 6 ? $urandom_range(2, 1) : $urandom_range(4, 3);
        storm_error error = make_error(kind, $urandom_range(255, 0), meta_pages[$urandom_range(7, 0)], error_page,
                                       kind == 6 ? 5 : 6);
        while (host.pending >= 100 && !stop_requested) @(posedge env.host_vif.clk);
        host.submit(error.txn);
        errors.push_back(error);
        low++;
        high += error.cause == CAUSE_META ? 2 : 1;
        if (percent_roll() < 40) host.submit(random_txn(5, 4, 50, 0, 256));
      end
      env.wait_host_idle();
      env.wait_cycles(10);
      expect_record(0, first.cause, first.id, first.addr, $sformatf("storm %0d, first record", round));
      match_record(1, errors, $sformatf("storm %0d", round));
      foreach (errors[i]) check_txn_resp(errors[i].txn, errors[i].cause == CAUSE_RANGE ? RESP_DECERR : RESP_SLVERR,
                                         $sformatf("storm %0d", round));
      apb.read(REG_ERR_COUNT, count);
      if (count[15:0] < low || count[15:0] > high || count[31])
        tb_error($sformatf("storm %0d: ERR_COUNT %h after %0d errors, expected %0d to %0d without overflow", round, count,
                           low, low, high));

      // a quiet error after the storm is the last record exactly
      first = make_error(2 + round % 2, $urandom_range(255, 0), 0, 0, 0);
      host.submit(first.txn);
      wait_txn(first.txn);
      env.wait_cycles(4);
      expect_last_error(first.cause, first.id, first.addr, $sformatf("storm %0d, quiet error after it", round));
    end

    // A run of read errors logs one record per cycle, so a write to an invalid entry that fails
    // inside the run waits in the log's backlog. The next write, sent once that one has its B,
    // takes the same tag with another ID while the record still waits. The record must still
    // carry the ID of the failed write.
    quiet_knobs();
    for (int round = 0; round < 16 && !stop_requested; round++) begin
      storm_error errors[$];
      storm_error failed;
      int unsigned write_id = $urandom_range(255, 0);
      apb.write(REG_ERR_CLEAR, 1);
      for (int i = 0; i < 24; i++) begin
        storm_error error = make_error(6, $urandom_range(255, 0), 0, $urandom_range(2, 1), 5);
        host.submit(error.txn);
        errors.push_back(error);
      end
      env.wait_cycles(20 + round);
      failed = make_error(5, write_id, meta_pages[$urandom_range(7, 0)], 0, 0);
      host.submit(failed.txn);
      errors.push_back(failed);
      wait_txn(failed.txn);
      host.submit(make_write(line_addr(5 + round % 4, $urandom_range(63, 0)), 0, BURST_INCR, (write_id + 1) % 256));
      env.wait_host_idle();
      env.wait_cycles(10);
      match_record(1, errors, $sformatf("backlog round %0d", round));
      foreach (errors[i]) check_txn_resp(errors[i].txn, RESP_SLVERR, $sformatf("backlog round %0d", round));
      apb.read(REG_ERR_COUNT, count);
      if (count[15:0] < errors.size() || count[15:0] > errors.size() + 1 || count[31])
        tb_error($sformatf("backlog round %0d: ERR_COUNT %h after %0d errors", round, count, errors.size()));
    end

    mem.clear_errors();
    for (int p = 1; p <= 8; p++) read_now(line_addr(p, 0), 63);
    ownership_check("end of test");
  endtask

  // intake while a request is parked

  // Page 3000 is a zero page whose fill writes are answered only after 4,000 cycles, so the write that started the
  // fill and a second write to the page stay parked while random hot traffic runs over 1,024 cached pages.
  task automatic parked_throughput();
    int unsigned pages = 1024;
    longint unsigned zero_page = 3000;
    longint start_cycle;
    longint start_beats;
    longint end_cycle;
    real rate;
    host_txn parked[2];
    bit measuring = 1;
    layout.place(4096, pages + 64);
    env.start();
    quiet_knobs();
    env.watchdog_cycles = 30000;
    materialize(0, pages, 128);
    for (int i = 0; i < 3000 && !stop_requested; i++) begin
      while (host.pending >= 160 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(random_txn(0, pages, 50, 0, 64));
    end

    mem.long_burst_extra = 4000;
    parked[0] = make_write(line_addr(zero_page, 7), 0, BURST_INCR, 200);
    parked[1] = make_write(line_addr(zero_page, 9), 0, BURST_INCR, 201);
    host.submit(parked[0]);
    host.submit(parked[1]);
    while (!parked[1].accepted && !stop_requested) begin
      while (host.pending >= 160 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(random_txn(0, pages, 50, 0, 64));
    end
    start_cycle = parked[1].accept_cycle + 300;
    end_cycle = start_cycle + 3200;
    fork
      while (cycle < end_cycle + 200 && !stop_requested) begin
        while (host.pending >= 160 && !stop_requested) @(posedge env.host_vif.clk);
        host.submit(random_txn(0, pages, 50, 0, 64));
      end
    join_none
    while (cycle < start_cycle && !stop_requested) @(posedge env.host_vif.clk);
    start_beats = host.r_beats + host.w_beats;
    while (cycle < end_cycle && !stop_requested) @(posedge env.host_vif.clk);
    rate = real'(host.r_beats + host.w_beats - start_beats) / real'(cycle - start_cycle);
    if (parked[0].done || parked[1].done) tb_error("the parked writes completed before the measurement ended");
    print_figure("hot random 64 B with a write parked on a fill", 100.0 * rate, 90.0, 0, "%");
    env.wait_host_idle();
    mem.long_burst_extra = 0;
    check_txn_resp(parked[0], RESP_OKAY, "parked write");
    check_txn_resp(parked[1], RESP_OKAY, "parked write");
    read_now(line_addr(zero_page, 0), 15);
    ownership_check("end of test");
  endtask

  // allocator refills

  // Fills whose frame writes fail give their frames back. FLUSH spills them to the DRAM stack, and a burst of fills
  // from many IDs then refills from it while pages that are already hot carry traffic.
  task automatic refill_frames();
    bit [31:0] pool[4];
    layout.place(1024, 48);
    layout.frame_reserve = 2;
    env.start();
    materialize(1, 6);
    for (int round = 0; round < 4 && !stop_requested; round++) begin
      abort_fills(100 + 20 * round, 12);
      ownership_check($sformatf("round %0d, after the aborted fills", round));
      read_pool(0, pool);
      if (pool[1] == 0) tb_error($sformatf("round %0d: no frame pointer reached the DRAM stack", round));
      for (int i = 0; i < 16; i++) begin
        host.submit(make_write(line_addr(300 + 20 * round + i, i), 0, BURST_INCR, 40 + i));
        if (i % 3 == 0) host.submit(make_read(line_addr(1 + i % 6, i), 0, BURST_INCR, 60 + i));
      end
      env.wait_host_idle();
      ownership_check($sformatf("round %0d, after the refilling fills", round));
      for (int i = 0; i < 16; i++) read_now(line_addr(300 + 20 * round + i, 0), 15, BURST_INCR, 5);
      for (int i = 0; i < 16; i++) host.submit(make_write(line_addr(300 + 20 * round + i, 1), 0, BURST_INCR, 6));
      env.wait_host_idle();
      if (round == 1) begin
        busy_knobs();
        random_traffic(200, 300, 32, 50, 7);
        quiet_knobs();
      end
    end
    ownership_check("end of test");
  endtask

  // hot write latency with writes queued

  // Groups of writes to hot lines, back to back, each group after the port has drained. The added latency of every
  // write from acceptance to B is printed against the hot-hit target. Single-beat and burst groups are kept
  // apart, and the first memory W beat of every single-beat write is timed from its acceptance.
  task automatic write_queue_latency();
    longint worst[2] = '{0, 0};
    longint sum[2] = '{0, 0};
    int unsigned samples[2] = '{0, 0};
    longint first_w[$];
    longint w_worst = 0;
    longint w_sum = 0;
    int unsigned w_samples = 0;
    int unsigned reported = 0;
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    materialize(1, 8);
    for (int i = 0; i < 32; i++) read_now(line_addr(1 + i % 8, i));
    for (int group = 0; group < 64 && !stop_requested; group++) begin
      int unsigned size = 2 + group % 7;
      bit bursts = group % 3 == 2;
      host_txn txns[$];
      first_w.delete();
      fork
        begin
          bit in_burst = 0;
          while (first_w.size() < size && !stop_requested) begin
            @(posedge env.host_vif.clk);
            if (mem.vif.wvalid && mem.vif.wready) begin
              if (!in_burst) first_w.push_back(cycle);
              in_burst = !mem.vif.wlast;
            end
          end
        end
      join_none
      // distinct lines, so no write waits on another
      for (int i = 0; i < size; i++) begin
        host_txn txn = make_write(line_addr(1 + i, 4 * $urandom_range(14, 0)), bursts ? $urandom_range(3, 1) : 0,
                                  BURST_INCR, i);
        host.submit(txn);
        txns.push_back(txn);
      end
      env.wait_host_idle();
      env.wait_cycles(group % 4 + 4);
      disable fork;
      foreach (txns[i]) begin
        longint added = txns[i].done_cycle - txns[i].accept_cycle - DRAM_LATENCY;
        if (added > worst[bursts]) worst[bursts] = added;
        sum[bursts] += added;
        samples[bursts]++;
        if ((added > 6 + txns[i].len + 1 || (!bursts && added > 7)) && reported++ < 10)
          tb_note($sformatf("group %0d write %0d of %0d (len %0d): accepted %0d, B %0d, %0d cycles added", group, i,
                            size, txns[i].len, txns[i].accept_cycle, txns[i].done_cycle, added));
        if (!bursts && i < first_w.size()) begin
          longint delay = first_w[i] - txns[i].accept_cycle;
          if (delay > w_worst) w_worst = delay;
          w_sum += delay;
          w_samples++;
        end
      end
    end
    if (samples[0] == 0 || samples[1] == 0 || w_samples == 0) tb_error("no latency samples");
    else begin
      print_figure("hot write hit added latency, queued, worst", real'(worst[0]), 6.0, 1, "cycles");
      print_figure("hot write hit added latency, queued, mean", real'(sum[0]) / samples[0], 6.0, 1, "cycles");
      $display("MEASURE %-44s %8.2f cycles (reported only)", "hot write burst added latency, queued, worst",
               real'(worst[1]));
      $display("MEASURE %-44s %8.2f cycles (reported only)", "queued write, acceptance to memory W, worst",
               real'(w_worst));
      $display("MEASURE %-44s %8.2f cycles (reported only)", "queued write, acceptance to memory W, mean",
               real'(w_sum) / w_samples);
    end
    ownership_check("end of test");
  endtask

  // demotion and policy

  localparam bit [27:0] WATERMARK_MAX = 28'hfff_ffff;

  longint unsigned demote_pages[$];
  int demote_kind[longint unsigned];
  bit refused_pages[longint unsigned];

  // pages written through the host port hold the demotion candidates, with the epoch counter stopped so every
  // count stays where the writes left it
  task automatic demote_start(int unsigned host_pages, int unsigned frames, int unsigned extents = 24);
    layout.place(host_pages, frames, extents);
    layout.epoch_len = 0;
    layout.demote_threshold = 63;
    layout.promote_threshold = 63;
    layout.frame_low_wm = 0;
    layout.frame_high_wm = 0;
    layout.ext_low_wm = 0;
    env.strict_tier = 0;
    env.start();
    demote_pages.delete();
    demote_kind.delete();
    refused_pages.delete();
  endtask

  task automatic write_corpus_page(longint unsigned page, int kind, int unsigned seed);
    void'(cold_pack_corpus(kind, seed));
    env.write_image(page, page % 16);
    demote_pages.push_back(page);
    demote_kind[page] = kind;
  endtask

  // every corpus class, a few pages each
  task automatic write_corpora(longint unsigned page_low, int unsigned per_kind, int unsigned seed);
    longint unsigned page = page_low;
    for (int n = 0; n < per_kind; n++)
      for (int kind = CORPUS_ZERO; kind <= CORPUS_RANDOM; kind++) write_corpus_page(page++, kind, seed + 16 * n + kind);
  endtask

  // Free frames stay below both watermarks, so the scanner demotes every page at or below the threshold.
  task automatic demotion_on(int unsigned threshold = 63);
    apb.write(REG_THRESH, {18'd0, 6'(threshold), 2'd0, 6'(layout.promote_threshold)});
    apb.write(REG_FRAME_HIGH_WM, WATERMARK_MAX);
    apb.write(REG_FRAME_LOW_WM, WATERMARK_MAX);
  endtask

  task automatic demotion_off();
    apb.write(REG_FRAME_LOW_WM, 0);
    apb.write(REG_FRAME_HIGH_WM, 0);
  endtask

  // Waits for the first demotion, then until the counter has stopped moving for a while, and returns how far it
  // moved. The scanner may take a whole pass over the metadata before its first offer.
  task automatic demotion_settle(longint unsigned count_base, output longint unsigned moved,
                                 input int unsigned limit = 400000, input int unsigned first_limit = 60000);
    longint unsigned value;
    longint unsigned last;
    int unsigned quiet = 0;
    int unsigned waited = 0;
    read_stat(STAT_DEMOTE, last);
    while (last == count_base && waited < first_limit && !stop_requested) begin
      env.wait_cycles(1000);
      waited += 1000;
      read_stat(STAT_DEMOTE, last);
    end
    for (waited = 0; waited < limit && quiet < 6 && !stop_requested; waited += 1000) begin
      env.wait_cycles(1000);
      read_stat(STAT_DEMOTE, value);
      quiet = value == last ? quiet + 1 : 0;
      last = value;
    end
    moved = last - count_base;
    if (quiet < 6) tb_error($sformatf("demotions still running after %0d cycles", limit));
  endtask

  task automatic read_every_line(longint unsigned pages[$], int unsigned window = 48);
    foreach (pages[i])
      for (int line = 0; line < 64; line += 16) begin
        while (host.pending >= window && !stop_requested) @(posedge env.host_vif.clk);
        host.submit(make_read(line_addr(pages[i], line), 15, BURST_INCR, i % 8));
      end
    env.wait_host_idle();
  endtask

  // The expected tier comes from the model's image of the page as it is now, packed with liblz4, so it holds after
  // pages have been written as well.
  function automatic void page_outlook(longint unsigned page, output bit all_zero, output int stored, output int cls);
    all_zero = 1;
    for (int line = 0; line < 64; line++) begin
      line_t data;
      void'(bm_read_line(64 * (64 * page + line), data));
      if (data != '0) all_zero = 0;
      cold_set_line(line, data);
    end
    cls = cold_pack_image();
    stored = cold_stored_bytes();
  endfunction

  // tiers after FLUSH: all-zero pages are zero pages, pages whose four blocks liblz4 stores raw stay hot and are
  // marked incompressible, and a page that liblz4 fits in 2 KB must have gone cold
  task automatic expect_demoted_tiers(string what);
    foreach (demote_pages[i]) begin
      longint unsigned page = demote_pages[i];
      bit [127:0] entry = dram_entry(page);
      bit all_zero;
      int stored;
      int cls;
      page_outlook(page, all_zero, stored, cls);
      if (all_zero && entry[1:0] != 0)
        tb_error($sformatf("%s: all-zero page %0d is in tier %0d, not a zero page", what, page, entry[1:0]));
      if (stored == 4096 && (entry[1:0] != 1 || entry[3:2] != 1))
        tb_error($sformatf("%s: page %0d that liblz4 stores raw has tier %0d and MIG %0d, expected hot and incompressible",
                           what, page, entry[1:0], entry[3:2]));
      if (!all_zero && cls >= 0 && cls <= 3 && entry[1:0] != 2)
        tb_error($sformatf("%s: page %0d of corpus %0d (%0d bytes with liblz4) is in tier %0d, not cold", what, page,
                           demote_kind[page], stored, entry[1:0]));
    end
  endtask

  function automatic int unsigned count_tier(int unsigned tier);
    int unsigned count = 0;
    foreach (demote_pages[i]) if (entry_tier(demote_pages[i]) == tier) count++;
    return count;
  endfunction

  // Refusals that the free frames allow, taking the pages in order from the DRAM image after FLUSH. A fill is
  // refused at or below the reserve and a promotion only when no frame is free.
  task automatic predict_refusals(output int unsigned refusals);
    bit [31:0] free;
    apb.read(REG_FREE_COUNT, free);
    refusals = 0;
    foreach (demote_pages[i]) begin
      int unsigned tier = entry_tier(demote_pages[i]);
      if (tier == TIER_ZERO && free > layout.frame_reserve) free--;
      else if (tier == TIER_COLD && free > 0) free--;
      else if (tier != TIER_HOT) refusals++;
    end
  endtask

  // A refused write must be answered with SLVERR, raise ALLOC_FAIL and leave its own record, and the model keeps
  // the page as it was.
  task automatic check_refusal(host_txn txn, string what);
    int unsigned tier = bm_page_tier(txn.addr >> 12);
    refused_pages[txn.addr >> 12] = 1;
    if (!txn.alloc_fail) tb_error($sformatf("%s: %s refused without an allocation failure in the model", what,
                                            txn.describe()));
    expect_record(1, CAUSE_ALLOC, txn.id, {txn.addr[37:6], 6'd0}, {what, ", refused write"});
    irq_status_expect(5'(1 << IRQ_ALLOC_FAIL), 5'(1 << IRQ_ALLOC_FAIL), {what, ", refused write"});
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL);
    if (tier == TIER_HOT) tb_error($sformatf("%s: the model made page %0d hot on a refused write", what,
                                             txn.addr >> 12));
  endtask

  // One write to a line of every page, then every line read back. The responses follow the model. When the free
  // frames cannot serve every page, the writes go one at a time, so the refused ones are exactly those that the
  // model predicts in acceptance order.
  task automatic write_back_hot(string what);
    host_txn txns[$];
    int unsigned predicted;
    int unsigned refused = 0;
    longint unsigned stat_before;
    longint unsigned stat_after;
    bit serial;
    predict_refusals(predicted);
    serial = predicted > 0;
    read_stat(STAT_ALLOC_REFUSED, stat_before);
    refused_pages.delete();
    foreach (demote_pages[i]) begin
      host_txn txn = make_write(line_addr(demote_pages[i], $urandom_range(63, 0)), 0, BURST_INCR, i % 8, 1);
      while (host.pending >= (serial ? 1 : 16) && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(txn);
      txns.push_back(txn);
      if (serial) begin
        wait_txn(txn);
        if (txn.resp_seen.size() > 0 && txn.resp_seen[0] == RESP_SLVERR) begin
          env.wait_cycles(8);
          check_refusal(txn, what);
        end
      end
    end
    env.wait_host_idle();
    foreach (txns[i]) begin
      check_txn_resp(txns[i], txns[i].alloc_fail ? RESP_SLVERR : RESP_OKAY, what);
      if (txns[i].resp_seen.size() > 0 && txns[i].resp_seen[0] == RESP_SLVERR) refused++;
    end
    read_stat(STAT_ALLOC_REFUSED, stat_after);
    if (serial)
      tb_note($sformatf("%s: %0d of %0d writes refused, %0d allowed by the free frames", what, refused, txns.size(),
                        predicted));
    if (refused != predicted)
      tb_error($sformatf("%s: %0d writes refused where the free frames allow exactly %0d", what, refused, predicted));
    if (stat_after - stat_before < refused)
      tb_error($sformatf("%s: allocation refusals counter moved by %0d for %0d refused writes", what,
                         stat_after - stat_before, refused));
    read_every_line(demote_pages);
  endtask

  // written pages are hot and unmarked, and pages whose write was refused keep their tier
  task automatic expect_all_hot(string what);
    foreach (demote_pages[i]) begin
      longint unsigned page = demote_pages[i];
      bit [127:0] entry = dram_entry(page);
      if (refused_pages.exists(page)) begin
        if (entry[1:0] == TIER_HOT)
          tb_error($sformatf("%s: page %0d is hot after its write was refused", what, page));
      end else if (entry[1:0] != 1 || entry[3:2] != 0)
        tb_error($sformatf("%s: page %0d has tier %0d and MIG %0d after a write, expected hot", what, page,
                           entry[1:0], entry[3:2]));
    end
  endtask

  // demote, read, FLUSH and check, write back to hot, FLUSH and check
  task automatic demote_cycle(string what, bit expect_tiers = 1, bit flush_first = 1);
    longint unsigned count_base;
    longint unsigned moved;
    if (flush_first) ownership_check({what, ", before demotion"});
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    tb_note($sformatf("%s: %0d demotions committed", what, moved));
    if (moved == 0) tb_error($sformatf("%s: no demotion was committed", what));
    read_every_line(demote_pages);
    ownership_check({what, ", demoted"});
    if (expect_tiers) expect_demoted_tiers(what);
    tb_note($sformatf("%s: %0d zero, %0d hot and %0d cold pages", what, count_tier(0), count_tier(1), count_tier(2)));
    write_back_hot({what, ", written back"});
    ownership_check({what, ", written back"});
    expect_all_hot(what);
  endtask

  task automatic demote_corpus();
    demote_start(1024, 96, 24);
    write_corpora(100, 3, 300);
    demote_cycle("first pass, entries dirty in the cache", 1, 0);
    demote_cycle("second pass");
  endtask

  // A frame read that the memory port carries while no host request is outstanding belongs to a demotion.
  task automatic wait_demotion_read(output bit seen, output longint unsigned frame_addr,
                                    input int unsigned limit = 60000);
    longint unsigned low = longint'(layout.pool_base[0]) * 512;
    longint unsigned high = low + longint'(layout.pool_count[0]) * 4096;
    seen = 0;
    frame_addr = 0;
    for (int unsigned waited = 0; waited < limit && !seen && !stop_requested; waited++) begin
      @(posedge env.host_vif.clk);
      seen = mem.vif.arvalid && mem.vif.arready && host.pending == 0 && longint'(mem.vif.araddr) >= low &&
             longint'(mem.vif.araddr) < high;
      if (seen) frame_addr = longint'(mem.vif.araddr) & ~64'hfff;
    end
  endtask

  // Host writes land at random delays while pages are being demoted. A last round then writes every page once the
  // scanner has started a demotion's frame read with the host idle, long before its extent B, so at least that
  // demotion must be abandoned whatever the random delays did.
  task automatic demote_write_mid();
    longint unsigned count_base;
    longint unsigned moved;
    longint unsigned aborted;
    longint unsigned aborted_end;
    longint unsigned frame_addr;
    longint unsigned order[$];
    bit seen;
    demote_start(1024, 96, 24);
    write_corpora(100, 4, 400);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    read_stat(STAT_DEMOTE_ABORT, aborted);
    busy_knobs();
    demotion_on();
    for (int i = 0; i < 600 && !stop_requested; i++) begin
      longint unsigned page = demote_pages[$urandom_range(demote_pages.size() - 1, 0)];
      while (host.pending >= 8 && !stop_requested) @(posedge env.host_vif.clk);
      if (percent_roll() < 70)
        host.submit(make_write(line_addr(page, $urandom_range(63, 0)), $urandom_range(1, 0), BURST_INCR,
                               $urandom_range(7, 0), 1));
      else host.submit(make_read(line_addr(page, $urandom_range(48, 0)), 15, BURST_INCR, $urandom_range(7, 0)));
      env.wait_cycles($urandom_range(120, 0));
    end
    env.wait_host_idle();

    // placed round
    foreach (demote_pages[i]) begin
      while (host.pending >= 8 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(make_write(line_addr(demote_pages[i], $urandom_range(63, 0)), 0, BURST_INCR, i % 8, 1));
    end
    env.wait_host_idle();
    wait_demotion_read(seen, frame_addr);
    if (!seen) tb_error("no demotion read a frame after every page was written");

    // the scanner offers a page only once its entry is clean in DRAM, so the entry names the page of the frame
    foreach (demote_pages[i])
      if (entry_tier(demote_pages[i]) == TIER_HOT && longint'(dram_entry(demote_pages[i]) >> 8 & 128'h7ff_ffff) * 512 ==
          frame_addr)
        order.push_front(demote_pages[i]);
      else order.push_back(demote_pages[i]);
    foreach (order[i]) begin
      while (host.pending >= 8 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(make_write(line_addr(order[i], $urandom_range(63, 0)), 0, BURST_INCR, i % 8, 1));
    end
    env.wait_host_idle();

    demotion_settle(count_base, moved);
    demotion_off();
    read_stat(STAT_DEMOTE_ABORT, aborted_end);
    tb_note($sformatf("%0d demotions committed, %0d abandoned by a write", moved, aborted_end - aborted));
    if (aborted_end == aborted) tb_error("no demotion was abandoned by a write");
    quiet_knobs();
    read_every_line(demote_pages);
    ownership_check("after writes during demotion");
    write_back_hot("written back");
    ownership_check("written back");
  endtask

  // Pages 512 apart share a metadata set, so traffic to them evicts entries while their demotions hold pins.
  task automatic demote_evict_pressure();
    longint unsigned count_base;
    longint unsigned moved;
    demote_start(8192, 64, 24);
    for (int k = 0; k < 16; k++) write_corpus_page(7 + 512 * k, k % 5 + 1, 500 + k);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    busy_knobs();
    for (int i = 0; i < 800 && !stop_requested; i++) begin
      longint unsigned page = 7 + 512 * $urandom_range(15, 0);
      while (host.pending >= 24 && !stop_requested) @(posedge env.host_vif.clk);
      if (percent_roll() < 30) host.submit(make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR,
                                                      $urandom_range(15, 0), 1));
      else host.submit(make_read(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, $urandom_range(15, 0)));
      if (i % 50 == 0) env.wait_cycles(300);
    end
    env.wait_host_idle();
    quiet_knobs();
    demotion_settle(count_base, moved);
    demotion_off();
    tb_note($sformatf("%0d demotions committed in one metadata set", moved));
    if (moved == 0) tb_error("no demotion was committed in one metadata set");
    read_every_line(demote_pages);
    ownership_check("one metadata set");
    write_back_hot("one metadata set, written back");
    ownership_check("one metadata set, written back");
  endtask

  // One 3 KB extent and two of every other class, so most demotions find no room. With EXT_LOW_WM at 1 no demotion
  // starts at all, and at 0 they run until the pools are dry and the rest must stay hot without a hang.
  task automatic demote_ext_full();
    longint unsigned count_base;
    longint unsigned moved;
    bit [31:0] pool[4];
    layout.place(1024, 64, 24);
    for (int c = 1; c < POOLS; c++) layout.pool_count[c] = c == 5 ? 1 : 2;
    layout.epoch_len = 0;
    layout.demote_threshold = 63;
    layout.promote_threshold = 63;
    layout.ext_low_wm = 1;
    env.strict_tier = 0;
    env.start();
    demote_pages.delete();
    demote_kind.delete();
    refused_pages.delete();
    write_corpora(100, 4, 600);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    env.wait_cycles(20000);
    demotion_settle(count_base, moved);
    if (moved != 0) tb_error($sformatf("%0d demotions with one 3 KB extent free and EXT_LOW_WM 1", moved));
    apb.write(REG_EXT_LOW_WM, 0);
    demotion_settle(count_base, moved);
    demotion_off();
    tb_note($sformatf("%0d demotions with 11 extents in all", moved));
    if (moved == 0) tb_error("no demotion with EXT_LOW_WM 0");
    for (int c = 1; c < POOLS; c++) read_pool(c, pool);
    read_every_line(demote_pages);
    ownership_check("compressed tier full");
    write_back_hot("compressed tier full, written back");
    ownership_check("compressed tier full, written back");
  endtask

  // random pages stay hot and are marked incompressible, and a write clears the mark
  task automatic demote_incompressible();
    longint unsigned count_base;
    longint unsigned moved;
    demote_start(1024, 64, 24);
    for (int i = 0; i < 12; i++) write_corpus_page(40 + i, CORPUS_RANDOM, 700 + i);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    if (moved != 0) tb_error($sformatf("%0d random pages were demoted", moved));
    ownership_check("random pages");
    expect_demoted_tiers("random pages");
    write_back_hot("random pages, written");
    ownership_check("random pages, written");
    expect_all_hot("random pages");
  endtask

  // all-zero pages become zero pages and give their frames back
  task automatic demote_zero_pages();
    longint unsigned count_base;
    longint unsigned moved;
    bit [31:0] free_before;
    bit [31:0] free_after;
    demote_start(1024, 64, 24);
    for (int i = 0; i < 12; i++) write_corpus_page(40 + i, CORPUS_ZERO, 800 + i);
    write_corpus_page(60, CORPUS_TEXT, 800);
    apb.read(REG_FREE_COUNT, free_before);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    ownership_check("zero pages");
    expect_demoted_tiers("zero pages");
    apb.read(REG_FREE_COUNT, free_after);
    if (free_after != free_before + 13)
      tb_error($sformatf("free frames %0d after demoting 12 zero pages and a text page, expected %0d", free_after,
                         free_before + 13));
    for (int i = 0; i < 12; i++) read_now(line_addr(40 + i, 0), 63);
    write_back_hot("zero pages, written");
    ownership_check("zero pages, written");
  endtask

  // a hot tier of 16 frames with a reserve of 2, and zero-page fills that need the frames demotion freed
  task automatic demote_small_hot();
    longint unsigned count_base;
    longint unsigned moved;
    host_txn txns[$];
    layout.frame_reserve = 2;
    demote_start(1024, 16, 24);
    for (int i = 0; i < 12; i++) write_corpus_page(30 + i, i % 4 + 1, 900 + i);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);

    // the model learns the new tiers from DRAM, so it knows which fills get a frame
    ownership_check("16 frames, demoted");
    for (int i = 0; i < 8; i++) begin
      txns.push_back(make_write(line_addr(200 + i, i), 0, BURST_INCR, i));
      host.submit(txns[i]);
      env.wait_host_idle();
    end
    demotion_settle(count_base, moved);
    demotion_off();
    tb_note($sformatf("16 frames: %0d demotions", moved));
    read_every_line(demote_pages);
    for (int i = 0; i < 8; i++) read_now(line_addr(200 + i, 0), 15);
    ownership_check("16 frames");
    write_back_hot("16 frames, written back");
    ownership_check("16 frames, written back");
  endtask

  // host space and DRAM of 1 MB, 256 pages each
  task automatic demote_one_mb();
    demote_start(256, 16, 8);
    if (layout.dram_pages != 256) tb_error($sformatf("testbench: layout needs %0d DRAM pages", layout.dram_pages));
    write_corpora(200, 2, 1000);
    demote_cycle("1 MB");
  endtask

  // Watermarks and thresholds at both ends of their range: nothing is demoted with the low watermark at 0, with
  // EXT_LOW_WM at its maximum or with a threshold of 0 while every count is 1, and everything at the maximum demotes.
  task automatic demote_limits();
    longint unsigned count_base;
    longint unsigned moved;
    demote_start(1024, 64, 24);
    write_corpora(100, 2, 1100);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd63});
    apb.write(REG_FRAME_HIGH_WM, WATERMARK_MAX);
    env.wait_cycles(20000);
    demotion_settle(count_base, moved);
    if (moved != 0) tb_error($sformatf("%0d demotions with FRAME_LOW_WM 0", moved));
    apb.write(REG_EXT_LOW_WM, WATERMARK_MAX);
    apb.write(REG_FRAME_LOW_WM, WATERMARK_MAX);
    env.wait_cycles(20000);
    demotion_settle(count_base, moved);
    if (moved != 0) tb_error($sformatf("%0d demotions with EXT_LOW_WM at its maximum", moved));
    apb.write(REG_EXT_LOW_WM, 0);
    apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd63});
    env.wait_cycles(20000);
    demotion_settle(count_base, moved);
    if (moved != 0) tb_error($sformatf("%0d demotions with a threshold of 0 and every count at 1", moved));
    ownership_check("limits, nothing demoted");
    demote_cycle("limits at their maximum");
  endtask

  // A cap of zero starts no policy migration. A small cap slows demotions, and an unlimited one does not.
  task automatic demote_cap(bit small_only = 0);
    longint unsigned beats_base;
    longint unsigned beats_end;
    longint unsigned count_base;
    longint unsigned moved;
    longint start_cycle;
    longint slow_cycles;
    demote_start(1024, 96, 24);
    write_corpora(100, 2, 1200);
    apb.write(REG_CAP, 0);
    apb.write(REG_CAP_INTERVAL, 16);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    env.wait_cycles(20000);
    demotion_settle(count_base, moved);
    if (moved != 0) tb_error($sformatf("%0d demotions with the cap at zero", moved));
    for (int i = 0; i < 8; i++) read_now(line_addr(demote_pages[i], 0), 63);
    read_stat(20, beats_base);
    apb.write(REG_CAP, 4);
    apb.write(REG_CAP_INTERVAL, 64);
    start_cycle = cycle;
    demotion_settle(count_base, moved, 1200000);
    slow_cycles = cycle - start_cycle;
    read_stat(20, beats_end);
    demotion_off();
    tb_note($sformatf("cap of 4 beats per 64 cycles: %0d demotions in %0d cycles, %0d migration beats", moved,
                      slow_cycles, beats_end - beats_base));
    if (moved == 0) tb_error("no demotion with a small cap");
    // the bucket's bound over the window, with a margin for the register accesses around it
    if (beats_end - beats_base > 128 + 4 * ((slow_cycles + 200) / 64 + 1))
      tb_error($sformatf("%0d migration beats in %0d cycles exceed the cap of 4 per 64 cycles",
                         beats_end - beats_base, slow_cycles));
    read_every_line(demote_pages);
    ownership_check("small cap");
    if (small_only) return;
    write_back_hot("small cap, written back");
    ownership_check("small cap, written back");
    apb.write(REG_CAP, 32'h8000_0000);
    demote_cycle("unlimited cap");
  endtask

  // memory port events of one demotion

  localparam int PHASE_FRAME_READ = 0;
  localparam int PHASE_COMPRESS = 1;
  localparam int PHASE_EXTENT_WRITE = 2;
  localparam int PHASE_DRAIN = 3;
  localparam string PHASE_NAMES[4] = '{"frame read", "compression", "extent write", "commit drain"};

  longint phase_cycle[4];
  longint last_extent_b;
  bit phase_watch_on;
  line_t compressed_lines[64];
  int unsigned compressed_beats;
  longint extent_start;
  int unsigned extent_lines;

  function automatic bit in_extent_pools(longint unsigned addr);
    for (int c = 1; c < POOLS; c++)
      if (addr >= longint'(layout.pool_base[c]) * 512 &&
          addr < (longint'(layout.pool_base[c]) + longint'(layout.pool_count[c]) * POOL_UNITS[c]) * 512)
        return 1;
    return 0;
  endfunction

  // Records the first read of the frame, its 64th read beat, the first extent write and the B that leaves no extent
  // write outstanding. Runs while phase_watch_on is set.
  // The frame data returned to the compressor is kept, so that the blocks it writes can be decoded against what it
  // read.
  task automatic phase_watch(longint unsigned frame_addr);
    int unsigned frame_line[int unsigned];
    bit extent_ids[int unsigned];
    foreach (phase_cycle[i]) phase_cycle[i] = -1;
    last_extent_b = -1;
    compressed_beats = 0;
    extent_start = -1;
    extent_lines = 0;
    while (phase_watch_on && !stop_requested) begin
      @(posedge env.host_vif.clk);
      if (mem.vif.bvalid && mem.vif.bready && extent_ids.exists(int'(mem.vif.bid))) begin
        extent_ids.delete(int'(mem.vif.bid));
        last_extent_b = cycle;
        if (extent_ids.size() == 0 && phase_cycle[PHASE_DRAIN] < 0) phase_cycle[PHASE_DRAIN] = cycle;
      end
      if (mem.vif.rvalid && mem.vif.rready && frame_line.exists(int'(mem.vif.rid))) begin
        int unsigned id = int'(mem.vif.rid);
        compressed_lines[frame_line[id]%64] = mem.vif.rdata;
        frame_line[id]++;
        if (++compressed_beats == 64) phase_cycle[PHASE_COMPRESS] = cycle;
        if (mem.vif.rlast) frame_line.delete(id);
      end
      if (mem.vif.arvalid && mem.vif.arready && longint'(mem.vif.araddr) >= frame_addr &&
          longint'(mem.vif.araddr) < frame_addr + 4096) begin
        frame_line[int'(mem.vif.arid)] = int'((longint'(mem.vif.araddr) - frame_addr) / 64);
        if (phase_cycle[PHASE_FRAME_READ] < 0) phase_cycle[PHASE_FRAME_READ] = cycle;
      end
      if (mem.vif.awvalid && mem.vif.awready && in_extent_pools(longint'(mem.vif.awaddr))) begin
        extent_ids[int'(mem.vif.awid)] = 1;
        if (extent_start < 0) extent_start = longint'(mem.vif.awaddr);
        extent_lines += int'(mem.vif.awlen) + 1;
        if (phase_cycle[PHASE_EXTENT_WRITE] < 0) phase_cycle[PHASE_EXTENT_WRITE] = cycle;
      end
    end
  endtask

  // every block of the extent written, decoded by liblz4 against the frame lines that the compressor read
  task automatic check_written_blocks(string what);
    if (extent_start < 0) return;
    if (compressed_beats != 64) begin
      tb_error($sformatf("%s: %0d frame beats read before the extent write", what, compressed_beats));
      return;
    end
    foreach (compressed_lines[line]) cold_set_line(line, compressed_lines[line]);
    if (cold_check_written(extent_start, 64 * extent_lines) != 0)
      tb_error($sformatf("%s: the blocks written at %h do not decode to the frame that was read", what,
                         extent_start));
  endtask

  // the B of the extent writes seen so far, as the DRAM model has scheduled them
  function automatic longint extent_b_due();
    longint due = -1;
    foreach (mem.writes[i])
      if (in_extent_pools(longint'(mem.writes[i].addr)) && mem.writes[i].ready_cycle > due)
        due = mem.writes[i].ready_cycle;
    return due;
  endfunction

  // One page at a time is demoted, because only the newest page has a count at the threshold of 1, and a write is
  // placed in a chosen phase of its demotion. A write accepted before the last extent B must abandon the demotion.
  // A later one may instead find the page committed cold and promote it. Either way the page ends hot.
  // For the commit drain the DRAM model holds extent writes 300 cycles, and the write is timed against their B.
  task automatic demote_write_phase();
    int phases[$] = '{PHASE_FRAME_READ, PHASE_FRAME_READ, PHASE_COMPRESS, PHASE_COMPRESS, PHASE_EXTENT_WRITE,
                      PHASE_EXTENT_WRITE, PHASE_DRAIN, PHASE_DRAIN, PHASE_DRAIN, PHASE_DRAIN, PHASE_DRAIN,
                      PHASE_DRAIN};
    int delays[$] = '{0, 24, 0, 60, 0, 12, -12, -5, -2, 0, 2, 6};
    int unsigned abandoned_rounds = 0;
    demote_start(256, 32, 24);
    foreach (phases[k]) begin
      longint unsigned page = 20 + k;
      string what = phases[k] == PHASE_DRAIN ?
          $sformatf("write accepted %0d cycles from the last extent B", delays[k]) :
          $sformatf("write %0d cycles into the %s", delays[k], PHASE_NAMES[phases[k]]);
      longint unsigned counts_start[3];
      longint unsigned counts_end[3];
      longint unsigned frame_addr;
      longint unsigned settled;
      bit must_abandon;
      host_txn txn;

      write_corpus_page(page, k % 2 ? CORPUS_POINTER : CORPUS_TEXT, 1500 + k);
      ownership_check({what, ", before demotion"});
      frame_addr = longint'(dram_entry(page) >> 8 & 128'h7ff_ffff) * 512;
      read_stat(STAT_PROMOTE, counts_start[0]);
      read_stat(STAT_DEMOTE, counts_start[1]);
      read_stat(STAT_DEMOTE_ABORT, counts_start[2]);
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

      // the write is accepted about three cycles after it is submitted
      if (phases[k] == PHASE_DRAIN) begin
        longint due;
        env.wait_cycles(120);
        due = extent_b_due();
        while (cycle < due + delays[k] - 3 && !stop_requested) @(posedge env.host_vif.clk);
      end else env.wait_cycles(delays[k]);

      // the threshold drops at once, so the written page is not offered a second time
      txn = make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, k % 8, 1);
      host.submit(txn);
      apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'(layout.promote_threshold)});
      demotion_off();
      wait_txn(txn);
      check_txn_resp(txn, RESP_OKAY, what);
      for (int waited = 0; waited < 40000 && !stop_requested; waited += 500) begin
        read_stat(STAT_DEMOTE, counts_end[1]);
        read_stat(STAT_DEMOTE_ABORT, counts_end[2]);
        if (counts_end[1] + counts_end[2] - counts_start[1] - counts_start[2] != 0) break;
        env.wait_cycles(500);
      end
      env.wait_cycles(2000);
      phase_watch_on = 0;
      mem.slow.delete();
      read_stat(STAT_PROMOTE, counts_end[0]);
      read_stat(STAT_DEMOTE, counts_end[1]);
      read_stat(STAT_DEMOTE_ABORT, counts_end[2]);
      settled = counts_end[1] - counts_start[1];
      must_abandon = last_extent_b < 0 || txn.accept_cycle < last_extent_b;
      tb_note($sformatf("%s: phase at %0d, write accepted at %0d, last extent B at %0d, %0d committed, %0d abandoned",
                        what, phase_cycle[phases[k]], txn.accept_cycle, last_extent_b, settled,
                        counts_end[2] - counts_start[2]));
      if (settled + counts_end[2] - counts_start[2] != 1)
        tb_error($sformatf("%s: %0d demotions committed and %0d abandoned, expected one in all", what, settled,
                           counts_end[2] - counts_start[2]));
      if (must_abandon && settled != 0)
        tb_error($sformatf("%s: demotion committed although the write was accepted before its last extent B", what));
      if (counts_end[0] - counts_start[0] != settled)
        tb_error($sformatf("%s: %0d promotions after %0d committed demotions", what, counts_end[0] - counts_start[0],
                           settled));
      if (counts_end[2] != counts_start[2]) abandoned_rounds++;
      check_written_blocks(what);
      read_every_line('{page});
      ownership_check(what);
      if (entry_tier(page) != TIER_HOT || dram_entry(page) >> 2 & 128'h3)
        tb_error($sformatf("%s: page %0d has tier %0d and MIG %0d, expected hot", what, page, entry_tier(page),
                           dram_entry(page) >> 2 & 128'h3));
      apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'(layout.promote_threshold)});
    end
    tb_note($sformatf("%0d of %0d demotions abandoned by the write", abandoned_rounds, phases.size()));
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // With both watermarks four frames above the free count, demotions start and stop once four more frames are
  // free, apart from those already in flight. The threshold then admits counts at or below it and no others.
  task automatic demote_watermarks();
    longint unsigned count_base;
    longint unsigned moved;
    bit [31:0] free_before;
    bit [31:0] free_after;
    longint unsigned groups[3][$];
    demote_start(1024, 64, 24);
    for (int i = 0; i < 24; i++) write_corpus_page(40 + i, i % 3 + 1, 1700 + i);
    ownership_check("before demotion");
    apb.read(REG_FREE_COUNT, free_before);
    read_stat(STAT_DEMOTE, count_base);
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'(layout.promote_threshold)});
    apb.write(REG_FRAME_HIGH_WM, free_before + 4);
    apb.write(REG_FRAME_LOW_WM, free_before + 4);
    demotion_settle(count_base, moved);
    demotion_off();
    ownership_check("high watermark");
    apb.read(REG_FREE_COUNT, free_after);
    tb_note($sformatf("watermarks at %0d free frames: %0d demotions, free frames %0d then %0d", free_before + 4, moved,
                      free_before, free_after));
    if (free_after != free_before + moved)
      tb_error($sformatf("free frames %0d after %0d demotions from %0d", free_after, moved, free_before));
    if (moved < 4 || moved > 12)
      tb_error($sformatf("%0d demotions with the watermarks 4 frames above the free count, expected 4 to 12", moved));

    // counts of 1, 2 and 3 on the pages still hot, against a threshold of 2
    foreach (demote_pages[i])
      if (entry_tier(demote_pages[i]) == TIER_HOT) begin
        int group = groups[0].size() <= groups[1].size() && groups[0].size() <= groups[2].size() ? 0 :
                    groups[1].size() <= groups[2].size() ? 1 : 2;
        groups[group].push_back(demote_pages[i]);
        for (int n = 0; n < group; n++) write_now(line_addr(demote_pages[i], 5 + n), 0, BURST_INCR, n);
      end
    ownership_check("counts of 1 to 3");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on(2);
    demotion_settle(count_base, moved);
    demotion_off();
    ownership_check("threshold 2");
    foreach (groups[g])
      foreach (groups[g][i])
        if ((entry_tier(groups[g][i]) == TIER_HOT) != (g == 2))
          tb_error($sformatf("page %0d with count %0d is in tier %0d under a threshold of 2", groups[g][i], g + 1,
                             entry_tier(groups[g][i])));
    if (moved != groups[0].size() + groups[1].size())
      tb_error($sformatf("%0d demotions under a threshold of 2, expected %0d", moved,
                         groups[0].size() + groups[1].size()));
    read_every_line(demote_pages);
    write_back_hot("watermarks, written back");
    ownership_check("watermarks, written back");
    expect_all_hot("watermarks");
  endtask

  // Compressor input rate over back-to-back blocks, seen as its frame reads. With the ping-pong buffer the reads
  // of blocks 0 and 1 go out together, and each later read goes out as a block finishes, so the gap between the
  // reads of blocks 2 and 3 is the time of one block.
  longint enc_block_read[longint unsigned];

  task automatic enc_read_watch(longint unsigned pool_low, longint unsigned pool_high);
    enc_block_read.delete();
    while (!stop_requested) begin
      @(posedge env.host_vif.clk);
      if (mem.vif.arvalid && mem.vif.arready && longint'(mem.vif.araddr) >= pool_low &&
          longint'(mem.vif.araddr) < pool_high) begin
        longint unsigned key = (longint'(mem.vif.araddr) - pool_low) / 1024;
        if (!enc_block_read.exists(key)) enc_block_read[key] = cycle;
      end
    end
  endtask

  task automatic demote_enc_rate();
    longint unsigned count_base;
    longint unsigned moved;
    longint block_read[4];
    longint first_reads[$];
    longint gaps = 0;
    int unsigned pages = 0;
    real block_rate;
    real page_rate;
    longint unsigned pool_low;
    longint unsigned pool_high;
    demote_start(1024, 64, 24);
    for (int i = 0; i < 18; i++) write_corpus_page(60 + i, i % 3 + 1, 1800 + i);
    ownership_check("before demotion");
    pool_low = longint'(layout.pool_base[0]) * 512;
    pool_high = pool_low + longint'(layout.pool_count[0]) * 4096;
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    fork
      enc_read_watch(pool_low, pool_high);
    join_none
    demotion_settle(count_base, moved);
    demotion_off();
    disable fork;
    for (longint unsigned frame = 0; frame < layout.pool_count[0]; frame++) begin
      bit any = 0;
      for (int block = 0; block < 4; block++) begin
        block_read[block] = enc_block_read.exists(4 * frame + block) ? enc_block_read[4*frame+block] : -1;
        any |= block_read[block] >= 0;
      end
      if (!any) continue;
      if (block_read[0] < 0 || block_read[1] < 0 || block_read[2] < 0 || block_read[3] < 0) begin
        tb_error($sformatf("frame %0d: reads of blocks 0 to 3 at %0d, %0d, %0d and %0d", frame, block_read[0],
                           block_read[1], block_read[2], block_read[3]));
        continue;
      end
      gaps += block_read[3] - block_read[2];
      first_reads.push_back(block_read[0]);
      pages++;
    end
    if (pages != moved) tb_error($sformatf("%0d frames read for %0d demotions", pages, moved));
    if (pages < 2) begin
      tb_error("too few demotions to measure the compressor");
      return;
    end
    first_reads.sort();
    block_rate = 1024.0 * pages / gaps;
    page_rate = 4096.0 * (pages - 1) / (first_reads[$] - first_reads[0]);
    $display("MEASURE compressor input rate per block at the top level %.2f bytes per cycle over %0d pages (target 8)%s",
             block_rate, pages, block_rate >= 7.95 ? "" : " MISS");
    $display("MEASURE compressor input rate from page to page at the top level %.2f bytes per cycle (printed only)",
             page_rate);
    if (block_rate < 7.95) tb_error($sformatf("compressor takes %.1f cycles per 1 KB block", 1.0 * gaps / pages));
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // Cold pages read past the promotion threshold are promoted while free frames are above the higher of the
  // reserve and the low watermark, and stay cold when they are not.
  task automatic policy_promote();
    longint unsigned count_base;
    longint unsigned moved;
    longint unsigned promotions;
    longint unsigned cold[$];
    bit [31:0] free;
    demote_start(1024, 64, 24);
    for (int i = 0; i < 12; i++) write_corpus_page(50 + i, i % 3 + 1, 1300 + i);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    ownership_check("policy, demoted");
    foreach (demote_pages[i]) if (entry_tier(demote_pages[i]) == 2) cold.push_back(demote_pages[i]);
    if (cold.size() < 6) begin
      tb_error($sformatf("only %0d pages went cold", cold.size()));
      return;
    end

    // the reserve above the free frames holds promotions back, then the low watermark does
    apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd4});
    apb.read(REG_FREE_COUNT, free);
    read_stat(STAT_PROMOTE, promotions);
    apb.write(REG_FRAME_RESERVE, free);
    for (int n = 0; n < 8; n++) read_now(line_addr(cold[0], n), 0, BURST_INCR, 1);
    apb.write(REG_FRAME_RESERVE, 0);
    apb.write(REG_FRAME_LOW_WM, free);
    for (int n = 0; n < 8; n++) read_now(line_addr(cold[1], n), 0, BURST_INCR, 1);
    env.wait_cycles(5000);
    read_stat(STAT_PROMOTE, count_base);
    if (count_base != promotions) tb_error($sformatf("%0d promotions with free frames at the reserve or the low watermark",
                                                 count_base - promotions));
    apb.write(REG_FRAME_LOW_WM, 0);

    // above both, the count crossing the threshold promotes
    for (int i = 2; i < 6; i++) for (int n = 0; n < 6; n++) read_now(line_addr(cold[i], 2 * n), 0, BURST_INCR, 2);
    env.wait_cycles(5000);
    read_stat(STAT_PROMOTE, count_base);
    tb_note($sformatf("%0d policy promotions", count_base - promotions));
    ownership_check("policy, promoted");
    for (int i = 2; i < 6; i++)
      if (entry_tier(cold[i]) != 1) tb_error($sformatf("page %0d read 6 times with threshold 4 is in tier %0d", cold[i],
                                                       entry_tier(cold[i])));
    for (int i = 6; i < cold.size(); i++)
      if (entry_tier(cold[i]) != 2) tb_error($sformatf("page %0d, never read, is in tier %0d", cold[i],
                                                       entry_tier(cold[i])));
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // The promotion threshold at both ends. At 0 a single read promotes a cold page. At 63 the 63rd read does and
  // the 62nd does not, because counts saturate at 63.
  task automatic policy_promote_limits();
    longint unsigned pages[$] = '{300, 301, 302, 303, 304, 305};
    longint unsigned promotions;
    longint unsigned count_end;
    layout.place(1024, 64, 48);
    layout.epoch_len = 0;
    layout.promote_threshold = 0;
    layout.demote_threshold = 0;
    layout.frame_low_wm = 0;
    layout.frame_high_wm = 0;
    layout.ext_low_wm = 0;
    env.strict_tier = 0;
    env.start();
    foreach (pages[i])
      if (env.preload_corpus(pages[i], i % 3 + 1, 2200 + i) < 0)
        tb_error($sformatf("testbench: page %0d does not fit 3 KB", pages[i]));
    read_stat(STAT_PROMOTE, promotions);

    read_now(line_addr(300, 7), 0, BURST_INCR, 1);
    read_now(line_addr(301, 40), 3, BURST_WRAP, 2);
    env.wait_cycles(5000);
    ownership_check("threshold 0", 1, 0);
    read_stat(STAT_PROMOTE, count_end);
    if (count_end - promotions != 2) tb_error($sformatf("%0d promotions after one read of each of two cold pages "
                                                        + "with a threshold of 0", count_end - promotions));
    foreach (pages[i])
      if (entry_tier(pages[i]) != (i < 2 ? TIER_HOT : TIER_COLD))
        tb_error($sformatf("threshold 0: page %0d is in tier %0d", pages[i], entry_tier(pages[i])));

    apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd63});
    for (int n = 0; n < 62; n++) read_now(line_addr(302, n), 0, BURST_INCR, n % 4);
    for (int n = 0; n < 70; n++) read_now(line_addr(303, n % 64), 0, BURST_INCR, n % 4);
    env.wait_cycles(5000);
    ownership_check("threshold 63", 1, 0);
    if (entry_tier(302) != TIER_COLD) tb_error($sformatf("page 302 read 62 times under a threshold of 63 is in tier %0d",
                                                         entry_tier(302)));
    if (entry_tier(303) != TIER_HOT) tb_error($sformatf("page 303 read 70 times under a threshold of 63 is in tier %0d",
                                                        entry_tier(303)));
    read_now(line_addr(302, 63), 0, BURST_INCR, 3);
    env.wait_cycles(5000);
    ownership_check("63rd read", 1, 0);
    if (entry_tier(302) != TIER_HOT) tb_error($sformatf("page 302 read 63 times under a threshold of 63 is in tier %0d",
                                                        entry_tier(302)));
    foreach (pages[i])
      if (i >= 4 && entry_tier(pages[i]) != TIER_COLD)
        tb_error($sformatf("page %0d, never read, is in tier %0d", pages[i], entry_tier(pages[i])));
    foreach (pages[i]) read_now(line_addr(pages[i], 0), 63);
    ownership_check("end of test", 1, 0);
  endtask

  // candidate table

  // Text pages preloaded cold after INIT. EXT_LOW_WM at its maximum holds every demotion off, and the reserve and
  // the high watermark are zero.
  task automatic candidate_start(longint unsigned pages[$], int unsigned threshold, int unsigned epoch_len,
                                 int unsigned low_wm, int unsigned seed);
    layout.place(1024, 64, 64);
    layout.frame_reserve = 0;
    layout.frame_low_wm = low_wm;
    layout.frame_high_wm = 0;
    layout.ext_low_wm = WATERMARK_MAX;
    layout.epoch_len = epoch_len;
    layout.promote_threshold = threshold;
    layout.demote_threshold = 0;
    env.strict_tier = 0;
    env.start();
    foreach (pages[i])
      if (env.preload_corpus(pages[i], CORPUS_TEXT, seed + i) < 0)
        tb_error($sformatf("testbench: page %0d does not fit 3 KB", pages[i]));
  endtask

  // Polls statistics counter 10 until it has moved by count or limit cycles have passed.
  task automatic wait_promotions(longint unsigned base, int unsigned count, longint limit,
                                 output longint unsigned moved);
    longint unsigned value;
    longint deadline = cycle + limit;
    read_stat(STAT_PROMOTE, value);
    while (value - base < count && cycle < deadline && !stop_requested) begin
      env.wait_cycles(250);
      read_stat(STAT_PROMOTE, value);
    end
    moved = value - base;
  endtask

  // After FLUSH every page of the list must be hot, and every line then reads back as the model has it.
  task automatic expect_candidates_hot(longint unsigned pages[$], string what);
    string cold = "";
    ownership_check(what, 1, 0);
    foreach (pages[i])
      if (entry_tier(pages[i]) != TIER_HOT) cold = {cold, $sformatf(" %0d", pages[i])};
    if (cold != "") tb_error($sformatf("%s: pages still cold after FLUSH:%s", what, cold));
    read_every_line(pages);
    ownership_check("end of test", 1, 0);
  endtask

  // Ten cold pages take four rounds of single-beat reads, all queued at once so that AR takes one per cycle. The
  // fourth read of each page leaves its count at the threshold of 4, while reads of the other pages keep arriving.
  task automatic policy_hint_burst(int unsigned epoch_len);
    longint unsigned pages[$];
    longint unsigned promotions;
    longint unsigned moved;
    host_txn reads[$];
    longint start_cycle = cycle;
    for (int i = 0; i < 10; i++) pages.push_back(500 + 2 * i);
    candidate_start(pages, 4, epoch_len, 0, 2500);
    quiet_knobs();
    read_stat(STAT_PROMOTE, promotions);

    for (int round = 0; round < 4; round++)
      foreach (pages[i]) begin
        host_txn txn = make_read(line_addr(pages[i], 16 * round + i), 0, BURST_INCR, i);
        reads.push_back(txn);
        host.submit(txn);
      end
    env.wait_host_idle();
    tb_note($sformatf("40 reads accepted in cycles %0d to %0d", reads[0].accept_cycle, reads[$].accept_cycle));

    // the stamps of the preloaded entries are 0, so every read must land in epoch 0
    if (epoch_len > 0 && reads[$].accept_cycle - start_cycle >= epoch_len)
      tb_error("testbench: the reads did not end within the first epoch");

    wait_promotions(promotions, pages.size(), 30000 - (cycle - reads[0].accept_cycle), moved);
    tb_note($sformatf("%0d promotions of %0d pages", moved, pages.size()));
    if (moved != pages.size())
      tb_error($sformatf("40 reads, 4 to each of %0d cold pages under THRESH.PROMOTE 4 and EPOCH_LEN %0d: %0d promotions within 30,000 cycles, expected %0d",
                         pages.size(), epoch_len, moved, pages.size()));
    expect_candidates_hot(pages, "after the burst");
  endtask

  // 24 cold pages cross a threshold of 2 while FRAME_LOW_WM at 64 holds every policy promotion back. The reads go one
  // at a time with 50 idle cycles after each response, so every crossing is seen. Once the watermark is lowered,
  // every candidate must be promoted.
  task automatic policy_cross_many();
    longint unsigned pages[$];
    longint unsigned promotions;
    longint unsigned migration_beats;
    longint unsigned value;
    longint unsigned moved;
    bit [31:0] free;
    for (int i = 0; i < 24; i++) pages.push_back(600 + 2 * i);
    candidate_start(pages, 2, 0, 64, 2600);
    quiet_knobs();
    read_stat(STAT_PROMOTE, promotions);
    read_stat(STAT_MIG_BEATS, migration_beats);

    for (int round = 0; round < 2; round++)
      foreach (pages[i]) begin
        read_now(line_addr(pages[i], 32 * round + i), 0, BURST_INCR, i % 16);
        env.wait_cycles(50);
      end
    env.wait_cycles(5000);

    // 64 free frames are not more than FRAME_LOW_WM, so nothing may start
    read_stat(STAT_PROMOTE, value);
    if (value != promotions) tb_error($sformatf("%0d promotions with FRAME_LOW_WM at the free count of 64",
                                                value - promotions));
    read_stat(STAT_MIG_BEATS, value);
    if (value != migration_beats) tb_error($sformatf("%0d migration-class beats with FRAME_LOW_WM at the free count",
                                                     value - migration_beats));
    apb.read(REG_FREE_COUNT, free);
    if (free != 64) tb_error($sformatf("FREE_COUNT(0) is %0d before the watermark is lowered, expected 64", free));

    apb.write(REG_FRAME_LOW_WM, 0);
    wait_promotions(promotions, pages.size(), 30000, moved);
    tb_note($sformatf("%0d promotions of %0d pages", moved, pages.size()));
    if (moved != pages.size())
      tb_error($sformatf("%0d cold pages read twice under THRESH.PROMOTE 2, then FRAME_LOW_WM 64 to 0: %0d promotions within 30,000 cycles, expected %0d",
                         pages.size(), moved, pages.size()));
    expect_candidates_hot(pages, "after the watermark");
  endtask

  // Demotions take extents of every class, and policy promotions free them again. FLUSH puts the freed pointers on
  // the DRAM stacks, and a second round of demotions together with zero-page fills then refills several pools at
  // once. Policy promotion is used rather than host writes so the refill round does not depend on write-triggered
  // promotion.
  task automatic refill_many_pools();
    bit [31:0] pool[4];
    int unsigned stacked = 0;
    longint unsigned count_base;
    longint unsigned moved;
    longint unsigned cold[$];
    demote_start(1024, 128, 24);
    write_corpora(100, 4, 1400);
    ownership_check("before demotion");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    tb_note($sformatf("first round: %0d demotions", moved));
    ownership_check("first round, demoted");
    foreach (demote_pages[i]) if (entry_tier(demote_pages[i]) == 2) cold.push_back(demote_pages[i]);
    if (cold.size() < 6) tb_error($sformatf("only %0d pages went cold", cold.size()));

    // policy promotions free the extents
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd3});
    foreach (cold[i]) for (int n = 0; n < 5; n++) read_now(line_addr(cold[i], 9 * n), 0, BURST_INCR, i % 8);
    env.wait_cycles(5000);
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd63});
    ownership_check("extents freed by promotion");
    for (int c = 0; c < POOLS; c++) begin
      read_pool(c, pool);
      if (pool[1] != 0) stacked++;
    end
    if (stacked < 3) tb_error($sformatf("only %0d pools hold pointers on their DRAM stacks", stacked));

    // second round
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    for (int i = 0; i < 24; i++) host.submit(make_write(line_addr(400 + i, i), 0, BURST_INCR, 16 + i % 8));
    env.wait_host_idle();
    demotion_settle(count_base, moved);
    demotion_off();
    tb_note($sformatf("second round: %0d demotions", moved));
    read_every_line(demote_pages);
    for (int i = 0; i < 24; i++) read_now(line_addr(400 + i, 0), 15);
    ownership_check("second round");
    for (int c = 0; c < POOLS; c++) read_pool(c, pool);
    write_back_hot("second round, written back");
    ownership_check("end of test");
  endtask


  // rotation among migration-class read sources

  localparam int ROT_SCAN = 0;
  localparam int ROT_ENC = 1;
  localparam int ROT_PROMO = 2;
  localparam int ROT_OTHER = 3;
  localparam string ROT_NAMES[4] = '{"scanner", "compressor", "promotion fetch", "other"};

  // Compression or decode of one 1 KB block, with a wide margin over the 128 cycles of 8 bytes per cycle
  localparam int ROT_BLOCK = 192;

  rotation_cg rotation_cover = new();
  bit rotation_on;
  int unsigned rotation_mode;
  bit rotation_closed;
  longint ar_cycle[$];
  int ar_source[$];
  longint unsigned ar_addr[$];
  int unsigned ar_len[$];
  longint ar_arrival[$];
  longint unsigned ar_unit[$];
  int ar_block[$];
  bit ar_tail[$];
  int ar_of_id[int unsigned];
  longint scan_next;
  longint scan_stray;
  longint unsigned promo_unit_of[longint unsigned];
  int promo_block_of[longint unsigned];

  // block starts of the cold pages whose promotions are watched, by line address
  function automatic void rotation_map_extents(longint unsigned pages[$]);
    promo_unit_of.delete();
    promo_block_of.delete();
    foreach (pages[i]) begin
      bit [127:0] entry = dram_entry(pages[i]);
      longint unsigned addr = longint'(entry[34:8]) * 512;
      for (int k = 0; k < 4; k++) begin
        promo_unit_of[addr & ~64'h3f] = pages[i];
        promo_block_of[addr & ~64'h3f] = k;
        addr += entry[40+11*k+:11];
      end
    end
  endfunction

  function automatic void rotation_record(longint unsigned addr, int unsigned len, int unsigned id);
    longint unsigned meta_low = longint'(layout.meta_base) * 512;
    longint unsigned meta_high = meta_low + longint'(layout.host_pages) * 16;
    longint unsigned frame_low = longint'(layout.pool_base[0]) * 512;
    int source = ROT_OTHER;
    longint unsigned unit = 0;
    int block = -1;
    bit tail = 0;
    int last = ar_cycle.size() - 1;

    // the scanner walks the metadata lines in order, and a metadata fill lands off its cursor
    if (addr >= meta_low && addr < meta_high) begin
      if (scan_next < 0 || longint'(addr) == scan_next || longint'(addr) == scan_stray + 64) begin
        source = ROT_SCAN;
        scan_next = addr + 64 >= meta_high ? longint'(meta_low) : longint'(addr) + 64;
      end else scan_stray = addr;
    end else if (addr >= frame_low && addr < frame_low + longint'(layout.pool_count[0]) * 4096) begin
      if (len == 15 && addr % 1024 == 0) begin
        source = ROT_ENC;
        unit = (addr - frame_low) / 4096;
        block = int'((addr - frame_low) % 4096 / 1024);
      end
    end else if (promo_unit_of.exists(addr)) begin
      source = ROT_PROMO;
      unit = promo_unit_of[addr];
      block = promo_block_of[addr];
    end else if (in_extent_pools(addr) && addr % 4096 == 0 && last >= 0 && ar_source[last] == ROT_PROMO &&
               ar_addr[last] + 64 * (ar_len[last] + 1) == addr) begin
      // second burst of a fetch split at 4 KB
      source = ROT_PROMO;
      unit = ar_unit[last];
      block = ar_block[last];
      tail = 1;
    end

    ar_of_id[id] = ar_cycle.size();
    ar_cycle.push_back(cycle);
    ar_source.push_back(source);
    ar_addr.push_back(addr);
    ar_len.push_back(len);
    ar_arrival.push_back(-1);
    ar_unit.push_back(unit);
    ar_block.push_back(block);
    ar_tail.push_back(tail);
  endfunction

  // AR and AW ready patterns: held low for long stretches and then ready for a few cycles, toggled every other cycle,
  // random. While the demotion window is closed only the long stretches are used, so the promotion fetches and the
  // compressor reads of the demotions still in flight queue up together.
  task automatic rotation_pattern();
    int unsigned low_left = 0;
    int unsigned high_left = 0;
    bit phase = 0;
    scan_next = -1;
    scan_stray = -2;
    while (rotation_on && !stop_requested) begin
      @(posedge env.host_vif.clk);
      if (mem.vif.rvalid && mem.vif.rready && mem.vif.rlast && ar_of_id.exists(int'(mem.vif.rid)))
        ar_arrival[ar_of_id[int'(mem.vif.rid)]] = cycle;
      if (mem.vif.arvalid && mem.vif.arready)
        rotation_record(longint'(mem.vif.araddr), int'(mem.vif.arlen), int'(mem.vif.arid));

      rotation_mode = rotation_closed ? int'((cycle / 2000) % 3) : int'((cycle / 5000) % 5);
      case (rotation_mode)
        0, 1, 2: begin
          if (low_left == 0 && high_left == 0) begin
            low_left = $urandom_range(500, 250);
            high_left = $urandom_range(10, 4);
          end
          if (low_left > 0) low_left--;
          else high_left--;
          mem.ar_ready_percent = low_left > 0 ? 0 : 100;
          mem.aw_ready_percent = 100;
        end
        3: begin
          phase = !phase;
          mem.ar_ready_percent = phase ? 100 : 0;
          mem.aw_ready_percent = phase ? 0 : 100;
        end
        default: begin
          mem.ar_ready_percent = 35;
          mem.aw_ready_percent = 60;
        end
      endcase
    end
    mem.ar_ready_percent = 100;
    mem.aw_ready_percent = 100;
  endtask

  // Checks every compressor and promotion burst of blocks 2 and 3 of a page. Each stream works on its blocks in
  // order, so a block is done at the latest ROT_BLOCK cycles after both its data and the block before it are, and a
  // burst is ready at the latest once the burst before it is issued and the block two before it is done. The decoder
  // has one input slot for promotion jobs, so a promotion fetch also waits for the block before it. The memory
  // port holds at most two granted reads in its output register and skid buffer, so a read issued two places after
  // a read issued at or after that time was granted while the burst was ready. Every other migration source may
  // have at most one such read before the burst.
  task automatic rotation_check(string what, output int unsigned exposed, output int unsigned checked);
    int previous[3] = '{-1, -1, -1};
    int before_previous[3] = '{-1, -1, -1};
    longint done[3] = '{-1, -1, -1};
    longint done_at[$];
    longint arrival_of[$];
    int unsigned reported = 0;
    exposed = 0;
    checked = 0;
    foreach (ar_cycle[i]) begin
      int source = ar_source[i];
      longint arrival = ar_arrival[i];
      done_at.push_back(-1);
      if (i + 1 < ar_cycle.size() && ar_tail[i+1] && ar_arrival[i+1] > arrival) arrival = ar_arrival[i+1];
      arrival_of.push_back(arrival);
      if ((source != ROT_ENC && source != ROT_PROMO) || ar_tail[i]) continue;
      if (ar_block[i] >= 2 && previous[source] >= 0 && before_previous[source] >= 0 &&
          ar_unit[previous[source]] == ar_unit[i] && ar_block[previous[source]] == ar_block[i] - 1 &&
          ar_unit[before_previous[source]] == ar_unit[i] && ar_block[before_previous[source]] == ar_block[i] - 2 &&
          done_at[before_previous[source]] >= 0 && arrival_of[previous[source]] >= 0) begin
        longint ready = ar_cycle[previous[source]];
        int passes[3] = '{0, 0, 0};
        bit any = 0;
        if (done_at[before_previous[source]] > ready) ready = done_at[before_previous[source]];
        if (source == ROT_PROMO && done_at[previous[source]] > ready) ready = done_at[previous[source]];
        if (arrival_of[previous[source]] + 16 > ready) ready = arrival_of[previous[source]] + 16;
        checked++;
        for (int j = previous[source] + 1; j < i; j++)
          if (j >= 2 && ar_cycle[j-2] >= ready && ar_source[j] != ROT_OTHER && ar_source[j] != source && !ar_tail[j]) begin
            passes[ar_source[j]]++;
            rotation_cover.sample(3 * source + ar_source[j]);
            any = 1;
          end
        if (any) exposed++;
        foreach (passes[k])
          if (passes[k] > 1 && reported++ < 10)
            tb_error($sformatf("%s: %s read %h (block %0d) ready by cycle %0d, issued at %0d after %0d %s reads granted meanwhile",
                               what, ROT_NAMES[source], ar_addr[i], ar_block[i], ready, ar_cycle[i], passes[k],
                               ROT_NAMES[k]));
      end
      if (arrival >= 0 && done[source] != -2) begin
        done_at[i] = (arrival > done[source] ? arrival : done[source]) + ROT_BLOCK;
        done[source] = done_at[i];
      end else done[source] = -2;
      before_previous[source] = previous[source];
      previous[source] = i;
    end
  endtask

  function automatic void rotation_clear();
    ar_cycle.delete();
    ar_source.delete();
    ar_addr.delete();
    ar_len.delete();
    ar_arrival.delete();
    ar_unit.delete();
    ar_block.delete();
    ar_tail.delete();
    ar_of_id.delete();
  endfunction

  // Demotions of hot pages spread over the host space keep the scanner and the compressor busy together. Cold pages
  // made in a first round cross the promotion threshold while the demotion window holds their promotions back, so
  // closing the window for a while adds promotion fetches beside the demotions in flight, and opening it again
  // brings the scanner back beside the promotions in flight.
  task automatic mig_rotation();
    longint unsigned base[3];
    longint unsigned count[3];
    longint unsigned moved;
    longint unsigned cold[$];
    int unsigned seen[4] = '{0, 0, 0, 0};
    int unsigned exposed;
    int unsigned checked;
    demote_start(2048, 128, 40);
    for (int i = 0; i < 12; i++) write_corpus_page(100 + 7 * i, i % 3 + 1, 2600 + i);
    ownership_check("before the first demotions");
    read_stat(STAT_DEMOTE, base[1]);
    demotion_on();
    demotion_settle(base[1], moved);
    demotion_off();
    ownership_check("first demotions");
    foreach (demote_pages[i]) if (entry_tier(demote_pages[i]) == TIER_COLD) cold.push_back(demote_pages[i]);
    if (cold.size() < 4) tb_error($sformatf("only %0d pages went cold", cold.size()));
    for (int i = 0; i < 80; i++) write_corpus_page(300 + 16 * i, i % 3 + 1, 2700 + i);
    ownership_check("before the second demotions");

    // the scanner runs with nothing to offer while the cold pages cross the promotion threshold
    apb.write(REG_THRESH, {18'd0, 6'd0, 2'd0, 6'd4});
    apb.write(REG_FRAME_HIGH_WM, WATERMARK_MAX);
    apb.write(REG_FRAME_LOW_WM, WATERMARK_MAX);
    foreach (cold[i]) for (int n = 0; n < 6; n++) read_now(line_addr(cold[i], 0), 0, BURST_INCR, 1);
    env.wait_cycles(200);

    // demotions, with the window closed now and then
    rotation_clear();
    rotation_map_extents(cold);
    read_stat(STAT_PROMOTE, base[0]);
    read_stat(STAT_DEMOTE, base[1]);
    rotation_on = 1;
    fork
      rotation_pattern();
    join_none
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd4});
    for (int round = 0; round < 6 && !stop_requested; round++) begin
      env.wait_cycles(14000);
      demotion_off();
      rotation_closed = 1;
      env.wait_cycles(6000);
      rotation_closed = 0;
      apb.write(REG_FRAME_HIGH_WM, WATERMARK_MAX);
      apb.write(REG_FRAME_LOW_WM, WATERMARK_MAX);
    end
    demotion_off();
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd63});
    env.wait_cycles(12000);
    rotation_on = 0;
    env.wait_cycles(2);
    read_stat(STAT_PROMOTE, count[0]);
    read_stat(STAT_DEMOTE, count[1]);
    foreach (ar_source[i]) seen[ar_source[i]]++;
    tb_note($sformatf("%0d demotions and %0d promotions; %0d scanner, %0d compressor, %0d promotion and %0d other reads",
                      count[1] - base[1], count[0] - base[0], seen[ROT_SCAN], seen[ROT_ENC], seen[ROT_PROMO],
                      seen[ROT_OTHER]));
    if (count[1] == base[1]) tb_error("no demotion under the ready patterns");
    if (count[0] == base[0]) tb_error("no promotion under the ready patterns");

    rotation_check("rotation", exposed, checked);
    tb_note($sformatf("%0d stream bursts checked, %0d with reads of other sources granted while they were ready",
                      checked, exposed));
    if (checked < 20) tb_error($sformatf("only %0d stream bursts could be checked", checked));
    if ($test$plusargs("rotation_log"))
      foreach (ar_cycle[i])
        $display("ROT %0d %s %h %0d unit %0d block %0d arrival %0d", ar_cycle[i], ROT_NAMES[ar_source[i]], ar_addr[i],
                 ar_len[i], ar_unit[i], ar_block[i], ar_arrival[i]);

    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // pinned ways of one metadata set

  bit frame_watch_on;
  int unsigned frame_watch_peak;

  // Counts the frames written by bursts of 16 beats or more that have no B yet, the writes of zero-page fills and
  // promotion copies, and keeps the peak.
  task automatic frame_write_watch();
    longint unsigned frame_low = longint'(layout.pool_base[0]) * 512;
    longint unsigned frame_high = frame_low + longint'(layout.pool_count[0]) * 4096;
    longint unsigned frame_of[int unsigned];
    int unsigned writes[longint unsigned];
    frame_watch_peak = 0;
    while (frame_watch_on && !stop_requested) begin
      @(posedge env.host_vif.clk);
      if (mem.vif.bvalid && mem.vif.bready && frame_of.exists(int'(mem.vif.bid))) begin
        longint unsigned frame = frame_of[int'(mem.vif.bid)];
        frame_of.delete(int'(mem.vif.bid));
        if (--writes[frame] == 0) writes.delete(frame);
      end
      if (mem.vif.awvalid && mem.vif.awready && mem.vif.awlen >= 15 && longint'(mem.vif.awaddr) >= frame_low &&
          longint'(mem.vif.awaddr) < frame_high) begin
        longint unsigned frame = longint'(mem.vif.awaddr) / 4096;
        frame_of[int'(mem.vif.awid)] = frame;
        writes[frame] = writes.exists(frame) ? writes[frame] + 1 : 1;
        if (writes.size() > frame_watch_peak) frame_watch_peak = writes.size();
      end
    end
  endtask

  // Each round starts eight migrations in one metadata set (two policy promotions, two write-triggered promotions
  // and four zero-page fills) with their frame writes slowed down, so the set holds as many pinned ways as it may
  // while reads of other pages of the set keep missing. Every request must complete, and every page must read back
  // as the model has it.
  task automatic meta_pinned_set();
    localparam int SET = 9;
    localparam int WAY_PAGES = 32;
    longint unsigned page[WAY_PAGES];
    longint unsigned pages[$];
    longint unsigned fills;
    longint unsigned promotions;
    layout.place(512 * WAY_PAGES, 64, 48);
    layout.epoch_len = 0;
    layout.promote_threshold = 0;
    layout.demote_threshold = 0;
    layout.frame_low_wm = 0;
    layout.frame_high_wm = 0;
    layout.ext_low_wm = 0;
    env.strict_tier = 0;
    env.start();
    foreach (page[k]) begin
      page[k] = SET + 512 * k;
      pages.push_back(page[k]);
    end

    // pages 0 to 7 cold, 16 to 19 hot, 8 to 15 and 20 to 31 zero
    for (int k = 0; k < 8; k++)
      if (env.preload_corpus(page[k], k % 3 + 1, 3100 + k) < 0)
        tb_error($sformatf("testbench: page %0d does not fit 3 KB", page[k]));
    for (int k = 16; k < 20; k++) write_now(line_addr(page[k], 0), 3);
    read_stat(STAT_ZERO_FILL, fills);
    read_stat(STAT_PROMOTE, promotions);

    mem.slow_extra = 400;
    mem.add_slow(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    busy_knobs();
    frame_watch_on = 1;
    fork
      frame_write_watch();
    join_none
    for (int round = 0; round < 2 && !stop_requested; round++) begin
      for (int k = 4 * round; k < 4 * round + 2; k++) host.submit(make_read(line_addr(page[k], 5), 0, BURST_INCR, 1));
      for (int k = 4 * round + 2; k < 4 * round + 4; k++)
        host.submit(make_write(line_addr(page[k], 7), 1, BURST_INCR, 2, 1));
      for (int k = 8 + 4 * round; k < 12 + 4 * round; k++)
        host.submit(make_write(line_addr(page[k], k), 0, BURST_INCR, 3));
      for (int i = 0; i < 600 && !stop_requested; i++) begin
        int k = percent_roll() < 30 ? $urandom_range(19, 16) : $urandom_range(WAY_PAGES - 1, 20);
        while (host.pending >= 32 && !stop_requested) @(posedge env.host_vif.clk);
        if (k < 20 && percent_roll() < 40)
          host.submit(make_write(line_addr(page[k], $urandom_range(63, 0)), 0, BURST_INCR, $urandom_range(15, 4), 1));
        else host.submit(make_read(line_addr(page[k], $urandom_range(63, 0)), $urandom_range(3, 0), BURST_INCR,
                                   $urandom_range(15, 4)));
      end
      env.wait_host_idle();
      env.wait_cycles(3000);
    end
    frame_watch_on = 0;
    quiet_knobs();
    mem.slow_extra = 0;

    // a refused policy pin ends its offer, so only the write-triggered promotions are certain
    begin
      longint unsigned fills_end;
      longint unsigned promotions_end;
      read_stat(STAT_ZERO_FILL, fills_end);
      read_stat(STAT_PROMOTE, promotions_end);
      tb_note($sformatf("%0d zero-page fills, %0d promotions, at most %0d frames written by migrations at once",
                        fills_end - fills, promotions_end - promotions, frame_watch_peak));
      if (fills_end - fills != 8) tb_error($sformatf("%0d zero-page fills, expected 8", fills_end - fills));
      if (promotions_end - promotions < 4)
        tb_error($sformatf("%0d promotions, expected at least the 4 write-triggered ones", promotions_end - promotions));
      if (frame_watch_peak < 3)
        tb_error($sformatf("at most %0d migrations of the set wrote their frames at once", frame_watch_peak));
    end
    read_every_line(pages);
    ownership_check("end of test", 1, 0);
    for (int k = 0; k < 16; k++)
      if ((k % 4 >= 2 || k >= 8) && entry_tier(page[k]) != TIER_HOT)
        tb_error($sformatf("written page %0d is in tier %0d after FLUSH", page[k], entry_tier(page[k])));
  endtask

  // reserved metadata sets

  longint wb_fail_cycle;
  longint fatal_seen_cycle;
  bit fatal_watch_on;
  bit fatal_watch_busy;

  // Waits for the failed write into the metadata region at the memory port, then reads STATUS until FATAL is set.
  // From then on the model rejects every request.
  task automatic fatal_watch(longint unsigned low, longint unsigned bytes);
    bit [31:0] status;
    while (fatal_watch_on && !stop_requested && mem.first_failure(1, low, bytes, wb_fail_cycle) < 0)
      @(posedge env.host_vif.clk);
    while (fatal_watch_on && !stop_requested && wb_fail_cycle >= 0) begin
      apb.read(REG_STATUS, status);
      if (status[ST_FATAL]) begin
        fatal_seen_cycle = apb.last_cycle;
        bm_set_fatal(1);
        break;
      end
    end
    fatal_watch_busy = 0;
  endtask

  function automatic host_txn set_txn(longint unsigned pages[$], int unsigned write_percent);
    return random_txn(pages[$urandom_range(pages.size() - 1, 0)], 1, write_percent, 3, 16, 16);
  endfunction

  // Eight zero pages of one metadata set take random reads and writes. Writes to three of them go first, and once
  // their fills write frames the other pages contend for the fourth way, so the set is reserved. Metadata reads are
  // answered in 26 to 100 cycles, write-backs in 600 to 1,200 and frame writes in 1,500 to 2,500, so the fills
  // hold their pins while the write-backs are outstanding. The first write-back is answered with SLVERR, and
  // traffic runs on for 4,000 cycles of the fatal state, past the commits of the fills.
  task automatic meta_reserve_fatal();
    localparam int SET = 77;
    longint unsigned pages[$];
    longint unsigned meta_low;
    longint unsigned meta_bytes;
    host_txn sent[$];
    int unsigned after = 0;
    int unsigned late_okay = 0;
    int unsigned failed = 0;
    int seen_cause;
    int unsigned seen_id;
    bit [37:0] seen_addr;
    bit valid;
    bit [31:0] status;
    mem_answer_time meta_reads;
    layout.place(4096, 64);
    layout.hold_tiers();
    env.start();
    for (int k = 0; k < 8; k++) pages.push_back(SET + 512 * k);
    meta_low = longint'(layout.meta_base) * 512;
    meta_bytes = longint'(layout.host_pages) * 16;
    mem.clear_failures();
    mem.fail_first_writes(meta_low, meta_bytes, 1);
    meta_reads = mem.add_answer_time(0, meta_low, meta_bytes, 26, 100, 1);
    void'(mem.add_answer_time(1, meta_low, meta_bytes, 600, 1200));
    void'(mem.add_answer_time(1, longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096, 1500,
                              2500));
    busy_knobs();

    // the output queues drain in a few cycles only while RREADY and BREADY stay high
    host.rready_percent = 100;
    host.bready_percent = 100;

    wb_fail_cycle = -1;
    fatal_seen_cycle = -1;
    fatal_watch_on = 1;
    fatal_watch_busy = 1;
    fork
      fatal_watch(meta_low, meta_bytes);
    join_none

    // three fills first
    mem.set_watch(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    for (int k = 0; k < 3; k++) begin
      host_txn txn = make_write(line_addr(pages[k], 3 * k), 0, BURST_INCR, k);
      txn.allow_error = 1;
      txn.poison_on_error = 1;
      sent.push_back(txn);
      host.submit(txn);
    end
    for (int waited = 0; mem.watch_writes < 3 && waited < 2000 && !stop_requested; waited++)
      @(posedge env.host_vif.clk);
    if (mem.watch_writes < 3) tb_error($sformatf("testbench: %0d frame writes of the three fills within 2,000 cycles",
                                                 mem.watch_writes));
    mem.watch = null;

    for (int i = 0; i < 20000 && (fatal_seen_cycle < 0 || after < 200 || cycle < fatal_seen_cycle + 4000) &&
         !stop_requested; i++) begin
      host_txn txn = set_txn(pages, 50);
      while (host.pending >= 32 && !stop_requested) @(posedge env.host_vif.clk);
      if (fatal_seen_cycle >= 0) after++;
      txn.allow_error = 1;
      txn.poison_on_error = 1;
      sent.push_back(txn);
      host.submit(txn);
    end
    env.wait_host_idle();
    fatal_watch_on = 0;
    while (fatal_watch_busy) @(posedge env.host_vif.clk);
    if (stop_requested) return;
    if (wb_fail_cycle < 0) begin
      tb_error($sformatf("no metadata write-back reached the memory port in %0d requests", sent.size()));
      return;
    end
    if (fatal_seen_cycle < 0) begin
      tb_error($sformatf("STATUS.FATAL never set after the write-back error at %0d", wb_fail_cycle));
      return;
    end

    // At most three R beats and one B were queued when the fatal state began, and they drain within a few cycles
    // with RREADY and BREADY high. Every later beat is SLVERR.
    foreach (sent[i]) begin
      if (sent[i].resp_seen.size() > 0 && sent[i].resp_seen[0] != RESP_OKAY) failed++;
      foreach (sent[i].resp_seen[b])
        if (sent[i].resp_cycle[b] > fatal_seen_cycle + 4 && sent[i].resp_seen[b] != RESP_SLVERR) begin
          if (late_okay++ == 0)
            tb_error($sformatf("%s accepted at %0d: response %0d of beat %0d at %0d, after the fatal state was seen at %0d",
                               sent[i].describe(), sent[i].accept_cycle, sent[i].resp_seen[b], b,
                               sent[i].resp_cycle[b], fatal_seen_cycle));
          break;
        end
    end
    tb_note($sformatf("%0d requests, write-back error at %0d, FATAL seen at %0d, %0d answered with an error, %0d with OKAY beats after the fatal state",
                      sent.size(), wb_fail_cycle, fatal_seen_cycle, failed, late_okay));

    read_record(0, seen_cause, seen_id, seen_addr, valid);
    if (!valid || seen_cause != CAUSE_FATAL_WB || seen_id != 0 || !mem.failed_address(1, longint'(seen_addr)))
      tb_error($sformatf("first record valid %0d cause %0d id %0d addr %h, expected FATAL_WB, ID 0 and the failed line",
                         valid, seen_cause, seen_id, seen_addr));
    expect_last_cause(CAUSE_FATAL_STATE, "after the traffic in the fatal state");
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_FATAL, 32'(1) << IRQ_FATAL, "IRQ FATAL");
    tb_note($sformatf("longest metadata read answer %0d cycles", meta_reads.worst));
    if (meta_reads.worst > 256)
      tb_error($sformatf("testbench: a metadata read was answered after %0d cycles", meta_reads.worst));

    // the block must still go idle, and INIT must leave the fatal state with the set usable
    mem.clear_errors();
    mem.answer_times.delete();
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    env.start();
    apb.read(REG_STATUS, status);
    if (status[ST_FATAL]) tb_error($sformatf("INIT left STATUS %h", status));
    for (int i = 0; i < 300 && !stop_requested; i++) begin
      while (host.pending >= 32 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(set_txn(pages, 50));
    end
    env.wait_host_idle();
    env.flush_and_check();
  endtask

  // Three metadata sets of eight pages each, three cold and five zero, take random traffic, with watermarks around
  // the free frame count so that fills, promotions and demotions run together. Metadata reads are answered within
  // 256 cycles and go ahead of other reads, and every other transfer, metadata write-backs included, takes 1 to
  // 3,000 cycles.
  task automatic meta_reserve_slow_wb();
    int unsigned sets[3] = '{21, 150, 300};
    longint unsigned pages[$];
    longint unsigned meta_low;
    longint unsigned meta_bytes;
    longint unsigned base[3];
    longint unsigned count[3];
    int stats[3] = '{STAT_ZERO_FILL, STAT_PROMOTE, STAT_DEMOTE};
    string names[3] = '{"zero-page fills", "promotions", "demotions"};
    mem_answer_time meta_reads;
    mem_answer_time data_reads;
    mem_answer_time writes;
    layout.place(4096, 32, 48);
    layout.frame_reserve = 4;
    layout.frame_low_wm = 16;
    layout.frame_high_wm = 20;
    layout.ext_low_wm = 0;
    layout.epoch_len = 2000;
    layout.promote_threshold = 2;
    layout.demote_threshold = 63;
    env.strict_tier = 0;
    env.start();
    foreach (sets[s])
      for (int k = 0; k < 8; k++) begin
        longint unsigned page = sets[s] + 512 * k;
        pages.push_back(page);
        if (k < 3 && env.preload_corpus(page, k + 1, 2700 + 8 * s + k) < 0)
          tb_error($sformatf("testbench: page %0d does not fit 3 KB", page));
      end

    quiet_knobs();
    mem.reorder = 1;
    meta_low = longint'(layout.meta_base) * 512;
    meta_bytes = longint'(layout.host_pages) * 16;
    meta_reads = mem.add_answer_time(0, meta_low, meta_bytes, 1, 160, 1);
    data_reads = mem.add_answer_time(0, 0, mem.dram_bytes, 1, 3000);
    writes = mem.add_answer_time(1, 0, mem.dram_bytes, 1, 3000);
    foreach (stats[i]) read_stat(stats[i], base[i]);

    for (int i = 0; i < 1200 && !stop_requested; i++) begin
      while (host.pending >= 32 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(set_txn(pages, 35));
    end
    env.wait_host_idle();
    foreach (stats[i]) begin
      read_stat(stats[i], count[i]);
      tb_note($sformatf("%0d %s", count[i] - base[i], names[i]));
      if (count[i] == base[i]) tb_error($sformatf("testbench: no %s under the traffic", names[i]));
    end
    ownership_check("after the traffic", 1, 0);
    read_every_line(pages);
    ownership_check("end of test", 1, 0);

    tb_note($sformatf("longest answers: metadata reads %0d, other reads %0d, writes %0d cycles", meta_reads.worst,
                      data_reads.worst, writes.worst));
    if (meta_reads.worst > 256)
      tb_error($sformatf("testbench: a metadata read was answered after %0d cycles", meta_reads.worst));
    mem.answer_times.delete();
  endtask

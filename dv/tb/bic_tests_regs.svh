  // dispatch of the register, statistics and error-path tests
  task automatic run_regs(string name, output bit found);
    found = 1;
    case (name)
      "regs_map": regs_map();
      "err_clear_stream": err_clear_stream();
      "layout_lock": layout_lock();
      "init_mem_error": init_mem_error();
      "irq_decode": irq_decode();
      "mig_mem_error": mig_mem_error();
      "cold_fetch_error": cold_fetch_error();
      "fatal_wb_record": fatal_wb_record();
      "fatal_stops_migration": fatal_stops_migration(0);
      "fatal_spill_stops_migration": fatal_stops_migration(1);
      "wm_high_stop": wm_high_stop();
      "demote_gates": demote_gates();
      "stats_codec_read": stats_codec_read();
      "stats_codec_demote": stats_codec_demote();
      "regs_unaligned": regs_unaligned();
      "stat_hi_carry": stat_hi_carry();
      "stat_clear_increment": stat_clear_increment();
      default: found = 0;
    endcase
  endtask

  localparam int STAT_ENC_IN = 15;
  localparam int STAT_ENC_OUT = 16;
  localparam int STAT_DEC_IN = 17;
  localparam int STAT_DEC_OUT = 18;
  localparam int STAT_MIG_BEATS = 20;
  localparam int INIT_CFG_POOL = 5;
  localparam int INIT_CFG_CLEAR = 15;

  // register map

  function automatic bit reg_mapped(bit [11:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr <= 12'h018) return 1;
    if (addr >= 12'h020 && addr <= 12'h03C) return 1;
    if (addr >= 12'h040 && addr < 12'h040 + 16 * POOLS) return addr[3:2] != 2'd3;
    if (addr >= 12'h100 && addr < 12'h100 + 16 * POOLS) return 1;
    if (addr >= 12'h200 && addr < 12'h200 + 8 * STATS) return 1;
    if (addr == REG_ERR_COUNT || addr == REG_ERR_CLEAR) return 1;
    if ((addr >= 12'h310 && addr <= 12'h318) || (addr >= 12'h320 && addr <= 12'h328)) return 1;
    return addr == REG_IRQ_STATUS || addr == REG_IRQ_ENABLE;
  endfunction

  function automatic bit [31:0] reg_reset_value(bit [11:0] addr);
    case (addr)
      REG_ID: return ID_VALUE;
      REG_STATUS: return 32'h1;
      REG_CAP: return 32'h8000_0000;
      REG_CAP_INTERVAL: return 32'h1;
      default: return 0;
    endcase
  endfunction

  // registers whose plain write changes nothing, so the sweep may write them
  function automatic bit reg_read_only(bit [11:0] addr);
    if (addr == REG_ID || addr == REG_STATUS || addr == REG_ERR_COUNT) return 1;
    if (addr >= 12'h100 && addr < 12'h100 + 16 * POOLS) return 1;
    if (addr >= 12'h200 && addr < 12'h200 + 8 * STATS) return addr[2];
    return addr >= 12'h310 && addr <= 12'h328;
  endfunction

  // every word address out of reset, unmapped writes without effect, read-only writes without error
  task automatic regs_map();
    bit [31:0] data;
    bit [31:0] snapshot[int];
    bit slverr;
    int unsigned mapped = 0;
    bit [31:0] pool[4];
    for (int a = 0; a < 4096; a += 4) begin
      bit [11:0] addr = 12'(a);
      apb.transfer(0, addr, 0, data, slverr);
      if (reg_mapped(addr)) begin
        mapped++;
        if (slverr) tb_error($sformatf("read of register %h gave PSLVERR", addr));
        if (data != reg_reset_value(addr))
          tb_error($sformatf("register %h is %h out of reset, expected %h", addr, data, reg_reset_value(addr)));
        snapshot[a] = data;
      end else if (!slverr || data != 0) begin
        tb_error($sformatf("read of unmapped %h: data %h PSLVERR %0d", addr, data, slverr));
      end
    end
    tb_note($sformatf("%0d mapped word addresses", mapped));
    if (mapped != 15 + 3 * POOLS + 4 * POOLS + 2 * STATS + 10)
      tb_error($sformatf("testbench: %0d mapped addresses", mapped));

    // a write of ones to every unmapped word, then to every read-only register
    for (int a = 0; a < 4096; a += 4) begin
      bit [11:0] addr = 12'(a);
      if (reg_mapped(addr)) continue;
      apb.transfer(1, addr, '1, data, slverr);
      if (!slverr) tb_error($sformatf("write to unmapped %h without PSLVERR", addr));
    end
    foreach (snapshot[a]) begin
      if (!reg_read_only(12'(a))) continue;
      apb.transfer(1, 12'(a), '1, data, slverr);
      if (slverr) tb_error($sformatf("write to read-only %h gave PSLVERR", 12'(a)));
    end
    foreach (snapshot[a]) begin
      apb.read(12'(a), data);
      if (data != snapshot[a])
        tb_error($sformatf("register %h is %h after the writes, was %h", 12'(a), data, snapshot[a]));
    end
    if (apb.vif.irq) tb_error("IRQ high after the writes");

    // free count after INIT, and the free-count identity after fills
    layout.place(512, 32);
    env.start();
    for (int c = 0; c < POOLS; c++) begin
      read_pool(c, pool);
      if (pool[0] != layout.pool_count[c] || pool[1] != 0)
        tb_error($sformatf("pool %0d after INIT: free %0d and stack depth %0d, expected %0d and 0", c, pool[0],
                           pool[1], layout.pool_count[c]));
      if (pool[0] != pool[1] + pool[3] + layout.pool_count[c] - pool[2])
        tb_error($sformatf("pool %0d after INIT: free count is not depth + cached + count - bump", c));
    end
    materialize(1, 9);
    read_pool(0, pool);
    if (pool[0] != bm_free_frames()) tb_error($sformatf("%0d free frames after 9 fills, expected %0d", pool[0],
                                                        bm_free_frames()));
    if (pool[0] != pool[1] + pool[3] + layout.pool_count[0] - pool[2])
      tb_error("frame pool after fills: free count is not depth + cached + count - bump");
    env.flush_and_check();
  endtask

  // Reads and writes of ones at byte offsets 1 to 3 of mapped and unmapped words, with the block disabled and
  // idle so that a layout register, CTRL, CMD or a clear would show a write that took effect. The model decides
  // PSLVERR, an access with PSLVERR reads as zero, and every register keeps its value.
  task automatic regs_unaligned();
    bit [11:0] probe[$] = '{REG_ID, REG_CTRL, REG_CMD, REG_STATUS, REG_HOST_PAGES, REG_META_BASE, 12'h01C,
                           REG_FRAME_LOW_WM, REG_THRESH, REG_CAP, REG_CAP_INTERVAL, REG_POOL_BASE, REG_STACK_BASE,
                           12'h04C, REG_FREE_COUNT, REG_STAT_LO, REG_STAT_HI, REG_STAT_LO + 12'h8, REG_ERR_COUNT,
                           REG_ERR_CLEAR, REG_ERR_FIRST_INFO, REG_ERR_LAST_ADDR_HI, 12'h330, REG_IRQ_STATUS,
                           REG_IRQ_ENABLE, 12'h348, 12'hFFC};
    bit [31:0] held[$];
    bit [31:0] data;
    bit slverr;
    int unsigned checked = 0;
    layout.place(1024, 64);
    env.start();
    write_now(line_addr(3, 1));
    read_now(line_addr(3, 0), 1);
    read_now(line_addr(layout.host_pages + 2, 0), 0, BURST_INCR, 5);
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    foreach (probe[i]) begin
      apb.read(probe[i], data, regs_apb_error(int'(probe[i])) != 0);
      held.push_back(data);
    end
    if (held[18] == 0 || held[23] == 0 || held[17] == 0)
      tb_error("testbench: ERR_COUNT, IRQ_STATUS or statistics counter 1 is zero, so a clear would not show");

    foreach (probe[i])
      for (int offset = 1; offset < 4; offset++) begin
        bit [11:0] addr = probe[i] + 12'(offset);
        bit expected = regs_apb_error(int'(addr)) != 0;
        apb.transfer(0, addr, 0, data, slverr);
        if (slverr != expected || (slverr && data != 0))
          tb_error($sformatf("read of %h: PSLVERR %0d data %h, expected PSLVERR %0d", addr, slverr, data, expected));
        apb.transfer(1, addr, '1, data, slverr);
        if (slverr != expected) tb_error($sformatf("write of %h: PSLVERR %0d, expected %0d", addr, slverr, expected));
        checked += expected;
      end
    tb_note($sformatf("%0d accesses at byte offsets 1 to 3 answered with PSLVERR", 2 * checked));

    // STATUS bit 0 is idle, which may change, and a STAT_HI read returns the high bits latched by the last STAT_LO
    foreach (probe[i]) begin
      apb.read(probe[i], data, regs_apb_error(int'(probe[i])) != 0);
      if (data != held[i] && probe[i] != REG_STATUS)
        tb_error($sformatf("register %h is %h after the unaligned accesses, was %h", probe[i], data, held[i]));
    end
    expect_reg(REG_STATUS, 32'h7e, 32'h2, "STATUS after the unaligned accesses");
    env.set_enable(1);
    read_now(line_addr(3, 0), 1);
    env.flush_and_check();
  endtask

  // layout registers hold their value while INIT runs or ENABLE is set, and other registers take writes
  task automatic layout_lock();
    bit [11:0] locked[$];
    bit [31:0] held[$];
    bit [31:0] status;
    bit [31:0] data;
    bit completed = 0;
    layout.place(16384, 64);
    env.program_layout();
    env.wait_status(ST_IDLE, 1);
    locked = '{REG_HOST_PAGES, REG_DRAM_PAGES, REG_META_BASE};
    for (int c = 0; c < POOLS; c++) begin
      locked.push_back(REG_POOL_BASE + 12'(16 * c));
      locked.push_back(REG_POOL_COUNT + 12'(16 * c));
      locked.push_back(REG_STACK_BASE + 12'(16 * c));
    end
    foreach (locked[i]) begin
      apb.read(locked[i], data);
      held.push_back(data);
    end

    // while INIT clears 256 KB of metadata
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_ERR_CLEAR, 1);
    env.command_busy = 1;
    env.initialized = 0;
    apb.write(REG_CMD, 32'(1) << CMD_INIT);
    apb.read(REG_STATUS, status);
    if (!status[ST_INIT_BUSY]) tb_error($sformatf("STATUS %h just after INIT", status));
    foreach (locked[i]) apb.write(locked[i], held[i] ^ 32'h0000_0108);
    apb.write(REG_THRESH, 32'h0000_2a15);
    apb.write(REG_EPOCH_LEN, 32'd777);
    apb.write(REG_CTRL, 1);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    apb.read(REG_STATUS, status);
    if (!status[ST_INIT_BUSY]) tb_error("INIT finished before the register writes were checked");
    if (status[ST_FLUSH_BUSY]) tb_error("FLUSH accepted while INIT runs");
    foreach (locked[i]) expect_reg(locked[i], '1, held[i], "layout register written during INIT");
    expect_reg(REG_THRESH, '1, 32'h0000_2a15, "THRESH written during INIT");
    expect_reg(REG_EPOCH_LEN, '1, 777, "EPOCH_LEN written during INIT");
    expect_reg(REG_CTRL, '1, 0, "CTRL.ENABLE written during INIT");
    expect_error_count(2, 0, "ENABLE and FLUSH written during INIT");
    expect_record(0, CAUSE_CMD_REFUSED, 32'(1) << REFUSED_ENABLE, 0, "ENABLE written during INIT", 0);
    expect_record(1, CAUSE_CMD_REFUSED, 32'(1) << CMD_FLUSH, 0, "FLUSH written during INIT", 0);
    for (int i = 0; i < 40000 && !completed; i += 16) begin
      apb.read(REG_IRQ_STATUS, data);
      completed = data[IRQ_CMD_DONE];
      env.wait_cycles(12);
    end
    env.command_busy = 0;
    if (!completed) begin
      tb_error("INIT never set CMD_DONE");
      return;
    end
    bm_init();
    apb.read(REG_STATUS, status);
    env.initialized = status[ST_INITIALIZED];
    if (status[6:1] != 6'b000001) tb_error($sformatf("STATUS %h after INIT with the layout held", status));
    apb.write(REG_THRESH, {18'd0, 6'(layout.demote_threshold), 2'd0, 6'(layout.promote_threshold)});
    apb.write(REG_EPOCH_LEN, layout.epoch_len);

    // while ENABLE is set
    env.set_enable(1);
    foreach (locked[i]) apb.write(locked[i], held[i] ^ 32'h0000_0210);
    foreach (locked[i]) expect_reg(locked[i], '1, held[i], "layout register written while enabled");
    write_now(line_addr(5, 2));
    read_now(line_addr(5, 0), 3);
    write_now(line_addr(layout.host_pages - 1, 63));

    // with ENABLE clear and no command busy the writes are taken
    env.set_enable(0);
    foreach (locked[i]) begin
      apb.write(locked[i], held[i] ^ 32'h0000_0420);
      expect_reg(locked[i], '1, held[i] ^ 32'h0000_0420, "layout register written while disabled and idle");
      apb.write(locked[i], held[i]);
    end
    env.set_enable(1);
    read_now(line_addr(5, 0), 3);
    read_now(line_addr(layout.host_pages - 1, 60), 3);
    env.flush_and_check();
  endtask

  // INIT failures that the existing layout test leaves out: a pool region, several checks, and the clear
  task automatic init_fail_case(string what, int unsigned mask, bit memory);
    bit [31:0] status;
    bit completed;
    host_txn txn;
    env.program_layout();
    env.wait_status(ST_IDLE, 1);
    apb.write(REG_ERR_CLEAR, 1);
    env.command(CMD_INIT, completed);
    apb.read(REG_STATUS, status);
    if (status[ST_INITIALIZED] || status[ST_INIT_BUSY] || status[ST_INIT_CFG_ERR] == memory ||
        status[ST_INIT_MEM_ERR] != memory)
      tb_error($sformatf("%s: STATUS %h after INIT", what, status));
    expect_error_count(1, 0, what);
    expect_record(0, CAUSE_INIT_CFG, mask, 0, what, 0);
    irq_status_expect(5'h0e, 5'h0a, what);
    apb.write(REG_CTRL, 1);
    expect_reg(REG_CTRL, '1, 0, {what, ", then ENABLE"});
    expect_last_error(CAUSE_CMD_REFUSED, 32'(1) << REFUSED_ENABLE, 0, {what, ", then ENABLE"}, 0);
    txn = make_read(line_addr(1, 4), 1, BURST_INCR, 7);
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, {what, ", then a read"});
    expect_last_error(CAUSE_DISABLED, 7, line_addr(1, 4), {what, ", then a read"});
  endtask

  task automatic init_mem_error();
    bit [31:0] status;
    layout.place(512, 32);
    layout.pool_base[3] = layout.dram_pages * 8 - 2;
    init_fail_case("extent pool past the end of DRAM", 32'(1) << INIT_CFG_POOL, 0);

    layout.place(512, 32);
    layout.host_pages = 255;
    layout.pool_count[0] = 15;
    init_fail_case("host size and frame count", 32'(1) << 0 | 32'(1) << 3, 0);

    layout.place(1024, 32);
    mem.clear_failures();
    mem.inject_write_error(longint'(layout.meta_base) * 512 + 4096, 64);
    init_fail_case("BRESP error on the metadata clear", 32'(1) << INIT_CFG_CLEAR, 1);
    if (mem.failed_write_burst.size() == 0) tb_error("the DRAM model sent no BRESP error during INIT");
    mem.clear_errors();

    // a good INIT clears both error bits
    env.start();
    apb.read(REG_STATUS, status);
    if (status[ST_INIT_CFG_ERR] || status[ST_INIT_MEM_ERR]) tb_error($sformatf("STATUS %h after a good INIT", status));
    write_now(line_addr(2, 0), 63);
    read_now(line_addr(2, 0), 63);
    env.flush_and_check();
  endtask

  // interrupts and records of aborted migrations

  task automatic irq_decode();
    int blocks[$];
    host_txn txn;
    cold_start(1024, 64, 48);
    preload_corrupt(300, 2, blocks);
    quiet_knobs();
    apb.write(REG_IRQ_STATUS, 32'h1f);
    txn = make_read(line_addr(301, 16 * blocks[0] + 3), 0, BURST_INCR, 3);
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "read of a broken block");
    env.wait_cycles(8);
    irq_status_expect(5'h1f, 5'h12, "read of a broken block");
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
    irq_bit_check(IRQ_DECODE, "DECODE");
    env.flush_and_check();
  endtask

  // The aborted migration logs once with the page address and its slot as ID, and the waiting write once with its
  // own address and ID. When both arrive in one cycle only one is recorded.
  task automatic slot_records_check(int cause, longint unsigned page, host_txn write, string what);
    int seen_cause[2];
    int unsigned id[2];
    bit [37:0] addr[2];
    bit valid[2];
    bit is_slot[2];
    bit is_write[2];
    for (int last = 0; last < 2; last++) begin
      read_record(last, seen_cause[last], id[last], addr[last], valid[last]);
      is_slot[last] = valid[last] && seen_cause[last] == cause && id[last] < 8 && addr[last] == line_addr(page, 0);
      is_write[last] = valid[last] && seen_cause[last] == cause && id[last] == write.id &&
          addr[last] == {write.addr[37:6], 6'd0};
      if (!is_slot[last] && !is_write[last])
        tb_error($sformatf("%s: %s record valid %0d cause %0d id %0d addr %h is neither the migration's nor the write's",
                           what, last ? "last" : "first", valid[last], seen_cause[last], id[last], addr[last]));
    end
    if (is_write[0] && !is_write[1]) tb_error($sformatf("%s: the write was recorded before its migration", what));
  endtask

  task automatic mig_mem_case(host_txn txn, longint unsigned page, string what);
    longint unsigned aborted;
    read_stat(STAT_MIG_ERROR, aborted);
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    txn.force_error = 1;
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, what);
    env.wait_cycles(10);
    mem.clear_errors();
    expect_error_count(2, 0, what);
    slot_records_check(CAUSE_MIG_MEM, page, txn, what);
    irq_status_expect(5'h1f, 5'h02, what);
    expect_stat(STAT_MIG_ERROR, aborted, 1, 1, {what, ", migrations aborted by an error"});
    expect_reg(REG_FREE_COUNT, '1, 32'(bm_free_frames()), {what, ", free frames"});
  endtask

  // a zero-page fill whose frame write fails and a promotion whose extent read fails
  task automatic mig_mem_error();
    longint unsigned page;
    host_txn txn;
    cold_start(1024, 64, 48);
    preload_corpora(100, 7);
    quiet_knobs();
    mem.inject_write_error(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    mig_mem_case(make_write(line_addr(40, 7) | 38'h5, 0, BURST_INCR, 9), 40, "fill with a failed frame write");
    read_now(line_addr(40, 0), 63);
    write_now(line_addr(40, 7), 0, BURST_INCR, 9);
    read_now(line_addr(40, 0), 63);

    page = cold_pages[2];
    mem.inject_read_error(longint'(env.cold_loc[page]) * 512, CLASS_BYTES[env.cold_class_of[page]]);
    mig_mem_case(make_write(line_addr(page, 20), 1, BURST_INCR, 11), page, "promotion with a failed extent read");
    if (bm_page_tier(page) != TIER_COLD) tb_error("the model promoted the page");
    read_now(line_addr(page, 0), 63);
    write_now(line_addr(page, 20), 1, BURST_INCR, 11);
    read_now(line_addr(page, 0), 63);
    env.flush_and_check();
  endtask

  // a host cold read whose fetch fails on a beat that holds block 1 alone
  task automatic cold_fetch_error();
    longint unsigned page;
    bit [127:0] entry;
    longint unsigned start;
    longint unsigned decode_errors;
    host_txn txn;
    cold_start(1024, 64, 48);
    preload_corpora(100, 7);
    quiet_knobs();
    page = cold_pages[3];
    entry = env.read_entry(page);
    start = longint'(entry[34:8]) * 512 + longint'(entry[50:40]);
    if (block_beats(entry, 1) < 3) begin
      tb_error($sformatf("testbench: block 1 of page %0d spans %0d beats", page, block_beats(entry, 1)));
      return;
    end
    read_stat(STAT_DECODE_ERROR, decode_errors);
    mem.inject_read_error((start & ~64'h3f) + 64, 64);
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    txn = make_read(line_addr(page, 21) | 38'h7, 0, BURST_INCR, 12);
    txn.force_error = 1;
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "cold read with a failed fetch");
    env.wait_cycles(10);
    expect_error_count(1, 0, "cold read with a failed fetch");
    expect_record(1, CAUSE_HOST_MEM, 12, line_addr(page, 21), "cold read with a failed fetch");
    irq_status_expect(5'h1f, 5'h02, "cold read with a failed fetch");
    expect_stat(STAT_DECODE_ERROR, decode_errors, 0, 0, "cold read with a failed fetch");

    // blocks 0 and 2 do not need the failed beat, and every beat of block 1 does
    read_now(line_addr(page, 3), 3, BURST_INCR, 12);
    read_now(line_addr(page, 40), 7, BURST_WRAP, 12);
    txn = make_read(line_addr(page, 0), 63, BURST_INCR, 13);
    txn.allow_error = 1;
    host.submit(txn);
    wait_txn(txn);
    tb_note($sformatf("whole-page read with a failed fetch in block 1: %0d of 64 beats SLVERR",
                      txn.resp_seen.sum() with (int'(item != RESP_OKAY))));
    foreach (txn.resp_seen[i])
      if (i >= 16 && i < 32 && txn.resp_seen[i] != RESP_SLVERR)
        tb_error($sformatf("whole-page read with a failed fetch in block 1: beat %0d response %0d", i,
                           txn.resp_seen[i]));
    mem.clear_errors();
    read_now(line_addr(page, 16), 15, BURST_INCR, 13);
    env.flush_and_check();
  endtask

  // error log

  // A stream of rejected reads, one a cycle, with ERR_CLEAR landing in its middle one cycle later on every trial.
  // Whatever the cycle, the count must equal the requests from the first record to the last, so an error arriving
  // with the clear is either kept whole or was logged before it.
  task automatic err_clear_stream();
    host_txn txns[$];
    int cause[2];
    int unsigned id[2];
    bit [37:0] addr[2];
    bit valid[2];
    bit [31:0] count;
    int unsigned first_seen[$];
    layout.place(512, 32);
    env.start();
    quiet_knobs();
    for (int trial = 0; trial < 16 && !stop_requested; trial++) begin
      txns.delete();
      for (int i = 0; i < 200; i++) begin
        host_txn txn = make_read(line_addr(layout.host_pages + i, i % 64), 0, BURST_INCR, i);
        txns.push_back(txn);
        host.submit(txn);
      end
      env.wait_cycles(60 + trial);
      apb.write(REG_ERR_CLEAR, 1);
      env.wait_host_idle();
      env.wait_cycles(10);
      apb.read(REG_ERR_COUNT, count);
      for (int last = 0; last < 2; last++) read_record(last, cause[last], id[last], addr[last], valid[last]);
      first_seen.push_back(id[0]);
      if (!valid[0] || !valid[1] || cause[0] != CAUSE_RANGE || cause[1] != CAUSE_RANGE || id[1] != 199 ||
          addr[0] != line_addr(layout.host_pages + id[0], id[0] % 64) || addr[1] != txns[199].addr)
        tb_error($sformatf("trial %0d: records valid %0d %0d cause %0d %0d id %0d %0d addr %h %h", trial, valid[0],
                           valid[1], cause[0], cause[1], id[0], id[1], addr[0], addr[1]));
      else if (id[0] == 0) tb_error($sformatf("trial %0d: the clear came before the stream", trial));
      else if (count[15:0] != 200 - id[0])
        tb_error($sformatf("trial %0d: ERR_COUNT %0d with request %0d the first record, expected %0d", trial,
                           count[15:0], id[0], 200 - id[0]));
    end
    tb_note($sformatf("first record after the clear, per trial: %p", first_seen));
    for (int i = 1; i < first_seen.size(); i++)
      if (first_seen[i] < first_seen[i-1]) tb_error("a later clear left an earlier first record");
    env.flush_and_check();
  endtask

  // fatal state

  // a dirty entry evicted from its set while the write-back of its line fails (the line is returned)
  task automatic enter_fatal_wb(longint unsigned page, output longint unsigned line);
    host_txn txn;
    longint when;
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'h1f);
    apb.write(REG_IRQ_ENABLE, 32'h1f & ~(32'(1) << IRQ_FATAL) & ~(32'(1) << IRQ_ERROR));
    write_now(line_addr(page, 0));
    line = (longint'(layout.meta_base) * 512 + page * 16) & ~64'h3f;
    mem.clear_failures();
    mem.inject_write_error(line, 64);
    for (int k = 1; k <= 7; k++) begin
      txn = make_read(line_addr(page + 512 * k, 0));
      txn.allow_error = 1;
      host.submit(txn);
    end
    env.wait_host_idle();
    env.wait_cycles(200);
    if (mem.first_failure(1, line, 64, when) < 0) tb_error("the DRAM model sent no error on the write-back");
    irq_status_expect(5'h04, 5'h04, "write-back error with FATAL masked");
    apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_FATAL);
    env.wait_cycles(2);
    if (!apb.vif.irq) tb_error("IRQ low with FATAL enabled");
    expect_reg(REG_STATUS, 32'(1) << ST_FATAL, 32'(1) << ST_FATAL, "STATUS after a write-back error");
    mem.clear_errors();
  endtask

  // the record of a failed write-back names the DRAM address of the line, having no host request
  task automatic fatal_wb_record();
    longint unsigned line;
    layout.place(4096, 64);
    env.start();
    materialize(1, 4);
    enter_fatal_wb(70, line);
    expect_fatal(CAUSE_FATAL_WB, line, 64, 1, "write-back error");
    fatal_requests("request after a write-back error");
    leave_fatal();
  endtask

  // A write-back or spill error with every page eligible for demotion: no migration runs until INIT, an INIT that
  // fails still leaves the fatal state, and demotions run again after a good INIT.
  task automatic fatal_stops_migration(bit spill);
    longint unsigned line;
    bit [31:0] pool[4];
    longint unsigned counts_before[3];
    longint unsigned counts_after[3];
    longint unsigned count_base;
    longint unsigned moved;
    bit [31:0] free[2];
    bit [31:0] status;
    bit completed;
    host_txn txn;
    demote_start(4096, 64, 24);
    for (int i = 0; i < 8; i++) write_corpus_page(1 + i, CORPUS_TEXT, 1600 + i);
    ownership_check("before the error");
    if (spill) begin
      // fills whose frame writes fail leave their frames in the pointer cache, and FLUSH spills them
      abort_fills(100, 8);
      read_pool(0, pool);
      if (pool[3] == 0) tb_error("no free frame pointer is held on chip, so FLUSH has nothing to spill");
      env.set_enable(0);
      env.wait_status(ST_IDLE, 1);
      line = longint'(layout.stack_base[0]) * 512;
      mem.clear_failures();
      mem.inject_write_error(line, longint'(layout.pool_count[0]) * 4);
      apb.write(REG_ERR_CLEAR, 1);
      apb.write(REG_IRQ_STATUS, 32'h1f);
      apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_FATAL);
      apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
      env.wait_status(ST_FLUSH_BUSY, 0);
      env.wait_status(ST_IDLE, 1);
      expect_fatal(CAUSE_FATAL_SPILL, line, longint'(layout.pool_count[0]) * 4, 1, "spill error");
      mem.clear_errors();
      env.set_enable(1);
    end else begin
      enter_fatal_wb(70, line);
      expect_record(0, CAUSE_FATAL_WB, 0, 0, "write-back error", 0);
    end

    read_stat(STAT_ZERO_FILL, counts_before[0]);
    read_stat(STAT_PROMOTE, counts_before[1]);
    read_stat(STAT_DEMOTE, counts_before[2]);
    apb.read(REG_FREE_COUNT, free[0]);
    demotion_on();
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd1});
    fatal_requests("request in the fatal state");
    txn = make_write(line_addr(300, 9), 0, BURST_INCR, 12);
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "write to a zero page in the fatal state");
    for (int n = 0; n < 4; n++) read_now(line_addr(1, n), 0, BURST_INCR, 13);
    env.wait_cycles(30000);
    read_stat(STAT_ZERO_FILL, counts_after[0]);
    read_stat(STAT_PROMOTE, counts_after[1]);
    read_stat(STAT_DEMOTE, counts_after[2]);
    apb.read(REG_FREE_COUNT, free[1]);
    if (counts_after != counts_before || free[1] != free[0])
      tb_error($sformatf("in the fatal state: fills, promotions and demotions went from %p to %p, free frames from %0d to %0d",
                         counts_before, counts_after, free[0], free[1]));
    demotion_off();
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'd63});

    // an INIT that fails its layout check still leaves the fatal state
    env.set_enable(0);
    env.wait_status(ST_IDLE, 1);
    layout.host_pages = 255;
    env.program_layout();
    env.command(CMD_INIT, completed);
    apb.read(REG_STATUS, status);
    if (status[ST_FATAL] || !status[ST_INIT_CFG_ERR] || status[ST_INITIALIZED])
      tb_error($sformatf("STATUS %h after a failed INIT in the fatal state", status));
    bm_set_fatal(0);
    txn = make_read(line_addr(2, 0), 0, BURST_INCR, 14);
    host.submit(txn);
    wait_txn(txn);
    env.wait_cycles(4);
    expect_last_error(CAUSE_DISABLED, 14, line_addr(2, 0), "read after the failed INIT");

    // demotions run again after a good INIT
    layout.host_pages = 4096;
    env.start();
    demote_pages.delete();
    for (int i = 0; i < 8; i++) write_corpus_page(1 + i, CORPUS_TEXT, 1610 + i);
    ownership_check("after INIT");
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    demotion_settle(count_base, moved);
    demotion_off();
    if (moved == 0) tb_error("no demotion after INIT left the fatal state");
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // No migration starts while ENABLE is clear. A CAP_INTERVAL of 0 acts as 1, so a cap of one beat per interval
  // lets the demotions of eight pages through, far more than the bucket's 128 tokens.
  task automatic demote_gates();
    longint unsigned count_base;
    longint unsigned beats_base;
    longint unsigned beats;
    longint unsigned moved;
    longint start_cycle;
    demote_start(1024, 64, 24);
    for (int i = 0; i < 8; i++) write_corpus_page(40 + i, CORPUS_TEXT, 1800 + i);
    ownership_check("before demotion", 0);
    read_stat(STAT_DEMOTE, count_base);
    demotion_on();
    env.wait_cycles(30000);
    expect_stat(STAT_DEMOTE, count_base, 0, 0, "demotions while disabled");
    expect_stat(STAT_PROMOTE, 0, 0, 0, "promotions while disabled");

    apb.write(REG_CAP, 1);
    apb.write(REG_CAP_INTERVAL, 0);
    expect_reg(REG_CAP_INTERVAL, '1, 0, "CAP_INTERVAL written with 0");
    read_stat(STAT_MIG_BEATS, beats_base);
    start_cycle = cycle;
    env.set_enable(1);
    demotion_settle(count_base, moved);
    read_stat(STAT_MIG_BEATS, beats);
    demotion_off();
    tb_note($sformatf("CAP_INTERVAL 0: %0d demotions and %0d migration beats in %0d cycles", moved, beats - beats_base,
                      cycle - start_cycle));
    if (moved < 8) tb_error($sformatf("%0d of 8 text pages demoted with a cap of one beat per cycle", moved));
    if (beats - beats_base > 128 + (cycle - start_cycle + 1))
      tb_error("migration beats exceed one per cycle with a CAP_INTERVAL of 0");
    apb.write(REG_CAP, 32'h8000_0000);
    apb.write(REG_CAP_INTERVAL, 1);
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // watermarks

  // Demotions start below FRAME_LOW_WM and stop once FRAME_HIGH_WM frames are free. Migrations admitted before the
  // stop may finish, so up to eight more are allowed.
  task automatic wm_round(int unsigned low, int unsigned high, string what);
    longint unsigned count_base;
    longint unsigned moved;
    bit [31:0] free;
    apb.read(REG_FREE_COUNT, free);
    read_stat(STAT_DEMOTE, count_base);
    if (free >= low) tb_error($sformatf("testbench: %0d frames free, low watermark %0d", free, low));
    demotion_settle(count_base, moved);
    apb.read(REG_FREE_COUNT, free);
    tb_note($sformatf("%s: %0d demotions, %0d frames free, watermarks %0d and %0d", what, moved, free, low, high));
    if (free < high) tb_error($sformatf("%s: demotions stopped with %0d frames free, below %0d", what, free, high));
    if (free > high + 8) tb_error($sformatf("%s: %0d frames free, more than 8 past the high watermark", what, free));

    // between the watermarks nothing starts
    read_stat(STAT_DEMOTE, count_base);
    env.wait_cycles(20000);
    expect_stat(STAT_DEMOTE, count_base, 0, 0, {what, ", demotions between the watermarks"});
  endtask

  task automatic wm_high_stop();
    bit [31:0] free;
    int unsigned low;
    demote_start(1024, 64, 24);
    for (int i = 0; i < 24; i++) write_corpus_page(100 + i, CORPUS_TEXT + i % 2, 1700 + i);
    ownership_check("before demotion");
    apb.read(REG_FREE_COUNT, free);
    low = free + 1;
    apb.write(REG_THRESH, {18'd0, 6'd63, 2'd0, 6'(layout.promote_threshold)});
    apb.write(REG_FRAME_HIGH_WM, low + 3);
    apb.write(REG_FRAME_LOW_WM, low);
    wm_round(low, low + 3, "first round");

    // fills take the free count below the low watermark again
    apb.read(REG_FREE_COUNT, free);
    for (int i = 0; i <= free - low; i++) write_now(line_addr(300 + i, i % 64), 0, BURST_INCR, i % 8);
    wm_round(low, low + 3, "after fills");
    demotion_off();
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // statistics of the LZ4 units

  // beats of the extent that hold block k, including the neighbours' bytes in its first and last beat
  function automatic int unsigned block_beats(bit [127:0] entry, int block);
    longint unsigned start = longint'(entry[34:8]) * 512;
    longint unsigned length = longint'(entry[40+11*block+:11]);
    for (int k = 0; k < block; k++) start += longint'(entry[40+11*k+:11]);
    return int'(((start + length - 1) >> 6) - (start >> 6) + 1);
  endfunction

  function automatic int unsigned stored_lines(bit [127:0] entry);
    int unsigned bytes = 0;
    for (int k = 0; k < 4; k++) bytes += int'(entry[40+11*k+:11]);
    return (bytes + 63) / 64;
  endfunction

  task automatic clear_stats();
    longint unsigned value;
    for (int n = 0; n < STATS; n++) apb.write(REG_STAT_LO + 12'(8 * n), 0);
    for (int n = 0; n < STATS; n++) begin
      read_stat(n, value);
      if (value != 0) tb_error($sformatf("counter %0d is %0d after its clear", n, value));
    end
  endtask

  task automatic expect_codec(longint unsigned enc_in, longint unsigned enc_out, longint unsigned dec_in,
                              longint unsigned dec_out, string what);
    longint unsigned seen[4];
    longint unsigned expected[4];
    expected = '{enc_in, enc_out, dec_in, dec_out};
    env.wait_cycles(20);
    for (int k = 0; k < 4; k++) read_stat(STAT_ENC_IN + k, seen[k]);
    tb_note($sformatf("%s: counters 15 to 18 are %p, expected %p", what, seen, expected));
    if (seen != expected) tb_error($sformatf("%s: counters 15 to 18 are %p, expected %p", what, seen, expected));
  endtask

  // Cold reads decode exactly the blocks they cover, and a write-triggered promotion decodes all four. The beats
  // come from the lengths liblz4 gave the preloaded pages.
  task automatic stats_codec_read();
    longint unsigned beats = 0;
    longint unsigned lines = 0;
    int unsigned reads = 0;
    int unsigned writes = 0;
    cold_start(1024, 64, 48);
    preload_corpora(100, 3);
    quiet_knobs();
    clear_stats();

    foreach (cold_pages[i]) begin
      longint unsigned page = cold_pages[i];
      bit [127:0] entry = env.read_entry(page);
      for (int block = 0; block < 4; block++) begin
        read_now(line_addr(page, 16 * block + $urandom_range(15, 0)), 0, BURST_INCR, i % 8);
        beats += block_beats(entry, block);
        lines += 16;
      end
      read_now(line_addr(page, 30), 3, BURST_INCR, i % 8);
      beats += block_beats(entry, 1) + block_beats(entry, 2);
      read_now(line_addr(page, 50), 7, BURST_WRAP, i % 8);
      beats += block_beats(entry, 3);
      read_now(line_addr(page, 0), 63, BURST_INCR, i % 8);
      for (int block = 0; block < 4; block++) beats += block_beats(entry, block);
      lines += 16 * 7;
      reads += 7;
    end
    expect_codec(0, 0, beats, lines, "cold reads");

    // promotions by a write, then reads of the hot page
    for (int i = 1; i < 5; i++) begin
      longint unsigned page = cold_pages[i];
      bit [127:0] entry = env.read_entry(page);
      write_now(line_addr(page, 13 * i + 3), 0, BURST_INCR, 2);
      for (int block = 0; block < 4; block++) beats += block_beats(entry, block);
      lines += 64;
      writes++;
      read_now(line_addr(page, 0), 63, BURST_INCR, 3);
    end
    expect_codec(0, 0, beats, lines, "promotions");
    expect_stat(STAT_READ_COLD, 0, reads, reads, "reads of cold pages");
    expect_stat(STAT_WRITE_COLD, 0, writes, writes, "writes to cold pages");
    expect_stat(STAT_PROMOTE, 0, writes, writes, "promotions");
    expect_stat(STAT_DECODE_ERROR, 0, 0, 0, "blocks failing validation");
    env.flush_and_check();
    expect_codec(0, 0, beats, lines, "after FLUSH");
  endtask

  // Every page the scanner offers is compressed once: 64 lines in, and for a page that goes cold the lines of its
  // extent out. The extent lengths are taken from DRAM only after the image check has decoded every cold extent
  // with liblz4.
  task automatic stats_codec_demote();
    longint unsigned moved;
    longint unsigned lines_in = 0;
    longint unsigned lines_out = 0;
    longint unsigned demoted = 0;
    longint unsigned beats = 0;
    longint unsigned cold_page = 0;
    bit [127:0] cold_entry;
    demote_start(1024, 96, 24);
    for (int kind = CORPUS_ZERO; kind <= CORPUS_RANDOM; kind++) write_corpus_page(100 + kind, kind, 1500 + kind);
    write_corpus_page(106, CORPUS_TEXT, 1510);
    write_corpus_page(107, CORPUS_POINTER, 1511);
    void'(cold_pack_blocks(CORPUS_RANDOM, CORPUS_ZERO, CORPUS_RANDOM, CORPUS_ZERO, 1520));
    env.write_image(108, 3);
    demote_pages.push_back(108);
    demote_kind[108] = -1;
    ownership_check("before demotion");
    clear_stats();

    demotion_on();
    demotion_settle(0, moved);
    demotion_off();
    ownership_check("demoted");
    expect_demoted_tiers("demoted");
    foreach (demote_pages[i]) begin
      longint unsigned page = demote_pages[i];
      bit [127:0] entry = dram_entry(page);
      if (entry[1:0] == 1 && entry[3:2] == 0) begin
        tb_error($sformatf("page %0d is hot and unmarked after demotion settled", page));
        continue;
      end
      lines_in += 64;
      if (entry[1:0] != 1) demoted++;
      if (entry[1:0] == 2) begin
        lines_out += stored_lines(entry);
        if (cold_page == 0) begin
          cold_page = page;
          cold_entry = entry;
        end
      end
    end
    expect_codec(lines_in, lines_out, 0, 0, "demotions");
    expect_stat(STAT_DEMOTE, 0, demoted, demoted, "demotions committed");

    // a promotion of one of them decodes the lengths the compressor chose
    if (cold_page == 0) begin
      tb_error("no page went cold");
      return;
    end
    write_now(line_addr(cold_page, 33), 0, BURST_INCR, 4);
    for (int block = 0; block < 4; block++) beats += block_beats(cold_entry, block);
    expect_codec(lines_in, lines_out, beats, 64, "promotion of a demoted page");
    read_every_line(demote_pages);
    ownership_check("end of test");
  endtask

  // statistics counter preset and carry watch, driven by the testbench top through the counter array of the
  // register block, the one internal name the testbench uses
  static bit stat_preset_pending;
  static int unsigned stat_preset_index;
  static bit [47:0] stat_preset_value;
  static int unsigned stat_width;
  static bit stat_watch_on;
  static bit stat_setup_flag;
  static bit stat_access_flag;
  static bit [47:0] stat_held;
  static int unsigned carry_at_setup;
  static int unsigned carry_at_access;
  static bit stat_clear_flag;
  static bit [47:0] stat_before;
  static int unsigned clears_seen;
  static int unsigned clears_moving;
  static int unsigned clears_nonzero;

  // posedge: a read of STAT_LO of the watched counter in its setup or access phase
  static function void stat_phase(bit psel, bit penable, bit pwrite, bit [11:0] paddr);
    bit watched = psel && !pwrite && paddr == REG_STAT_LO + 12'(8 * stat_preset_index);
    stat_setup_flag = watched && !penable;
    stat_access_flag = watched && penable;
    stat_clear_flag = psel && penable && pwrite && paddr == REG_STAT_LO + 12'(8 * stat_preset_index);
  endfunction

  // negedge: the counter as it stands in this cycle, so a change of its high bits is a carry at the last edge
  static function void stat_sample(bit [47:0] value);
    if (stat_watch_on && value[47:32] != stat_held[47:32]) begin
      if (stat_setup_flag) carry_at_setup++;
      if (stat_access_flag) carry_at_access++;
    end

    // a clear at the last edge leaves zero even when the counter was counting in that cycle
    if (stat_watch_on && stat_clear_flag) begin
      clears_seen++;
      if (value != 0) clears_nonzero++;
      if (stat_held != stat_before) clears_moving++;
    end
    stat_before = stat_held;
    stat_held = stat_preset_pending ? stat_preset_value : value;
  endfunction

  task automatic stat_preset(int n, bit [47:0] value);
    longint unsigned seen;
    stat_preset_index = n;
    stat_preset_value = value;
    stat_preset_pending = 1;
    while (stat_preset_pending && !stop_requested) @(posedge env.host_vif.clk);
    read_stat(n, seen);
    if (48'(seen) != value) tb_error($sformatf("counter %0d reads %h after a preset to %h", n, seen, value));
  endtask

  task automatic stat_read_pair(int n, int unsigned gap, bit back_to_back, output bit [47:0] value);
    bit [31:0] low;
    bit [31:0] high;
    bit slverr;
    apb.transfer(0, REG_STAT_LO + 12'(8 * n), 0, low, slverr, back_to_back);
    if (slverr) tb_error($sformatf("STAT_LO(%0d) read with PSLVERR", n));
    if (gap > 0) env.wait_cycles(gap);
    apb.transfer(0, REG_STAT_HI + 12'(8 * n), 0, high, slverr, gap == 0);
    if (slverr) tb_error($sformatf("STAT_HI(%0d) read with PSLVERR", n));
    value = {high[15:0], low};
  endtask

  // Counter 0 (reads of a zero page) is preset a few counts short of a carry out of its low word, and zero-page
  // reads stream one per cycle while STAT_LO and STAT_HI are read in pairs at random offsets, so the carry falls
  // on every cycle of the pairs over the trials. Every pair must be a value the counter held, and the counter must
  // end exactly one count per read above its preset.
  task automatic stat_hi_carry();
    localparam int unsigned TRIALS = 240;
    localparam int unsigned STREAM = 40;
    localparam int unsigned PAIRS = 10;
    int unsigned pairs_checked = 0;
    int unsigned wraps = 0;
    bit [15:0] high;
    bit [47:0] preset;
    bit [47:0] offset;
    bit [47:0] offset_seen;
    bit [47:0] value;
    int unsigned gap;
    int unsigned accepted;
    host_txn txn;
    host_txn stream[$];
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    if (stat_width != 48) tb_error($sformatf("a statistics counter holds %0d bits, expected 48", stat_width));
    stat_watch_on = 1;

    // Variables are declared at task level, because Verilator can free a variable declared in a loop of a task
    // twice once the task has waited.
    for (int unsigned t = 0; t < TRIALS && !stop_requested; t++) begin
      high = t % 8 == 7 ? 16'd0 : 16'($urandom_range(16'hffff, 1));
      preset = {high, 32'd0} - 48'($urandom_range(24, 1));
      offset_seen = 0;
      stream.delete();

      // presets counter 0 through its register, the block idle, so only the reads below move it
      env.wait_host_idle();
      env.wait_cycles(4);
      stat_preset(STAT_READ_ZERO, preset);
      for (int unsigned i = 0; i < STREAM; i++) begin
        txn = make_read(line_addr(100 + (t + i) % 200, $urandom_range(63, 0)), 0, BURST_INCR, $urandom_range(15, 0));
        stream.push_back(txn);
        host.submit(txn);
      end
      env.wait_cycles($urandom_range(4, 0));
      for (int unsigned k = 0; k < PAIRS && !stop_requested; k++) begin
        gap = percent_roll() < 70 ? 0 : $urandom_range(2, 1);
        stat_read_pair(STAT_READ_ZERO, gap, k > 0 && percent_roll() < 60, value);
        accepted = 0;
        foreach (stream[i]) if (stream[i].accepted) accepted++;
        offset = value - preset;
        pairs_checked++;
        if (offset > 48'(accepted) || offset < offset_seen)
          tb_error($sformatf("trial %0d pair %0d: counter 0 read as %h, preset %h, %0d reads accepted, %0d counted before",
                             t, k, value, preset, accepted, offset_seen));
        offset_seen = offset;
      end
      foreach (stream[i]) wait_txn(stream[i]);
      stat_read_pair(STAT_READ_ZERO, 0, 0, value);
      if (value != preset + 48'(STREAM))
        tb_error($sformatf("trial %0d: counter 0 is %h after %0d reads from a preset of %h", t, value, STREAM, preset));
      if (value < preset) wraps++;
    end
    stat_watch_on = 0;
    tb_note($sformatf("%0d pairs read, carries in the STAT_LO setup phase %0d, in its access phase %0d, %0d trials across the 48-bit wrap",
                      pairs_checked, carry_at_setup, carry_at_access, wraps));
    if (carry_at_setup == 0) tb_error("no carry out of the low word came in the setup phase of a STAT_LO read");
    if (carry_at_access == 0) tb_error("no carry out of the low word came in the access phase of a STAT_LO read");
    env.flush_and_check();
  endtask

  // Zero-page reads stream one per cycle while STAT_LO(0) is written at random times, so many clears land in a
  // cycle in which the counter also counts. The counter is watched through its register in the register block and
  // must be zero in the cycle after every clear. Once the reads have ended, a clear must leave zero and the next
  // reads must count from it.
  task automatic stat_clear_increment();
    localparam int unsigned TRIALS = 12;
    localparam int unsigned STREAM = 240;
    longint unsigned value;
    host_txn txn;
    host_txn stream[$];
    layout.place(1024, 64);
    env.start();
    quiet_knobs();
    stat_preset_index = STAT_READ_ZERO;
    stat_watch_on = 1;
    for (int unsigned t = 0; t < TRIALS && !stop_requested; t++) begin
      stream.delete();
      for (int unsigned i = 0; i < STREAM; i++) begin
        txn = make_read(line_addr(100 + (t + i) % 200, $urandom_range(63, 0)), 0, BURST_INCR, $urandom_range(15, 0));
        stream.push_back(txn);
        host.submit(txn);
      end
      while (!stream[STREAM-1].accepted && !stop_requested) begin
        env.wait_cycles($urandom_range(12, 0));
        apb.write(REG_STAT_LO + 12'(8 * STAT_READ_ZERO), $urandom());
      end
      foreach (stream[i]) wait_txn(stream[i]);
      env.wait_cycles(20);
      apb.write(REG_STAT_LO + 12'(8 * STAT_READ_ZERO), 0);
      read_stat(STAT_READ_ZERO, value);
      if (value != 0) tb_error($sformatf("trial %0d: counter 0 is %0d after a clear with the block idle", t, value));
      read_now(line_addr(100 + t, 0), 0);
      read_now(line_addr(101 + t, 0), 3);
      read_stat(STAT_READ_ZERO, value);
      if (value != 2) tb_error($sformatf("trial %0d: counter 0 is %0d after two reads from a clear", t, value));
    end
    stat_watch_on = 0;
    tb_note($sformatf("%0d clears watched, %0d while the counter was counting, %0d left it nonzero", clears_seen,
                      clears_moving, clears_nonzero));
    if (clears_nonzero != 0)
      tb_error($sformatf("%0d of %0d clears did not leave counter 0 at zero", clears_nonzero, clears_seen));
    if (clears_moving < 10) tb_error($sformatf("only %0d clears met a counting cycle", clears_moving));
    else meet_cover.sample(MEET_STAT_CLEAR);
    env.flush_and_check();
  endtask

  // dispatch of the tests that reach the error paths of the migration engine and the decompressor
  task automatic run_cov(string name, output bit found);
    found = 1;
    case (name)
      "demote_faults": demote_faults();
      "cold_faults": cold_faults();
      "stress_mixed": stress_mixed();
      default: found = 0;
    endcase
  endtask

  // waits until a statistics counter has moved by at least want
  task automatic wait_stat_moved(int n, longint unsigned base, longint unsigned want, int unsigned limit,
                                 string what);
    longint unsigned value = base;
    for (int unsigned waited = 0; waited < limit && value - base < want && !stop_requested; waited += 500) begin
      env.wait_cycles(500);
      read_stat(n, value);
    end
    tb_note($sformatf("%s: counter %0d moved by %0d", what, n, value - base));
    if (value - base < want)
      tb_error($sformatf("%s: counter %0d moved by %0d in %0d cycles, expected %0d", what, n, value - base, limit,
                         want));
  endtask

  // demotions stopped, the slots given time to finish, and the injected errors removed
  task automatic demotion_stop();
    demotion_off();
    env.wait_cycles(4000);
    mem.clear_errors();
  endtask

  // Demotions under memory errors, with the exact extent classes nearly empty, and with host writes landing
  // mid-demotion. The scanner offers the same pages again after every abort, and the moving slot order spreads
  // the aborts over every slot. Pages keep their data throughout.
  task automatic demote_faults();
    longint unsigned base;
    longint unsigned moved;
    longint unsigned frames_low;
    longint unsigned frames_bytes;
    layout.place(1024, 96, 40);
    for (int c = 1; c < POOLS - 1; c++) layout.pool_count[c] = 1;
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
    quiet_knobs();

    // text pages, and pages of one random block and three text blocks that need the 3 KB class
    for (int n = 0; n < 12; n++) write_corpus_page(100 + n, CORPUS_TEXT, 800 + n);
    for (int n = 0; n < 8; n++) begin
      longint unsigned page = 120 + n;
      void'(cold_pack_blocks(CORPUS_RANDOM, CORPUS_TEXT, CORPUS_TEXT, CORPUS_TEXT, 900 + n));
      env.write_image(page, n);
      demote_pages.push_back(page);
      demote_kind[page] = CORPUS_TEXT;
    end
    ownership_check("before demotion");
    frames_low = longint'(layout.pool_base[0]) * 512;
    frames_bytes = longint'(layout.pool_count[0]) * 4096;

    // the compressor's frame reads fail
    read_stat(STAT_MIG_ERROR, base);
    mem.inject_read_error(frames_low, frames_bytes);
    demotion_on();
    wait_stat_moved(STAT_MIG_ERROR, base, 24, 200000, "frame read errors");
    demotion_stop();
    ownership_check("after frame read errors");
    read_every_line(demote_pages);

    // the extent writes fail
    read_stat(STAT_MIG_ERROR, base);
    for (int c = 1; c < POOLS; c++)
      mem.inject_write_error(longint'(layout.pool_base[c]) * 512,
                             longint'(layout.pool_count[c]) * POOL_UNITS[c] * 512);
    demotion_on();
    wait_stat_moved(STAT_MIG_ERROR, base, 24, 200000, "extent write errors");
    demotion_stop();
    ownership_check("after extent write errors");
    read_every_line(demote_pages);

    // one extent of each exact class, so most demotions keep the token's 3 KB extent, with host writes
    // abandoning some of them
    read_stat(STAT_DEMOTE, base);
    busy_knobs();
    demotion_on();
    for (int i = 0; i < 300 && !stop_requested; i++) begin
      longint unsigned page = demote_pages[$urandom_range(demote_pages.size() - 1, 0)];
      while (host.pending >= 4 && !stop_requested) @(posedge env.host_vif.clk);
      host.submit(make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, $urandom_range(7, 0), 1));
      env.wait_cycles($urandom_range(400, 20));
    end
    env.wait_host_idle();
    demotion_settle(base, moved);
    demotion_off();
    quiet_knobs();
    tb_note($sformatf("%0d demotions committed with the exact classes nearly empty", moved));
    if (moved == 0) tb_error("no demotion was committed with the exact classes nearly empty");
    read_every_line(demote_pages);
    ownership_check("exact classes nearly empty");
    write_back_hot("exact classes nearly empty, written back");
    ownership_check("exact classes nearly empty, written back");
  endtask

  // stored bytes of one block, saved before a test edits them and written back after
  typedef struct {
    longint unsigned addr;
    bit [511:0] data;
  } saved_line_t;

  function automatic void put_stream(longint unsigned addr, byte unsigned stream[$], output saved_line_t saved[$]);
    saved.delete();
    for (longint unsigned line = addr & ~64'h3f; line < addr + stream.size(); line += 64) begin
      saved_line_t entry;
      bit [511:0] data = '0;
      longint unsigned strobe = 0;
      entry.addr = line;
      dram_read_line(line, entry.data);
      saved.push_back(entry);
      for (int b = 0; b < 64; b++)
        if (line + b >= addr && line + b < addr + stream.size()) begin
          data[8*b+:8] = stream[line+b-addr];
          strobe |= longint'(1) << b;
        end
      dram_write_line(line, data, strobe);
    end
  endfunction

  function automatic void restore_stream(saved_line_t saved[$]);
    foreach (saved[i]) dram_write_line(saved[i].addr, saved[i].data, '1);
  endfunction

  // A block of exactly length bytes: one token with an extended literal run and the given match nibble, the
  // literals, then tail. Returns 0 when no literal count fits the length.
  function automatic bit make_stream(int unsigned length, bit [3:0] match_nibble, byte unsigned tail[$],
                                     output byte unsigned stream[$]);
    stream.delete();
    for (int unsigned extension = 1; extension <= 4; extension++) begin
      int literals = int'(length) - 1 - int'(extension) - tail.size();
      int value = literals - 15;
      if (value < 0 || value / 255 + 1 != int'(extension)) continue;
      stream.push_back({4'hf, match_nibble});
      while (value >= 255) begin
        stream.push_back(8'hff);
        value -= 255;
      end
      stream.push_back(8'(value));
      for (int i = 0; i < literals; i++) stream.push_back(8'(8'h61 + i % 26));
      foreach (tail[i]) stream.push_back(tail[i]);
      return 1;
    end
    return 0;
  endfunction

  // what follows the literals of each broken block, and the match nibble of its token
  function automatic void stream_tail(int k, output byte unsigned tail[$], output bit [3:0] nibble);
    nibble = 4'h0;
    case (k)
      0: tail = '{8'h01, 8'h00};
      1: tail = '{8'h01};
      2: tail = '{8'h00, 8'h00};
      3: begin
        tail = '{8'h01, 8'h00, 8'hff, 8'hff, 8'hff, 8'hff};
        nibble = 4'hf;
      end
      4: begin
        tail = '{8'h01, 8'h00, 8'hff};
        nibble = 4'hf;
      end
      default: tail = '{8'h01, 8'h00, 8'h40, 8'h61, 8'h62, 8'h63, 8'h64, 8'h01};
    endcase
  endfunction

  function automatic string stream_label(int k);
    case (k)
      0: return "block ending with a match";
      1: return "offset cut short after the literals";
      2: return "offset of zero after the literals";
      3: return "match length extension that never ends";
      4: return "match length extension past the input";
      default: return "offset cut short after a short literal run";
    endcase
  endfunction

  // one block rewritten in DRAM, read once and restored
  task automatic broken_block(longint unsigned page, int block, longint unsigned addr, byte unsigned stream[$],
                              int unsigned id, string what);
    saved_line_t saved[$];
    host_txn txn;
    put_stream(addr, stream, saved);
    txn = make_read(line_addr(page, 16 * block + 5), 0, BURST_INCR, id);
    txn.force_error = 1;
    stream_error_case(txn, line_addr(page, 16 * block + 5), what);
    restore_stream(saved);
    read_now(line_addr(page, 16 * block + 4), 3, BURST_INCR, id);
  endtask

  // Cold pages whose extent reads fail, promotions whose reads or frame writes fail, and blocks rewritten in
  // DRAM so that they break the LZ4 block format in ways the corpora never do. Every broken block is answered
  // with SLVERR and an error record, and reads return the page again once the stored bytes are restored.
  // Every variable is declared at task level to avoid a double free in Verilator, which can release a
  // variable declared inside a loop of a task twice once the task has waited.
  task automatic cold_faults();
    longint unsigned base;
    longint unsigned page;
    longint unsigned addr;
    int block;
    int unsigned length;
    host_txn txn;
    bit [31:0] free_before;
    bit [31:0] free_after;
    byte unsigned tail[$];
    bit [3:0] nibble;
    byte unsigned stream[$];
    bit placed;
    cold_start(1024, 64, 48);
    for (int n = 0; n < 24; n++) begin
      void'(cold_pack_corpus(CORPUS_TEXT, 1000 + n));
      add_cold(200 + n, "text");
    end
    for (int n = 10; n < 14; n++) write_now(line_addr(n, 0), 63, BURST_INCR, 0);
    quiet_knobs();

    // extent read errors on host reads, one block at a time
    for (int n = 0; n < 8 && !stop_requested; n++) begin
      page = 200 + n;
      block = n % 4;
      addr = env.block_addr(page, block, length);
      apb.write(REG_ERR_CLEAR, 1);
      mem.inject_read_error(addr & ~64'h3f, 64);
      txn = make_read(line_addr(page, 16 * block + 2), 0, BURST_INCR, n);
      txn.force_error = 1;
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, $sformatf("read of page %0d with an extent read error", page));
      env.wait_cycles(8);
      expect_last_error(CAUSE_HOST_MEM, n, line_addr(page, 16 * block + 2), "extent read error");
      mem.clear_errors();
      read_now(line_addr(page, 16 * block + 2), 3, BURST_INCR, n);
    end

    // writes whose promotion fails on an extent read, then on a frame write
    for (int n = 0; n < 16 && !stop_requested; n++) begin
      page = 208 + n;
      addr = env.block_addr(page, 0, length);
      apb.read(REG_FREE_COUNT, free_before);
      read_stat(STAT_MIG_ERROR, base);
      if (n < 8) mem.inject_read_error(addr, 64);
      else mem.inject_write_error(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
      txn = make_write(line_addr(page, 16 * (n % 4) + 1), 0, BURST_INCR, 4);
      txn.force_error = 1;
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_SLVERR, $sformatf("write promoting page %0d", page));
      env.wait_cycles(200);
      mem.clear_errors();
      expect_stat(STAT_MIG_ERROR, base, 1, 1, $sformatf("promotion of page %0d", page));
      apb.read(REG_FREE_COUNT, free_after);
      if (free_after != free_before)
        tb_error($sformatf("promotion of page %0d: free frames %0d, before %0d", page, free_after, free_before));
      read_now(line_addr(page, 16 * (n % 4)), 15, BURST_INCR, 5);
    end

    // blocks rewritten to break the format
    apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_DECODE);
    for (int k = 0; k < 6 && !stop_requested; k++) begin
      placed = 0;
      stream_tail(k, tail, nibble);
      for (int n = 0; n < 8 && !placed; n++) begin
        page = 216 + (k + n) % 8;
        block = (k + n) % 4;
        addr = env.block_addr(page, block, length);
        placed = length < 1000 && make_stream(length, nibble, tail, stream);
      end
      if (placed) broken_block(page, block, addr, stream, k, stream_label(k));
      else tb_error($sformatf("testbench: no block length fits the stream of %s", stream_label(k)));
    end
    apb.write(REG_IRQ_ENABLE, 0);
    env.flush_and_check();
  endtask

  // memory and host timing for one stretch of stress traffic
  function automatic void stress_knobs();
    mem.latency = DRAM_LATENCY + ($urandom_range(3, 0) == 0 ? $urandom_range(40, 1) : 0);
    mem.extra_percent = $urandom_range(50, 0);
    mem.extra_max = $urandom_range(200, 10);
    mem.long_burst_extra = $urandom_range(30, 0);
    mem.write_extra = $urandom_range(3, 0) == 0 ? $urandom_range(120, 1) : 0;
    mem.ar_ready_percent = $urandom_range(100, 40);
    mem.aw_ready_percent = $urandom_range(100, 40);
    mem.w_ready_percent = $urandom_range(100, 40);
    mem.r_gap_percent = $urandom_range(20, 0);
    mem.reorder = $urandom_range(1, 0);
    mem.interleave = $urandom_range(1, 0);
    host.gap_percent = $urandom_range(40, 0);
    host.rready_percent = $urandom_range(100, 60);
    host.bready_percent = $urandom_range(100, 60);
  endfunction

  // FLUSH while enabled and busy must be refused and logged, and change nothing
  task automatic stress_refused_flush(string what);
    bit [31:0] status;
    bit [31:0] count;
    int cause[2];
    int unsigned id[2];
    bit [37:0] addr;
    bit valid[2];
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE);
    apb.write(REG_CMD, 32'(1) << CMD_FLUSH);
    apb.read(REG_STATUS, status);
    if (status[ST_FLUSH_BUSY]) tb_error($sformatf("%s: FLUSH accepted while enabled", what));
    apb.read(REG_ERR_COUNT, count);
    read_record(0, cause[0], id[0], addr, valid[0]);
    read_record(1, cause[1], id[1], addr, valid[1]);
    if (count[15:0] == 0 || !((valid[0] && cause[0] == CAUSE_CMD_REFUSED && id[0] == 2) ||
                              (valid[1] && cause[1] == CAUSE_CMD_REFUSED && id[1] == 2)))
      tb_error($sformatf("%s: refused FLUSH not logged, ERR_COUNT %h, records cause %0d id %0d and cause %0d id %0d",
                         what, count, cause[0], id[0], cause[1], id[1]));
    env.wait_cycles(200);
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE, 0, {what, ", CMD_DONE after a refused FLUSH"});
  endtask

  // Hot reads and writes, cold reads, zero-page fills, write-triggered and policy promotions and demotions all run
  // at once, under random memory and host timing that changes every 150 requests. The 41 pages in use leave exactly
  // one frame above the reserve when all are hot, so every fill and promotion must be granted and the model's
  // responses stay exact whatever the timing of the migrations. Writes touch only block 0 of a page so pages keep
  // fitting 3 KB and stay demotable. Cold pages come from demotion only, because preloaded extents sit above the
  // bump index and would fail the ownership walk once freed. Each phase ends quiesced, flushed and checked.
  task automatic stress_mixed();
    localparam int unsigned FRAMES = 48;
    localparam int unsigned RESERVE = 6;
    localparam int unsigned PAGES = FRAMES - RESERVE - 1;
    localparam int unsigned PHASES = 4;
    localparam int unsigned PHASE_REQUESTS = 1200;
    longint unsigned pages[$];
    longint unsigned focus[$];
    longint unsigned cold[$];
    longint unsigned page;
    longint unsigned start[STATS];
    longint unsigned value;
    longint unsigned refused_base;
    longint unsigned refused_model;
    int unsigned roll;
    int unsigned low_wm;
    host_txn txn;
    bit [31:0] free;
    layout.place(1024, FRAMES, 48);
    layout.frame_reserve = RESERVE;
    low_wm = $urandom_range(16, 10);
    layout.frame_low_wm = low_wm;
    layout.frame_high_wm = low_wm + $urandom_range(8, 2);
    layout.ext_low_wm = 2;
    layout.epoch_len = 2000;
    layout.promote_threshold = 2;
    layout.demote_threshold = 63;
    layout.cap = $urandom_range(1, 0) ? 32'h8000_0000 : 32'($urandom_range(64, 8));
    layout.cap_interval = $urandom_range(16, 1);
    env.strict_tier = 0;
    env.start();
    tb_note($sformatf("watermarks %0d and %0d, cap %h every %0d cycles", layout.frame_low_wm, layout.frame_high_wm,
                      layout.cap, layout.cap_interval));

    // 30 corpus pages written hot and 11 zero pages
    for (int n = 0; n < 30; n++) begin
      page = 300 + 5 * n;
      void'(cold_pack_corpus(n % 8 == 6 ? CORPUS_ZERO : n % 8 == 7 ? CORPUS_RANDOM : n % 3 + 1, 4200 + n));
      env.write_image(page, n % 16);
      pages.push_back(page);
    end
    for (int n = 0; n < int'(PAGES) - 30; n++) pages.push_back(600 + 3 * n);
    for (int n = 0; n < STATS; n++) read_stat(n, start[n]);
    refused_base = bm_alloc_refused();

    for (int phase = 0; phase < PHASES && !stop_requested; phase++) begin
      apb.write(REG_THRESH, {18'd0, 6'(phase % 2 ? 8 : 63), 2'd0, 6'(layout.promote_threshold)});
      focus.delete();
      for (int n = 0; n < 10; n++) focus.push_back(pages[$urandom_range(pages.size() - 1, 0)]);
      cold.delete();
      foreach (pages[i]) if (entry_tier(pages[i]) == TIER_COLD) cold.push_back(pages[i]);
      for (int i = 0; i < PHASE_REQUESTS && !stop_requested; i++) begin
        if (i % 150 == 0) stress_knobs();
        if (i == PHASE_REQUESTS / 2) stress_refused_flush($sformatf("phase %0d", phase));
        roll = percent_roll();
        if (roll < 20 && cold.size() > 0) begin
          page = cold[$urandom_range(cold.size() - 1, 0)];
          txn = random_txn(page, 1, 0, 15);
        end else begin
          page = roll < 70 ? focus[$urandom_range(focus.size() - 1, 0)] : pages[$urandom_range(pages.size() - 1, 0)];
          txn = random_txn(page, 1, 35, 15);
          if (txn.write) txn = random_txn(page, 1, 100, 3, 16, 16);
        end
        submit_windowed(txn, 48);
      end
      env.wait_host_idle();
      apb.read(REG_FREE_COUNT, free);
      tb_note($sformatf("phase %0d: %0d free frames before FLUSH", phase, free));
      quiet_knobs();
      ownership_check($sformatf("phase %0d", phase));
    end

    read_every_line(pages);
    ownership_check("end of stress");
    for (int n = STAT_READ_COLD; n <= STAT_ALLOC_REFUSED; n++) begin
      read_stat(n, value);
      start[n] = value - start[n];
    end
    tb_note($sformatf("cold reads %0d, fills %0d, promotions %0d, demotions %0d, %0d abandoned, %0d refusals",
                      start[STAT_READ_COLD], start[STAT_ZERO_FILL], start[STAT_PROMOTE], start[STAT_DEMOTE],
                      start[STAT_DEMOTE_ABORT], start[STAT_ALLOC_REFUSED]));
    if (start[STAT_READ_COLD] == 0 || start[STAT_PROMOTE] == 0 || start[STAT_DEMOTE] == 0)
      tb_error("stress traffic made no cold read, promotion or demotion");
    if (start[STAT_MIG_ERROR] != 0) tb_error($sformatf("%0d migrations aborted by an error", start[STAT_MIG_ERROR]));

    // Every page fits a frame above the reserve and every extent class holds more items than there are pages, so
    // no rule of the allocator refuses a policy migration here either, and the counter must match the model.
    refused_model = bm_alloc_refused() - refused_base;
    if (start[STAT_ALLOC_REFUSED] != refused_model)
      tb_error($sformatf("allocation refusals counter moved by %0d, model expects %0d", start[STAT_ALLOC_REFUSED],
                         refused_model));
    irq_status_expect(5'(1 << IRQ_ALLOC_FAIL), 0, "end of stress");
  endtask

  // cold pages

  localparam int CAUSE_STREAM = 7;
  localparam int STAT_DECODE_ERROR = 19;

  longint unsigned cold_pages[$];
  string cold_labels[$];

  // shared with forked background traffic, so they are members rather than automatic variables
  bit background_on;
  bit background_done;

  task automatic run_cold(string name, output bit known);
    known = 1;
    case (name)
      "cold_read_corpus": cold_read_corpus();
      "cold_hot_same_id": cold_hot_same_id();
      "cold_buffer_full": cold_buffer_full();
      "cold_stream_error": cold_stream_error();
      "cold_random": cold_random(0);
      "cold_random_promote": cold_random(1);
      "cold_promote_write": cold_promote_write();
      "cold_promote_reserve": cold_promote_reserve();
      "cold_promote_two_writes": cold_promote_two_writes();
      "cold_promote_corrupt": cold_promote_corrupt();
      "cold_promote_read": cold_promote_read();
      "cold_promote_cap": cold_promote_cap();
      "cold_promote_starve": cold_promote_starve();
      "cold_promote_many": cold_promote_many();
      "cold_reset": cold_reset();
      "cold_latency": cold_latency();
      "cold_latency_promote": cold_latency_promote();
      "cold_latency_urgent": cold_latency_urgent();
      "cold_latency_match4": cold_latency_match4();
      default: known = 0;
    endcase
  endtask

  task automatic cold_start(int unsigned host_pages = 1024, int unsigned frames = 64, int unsigned extents = 48);
    layout.place(host_pages, frames, extents);
    layout.hold_tiers();
    env.start();
    cold_pages.delete();
    cold_labels.delete();
  endtask

  function automatic void add_cold(longint unsigned page, string label);
    if (env.place_cold(page) < 0) begin
      tb_error($sformatf("testbench: page %0d (%s) does not fit 3 KB", page, label));
      return;
    end
    cold_pages.push_back(page);
    cold_labels.push_back(label);
  endfunction

  // One cold page of each compressible corpus, two pages each for float arrays and random data, whose blocks are
  // stored raw, so only two of them fit an extent. The raw halves are placed first and last, which puts the raw
  // blocks of the second page at unaligned extent offsets.
  function automatic void preload_corpora(longint unsigned page_low, int unsigned seed);
    longint unsigned page = page_low;
    for (int kind = CORPUS_ZERO; kind <= CORPUS_POINTER; kind++) begin
      void'(cold_pack_corpus(kind, seed + kind));
      add_cold(page++, corpus_label(kind));
    end
    for (int kind = CORPUS_FLOAT; kind <= CORPUS_RANDOM; kind++) begin
      void'(cold_pack_blocks(kind, kind, CORPUS_ZERO, CORPUS_SPARSE, seed + kind));
      add_cold(page++, {corpus_label(kind), " low"});
      void'(cold_pack_blocks(CORPUS_SPARSE, CORPUS_ZERO, kind, kind, seed + kind + 10));
      add_cold(page++, {corpus_label(kind), " high"});
    end
  endfunction

  function automatic string corpus_label(int kind);
    case (kind)
      CORPUS_ZERO: return "zero";
      CORPUS_SPARSE: return "sparse";
      CORPUS_TEXT: return "text";
      CORPUS_POINTER: return "pointer";
      CORPUS_FLOAT: return "float";
      default: return "random";
    endcase
  endfunction

  function automatic host_txn cold_read(longint unsigned page, int unsigned line, int unsigned beats, int unsigned burst,
                                        int id = -1);
    host_txn txn;
    if (burst == BURST_WRAP) txn = make_read(line_addr(page, line), beats - 1, BURST_WRAP, id);
    else txn = make_read(line_addr(page, line), beats - 1, BURST_INCR, id);
    if (burst == BURST_INCR && percent_roll() < unaligned_percent) txn.addr[5:0] = 6'($urandom_range(63, 1));
    return txn;
  endfunction

  task automatic submit_windowed(host_txn txn, int unsigned window);
    while (host.pending >= window && !stop_requested) @(posedge env.host_vif.clk);
    host.submit(txn);
  endtask

  // every line of every corpus page, INCR of 1, 4, 16 and 64 beats and WRAP of 2 to 16, R backpressure
  task automatic cold_read_corpus();
    int unsigned starts[6] = '{0, 5, 16, 21, 33, 48};
    longint unsigned cold_reads_base;
    int unsigned reads = 0;
    cold_start(1024, 64, 48);
    preload_corpora(100, 1);
    preload_corpora(120, 41);

    // whole pages over 3 KB stay hot, written through the host
    void'(cold_pack_corpus(CORPUS_FLOAT, 7));
    env.write_image(200, 1);
    void'(cold_pack_corpus(CORPUS_RANDOM, 8));
    env.write_image(201, 2);

    read_stat(STAT_READ_COLD, cold_reads_base);
    host.rready_percent = 60;
    mem.extra_percent = 20;
    mem.reorder = 1;
    foreach (cold_pages[i]) begin
      longint unsigned page = cold_pages[i];
      if (i == cold_pages.size() / 2) mem.interleave = 1;
      for (int line = 0; line < 64; line++) begin
        submit_windowed(cold_read(page, line, 1, BURST_INCR, $urandom_range(7, 0)), 32);
        reads++;
      end
      for (int line = i % 3; line <= 60; line += 3) begin
        submit_windowed(cold_read(page, line, 4, BURST_INCR), 32);
        reads++;
      end
      foreach (starts[k]) begin
        submit_windowed(cold_read(page, starts[k], 16, BURST_INCR), 32);
        reads++;
      end
      submit_windowed(cold_read(page, 0, 64, BURST_INCR), 32);
      reads++;
      for (int beats = 2; beats <= 16; beats *= 2)
        for (int line = i % 2; line < 64; line += beats == 2 ? 2 : 5) begin
          submit_windowed(cold_read(page, line, beats, BURST_WRAP), 32);
          reads++;
        end
    end
    for (int page = 200; page < 202; page++)
      for (int line = 0; line < 64; line += 7) submit_windowed(cold_read(page, line, 4, BURST_WRAP), 32);
    env.wait_host_idle();
    expect_stat(STAT_READ_COLD, cold_reads_base, reads, reads, "reads of cold pages");
    env.flush_and_check();
  endtask

  // same-ID reads of cold, hot and zero pages, with responses checked in acceptance order per ID
  // Two cold reads keep the decompressor busy. A 16-beat cold read behind them is followed on its ID by hot reads
  // of 64, 32 and 16 beats, which fill the read buffer space that new reads may take, and by a hot read of another
  // ID that then waits on AR. The cold reads must still get space for their decode, and every read must be
  // answered in order.
  task automatic cold_buffer_full();
    longint unsigned hot[$];
    cold_start(1024, 64, 48);
    preload_corpora(100, 1);
    for (int page = 10; page < 14; page++) begin
      void'(cold_pack_corpus(CORPUS_TEXT, page));
      env.write_image(page, 0);
      hot.push_back(page);
    end
    quiet_knobs();
    for (int round = 0; round < 16 && !stop_requested; round++) begin
      host_txn txns[$];
      host_txn ahead[$];
      int unsigned id = round % 4;
      for (int k = 1; k <= 2; k++)
        ahead.push_back(make_read(line_addr(cold_pages[(round + k) % cold_pages.size()], 16 * k), 15, BURST_INCR,
                                  7 + k));
      foreach (ahead[i]) host.submit(ahead[i]);
      txns.push_back(make_read(line_addr(cold_pages[round % cold_pages.size()], 16 * (round % 4)), 15, BURST_INCR,
                               id));
      txns.push_back(make_read(line_addr(hot[0], 0), 63, BURST_INCR, id));
      txns.push_back(make_read(line_addr(hot[1], 0), 31, BURST_INCR, id));
      txns.push_back(make_read(line_addr(hot[2], 16), 15, BURST_INCR, id));
      txns.push_back(make_read(line_addr(hot[3], round), 0, BURST_INCR, id + 4));
      foreach (txns[i]) host.submit(txns[i]);
      foreach (txns[i]) wait_txn(txns[i]);
      foreach (ahead[i]) wait_txn(ahead[i]);
      foreach (ahead[i]) check_txn_resp(ahead[i], RESP_OKAY, "cold read ahead of a full buffer");
      foreach (txns[i]) check_txn_resp(txns[i], RESP_OKAY, "read with the buffer full");
      for (int i = 1; i < 4; i++)
        if (txns[i].first_cycle <= txns[i-1].done_cycle)
          tb_error($sformatf("round %0d: read %0d of id %0d started before the read ahead of it ended", round, i, id));
    end
  endtask

  task automatic cold_hot_same_id();
    longint unsigned pages[3][$];
    cold_start(1024, 64, 48);
    preload_corpora(100, 3);
    foreach (cold_pages[i]) pages[0].push_back(cold_pages[i]);
    for (int page = 10; page < 14; page++) begin
      void'(cold_pack_corpus(CORPUS_TEXT, page));
      env.write_image(page, 0);
      pages[1].push_back(page);
      pages[2].push_back(page + 20);
    end

    // a long cold read, then short hot and zero reads on one ID, accepted back to back
    quiet_knobs();
    for (int round = 0; round < 24 && !stop_requested; round++) begin
      host_txn txns[$];
      longint unsigned cold = pages[0][round % pages[0].size()];
      int unsigned id = round % 3;
      txns.push_back(make_read(line_addr(cold, 48), 15, BURST_INCR, id));
      txns.push_back(make_read(line_addr(pages[1][round % 4], round), 0, BURST_INCR, id));
      txns.push_back(make_read(line_addr(pages[2][round % 4], round), 1, BURST_INCR, id));
      txns.push_back(make_read(line_addr(cold, round % 16), 0, BURST_INCR, id));
      txns.push_back(make_read(line_addr(pages[1][(round + 1) % 4], 9), 3, BURST_WRAP, id));
      foreach (txns[i]) host.submit(txns[i]);
      foreach (txns[i]) wait_txn(txns[i]);
      for (int i = 1; i < txns.size(); i++)
        if (txns[i].first_cycle <= txns[i-1].done_cycle)
          tb_error($sformatf("round %0d: read %0d of id %0d started at %0d, before read %0d ended at %0d", round, i, id,
                             txns[i].first_cycle, i - 1, txns[i-1].done_cycle));
    end

    // random mixes on two IDs with memory reordering and R backpressure
    busy_knobs();
    for (int i = 0; i < 1200 && !stop_requested; i++) begin
      int unsigned kind = $urandom_range(2, 0);
      longint unsigned page = pages[kind][$urandom_range(pages[kind].size() - 1, 0)];
      submit_windowed(random_txn(page, 1, 0, 15, 2), 48);
    end
    env.wait_host_idle();
    mem.interleave = 1;
    for (int i = 0; i < 600 && !stop_requested; i++) begin
      int unsigned kind = $urandom_range(2, 0);
      longint unsigned page = pages[kind][$urandom_range(pages[kind].size() - 1, 0)];
      submit_windowed(random_txn(page, 1, 0, 63, 1), 64);
    end
    env.wait_host_idle();
    env.flush_and_check();
  endtask

  // one text page per corruption kind, the broken block moving through the page
  task automatic preload_corrupt(longint unsigned page_low, int unsigned seed, output int blocks[$]);
    blocks.delete();
    for (int kind = CORRUPT_OFFSET; kind <= CORRUPT_ENDS_WITH_MATCH; kind++) begin
      int block = (kind + seed) % 4;
      int cls;
      void'(cold_pack_corpus(CORPUS_TEXT, seed * 10 + kind));
      cls = cold_corrupt(block, kind, seed + kind);
      if (cls < 0) tb_error($sformatf("testbench: corruption %0d of block %0d cannot be made (%0d)", kind, block, cls));
      add_cold(page_low + kind, $sformatf("corruption %0d in block %0d", kind, block));
      blocks.push_back(block);
    end
  endtask

  task automatic stream_error_case(host_txn txn, bit [37:0] record_addr, string what);
    longint unsigned errors_before;
    bit [31:0] count;
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_DECODE);
    read_stat(STAT_DECODE_ERROR, errors_before);
    host.submit(txn);
    wait_txn(txn);
    if (txn.expect_resp != RESP_SLVERR) tb_error($sformatf("testbench: model expects %0d for %s", txn.expect_resp, what));
    check_txn_resp(txn, RESP_SLVERR, what);
    if (txn.resp_seen.size() != txn.len + 1)
      tb_error($sformatf("%s: %0d beats for a burst of %0d", what, txn.resp_seen.size(), txn.len + 1));
    env.wait_cycles(8);
    apb.read(REG_ERR_COUNT, count);
    if (count[15:0] != 1) tb_error($sformatf("%s: ERR_COUNT %h, expected one record", what, count));
    expect_record(1, CAUSE_STREAM, txn.id, record_addr, what);
    irq_status_expect(5'(1 << IRQ_DECODE), 5'(1 << IRQ_DECODE), what);
    expect_stat(STAT_DECODE_ERROR, errors_before, 1, 1, {what, ", blocks failing validation"});
  endtask

  // every corruption kind answered with SLVERR and zero data on every beat, logged, with other traffic moving
  task automatic cold_stream_error();
    int blocks[$];
    longint unsigned good_pages[$];
    cold_start(1024, 64, 48);
    preload_corrupt(300, 1, blocks);
    preload_corpora(100, 5);
    for (int i = blocks.size(); i < cold_pages.size(); i++) good_pages.push_back(cold_pages[i]);
    for (int page = 10; page < 14; page++) write_now(line_addr(page, 0), 63, BURST_INCR, 0);
    quiet_knobs();
    apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_DECODE);
    background_done = 0;

    // hot and good cold reads on IDs 8 to 15 keep running while the errors are answered
    fork
      begin
        for (int i = 0; i < 1500 && !stop_requested; i++) begin
          host_txn txn;
          if (i % 2) txn = random_txn(10, 4, 30, 15, 8);
          else txn = random_txn(good_pages[$urandom_range(good_pages.size() - 1, 0)], 1, 0, 15, 8);
          txn.id += 8;
          while (host.pending >= 12 && !stop_requested) @(posedge env.host_vif.clk);
          host.submit(txn);
        end
        background_done = 1;
      end
    join_none

    for (int kind = CORRUPT_OFFSET; kind <= CORRUPT_ENDS_WITH_MATCH && !stop_requested; kind++) begin
      longint unsigned page = 300 + kind;
      int block = blocks[kind-1];
      int good = (block + 1) % 4;
      string what = $sformatf("corruption %0d in block %0d", kind, block);
      host_txn txn;

      txn = make_read(line_addr(page, 16 * block + 5), 0, BURST_INCR, kind);
      stream_error_case(txn, line_addr(page, 16 * block + 5), {what, ", one line"});
      txn = make_read(line_addr(page, 16 * block + 9), 7, BURST_WRAP, kind);
      stream_error_case(txn, line_addr(page, 16 * block + 8), {what, ", wrap of 8"});
      txn = make_read(line_addr(page, 0) | 38'h21, 63, BURST_INCR, 7 - kind);
      stream_error_case(txn, line_addr(page, 0), {what, ", whole page"});

      // the other blocks of the page decode
      read_now(line_addr(page, 16 * good + kind), 15 - kind, BURST_INCR, kind);
      read_now(line_addr(page, 16 * good + 3), 3, BURST_WRAP, kind);
    end
    apb.write(REG_IRQ_ENABLE, 0);
    while (!background_done && !stop_requested) @(posedge env.host_vif.clk);
    env.wait_host_idle();

    // random reads over broken and good pages together
    busy_knobs();
    for (int i = 0; i < 600 && !stop_requested; i++) begin
      longint unsigned page = i % 2 ? 301 + $urandom_range(5, 0) : good_pages[$urandom_range(good_pages.size() - 1, 0)];
      submit_windowed(random_txn(page, 1, 0, 31), 40);
    end
    env.wait_host_idle();
    env.flush_and_check();
  endtask

  // random reads of hot, zero and cold pages with writes to hot and zero pages, and with promote set also to cold ones
  task automatic cold_random(bit promote);
    longint unsigned pages[3][$];
    cold_start(1024, 128, 64);
    preload_corpora(100, 11);
    preload_corpora(120, 12);
    for (int i = 0; i < 8; i++) begin
      void'(cold_pack_corpus(CORPUS_SPARSE + i % 3, 300 + i));
      add_cold(140 + i, "extra");
    end
    foreach (cold_pages[i]) pages[0].push_back(cold_pages[i]);
    materialize(10, 12);
    for (int page = 10; page < 22; page++) pages[1].push_back(page);
    for (int page = 30; page < 50; page++) pages[2].push_back(page);

    busy_knobs();
    for (int phase = 0; phase < 2 && !stop_requested; phase++) begin
      mem.interleave = phase;
      for (int i = 0; i < 1500 && !stop_requested; i++) begin
        int unsigned kind = percent_roll() < 50 ? 0 : $urandom_range(2, 1);
        longint unsigned page = pages[kind][$urandom_range(pages[kind].size() - 1, 0)];
        int unsigned write_percent = kind != 0 ? 40 : promote ? 15 : 0;
        submit_windowed(random_txn(page, 1, write_percent, 15), 64);
      end
      env.wait_host_idle();
      env.flush_and_check();
    end
  endtask

  // promotion by host writes

  task automatic expect_promoted(longint unsigned page, string what);
    if (bm_page_tier(page) != TIER_HOT) tb_error($sformatf("%s: the model holds page %0d in tier %0d", what, page,
                                                           bm_page_tier(page)));
  endtask

  // a write to each corpus page, partial strobes, one line, a wrap and a burst across two blocks
  task automatic cold_promote_write();
    longint unsigned promotions;
    bit [31:0] free_before;
    bit [31:0] free_after;
    cold_start(1024, 64, 48);
    preload_corpora(100, 21);
    preload_corpora(120, 22);
    quiet_knobs();
    read_stat(STAT_PROMOTE, promotions);
    apb.read(REG_FREE_COUNT, free_before);
    foreach (cold_pages[i]) begin
      longint unsigned page = cold_pages[i];
      host_txn txn;
      string what = $sformatf("write to cold page %0d (%s)", page, cold_labels[i]);
      if (i % 3 == 0) read_now(line_addr(page, 2 * i));
      case (i % 3)
        0: txn = make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, i % 4, 1);
        1: txn = make_write(line_addr(page, $urandom_range(63, 0)), 3, BURST_WRAP, i % 4, 1);
        default: txn = make_write(line_addr(page, 12), 7, BURST_INCR, i % 4, 1);
      endcase
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_OKAY, what);
      expect_promoted(page, what);
      read_now(line_addr(page, 0), 63, BURST_INCR, 5);
      write_now(line_addr(page, 63 - i), 0, BURST_INCR, 6);
    end
    foreach (cold_pages[i]) read_now(line_addr(cold_pages[i], 0), 63);
    expect_stat(STAT_PROMOTE, promotions, cold_pages.size(), cold_pages.size(), "promotions committed");
    apb.read(REG_FREE_COUNT, free_after);
    if (free_before - free_after != cold_pages.size())
      tb_error($sformatf("free frames went from %0d to %0d after %0d promotions", free_before, free_after,
                         cold_pages.size()));
    env.flush_and_check();
  endtask

  // More write-triggered promotions at once than the engine has slots: one write to each of 16 cold pages, back to
  // back on eight IDs, then the same with the pages in the other order.
  task automatic cold_promote_many();
    host_txn txns[$];
    cold_start(1024, 64, 48);
    for (int i = 0; i < 32; i++) begin
      void'(cold_pack_corpus(i % 3 + 1, 2100 + i));
      add_cold(200 + i, corpus_label(i % 3 + 1));
    end
    quiet_knobs();
    for (int round = 0; round < 2; round++) begin
      txns.delete();
      for (int i = 0; i < 16; i++) begin
        longint unsigned page = cold_pages[round == 0 ? i : 31 - i];
        host_txn txn = make_write(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, i % 8, 1);
        host.submit(txn);
        txns.push_back(txn);
      end
      env.wait_host_idle();
      foreach (txns[i]) check_txn_resp(txns[i], RESP_OKAY, $sformatf("round %0d", round));
      foreach (cold_pages[i]) read_now(line_addr(cold_pages[i], 0), 63);
    end
    env.flush_and_check();
  endtask

  // write-triggered promotions may use the frame reserve and are refused only when no frame is free
  task automatic cold_promote_reserve();
    bit [31:0] free;
    host_txn txn;
    layout.frame_reserve = 4;
    cold_start(1024, 16, 24);
    for (int i = 0; i < 6; i++) begin
      void'(cold_pack_corpus(CORPUS_SPARSE, 50 + i));
      add_cold(100 + i, "sparse");
    end
    quiet_knobs();

    // zero-page fills stop at the reserve
    for (int page = 10; page < 22; page++) write_now(line_addr(page, 1));
    apb.read(REG_FREE_COUNT, free);
    if (free != 4) tb_error($sformatf("%0d free frames after twelve fills, expected 4", free));
    txn = make_write(line_addr(22, 0));
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "zero-page fill inside the reserve");

    // promotions take the last four frames
    for (int i = 0; i < 4; i++) begin
      txn = make_write(line_addr(100 + i, 7 * i), 0, BURST_INCR, i);
      host.submit(txn);
      wait_txn(txn);
      check_txn_resp(txn, RESP_OKAY, $sformatf("promotion %0d inside the reserve", i));
    end

    // and then none is left
    apb.write(REG_ERR_CLEAR, 1);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ALLOC_FAIL);
    txn = make_write(line_addr(104, 3), 0, BURST_INCR, 9);
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_SLVERR, "promotion with no frame free");
    if (!txn.alloc_fail) tb_error("testbench: model does not expect an allocation failure");
    env.wait_cycles(8);
    expect_record(1, CAUSE_ALLOC, 9, line_addr(104, 3), "promotion with no frame free");
    irq_status_expect(5'(1 << IRQ_ALLOC_FAIL), 5'(1 << IRQ_ALLOC_FAIL), "promotion with no frame free");
    if (bm_page_tier(104) != TIER_COLD) tb_error("page 104 left the cold tier in the model");
    for (int i = 0; i < 6; i++) read_now(line_addr(100 + i, 0), 63);
    env.flush_and_check();
  endtask

  // two writes to one cold page one cycle apart start exactly one promotion and free the extent once
  task automatic cold_promote_two_writes();
    bit [31:0] free_before;
    bit [31:0] free_after;
    int unsigned adjacent = 0;
    int unsigned rounds = 24;
    cold_start(1024, 64, 32);
    for (int round = 0; round < rounds; round++) begin
      void'(cold_pack_corpus(round % 2 ? CORPUS_TEXT : CORPUS_POINTER, 70 + round));
      add_cold(40 + round, "two writes");
    end
    quiet_knobs();
    for (int round = 0; round < rounds && !stop_requested; round++) begin
      longint unsigned page = 40 + round;
      host_txn first;
      host_txn second;
      if (round % 4 >= 2) read_now(line_addr(page, 40), 0, BURST_INCR, 3);
      apb.read(REG_FREE_COUNT, free_before);
      first = make_write(line_addr(page, 0), 0, BURST_INCR, 1);
      second = make_write(line_addr(page, round % 3 ? 1 : 17), 0, BURST_INCR, round % 2 ? 2 : 1);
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
    for (int round = 0; round < rounds; round++) read_now(line_addr(40 + round, 0), 31);
    env.flush_and_check();
  endtask

  // a write to a page with a broken block: SLVERR with cause STREAM, no retry, the frame returned, the page still cold
  task automatic cold_promote_corrupt();
    int blocks[$];
    bit [31:0] free_before;
    bit [31:0] free_after;
    bit [31:0] count;
    longint unsigned aborted;
    int cause;
    int unsigned id;
    bit [37:0] addr;
    bit valid;
    cold_start(1024, 64, 48);
    preload_corrupt(300, 2, blocks);
    preload_corpora(100, 6);
    for (int page = 10; page < 14; page++) write_now(line_addr(page, 0), 63, BURST_INCR, 0);
    quiet_knobs();

    for (int kind = CORRUPT_OFFSET; kind <= CORRUPT_ENDS_WITH_MATCH && !stop_requested; kind++) begin
      longint unsigned page = 300 + kind;
      int block = blocks[kind-1];
      int target = (block + 2) % 4;
      int unsigned length;
      longint unsigned extent = env.block_addr(page, 0, length);
      longint unsigned fetches;
      string what = $sformatf("write to a page with corruption %0d in block %0d", kind, block);
      host_txn txn;

      if (kind % 2) read_now(line_addr(page, 16 * target), 0, BURST_INCR, 2);
      apb.read(REG_FREE_COUNT, free_before);
      read_stat(STAT_MIG_ERROR, aborted);
      apb.write(REG_ERR_CLEAR, 1);
      mem.set_watch(extent, CLASS_BYTES[env.cold_class_of[page]]);
      txn = make_write(line_addr(page, 16 * target + 3), 0, BURST_INCR, 4 + kind);
      host.submit(txn);
      wait_txn(txn);
      if (!txn.stream_fail) tb_error($sformatf("testbench: model does not expect the promotion of page %0d to fail", page));
      check_txn_resp(txn, RESP_SLVERR, what);
      fetches = mem.watch_reads;
      env.wait_cycles(2000);
      if (mem.watch_reads != fetches)
        tb_error($sformatf("%s: %0d more extent reads after the B", what, mem.watch_reads - fetches));
      if (fetches > 8) tb_error($sformatf("%s: %0d extent reads for one promotion", what, fetches));

      // one record of the migration (page address) and one of the write (its address and ID), in either order
      apb.read(REG_ERR_COUNT, count);
      if (count[15:0] != 2) tb_error($sformatf("%s: ERR_COUNT %h, expected two records", what, count));
      read_record(1, cause, id, addr, valid);
      if (valid && cause == CAUSE_STREAM && id == txn.id && addr == line_addr(page, 16 * target + 3)) begin
        read_record(0, cause, id, addr, valid);
        if (!valid || cause != CAUSE_STREAM || addr != line_addr(page, 0) || id > 7)
          tb_error($sformatf("%s: first record valid %0d cause %0d id %0d addr %h, expected the migration's", what,
                             valid, cause, id, addr));
      end else begin
        expect_record(0, CAUSE_STREAM, txn.id, line_addr(page, 16 * target + 3), {what, ", record of the write"});
        if (!valid || cause != CAUSE_STREAM || addr != line_addr(page, 0))
          tb_error($sformatf("%s: last record valid %0d cause %0d addr %h, expected the migration's", what, valid,
                             cause, addr));
      end
      expect_stat(STAT_MIG_ERROR, aborted, 1, 1, {what, ", migrations aborted"});
      apb.read(REG_FREE_COUNT, free_after);
      if (free_after != free_before) tb_error($sformatf("%s: free frames %0d, before %0d", what, free_after, free_before));

      // the page stays cold and broken, and later accesses are answered again, never looping
      read_now(line_addr(page, 16 * block + 1), 1, BURST_INCR, 3);
      read_now(line_addr(page, 16 * target), 15, BURST_INCR, 3);
      txn = make_write(line_addr(page, 16 * target + 4), 0, BURST_INCR, 4);
      host.submit(txn);
      host.submit(make_write(line_addr(page, 16 * target + 5), 0, BURST_INCR, 5));
      wait_txn(txn);
      env.wait_host_idle();
      write_now(line_addr(10 + kind % 4, kind), 0, BURST_INCR, 6);
      read_now(line_addr(cold_pages[blocks.size() + kind], 20), 3, BURST_INCR, 7);
    end
    env.flush_and_check();
  endtask

  // reads of the page while its promotion copies, with the frame writes held back in memory
  task automatic cold_promote_read();
    cold_start(1024, 64, 48);
    preload_corpora(100, 31);
    preload_corpora(120, 32);
    quiet_knobs();
    mem.add_slow(longint'(layout.pool_base[0]) * 512, longint'(layout.pool_count[0]) * 4096);
    mem.slow_extra = 300;
    foreach (cold_pages[i]) begin
      longint unsigned page = cold_pages[i];
      host_txn write;
      host_txn early;
      host_txn same_line;
      host_txn others[$];
      int unsigned line = (13 * i) % 64;
      if (i % 2) read_now(line_addr(page, (line + 20) % 64));
      early = make_read(line_addr(page, line), 0, BURST_INCR, 1);
      write = make_write(line_addr(page, line), 0, BURST_INCR, 2, 1);
      same_line = make_read(line_addr(page, line), 0, BURST_INCR, 1);
      host.submit(early);
      host.submit(write);
      host.submit(same_line);
      for (int k = 1; k < 8; k++) begin
        int unsigned start = (line + 8 * k) % 64;
        host_txn txn;
        if (start > 60) start = 60;
        txn = make_read(line_addr(page, start), k % 4, BURST_INCR, 3 + k % 3);
        others.push_back(txn);
        host.submit(txn);
      end
      env.wait_host_idle();
      check_txn_resp(write, RESP_OKAY, "write during reads");

      // reads of other lines are served from the extent while the frame writes are held back, so they end first
      foreach (others[k]) begin
        int unsigned first = others[k].addr[11:6];
        if (line >= first && line <= first + others[k].len) continue;
        if (others[k].done_cycle > write.done_cycle)
          tb_error($sformatf("page %0d: %s ended at %0d, after the write's B at %0d", page, others[k].describe(),
                             others[k].done_cycle, write.done_cycle));
      end
    end
    mem.slow.delete();
    mem.slow_extra = 0;
    env.flush_and_check();
  endtask

  // write-triggered promotions finish under a cap of zero, a tiny cap and no cap
  task automatic cold_promote_cap();
    bit [31:0] caps[3] = '{32'h0, 32'h1, 32'h8000_0000};
    cold_start(1024, 64, 48);
    for (int i = 0; i < 36; i++) begin
      void'(cold_pack_corpus(CORPUS_SPARSE + i % 3, 400 + i));
      add_cold(100 + i, "cap");
    end
    apb.write(REG_CAP_INTERVAL, 1000);
    busy_knobs();
    for (int phase = 0; phase < 3 && !stop_requested; phase++) begin
      apb.write(REG_CAP, caps[phase]);
      for (int i = 0; i < 12; i++) begin
        longint unsigned page = 100 + 12 * phase + i;
        int unsigned len = $urandom_range(3, 0);
        host.submit(make_write(line_addr(page, $urandom_range(63 - len, 0)), len, BURST_INCR, i % 4, 1));
        host.submit(make_read(line_addr(page, $urandom_range(63, 0)), 0, BURST_INCR, i % 4));
        host.submit(make_read(line_addr(100 + $urandom_range(35, 0), $urandom_range(63, 0)), 1, BURST_INCR, 4 + i % 4));
      end
      env.wait_host_idle();
      for (int i = 0; i < 12; i++) expect_promoted(100 + 12 * phase + i, $sformatf("cap %h", caps[phase]));
    end
    apb.write(REG_CAP, 32'h8000_0000);
    env.flush_and_check();
  endtask

  // Bound on a host write that waits on a promotion, from the interface specification (Hot and cold pages): a
  // first part, and a part for every other host write without its B at acceptance.
  localparam longint PROMOTE_WAIT_FIRST = 2000;
  localparam longint PROMOTE_WAIT_EACH = 1800;

  // writes to cold pages under a steady stream of host cold reads, each answered within the bound
  task automatic cold_promote_starve();
    longint unsigned readers[$];
    host_txn writes[$];
    longint worst = 0;
    longint worst_bound = 0;
    cold_start(1024, 64, 48);
    preload_corpora(100, 91);
    foreach (cold_pages[i]) readers.push_back(cold_pages[i]);
    for (int i = 0; i < 16; i++) begin
      void'(cold_pack_corpus(CORPUS_TEXT + i % 2, 700 + i));
      add_cold(300 + i, "starve");
    end
    quiet_knobs();

    background_on = 1;
    fork
      while (background_on && !stop_requested) begin
        longint unsigned page = readers[$urandom_range(readers.size() - 1, 0)];
        if ($urandom_range(1, 0)) submit_windowed(make_read(line_addr(page, $urandom_range(63, 0)), 0), 40);
        else submit_windowed(make_read(line_addr(page, 16 * $urandom_range(3, 0)), 15), 40);
      end
    join_none

    env.wait_cycles(600);
    for (int i = 0; i < 16 && !stop_requested; i++) begin
      host_txn txn = make_write(line_addr(300 + i, $urandom_range(63, 0)), 0, BURST_INCR, 8 + i % 4);
      writes.push_back(txn);
      host.submit(txn);
      env.wait_cycles(400);
    end
    foreach (writes[i]) wait_txn(writes[i]);
    background_on = 0;
    env.wait_host_idle();

    foreach (writes[i]) begin
      longint taken = writes[i].done_cycle - writes[i].accept_cycle;
      longint bound = PROMOTE_WAIT_FIRST;
      int unsigned ahead = 0;
      check_txn_resp(writes[i], RESP_OKAY, "write to a cold page among cold reads");
      foreach (writes[j])
        if (j != i && writes[j].accept_cycle < writes[i].accept_cycle && writes[j].done_cycle > writes[i].accept_cycle)
          ahead++;
      bound += PROMOTE_WAIT_EACH * ahead;
      tb_note($sformatf("%s: %0d cycles, %0d writes ahead, bound %0d", writes[i].describe(), taken, ahead, bound));
      if (taken > bound) tb_error($sformatf("%s took %0d cycles, over its bound of %0d", writes[i].describe(), taken, bound));
      if (taken > worst) begin
        worst = taken;
        worst_bound = bound;
      end
    end
    $display("MEASURE %-44s %8.2f cycles (bound %0d)", "write to a cold page under cold reads, worst", real'(worst),
             worst_bound);
    env.flush_and_check();
  endtask

  // reset with cold reads in flight, then an access in the first cycle after reset
  task automatic cold_reset();
    host_txn read;
    host_txn write;
    layout.place(1024, 64, 48);
    layout.hold_tiers();
    for (int round = 0; round < 4 && !stop_requested; round++) begin
      env.start();
      cold_pages.delete();
      cold_labels.delete();
      preload_corpora(100, 50 + round);
      materialize(10, 4);
      busy_knobs();
      for (int i = 0; i < 200; i++) begin
        longint unsigned page = i % 4 == 0 ? 10 + i % 3 : cold_pages[$urandom_range(cold_pages.size() - 1, 0)];
        host.submit(random_txn(page, 1, i % 4 == 0 ? 50 : 0, 15));
      end
      env.wait_cycles($urandom_range(900, 60));
      tb_note($sformatf("reset with %0d requests pending", host.pending));

      @(negedge env.host_vif.clk);
      env.host_vif.rst_n = 0;
      env.reset();
      apb.reset();
      repeat ($urandom_range(5, 2)) @(negedge env.host_vif.clk);
      quiet_knobs();
      read = make_read(line_addr(100, 0), 1, BURST_INCR, 5);
      write = make_write(line_addr(100, 0), 0, BURST_INCR, 6);
      read.check_resp = 0;
      write.check_resp = 0;
      host.submit(read);
      host.submit(write);
      env.host_vif.rst_n = 1;
      env.drive();
      wait_txn(read);
      wait_txn(write);
      if (read.accept_cycle < 0 || write.accept_cycle < 0) tb_error("request after reset not accepted");
      check_txn_resp(read, RESP_SLVERR, "read in the first cycle after reset");
      check_txn_resp(write, RESP_SLVERR, "write in the first cycle after reset");
      if (read.resp_seen.size() != 2) tb_error($sformatf("read after reset answered with %0d beats",
                                                         read.resp_seen.size()));
      expect_reg(REG_STATUS, 32'h7f, 32'h1, "STATUS after reset");
    end
    env.start();
    cold_pages.delete();
    cold_labels.delete();
    preload_corpora(100, 60);
    busy_knobs();
    for (int i = 0; i < 600 && !stop_requested; i++)
      submit_windowed(random_txn(cold_pages[$urandom_range(cold_pages.size() - 1, 0)], 1, 0, 15), 40);
    env.wait_host_idle();
    env.flush_and_check();
  endtask

  // latency and decode rate

  // first data of a one-line read on a metadata hit, from the AR handshake to the first R beat
  task automatic measure_read(longint unsigned page, int unsigned line, output longint latency);
    host_txn txn = make_read(line_addr(page, line), 0, BURST_INCR, 1);
    host.submit(txn);
    wait_txn(txn);
    check_txn_resp(txn, RESP_OKAY, $sformatf("measured read of page %0d line %0d", page, line));
    latency = txn.first_cycle - txn.accept_cycle;
    if (txn.resp_seen.size() == 0 || txn.resp_seen[0] != RESP_OKAY) latency = -1;
  endtask

  // a figure from reads that got an error response is not a measurement
  function automatic void report_latency(string what, longint worst, bit failed);
    if (failed) $display("MEASURE %-44s not measured (error responses)", what);
    else print_figure(what, real'(worst), 160.0, 1, "cycles");
  endfunction

  task automatic cold_latency();
    int unsigned positions[6] = '{0, 15, 16, 31, 47, 63};
    cold_start(1024, 128, 64);
    preload_corpora(100, 71);
    quiet_knobs();

    for (int kind = CORPUS_ZERO; kind <= CORPUS_RANDOM && !stop_requested; kind++) begin
      longint worst = 0;
      bit failed = 0;
      string list = "";
      foreach (positions[p]) begin
        int unsigned line = positions[p];
        longint unsigned page = kind <= CORPUS_POINTER ? 100 + kind : 104 + 2 * (kind - CORPUS_FLOAT) + line / 32;
        longint latency;
        read_now(line_addr(page, (line + 32) % 64));
        env.wait_cycles(20);
        measure_read(page, line, latency);
        if (latency < 0) failed = 1;
        if (latency > worst) worst = latency;
        list = {list, $sformatf(" %0d:%0d", line, latency)};
      end
      tb_note($sformatf("cold read first data, %s, line:cycles%s", corpus_label(kind), list));
      report_latency($sformatf("cold 64 B read first data, %s", corpus_label(kind)), worst, failed);
    end
    decode_rate();
    shape_latency("113 sequences of 9 bytes", 200, 4, 4, 5, 113, 7);
    env.flush_and_check();
  endtask

  // Reads a text page three times, which takes its count to the promotion threshold, and waits until the policy
  // promotion's fetch of the extent has returned, so the decoder is busy with the promotion.
  task automatic start_policy_promotion(longint unsigned page);
    int unsigned length;
    longint unsigned extent = env.block_addr(page, 0, length);
    bit started = 0;
    for (int i = 0; i < 3; i++) read_now(line_addr(page, 10 * i));
    mem.set_watch(extent, CLASS_BYTES[env.cold_class_of[page]]);
    for (int i = 0; i < 4000 && !stop_requested && !started; i++) begin
      @(posedge env.host_vif.clk);
      started = mem.watch_r_beats > 0;
    end
    if (!started) tb_error($sformatf("no policy promotion of page %0d started", page));
    env.wait_cycles(20);
  endtask

  // First data while a policy promotion decodes. Every count only grows, so each measured page is read only twice
  // (below the threshold of three) and every position gets fresh pages. On odd positions the cap drops to zero once
  // the promotion has started.
  task automatic cold_latency_promote();
    int unsigned positions[6] = '{0, 15, 16, 31, 47, 63};
    longint unsigned promote_page = 500;
    layout.place(1024, 128, 96);
    layout.epoch_len = 0;
    layout.promote_threshold = 3;
    env.strict_tier = 0;
    env.start();
    cold_pages.delete();
    cold_labels.delete();
    foreach (positions[p]) preload_corpora(100 + 10 * p, 81 + p);
    for (int i = 0; i < 40; i++) begin
      void'(cold_pack_corpus(CORPUS_TEXT, 600 + i));
      add_cold(500 + i, "promotion");
    end
    quiet_knobs();

    for (int kind = CORPUS_ZERO; kind <= CORPUS_RANDOM && !stop_requested; kind++) begin
      longint worst = 0;
      bit failed = 0;
      string list = "";
      foreach (positions[p]) begin
        int unsigned line = positions[p];
        longint unsigned base = 100 + 10 * p;
        longint unsigned page = kind <= CORPUS_POINTER ? base + kind : base + 4 + 2 * (kind - CORPUS_FLOAT) + line / 32;
        longint latency;
        read_now(line_addr(page, (line + 32) % 64));
        start_policy_promotion(promote_page++);
        if (p % 2) apb.write(REG_CAP, 0);
        measure_read(page, line, latency);
        if (p % 2) apb.write(REG_CAP, 32'h8000_0000);
        if (latency < 0) failed = 1;
        if (latency > worst) worst = latency;
        list = {list, $sformatf(" %0d:%0d", line, latency)};
      end
      tb_note($sformatf("cold read first data, %s, promotion decoding, line:cycles%s", corpus_label(kind), list));
      report_latency($sformatf("cold 64 B read first data, %s, promotion decoding", corpus_label(kind)), worst, failed);
    end
    env.wait_cycles(3000);
    env.flush_and_check();
  endtask

  // write to a cold page, returned once the promotion it starts has fetched its first block
  task automatic start_write_promotion(longint unsigned page, output host_txn write);
    int unsigned length;
    longint unsigned extent = env.block_addr(page, 0, length);
    bit started = 0;
    write = make_write(line_addr(page, 5), 0, BURST_INCR, 2);
    mem.set_watch(extent, CLASS_BYTES[env.cold_class_of[page]]);
    host.submit(write);
    for (int i = 0; i < 4000 && !stop_requested && !started; i++) begin
      @(posedge env.host_vif.clk);
      started = mem.watch_r_beats > 0;
    end
    if (!started) tb_error($sformatf("no promotion of page %0d started", page));
    env.wait_cycles(20);
  endtask

  // First data while a promotion that a host write waits on decodes, one fresh page written for every measured read.
  task automatic cold_latency_urgent();
    int unsigned positions[6] = '{0, 15, 16, 31, 47, 63};
    longint unsigned write_page = 500;
    cold_start(1024, 128, 96);
    foreach (positions[p]) preload_corpora(100 + 10 * p, 81 + p);
    for (int i = 0; i < 36; i++) begin
      void'(cold_pack_corpus(CORPUS_TEXT, 600 + i));
      add_cold(500 + i, "write promotion");
    end
    quiet_knobs();

    for (int kind = CORPUS_ZERO; kind <= CORPUS_RANDOM && !stop_requested; kind++) begin
      longint worst = 0;
      bit failed = 0;
      string list = "";
      foreach (positions[p]) begin
        int unsigned line = positions[p];
        longint unsigned base = 100 + 10 * p;
        longint unsigned page = kind <= CORPUS_POINTER ? base + kind : base + 4 + 2 * (kind - CORPUS_FLOAT) + line / 32;
        longint latency;
        host_txn write;
        read_now(line_addr(page, (line + 32) % 64));
        start_write_promotion(write_page++, write);
        measure_read(page, line, latency);
        wait_txn(write);
        check_txn_resp(write, RESP_OKAY, "write that started the promotion");
        if (latency < 0) failed = 1;
        if (latency > worst) worst = latency;
        list = {list, $sformatf(" %0d:%0d", line, latency)};
      end
      tb_note($sformatf("cold read first data, %s, write promotion decoding, line:cycles%s", corpus_label(kind), list));
      report_latency($sformatf("cold 64 B read first data, %s, write promotion", corpus_label(kind)), worst, failed);
    end
    env.flush_and_check();
  endtask

  // Output bytes per cycle of one whole-block read, from the last memory beat of the block's fetch to the first
  // host beat. A cold burst starts only once all its beats are buffered, so this spans the decode and the return.
  task automatic decode_rate();
    for (int kind = CORPUS_ZERO; kind <= CORPUS_RANDOM && !stop_requested; kind++) begin
      real total_rate = 0.0;
      int unsigned total_stored = 0;
      int unsigned measured = 0;
      for (int block = 0; block < 4; block++) begin
        longint unsigned page = kind <= CORPUS_POINTER ? 100 + kind : 104 + 2 * (kind - CORPUS_FLOAT) + block / 2;
        int unsigned length;
        longint unsigned addr = env.block_addr(page, block, length);
        host_txn txn;
        read_now(line_addr(page, 16 * ((block + 1) % 4)));
        env.wait_cycles(20);
        mem.set_watch(addr, length);
        txn = make_read(line_addr(page, 16 * block), 15, BURST_INCR, 1);
        host.submit(txn);
        wait_txn(txn);
        if (txn.resp_seen.size() == 0 || txn.resp_seen[0] != RESP_OKAY) continue;
        if (mem.watch_last_r_cycle < 0 || txn.first_cycle <= mem.watch_last_r_cycle) begin
          tb_error($sformatf("page %0d block %0d: no fetch seen before the first R beat", page, block));
          continue;
        end
        total_rate += 1024.0 / real'(txn.first_cycle - mem.watch_last_r_cycle);
        total_stored += length;
        measured++;
      end
      if (measured < 4) $display("MEASURE %-44s not measured (error responses)",
                                 $sformatf("cold block decode and return, %s", corpus_label(kind)));
      else $display("MEASURE %-44s %8.2f B/cycle (reported only, %0d stored bytes per 4 KB)",
               $sformatf("cold block decode and return, %s", corpus_label(kind)), total_rate / 4.0, total_stored);
    end
  endtask

  // a hand-made block shape in each block position of a text page, read at its first and last line
  task automatic shape_latency(string label, longint unsigned page_low, int lead, int literals, int match, int count,
                               int tail);
    longint worst = 0;
    bit failed = 0;
    string list = "";
    for (int block = 0; block < 4; block++) begin
      if (cold_pack_shaped(80 + block, block, lead, literals, match, count, tail) < 0)
        tb_error($sformatf("testbench: the page of %s does not fit 3 KB", label));
      add_cold(page_low + block, label);
    end
    for (int block = 0; block < 4 && !stop_requested; block++)
      for (int k = 0; k < 2; k++) begin
        int unsigned line = 16 * block + (k ? 15 : 0);
        longint latency;
        read_now(line_addr(page_low + block, (line + 32) % 64));
        env.wait_cycles(20);
        measure_read(page_low + block, line, latency);
        if (latency < 0) failed = 1;
        if (latency > worst) worst = latency;
        list = {list, $sformatf(" %0d:%0d", line, latency)};
      end
    tb_note($sformatf("cold read first data, %s, line:cycles%s", label, list));
    report_latency($sformatf("cold 64 B read first data, %s", label), worst, failed);
  endtask

  // the architecture expects about 170 cycles for a block of 4-byte matches, so this figure may miss
  task automatic cold_latency_match4();
    cold_start(1024, 64, 48);
    quiet_knobs();
    shape_latency("4-byte matches", 100, 4, 0, 4, 252, 12);
    env.flush_and_check();
  endtask

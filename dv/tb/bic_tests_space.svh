  // dispatch of the allocator and space tests
  task automatic run_space(string name, output bit found);
    found = 1;
    case (name)
      "refill_ar_held": refill_ar_held();
      "demote_repin": demote_repin();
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

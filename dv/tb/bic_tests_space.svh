  // dispatch of the allocator and space tests
  task automatic run_space(string name, output bit found);
    found = 1;
    case (name)
      "refill_ar_held": refill_ar_held();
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

// cold pages written into DRAM by the testbench, packed with liblz4
import "DPI-C" function int cold_pack_corpus(int kind, int unsigned seed);
import "DPI-C" function int cold_pack_blocks(int kind0, int kind1, int kind2, int kind3, int unsigned seed);
import "DPI-C" function int cold_pack_shaped(
  int unsigned seed,
  int block,
  int lead,
  int literals,
  int match,
  int count,
  int tail
);
import "DPI-C" function void cold_set_line(int line, input bit [511:0] data);
import "DPI-C" function int cold_pack_image();
import "DPI-C" function void cold_image_line(int line, output bit [511:0] data);
import "DPI-C" function longint unsigned cold_stored_line(int index, output bit [511:0] data);
import "DPI-C" function int cold_stored_bytes();
import "DPI-C" function int cold_length(int block);
import "DPI-C" function int cold_class();
import "DPI-C" function int cold_corrupt(int block, int kind, int unsigned seed);
import "DPI-C" function int cold_corrupt_mask();
import "DPI-C" function int cold_check_written(longint unsigned addr, int bytes);
import "DPI-C" function void bm_load_cold(longint unsigned page, int cls, int unsigned loc);
import "DPI-C" function int bm_page_corrupt(longint unsigned page);

localparam int CORPUS_ZERO = 0;
localparam int CORPUS_SPARSE = 1;
localparam int CORPUS_TEXT = 2;
localparam int CORPUS_POINTER = 3;
localparam int CORPUS_FLOAT = 4;
localparam int CORPUS_RANDOM = 5;

// stream corruptions made by cold_corrupt
localparam int CORRUPT_OFFSET = 1;
localparam int CORRUPT_MATCH_PAST_END = 2;
localparam int CORRUPT_LITERAL_PAST_END = 3;
localparam int CORRUPT_PAST_INPUT = 4;
localparam int CORRUPT_SHORT = 5;
localparam int CORRUPT_ENDS_WITH_MATCH = 6;

localparam int CLASS_BYTES[5] = '{512, 1024, 1536, 2048, 3072};

class bic_layout;
  int unsigned host_pages = 8192;
  int unsigned dram_pages;
  int unsigned meta_base;
  int unsigned pool_base[POOLS];
  int unsigned pool_count[POOLS];
  int unsigned stack_base[POOLS];
  int unsigned frame_reserve = 4;
  int unsigned frame_low_wm;
  int unsigned frame_high_wm;
  int unsigned ext_low_wm;
  int unsigned epoch_len;
  int unsigned promote_threshold;
  int unsigned demote_threshold;
  bit [31:0] cap = 32'h8000_0000;
  int unsigned cap_interval;

  // places every region in 512-byte units, leaving odd gaps so that no base is accidentally 4 KB aligned
  function automatic void place(int unsigned host_pages, int unsigned frames, int unsigned extents = 24);
    int unsigned cursor = 3;
    this.host_pages = host_pages;
    pool_count[0] = frames;
    for (int c = 1; c < POOLS; c++) pool_count[c] = extents;
    meta_base = cursor;
    cursor += (host_pages * 16 + 511) / 512 + 1;
    for (int c = 0; c < POOLS; c++) begin
      stack_base[c] = cursor;
      cursor += (pool_count[c] * 4 + 511) / 512 + 1;
    end
    for (int c = 1; c < POOLS; c++) begin
      pool_base[c] = cursor;
      cursor += pool_count[c] * POOL_UNITS[c] + 1;
    end
    cursor = (cursor + 7) / 8 * 8;
    pool_base[0] = cursor;
    cursor += frames * 8;
    dram_pages = (cursor + 7) / 8 + 16;
    if (dram_pages < 256) dram_pages = 256;
  endfunction

  // A hotness epoch of one cycle halves every count at least once between two accesses, so no count climbs to a
  // promotion threshold of 63, and free frames never fall below a low watermark of zero, so nothing is demoted and the
  // demotion scanner stays idle. Tiers then change only through host writes.
  function automatic void hold_tiers();
    epoch_len = 1;
    promote_threshold = 63;
    demote_threshold = 0;
    frame_low_wm = 0;
    frame_high_wm = 0;
    ext_low_wm = 0;
  endfunction
endclass

class bic_env;
  virtual bic_host_if host_vif;
  host_agent host;
  mem_agent mem;
  apb_agent apb;
  bic_layout layout;
  bit enabled;
  bit strict_tier = 1;
  longint watchdog_cycles = 20000;
  longint max_cycles = 4000000;
  bit reset_seen;
  bit reset_reported;
  int unsigned reset_cycles;
  bit initialized;
  bit command_busy;
  longint enable_cycle;

  // metadata entries that a test wrote into DRAM on purpose, returned to zero before the image check
  longint unsigned planted_pages[$];

  // preloaded cold pages take their extents from the top of each class pool, counting down, so the allocator's
  // bump index stays below them as long as the pool has room
  int unsigned cold_next[POOLS];
  int unsigned cold_loc[longint unsigned];
  int cold_class_of[longint unsigned];

  function new(virtual bic_host_if host_vif, virtual bic_mem_if mem_vif, virtual bic_apb_if apb_vif);
    this.host_vif = host_vif;
    host = new(host_vif);
    mem = new(mem_vif);
    apb = new(apb_vif);
    layout = new();
  endfunction

  function automatic void reset();
    host.reset();
    mem.reset();
    enabled = 0;
    initialized = 0;
    command_busy = 0;
    bm_set_enable(0);
  endfunction

  // A CTRL write takes effect in the cycle after its access phase, so it is applied after the acceptances of the
  // same edge. Setting ENABLE is ignored unless the block is initialized and no command is busy.
  function automatic void monitor_apb();
    bit value;
    if (!(apb.vif.psel && apb.vif.penable && apb.vif.pready && apb.vif.pwrite)) return;
    if (apb.vif.paddr != REG_CTRL || !apb.vif.pstrb[0]) return;
    value = apb.vif.pwdata[0];
    if (value && !(initialized && !command_busy)) return;
    if (trace) tb_note($sformatf("CTRL.ENABLE becomes %0d", value));
    enabled = value;
    enable_cycle = cycle;
    bm_set_enable(value);
  endfunction

  // while reset is low every READY and VALID output is low, from the second reset cycle on
  function automatic void check_reset_outputs();
    int unsigned errors_before = error_count;
    if (reset_reported) return;
    if (host_vif.awready || host_vif.wready || host_vif.arready || host_vif.bvalid || host_vif.rvalid)
      tb_error("host READY or VALID output high during reset");
    if (mem.vif.awvalid || mem.vif.wvalid || mem.vif.arvalid || mem.vif.rready || mem.vif.bready)
      tb_error("memory READY or VALID output high during reset");
    if (apb.vif.pready) tb_error("PREADY high during reset");
    if (apb.vif.irq) tb_error("IRQ high during reset");
    reset_reported = error_count != errors_before;
  endfunction

  function automatic void sample();
    cycle++;
    if (!host_vif.rst_n) begin
      if (++reset_cycles >= 2) check_reset_outputs();
      reset_seen = 1;
      return;
    end
    reset_cycles = 0;

    // the edge that first samples reset released accepts no transfer
    if (reset_seen) begin
      reset_seen = 0;
      reset_reported = 0;
      mem.out_of_reset_cycle = cycle + 1;
      if (host_vif.awready || host_vif.wready || host_vif.arready)
        tb_error("host READY high in the cycle that leaves reset");
      if (apb.vif.psel && apb.vif.penable && apb.vif.pready) tb_error("APB transfer in the cycle that leaves reset");
    end

    host.sample();
    mem.sample();
    monitor_apb();
    if (!host.idle() && cycle - last_progress > watchdog_cycles) begin
      tb_error($sformatf("watchdog: no host progress for %0d cycles, %0d requests pending, %0d memory reads and %0d writes outstanding",
                         watchdog_cycles, host.pending, mem.reads_outstanding, mem.writes_outstanding));
      host.dump_pending();
      stop_requested = 1;
    end
    if (cycle > max_cycles) begin
      tb_error($sformatf("test ran past %0d cycles", max_cycles));
      stop_requested = 1;
    end
  endfunction

  function automatic void drive();
    if (!host_vif.rst_n) return;
    host.drive();
    mem.drive();
  endfunction

  // configuration

  task automatic program_layout();
    apb.write(REG_HOST_PAGES, layout.host_pages);
    apb.write(REG_DRAM_PAGES, layout.dram_pages);
    apb.write(REG_META_BASE, layout.meta_base);
    apb.write(REG_FRAME_RESERVE, layout.frame_reserve);
    apb.write(REG_FRAME_LOW_WM, layout.frame_low_wm);
    apb.write(REG_FRAME_HIGH_WM, layout.frame_high_wm);
    apb.write(REG_EXT_LOW_WM, layout.ext_low_wm);
    apb.write(REG_EPOCH_LEN, layout.epoch_len);
    apb.write(REG_THRESH, {18'd0, 6'(layout.demote_threshold), 2'd0, 6'(layout.promote_threshold)});
    apb.write(REG_CAP, layout.cap);
    apb.write(REG_CAP_INTERVAL, layout.cap_interval);
    for (int c = 0; c < POOLS; c++) begin
      apb.write(REG_POOL_BASE + 12'(16 * c), layout.pool_base[c]);
      apb.write(REG_POOL_COUNT + 12'(16 * c), layout.pool_count[c]);
      apb.write(REG_STACK_BASE + 12'(16 * c), layout.stack_base[c]);
    end
    mem.dram_bytes = longint'(layout.dram_pages) * 4096;
    mem.regions.delete();
    mem.add_region(longint'(layout.meta_base) * 512, longint'(layout.host_pages) * 16, "metadata");
    for (int c = 0; c < POOLS; c++) begin
      mem.add_region(longint'(layout.pool_base[c]) * 512, longint'(layout.pool_count[c]) * POOL_UNITS[c] * 512,
                     $sformatf("pool %0d", c));
      mem.add_region(longint'(layout.stack_base[c]) * 512, longint'(layout.pool_count[c]) * 4,
                     $sformatf("stack %0d", c));
    end
    bm_set_layout(layout.host_pages, layout.meta_base, layout.frame_reserve);
    for (int c = 0; c < POOLS; c++) bm_set_pool(c, layout.pool_base[c], layout.pool_count[c], layout.stack_base[c]);
  endtask

  task automatic wait_status(int bit_index, bit value, int unsigned limit = 200000);
    bit [31:0] status;
    for (int unsigned i = 0; i < limit; i += 8) begin
      apb.read(REG_STATUS, status);
      if (status[bit_index] == value) return;
      repeat (6) @(posedge host_vif.clk);
    end
    tb_error($sformatf("STATUS bit %0d never became %0d", bit_index, value));
  endtask

  // issues a command and waits for CMD_DONE
  task automatic command(int which, output bit completed, input int unsigned limit = 400000);
    bit [31:0] irq;
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_DONE);
    command_busy = 1;
    if (which == CMD_INIT) initialized = 0;
    apb.write(REG_CMD, 32'(1) << which);
    completed = 0;
    for (int unsigned i = 0; i < limit; i += 16) begin
      apb.read(REG_IRQ_STATUS, irq);
      if (irq[IRQ_CMD_DONE]) begin
        completed = 1;
        break;
      end
      repeat (14) @(posedge host_vif.clk);
    end
    if (!completed) tb_error($sformatf("command %0d never set CMD_DONE", which));
    command_busy = 0;
  endtask

  task automatic set_enable(bit value);
    bit [31:0] control;
    apb.write(REG_CTRL, 32'(value));
    if (enabled != value) tb_error($sformatf("testbench: CTRL.ENABLE write of %0d not applied", value));
    apb.read(REG_CTRL, control);
    if (control[0] != value) tb_error($sformatf("CTRL.ENABLE is %0d after writing %0d", control[0], value));
  endtask

  task automatic init_block();
    bit completed;
    bit [31:0] status;
    program_layout();
    wait_status(ST_IDLE, 1);
    command(CMD_INIT, completed);
    bm_init();
    for (int c = 0; c < POOLS; c++) cold_next[c] = layout.pool_count[c];
    cold_loc.delete();
    cold_class_of.delete();
    apb.read(REG_STATUS, status);
    initialized = status[ST_INITIALIZED];
    if (status[ST_INIT_BUSY] || !status[ST_INITIALIZED] || status[ST_INIT_CFG_ERR] || status[ST_INIT_MEM_ERR] ||
        status[ST_FATAL])
      tb_error($sformatf("STATUS %h after INIT", status));
  endtask

  task automatic start(bit enable = 1);
    init_block();
    if (enable) set_enable(1);
  endtask

  task automatic wait_host_idle();
    while (!host.idle() && !stop_requested) @(posedge host_vif.clk);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge host_vif.clk);
  endtask

  // quiesce, FLUSH, and check metadata, frames and free lists in the DRAM image
  task automatic flush_and_check(bit reenable = 1);
    bit completed;
    bit [31:0] status;
    bit [31:0] value[4];
    bit was_enabled = enabled;
    wait_host_idle();
    if (stop_requested) return;
    set_enable(0);
    wait_status(ST_IDLE, 1);
    command(CMD_FLUSH, completed);
    if (!completed) return;
    wait_status(ST_IDLE, 1);
    apb.read(REG_STATUS, status);
    if (status[ST_FLUSH_BUSY]) tb_error("FLUSH_BUSY set after CMD_DONE");
    for (int c = 0; c < POOLS; c++) begin
      apb.read(REG_FREE_COUNT + 12'(16 * c), value[0]);
      apb.read(REG_STACK_DEPTH + 12'(16 * c), value[1]);
      apb.read(REG_BUMP + 12'(16 * c), value[2]);
      apb.read(REG_CACHED + 12'(16 * c), value[3]);
      bm_set_pool_status(c, value[1], value[2], value[3], value[0]);
    end
    foreach (planted_pages[i]) write_entry(planted_pages[i], '0);
    if (bm_check_dram(strict_tier) != 0) tb_error("DRAM image check after FLUSH failed");
    if (reenable && was_enabled) set_enable(1);
  endtask

  // writes one metadata entry straight into the DRAM store
  function automatic void write_entry(longint unsigned page, bit [127:0] entry);
    longint unsigned addr = longint'(layout.meta_base) * 512 + 16 * page;
    int unsigned offset = int'(addr & 63);
    bit [511:0] data = '0;
    data[8*offset+:128] = entry;
    dram_write_line(addr & ~64'h3f, data, 64'hffff << offset);
  endfunction

  // Writes the page of the last cold_pack call into DRAM as a cold page of the given host page, with its metadata
  // entry, and gives the model its data. Returns the class, or -1 when the page needs more than 3 KB and stays
  // as it was. Must run after INIT and before the page is first accessed.
  function automatic int place_cold(longint unsigned page);
    int cls = cold_class();
    int c;
    int unsigned loc;
    int unsigned stored = cold_stored_bytes();
    bit [127:0] entry = '0;
    line_t data;
    longint unsigned strobe;
    if (cls < 0) return -1;
    c = cls + 1;
    if (cold_next[c] == 0) begin
      tb_error($sformatf("testbench: no extent of class %0d left for preloading page %0d", cls, page));
      return -1;
    end
    cold_next[c]--;
    loc = layout.pool_base[c] + cold_next[c] * POOL_UNITS[c];
    for (int unsigned i = 0; i * 64 < stored; i++) begin
      strobe = cold_stored_line(i, data);
      dram_write_line(longint'(loc) * 512 + 64 * i, data, strobe);
    end
    entry[1:0] = 2'(TIER_COLD);
    entry[6:4] = 3'(cls);
    entry[34:8] = 27'(loc);
    for (int k = 0; k < 4; k++) entry[40+11*k+:11] = 11'(cold_length(k));
    write_entry(page, entry);
    bm_load_cold(page, cls, loc);
    cold_loc[page] = loc;
    cold_class_of[page] = cls;
    return cls;
  endfunction

  function automatic int preload_corpus(longint unsigned page, int kind, int unsigned seed);
    void'(cold_pack_corpus(kind, seed));
    return place_cold(page);
  endfunction

  // DRAM byte address and stored length of one block of a preloaded page
  function automatic longint unsigned block_addr(longint unsigned page, int block, output int unsigned length);
    longint unsigned addr = longint'(cold_loc[page]) * 512;
    bit [127:0] entry = read_entry(page);
    for (int k = 0; k < block; k++) addr += entry[40+11*k+:11];
    length = entry[40+11*block+:11];
    return addr;
  endfunction

  function automatic bit [127:0] read_entry(longint unsigned page);
    longint unsigned addr = longint'(layout.meta_base) * 512 + 16 * page;
    line_t data;
    dram_read_line(addr & ~64'h3f, data);
    return data[8*(addr&63)+:128];
  endfunction

  // writes the image of the last cold_pack call to a page through the host port, as one 64-beat burst
  task automatic write_image(longint unsigned page, int unsigned id = 0);
    host_txn txn = new();
    txn.write = 1;
    txn.id = id;
    txn.addr = 38'(page * 4096);
    txn.len = 63;
    for (int l = 0; l < 64; l++) begin
      line_t data;
      cold_image_line(l, data);
      txn.data.push_back(data);
      txn.strobe.push_back('1);
    end
    host.submit(txn);
    while (!txn.done && !txn.dropped && !stop_requested) @(posedge host_vif.clk);
    if (txn.resp_seen.size() == 0 || txn.resp_seen[0] != RESP_OKAY)
      tb_error($sformatf("image write to page %0d failed", page));
  endtask

  // asserts reset for some cycles, starting at a negedge
  task automatic pulse_reset(int unsigned cycles);
    @(negedge host_vif.clk);
    host_vif.rst_n = 0;
    reset();
    apb.reset();
    repeat (cycles) @(negedge host_vif.clk);
    host_vif.rst_n = 1;
  endtask
endclass

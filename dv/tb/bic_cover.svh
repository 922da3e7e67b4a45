// request shapes: INCR by length, then WRAP by length
localparam int SHAPE_INCR_1 = 0;
localparam int SHAPE_INCR_4 = 1;
localparam int SHAPE_INCR_16 = 2;
localparam int SHAPE_INCR_64 = 3;
localparam int SHAPE_WRAP_2 = 4;
localparam int SHAPE_WRAP_4 = 5;
localparam int SHAPE_WRAP_8 = 6;
localparam int SHAPE_WRAP_16 = 7;

localparam int MIGRATION_FILL = 0;
localparam int MIGRATION_PROMOTE = 1;

localparam int MEM_AR_STALL = 0;
localparam int MEM_AW_STALL = 1;
localparam int MEM_W_STALL = 2;
localparam int MEM_READ_ERROR = 3;
localparam int MEM_WRITE_ERROR = 4;

localparam int CORNER_WRITE_MID_DEMOTION = 0;
localparam int CORNER_OFFSET_ONE = 1;
localparam int CORNER_EVICT_FILL_PROMOTE = 2;
localparam int CORNER_EVICT_DEMOTE = 3;
localparam int CORNER_CORRUPT_READ = 4;
localparam int CORNER_CORRUPT_WRITE = 5;
localparam int CORNER_TIER_FULL = 6;
localparam int CORNER_RESET_TRAFFIC = 7;
localparam int CORNER_FIRST_CYCLE = 8;

covergroup host_request_cg with function sample (bit write, int shape, int tier);
  direction: coverpoint write {bins read = {0}; bins write = {1};}
  shape: coverpoint shape {
    bins incr_1 = {SHAPE_INCR_1};
    bins incr_2_to_4 = {SHAPE_INCR_4};
    bins incr_5_to_16 = {SHAPE_INCR_16};
    bins incr_17_to_64 = {SHAPE_INCR_64};
    bins wrap_2 = {SHAPE_WRAP_2};
    bins wrap_4 = {SHAPE_WRAP_4};
    bins wrap_8 = {SHAPE_WRAP_8};
    bins wrap_16 = {SHAPE_WRAP_16};
  }
  tier: coverpoint tier {bins zero = {TIER_ZERO}; bins hot = {TIER_HOT}; bins cold = {TIER_COLD};}
  shape_x_tier: cross shape, tier;
  direction_x_tier: cross direction, tier;
endgroup

// the tier of a read against the tier of an earlier read of its ID that is still outstanding, as 3 x earlier + later
covergroup same_id_cg with function sample (int pair);
  split: coverpoint pair {
    bins hot_after_zero = {3 * TIER_ZERO + TIER_HOT};
    bins cold_after_zero = {3 * TIER_ZERO + TIER_COLD};
    bins zero_after_hot = {3 * TIER_HOT + TIER_ZERO};
    bins cold_after_hot = {3 * TIER_HOT + TIER_COLD};
    bins zero_after_cold = {3 * TIER_COLD + TIER_ZERO};
    bins hot_after_cold = {3 * TIER_COLD + TIER_HOT};
  }
endgroup

covergroup migration_access_cg with function sample (bit write, int kind);
  direction: coverpoint write {bins read = {0}; bins write = {1};}
  kind: coverpoint kind {bins fill = {MIGRATION_FILL}; bins promotion = {MIGRATION_PROMOTE};}
  access: cross direction, kind;
endgroup

covergroup response_cg with function sample (bit write, bit [1:0] resp);
  direction: coverpoint write {bins read = {0}; bins write = {1};}
  resp: coverpoint resp {bins okay = {RESP_OKAY}; bins slverr = {RESP_SLVERR}; bins decerr = {RESP_DECERR};}
  response: cross direction, resp;
endgroup

covergroup error_cause_cg with function sample (int cause);
  cause: coverpoint cause {
    bins burst = {CAUSE_BURST};
    bins range = {CAUSE_RANGE};
    bins disabled = {CAUSE_DISABLED};
    bins meta = {CAUSE_META};
    bins meta_fill = {CAUSE_META_FILL};
    bins host_mem = {CAUSE_HOST_MEM};
    bins stream = {7};
    bins alloc = {CAUSE_ALLOC};
    bins cmd_refused = {CAUSE_CMD_REFUSED};
    bins init_cfg = {CAUSE_INIT_CFG};
    bins mig_mem = {CAUSE_MIG_MEM};
    bins fatal_wb = {CAUSE_FATAL_WB};
    bins fatal_spill = {CAUSE_FATAL_SPILL};
    bins fatal_refill = {CAUSE_FATAL_REFILL};
    bins fatal_state = {CAUSE_FATAL_STATE};
  }
endgroup

covergroup interrupt_cg with function sample (int cause);
  cause: coverpoint cause {
    bins alloc_fail = {IRQ_ALLOC_FAIL};
    bins error = {IRQ_ERROR};
    bins fatal = {IRQ_FATAL};
    bins cmd_done = {IRQ_CMD_DONE};
    bins decode = {IRQ_DECODE};
  }
endgroup

covergroup error_log_cg with function sample (bit [31:0] count);
  count: coverpoint count {
    bins empty = {0};
    bins counting = {[1 : 32'hfffe]};
    bins saturated = {32'hffff};
    bins overflow = {[32'h8000_0000 : 32'hffff_ffff]};
  }
endgroup

covergroup memory_cg with function sample (int event_kind);
  channel: coverpoint event_kind {
    bins ar_stall = {MEM_AR_STALL};
    bins aw_stall = {MEM_AW_STALL};
    bins w_stall = {MEM_W_STALL};
    bins read_error = {MEM_READ_ERROR};
    bins write_error = {MEM_WRITE_ERROR};
  }
endgroup

// an unlimited cap is sampled as 65,536 beats
covergroup cap_cg with function sample (int beats, int interval);
  beats: coverpoint beats {
    bins zero = {0};
    bins one = {1};
    bins below_bucket = {[2 : 127]};
    bins bucket_and_above = {[128 : 65535]};
    bins unlimited = {65536};
  }
  interval: coverpoint interval {bins every_cycle = {[0 : 1]}; bins longer = {[2 : 65535]};}
endgroup

covergroup corner_cg with function sample (int corner);
  corner: coverpoint corner {
    bins write_mid_demotion = {CORNER_WRITE_MID_DEMOTION};
    bins offset_one_match = {CORNER_OFFSET_ONE};
    bins evict_under_fill_or_promotion = {CORNER_EVICT_FILL_PROMOTE};
    bins evict_while_demoting = {CORNER_EVICT_DEMOTE};
    bins corrupt_stream_read = {CORNER_CORRUPT_READ};
    bins corrupt_stream_write = {CORNER_CORRUPT_WRITE};
    bins extent_pool_empty = {CORNER_TIER_FULL};
    bins reset_in_traffic = {CORNER_RESET_TRAFFIC};
    bins access_after_reset = {CORNER_FIRST_CYCLE};
  }
endgroup

// a migration burst that was ready while a read of another migration source was granted, sampled as three times
// the waiting source plus the granted one (0 scanner, 1 compressor, 2 promotion fetch), as the rotation test infers
// them from the memory port
covergroup rotation_cg with function sample (int pair);
  met: coverpoint pair {bins passed = {3, 5, 6, 7};}
  pair: coverpoint pair {
    bins compressor_by_scanner = {3};
    bins compressor_by_promotion = {5};
    bins promotion_by_scanner = {6};
    bins promotion_by_compressor = {7};
  }
endgroup

// The tier of a request is read from the model before the host monitor applies its acceptance, and the outcome
// after it.
class bic_cover;
  bic_env env;
  host_request_cg host_request = new();
  same_id_cg same_id = new();
  migration_access_cg migration_access = new();
  response_cg response = new();
  error_cause_cg error_cause = new();
  interrupt_cg interrupt = new();
  error_log_cg error_log = new();
  memory_cg memory = new();
  cap_cg cap = new();
  corner_cg corner = new();

  host_txn watched[$];
  int tier_before[int unsigned];
  host_txn migrating[longint unsigned];
  int migrating_kind[longint unsigned];
  bit offset_one_seen;
  longint unsigned cached_line = '1;
  line_t cached_data;
  bit [31:0] cap_value = 32'h8000_0000;
  bit [31:0] cap_interval = 1;
  bit demoting;
  bit demoted_since_init;
  bit reset_seen;
  int unsigned since_reset;
  int unsigned pending_before;

  function new(bic_env env);
    this.env = env;
  endfunction

  // The model sizes its tier table at INIT, and a layout written while disabled may name more pages than that.
  function automatic int page_tier(bit [37:0] addr);
    return env.enabled ? bm_page_tier(longint'(addr >> 12)) : -1;
  endfunction

  function automatic void watch(host_txn txn);
    if (txn == null) return;
    if (!txn.accepted) tier_before[txn.seq] = page_tier(txn.addr);
    foreach (watched[i]) if (watched[i] == txn) return;
    watched.push_back(txn);
  endfunction

  // before the host monitor: the transfers that can accept or complete a request at this edge
  function automatic void before_monitor();
    host_agent host = env.host;
    watched.delete();
    if (!env.host_vif.rst_n) return;
    if (host.vif.awvalid && host.vif.awready && host.aw_queue.size() > 0) watch(host.aw_queue[0]);
    if (host.vif.wvalid && host.vif.wready && host.vif.wlast && host.w_queue.size() > 0) watch(host.w_queue[0]);
    if (host.vif.arvalid && host.vif.arready && host.ar_queue.size() > 0) watch(host.ar_queue[0]);
    if (host.vif.bvalid && host.vif.bready && host.write_order[host.vif.bid].size() > 0)
      watch(host.write_order[host.vif.bid][0]);
    if (host.vif.rvalid && host.vif.rready && host.vif.rlast && host.read_order[host.vif.rid].size() > 0)
      watch(host.read_order[host.vif.rid][0]);
  endfunction

  function automatic int shape_of(host_txn txn);
    if (txn.burst == BURST_WRAP)
      case (txn.len)
        1: return SHAPE_WRAP_2;
        3: return SHAPE_WRAP_4;
        7: return SHAPE_WRAP_8;
        default: return SHAPE_WRAP_16;
      endcase
    if (txn.len == 0) return SHAPE_INCR_1;
    if (txn.len < 4) return SHAPE_INCR_4;
    if (txn.len < 16) return SHAPE_INCR_16;
    return SHAPE_INCR_64;
  endfunction

  function automatic void accepted(host_txn txn, int tier);
    longint unsigned page = longint'(txn.addr >> 12);
    if (txn.rejected || txn.force_error || tier < 0) return;
    host_request.sample(txn.write, shape_of(txn), tier);

    // same-ID reads of different tiers
    if (!txn.write)
      foreach (env.host.read_order[txn.id][i]) begin
        host_txn earlier = env.host.read_order[txn.id][i];
        if (earlier != txn && !earlier.done && tier_before.exists(earlier.seq) && tier_before[earlier.seq] != tier)
          same_id.sample(3 * tier_before[earlier.seq] + tier);
      end

    // pages under a fill or a promotion that a write started
    if (migrating.exists(page)) migration_access.sample(txn.write, migrating_kind[page]);
    else if (txn.write && (tier == TIER_ZERO || tier == TIER_COLD)) begin
      migrating[page] = txn;
      migrating_kind[page] = tier == TIER_COLD ? MIGRATION_PROMOTE : MIGRATION_FILL;
    end

    if (!txn.write && tier == TIER_COLD && !offset_one_seen && covers_offset_one(txn)) begin
      offset_one_seen = 1;
      corner.sample(CORNER_OFFSET_ONE);
    end
  endfunction

  function automatic void completed(host_txn txn, int tier);
    longint unsigned page = longint'(txn.addr >> 12);
    bit [1:0] outcome = txn.resp_seen.size() > 0 ? txn.resp_seen[0] : RESP_OKAY;
    foreach (txn.resp_seen[i]) if (txn.resp_seen[i] != RESP_OKAY) outcome = txn.resp_seen[i];
    response.sample(txn.write, outcome);
    if (outcome == RESP_SLVERR && tier == TIER_COLD && bm_page_corrupt(page) != 0)
      corner.sample(txn.write ? CORNER_CORRUPT_WRITE : CORNER_CORRUPT_READ);
    tier_before.delete(txn.seq);
    if (migrating.exists(page) && migrating[page] == txn) begin
      migrating.delete(page);
      migrating_kind.delete(page);
    end
  endfunction

  // LZ4 sequences of the blocks that a cold read covers, looked up in the DRAM image
  function automatic byte unsigned dram_byte(longint unsigned addr);
    if ((addr & ~64'h3f) != cached_line) begin
      cached_line = addr & ~64'h3f;
      dram_read_line(cached_line, cached_data);
    end
    return cached_data[8*(addr&63)+:8];
  endfunction

  function automatic bit block_has_offset_one(longint unsigned start, int unsigned length);
    int unsigned position = 0;
    while (position < length) begin
      byte unsigned token = dram_byte(start + position);
      int unsigned run = token >> 4;
      byte unsigned extra;
      position++;
      if (run == 15)
        do begin
          extra = dram_byte(start + position);
          position++;
          run += extra;
        end while (extra == 255 && position < length);
      position += run;
      if (position + 2 > length) return 0;
      if (dram_byte(start + position) == 1 && dram_byte(start + position + 1) == 0) return 1;
      position += 2;
      if ((token & 15) == 15)
        do begin
          extra = dram_byte(start + position);
          position++;
        end while (extra == 255 && position < length);
    end
    return 0;
  endfunction

  function automatic bit covers_offset_one(host_txn txn);
    longint unsigned page = longint'(txn.addr >> 12);
    bit [127:0] entry = env.read_entry(page);
    longint unsigned start = longint'(entry[34:8]) * 512;
    if (entry[1:0] != 2'(TIER_COLD)) return 0;
    for (int block = 0; block < 4; block++) begin
      int unsigned length = entry[40+11*block+:11];
      bit covered = 0;
      for (int beat = 0; beat <= txn.len; beat++) if (txn.beat_addr(beat) / 1024 % 4 == block) covered = 1;
      if (covered && length < 1024) begin
        cached_line = '1;
        if (block_has_offset_one(start, length)) return 1;
      end
      start += length;
    end
    return 0;
  endfunction

  function automatic bit in_metadata(bit [35:0] addr);
    longint unsigned low = longint'(env.layout.meta_base) * 512;
    return addr >= low && addr < low + longint'(env.layout.host_pages) * 16;
  endfunction

  // a metadata line moved while a page of one of its sets is being filled or promoted, or while demotions run
  function automatic void metadata_traffic(bit [35:0] addr);
    longint unsigned first = (longint'(addr & ~36'h3f) - longint'(env.layout.meta_base) * 512) / 16;
    if (env.command_busy) return;
    if (demoting) corner.sample(CORNER_EVICT_DEMOTE);
    foreach (migrating[page])
      if (page < first || page >= first + 4)
        for (longint unsigned other = first; other < first + 4; other++)
          if (other % 512 == page % 512) corner.sample(CORNER_EVICT_FILL_PROMOTE);
  endfunction

  function automatic void memory_port();
    virtual bic_mem_if vif = env.mem.vif;
    if (vif.arvalid && !vif.arready) memory.sample(MEM_AR_STALL);
    if (vif.awvalid && !vif.awready) memory.sample(MEM_AW_STALL);
    if (vif.wvalid && !vif.wready) memory.sample(MEM_W_STALL);
    if (vif.rvalid && vif.rready && vif.rresp != RESP_OKAY) memory.sample(MEM_READ_ERROR);
    if (vif.bvalid && vif.bready && vif.bresp != RESP_OKAY) memory.sample(MEM_WRITE_ERROR);
    if (vif.arvalid && vif.arready && in_metadata(vif.araddr)) metadata_traffic(vif.araddr);
    if (vif.awvalid && vif.awready && in_metadata(vif.awaddr)) metadata_traffic(vif.awaddr);
  endfunction

  function automatic void register_port();
    virtual bic_apb_if vif = env.apb.vif;
    bit [11:0] addr = vif.paddr;
    bit [31:0] data = vif.prdata;
    if (!(vif.psel && vif.penable && vif.pready) || vif.pslverr) return;
    if (vif.pwrite) begin
      case (addr)
        REG_CAP: cap_value = vif.pwdata;
        REG_CAP_INTERVAL: cap_interval = vif.pwdata;
        REG_FRAME_LOW_WM: begin
          demoting = vif.pwdata != 0;
          if (demoting) demoted_since_init = 1;
        end
        REG_CMD: if (vif.pwdata[CMD_INIT]) demoted_since_init = demoting;
        default: ;
      endcase
      if (addr == REG_CAP || addr == REG_CAP_INTERVAL)
        cap.sample(cap_value[31] ? 65536 : int'(cap_value[15:0]), int'(cap_interval[15:0]));
      return;
    end
    case (addr)
      REG_ERR_FIRST_INFO, REG_ERR_LAST_INFO: if (data[8]) error_cause.sample(int'(data[4:0]));
      REG_ERR_COUNT: error_log.sample(data);
      REG_IRQ_STATUS: for (int b = 0; b < 5; b++) if (data[b]) interrupt.sample(b);
      REG_STAT_LO + 12'(8 * STAT_DEMOTE_ABORT): if (data != 0) corner.sample(CORNER_WRITE_MID_DEMOTION);
      default:
        if (addr >= REG_FREE_COUNT + 12'h10 && addr < REG_FREE_COUNT + 12'(16 * POOLS) && addr[3:0] == 0 &&
            data == 0 && demoted_since_init)
          corner.sample(CORNER_TIER_FULL);
    endcase
  endfunction

  // a request presented at the first edge that samples reset released or at the next one
  function automatic void reset_edges();
    if (!env.host_vif.rst_n) begin
      if (!reset_seen && pending_before > 0) corner.sample(CORNER_RESET_TRAFFIC);
      reset_seen = 1;
      since_reset = 0;
      demoting = 0;
      migrating.delete();
      migrating_kind.delete();
      tier_before.delete();
      return;
    end
    if (reset_seen && since_reset < 2 && (env.host_vif.arvalid || env.host_vif.awvalid))
      corner.sample(CORNER_FIRST_CYCLE);
    if (reset_seen && ++since_reset >= 2) reset_seen = 0;
    pending_before = env.host.pending;
  endfunction

  // after the host monitor
  function automatic void after_monitor();
    reset_edges();
    if (!env.host_vif.rst_n) return;
    foreach (watched[i]) begin
      host_txn txn = watched[i];
      if (txn.accepted && txn.accept_cycle == cycle) accepted(txn, tier_before[txn.seq]);
      if (txn.done && txn.done_cycle == cycle) completed(txn, tier_before.exists(txn.seq) ? tier_before[txn.seq] : -1);
    end
    memory_port();
    register_port();
  endfunction
endclass

// requests that meet on one page or on the block's state, in the tests of the meeting cases
localparam int MEET_REJECT_PAIR = 0;
localparam int MEET_COMMAND_REJECTED = 1;
localparam int MEET_FILL_RACE = 2;
localparam int MEET_READ_DEMOTION = 3;
localparam int MEET_DISABLE_DEMOTION = 4;
localparam int MEET_DISABLE_PROMOTION = 5;
localparam int MEET_FATAL_FILL = 6;
localparam int MEET_STAT_CLEAR = 7;
localparam int MEET_POLICY_REFUSED = 8;
localparam int MEET_RESET_DEMOTION = 9;
localparam int MEET_FILLED_DEMOTION = 10;
localparam int MEET_POLICY_WRITE = 11;

covergroup meet_cg with function sample (int meeting);
  meeting: coverpoint meeting {
    bins rejected_write_and_read_in_one_cycle = {MEET_REJECT_PAIR};
    bins command_with_rejected_request_open = {MEET_COMMAND_REJECTED};
    bins fill_refused_beside_granted_fill = {MEET_FILL_RACE};
    bins read_during_demotion = {MEET_READ_DEMOTION};
    bins enable_cleared_mid_demotion = {MEET_DISABLE_DEMOTION};
    bins enable_cleared_mid_promotion = {MEET_DISABLE_PROMOTION};
    bins fatal_state_mid_fill = {MEET_FATAL_FILL};
    bins counter_clear_with_increment = {MEET_STAT_CLEAR};
    bins write_on_refused_policy_promotion = {MEET_POLICY_REFUSED};
    bins reset_mid_demotion = {MEET_RESET_DEMOTION};
    bins demotion_of_filled_page_with_write_held = {MEET_FILLED_DEMOTION};
    bins write_beside_policy_admission = {MEET_POLICY_WRITE};
  }
endgroup

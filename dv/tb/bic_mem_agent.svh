class mem_answer_time;
  bit write;
  longint unsigned low;
  longint unsigned high;
  int unsigned shortest;
  int unsigned longest;
  bit ahead;
  longint worst = -1;
endclass

class mem_read_txn;
  int unsigned id;
  bit [35:0] addr;
  int unsigned len;
  longint ar_cycle;
  longint ready_cycle;
  int unsigned beat;
  mem_answer_time timing;
endclass

class mem_write_txn;
  int unsigned id;
  bit [35:0] addr;
  int unsigned len;
  line_t data[$];
  strobe_t strobe[$];
  bit last_seen[$];
  longint aw_cycle;
  longint wlast_cycle;
  longint ready_cycle;
  bit [1:0] resp;
  mem_answer_time timing;
endclass

class mem_range;
  longint unsigned low;
  longint unsigned high;
  string name;
  function new(longint unsigned low, longint unsigned high, string name);
    this.low = low;
    this.high = high;
    this.name = name;
  endfunction
endclass

class mem_agent;
  virtual bic_mem_if vif;

  mem_read_txn reads[$];
  mem_read_txn read_started[$];
  mem_read_txn read_active;
  bit read_presented;
  mem_write_txn write_fill[$];
  mem_write_txn writes[$];
  mem_write_txn write_active;
  bit write_presented;
  line_t orphan_data[$];
  strobe_t orphan_strobe[$];
  bit orphan_last[$];
  longint orphan_last_cycle;
  bit read_id_busy[MEM_IDS];
  bit write_id_busy[MEM_IDS];
  int unsigned r_gap;

  // knobs
  int unsigned latency = DRAM_LATENCY;
  int unsigned extra_percent;
  int unsigned extra_max = 40;
  int unsigned long_burst_extra;
  int unsigned write_extra;
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned r_gap_percent;
  bit reorder = 1;
  bit interleave;
  longint unsigned dram_bytes;

  mem_range regions[$];
  mem_range read_errors[$];
  mem_range write_errors[$];
  mem_range slow[$];
  int unsigned slow_extra;
  mem_range watch;

  // the first writes into fail_range after it is set are answered with SLVERR, one each
  mem_range fail_range;
  int unsigned fail_writes_left;

  // answer times by direction and address, first match wins, in place of every delay knob above
  mem_answer_time answer_times[$];

  // One write into hold_range that carries nonzero data is answered hold_cycles late. A fill writes only zeros, so
  // this holds the B of the host write that follows it into the same frame and no beat of the fill.
  mem_range hold_range;
  int unsigned hold_cycles;
  mem_write_txn held_write;
  longint held_b_cycle;

  // failed transfers, as burst start and the cycle of the error response
  longint unsigned failed_read_burst[$];
  longint unsigned failed_read_beat[$];
  longint failed_read_cycle[$];
  longint unsigned failed_write_burst[$];
  int unsigned failed_write_len[$];
  longint failed_write_cycle[$];

  // statistics
  longint ar_count;
  longint aw_count;
  longint r_beats;
  longint w_beats;
  longint watch_reads;
  longint watch_writes;
  longint watch_r_beats;
  longint watch_last_r_cycle;
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int unsigned reads_outstanding_max;
  int unsigned writes_outstanding_max;
  int unsigned read_errors_sent;
  int unsigned write_errors_sent;

  // previous cycle, for stability checks
  bit prev_arvalid;
  bit prev_arready;
  bit [5:0] prev_arid;
  bit [35:0] prev_araddr;
  bit [7:0] prev_arlen;
  bit prev_awvalid;
  bit prev_awready;
  bit [5:0] prev_awid;
  bit [35:0] prev_awaddr;
  bit [7:0] prev_awlen;
  bit prev_wvalid;
  bit prev_wready;
  line_t prev_wdata;
  strobe_t prev_wstrb;
  bit prev_wlast;
  longint out_of_reset_cycle;

  function new(virtual bic_mem_if vif);
    this.vif = vif;
  endfunction

  function automatic void reset();
    reads.delete();
    read_started.delete();
    read_active = null;
    read_presented = 0;
    write_fill.delete();
    writes.delete();
    write_active = null;
    write_presented = 0;
    orphan_data.delete();
    orphan_strobe.delete();
    orphan_last.delete();
    for (int i = 0; i < MEM_IDS; i++) begin
      read_id_busy[i] = 0;
      write_id_busy[i] = 0;
    end
    reads_outstanding = 0;
    writes_outstanding = 0;
    hold_range = null;
    held_write = null;
    prev_arvalid = 0;
    prev_awvalid = 0;
    prev_wvalid = 0;
    out_of_reset_cycle = 64'h7fff_ffff_ffff_ffff;
    vif.arready = 0;
    vif.awready = 0;
    vif.wready = 0;
    vif.rvalid = 0;
    vif.bvalid = 0;
  endfunction

  function automatic void add_region(longint unsigned low, longint unsigned bytes, string name);
    mem_range range = new(low, low + bytes, name);
    regions.push_back(range);
  endfunction

  function automatic void inject_read_error(longint unsigned low, longint unsigned bytes);
    mem_range range = new(low, low + bytes, "read error");
    read_errors.push_back(range);
  endfunction

  function automatic void inject_write_error(longint unsigned low, longint unsigned bytes);
    mem_range range = new(low, low + bytes, "write error");
    write_errors.push_back(range);
  endfunction

  function automatic void set_watch(longint unsigned low, longint unsigned bytes);
    watch = new(low, low + bytes, "watch");
    watch_reads = 0;
    watch_writes = 0;
    watch_r_beats = 0;
    watch_last_r_cycle = -1;
  endfunction

  function automatic void hold_data_write(longint unsigned low, longint unsigned bytes, int unsigned cycles);
    hold_range = new(low, low + bytes, "hold");
    hold_cycles = cycles;
    held_write = null;
    held_b_cycle = -1;
  endfunction

  function automatic void clear_errors();
    read_errors.delete();
    write_errors.delete();
    fail_range = null;
    fail_writes_left = 0;
  endfunction

  function automatic void fail_first_writes(longint unsigned low, longint unsigned bytes, int unsigned count);
    fail_range = new(low, low + bytes, "first writes fail");
    fail_writes_left = count;
  endfunction

  // A read with ahead set is sent before every other read that is ready, so that its answer time holds while long
  // bursts of other reads wait as well.
  function automatic mem_answer_time add_answer_time(bit write, longint unsigned low, longint unsigned bytes,
                                                     int unsigned shortest, int unsigned longest, bit ahead = 0);
    mem_answer_time timing = new();
    timing.write = write;
    timing.low = low;
    timing.high = low + bytes;
    timing.shortest = shortest;
    timing.longest = longest;
    timing.ahead = ahead;
    answer_times.push_back(timing);
    return timing;
  endfunction

  function automatic mem_answer_time answer_time(bit write, bit [35:0] addr);
    foreach (answer_times[i])
      if (answer_times[i].write == write && longint'(addr) >= answer_times[i].low &&
          longint'(addr) < answer_times[i].high)
        return answer_times[i];
    return null;
  endfunction

  function automatic void answered(mem_answer_time timing, longint since);
    if (timing != null && cycle - since > timing.worst) timing.worst = cycle - since;
  endfunction

  // transfers touching a slow range take slow_extra more cycles
  function automatic void add_slow(longint unsigned low, longint unsigned bytes);
    mem_range range = new(low, low + bytes, "slow");
    slow.push_back(range);
  endfunction

  function automatic longint slow_delay(bit [35:0] addr, int unsigned len);
    for (int i = 0; i <= len; i++) if (in_ranges(slow, longint'(addr) + 64 * i)) return slow_extra;
    return 0;
  endfunction

  function automatic void clear_failures();
    failed_read_burst.delete();
    failed_read_beat.delete();
    failed_read_cycle.delete();
    failed_write_burst.delete();
    failed_write_len.delete();
    failed_write_cycle.delete();
  endfunction

  // the address of a failed transfer inside a range, as burst start or any beat, or -1
  function automatic longint first_failure(bit write, longint unsigned low, longint unsigned bytes,
                                           output longint when);
    when = -1;
    if (write) begin
      foreach (failed_write_burst[i])
        for (int b = 0; b <= failed_write_len[i]; b++)
          if (failed_write_burst[i] + 64 * b >= low && failed_write_burst[i] + 64 * b < low + bytes) begin
            when = failed_write_cycle[i];
            return longint'(failed_write_burst[i]);
          end
    end else begin
      foreach (failed_read_beat[i])
        if (failed_read_beat[i] >= low && failed_read_beat[i] < low + bytes) begin
          when = failed_read_cycle[i];
          return longint'(failed_read_beat[i]);
        end
    end
    return -1;
  endfunction

  function automatic bit failed_address(bit write, longint unsigned addr);
    if (write) begin
      foreach (failed_write_burst[i])
        if (addr >= failed_write_burst[i] && addr < failed_write_burst[i] + 64 * (failed_write_len[i] + 1)) return 1;
    end else begin
      foreach (failed_read_beat[i]) if (addr == failed_read_beat[i] || addr == failed_read_burst[i]) return 1;
    end
    return 0;
  endfunction

  function automatic bit in_ranges(mem_range ranges[$], longint unsigned addr);
    foreach (ranges[i]) if (addr >= ranges[i].low && addr < ranges[i].high) return 1;
    return 0;
  endfunction

  function automatic longint extra_delay(int unsigned len);
    longint delay = 0;
    if (extra_percent > 0 && percent_roll() < extra_percent) delay = $urandom_range(extra_max, 1);
    if (len >= 15) delay += long_burst_extra;
    return delay;
  endfunction

  function automatic void check_burst(string channel, bit [5:0] id, bit [35:0] addr, bit [7:0] len, bit [2:0] size,
                                      bit [1:0] burst);
    longint unsigned last = longint'(addr) + 64 * (longint'(len) + 1) - 1;
    if (size != 3'd6) tb_error($sformatf("memory %s size %0d", channel, size));
    if (burst != BURST_INCR) tb_error($sformatf("memory %s burst type %0d", channel, burst));
    if (addr[5:0] != 0) tb_error($sformatf("memory %s address %h not line aligned", channel, addr));
    if ((longint'(addr) >> 12) != (last >> 12))
      tb_error($sformatf("memory %s address %h len %0d crosses 4 KB", channel, addr, len));
    if (last >= dram_bytes) tb_error($sformatf("memory %s address %h len %0d beyond DRAM size", channel, addr, len));
    for (longint unsigned a = addr; a <= last; a += 64)
      if (!in_ranges(regions, a)) begin
        tb_error($sformatf("memory %s id %0d address %h outside every configured region", channel, id, a));
        break;
      end
    if (watch != null && longint'(addr) <= watch.high - 1 && last >= watch.low) begin
      if (channel == "AR") watch_reads++;
      else watch_writes++;
    end
  endfunction

  function automatic line_t strobe_mask(strobe_t strobe);
    line_t mask;
    for (int i = 0; i < 64; i++) mask[8*i+:8] = {8{strobe[i]}};
    return mask;
  endfunction

  function automatic void complete_write(mem_write_txn txn);
    txn.resp = RESP_OKAY;
    foreach (txn.last_seen[i])
      if (txn.last_seen[i] != (i == txn.len))
        tb_error($sformatf("memory write id %0d beat %0d has WLAST %0d", txn.id, i, txn.last_seen[i]));
    for (int i = 0; i <= txn.len; i++)
      if (in_ranges(write_errors, longint'(txn.addr) + 64 * i)) txn.resp = RESP_SLVERR;
    if (fail_writes_left > 0 && longint'(txn.addr) + 64 * txn.len >= fail_range.low &&
        longint'(txn.addr) < fail_range.high) begin
      txn.resp = RESP_SLVERR;
      fail_writes_left--;
    end
    txn.timing = answer_time(1, txn.addr);
    if (txn.timing != null)
      txn.ready_cycle = (txn.aw_cycle > txn.wlast_cycle ? txn.aw_cycle : txn.wlast_cycle) +
          $urandom_range(txn.timing.longest, txn.timing.shortest);
    else
      txn.ready_cycle = (txn.aw_cycle > txn.wlast_cycle ? txn.aw_cycle : txn.wlast_cycle) + latency +
          extra_delay(txn.len) + write_extra + slow_delay(txn.addr, txn.len);
    if (hold_range != null && held_write == null && longint'(txn.addr) >= hold_range.low &&
        longint'(txn.addr) < hold_range.high && txn.data.size() > 0) begin
      bit nonzero = 0;
      foreach (txn.data[i]) if ((txn.data[i] & strobe_mask(txn.strobe[i])) != '0) nonzero = 1;
      if (nonzero) begin
        txn.ready_cycle += hold_cycles;
        held_write = txn;
      end
    end
    writes.push_back(txn);
  endfunction

  function automatic void sample();
    bit out_of_reset = cycle >= out_of_reset_cycle;

    if (out_of_reset && (!vif.rready || !vif.bready)) tb_error("memory RREADY or BREADY low outside reset");
    if (prev_arvalid && !prev_arready &&
        (!vif.arvalid || vif.arid != prev_arid || vif.araddr != prev_araddr || vif.arlen != prev_arlen))
      tb_error("memory AR dropped or changed while stalled");
    if (prev_awvalid && !prev_awready &&
        (!vif.awvalid || vif.awid != prev_awid || vif.awaddr != prev_awaddr || vif.awlen != prev_awlen))
      tb_error("memory AW dropped or changed while stalled");
    if (prev_wvalid && !prev_wready &&
        (!vif.wvalid || vif.wdata != prev_wdata || vif.wstrb != prev_wstrb || vif.wlast != prev_wlast))
      tb_error("memory W dropped or changed while stalled");
    prev_arvalid = vif.arvalid;
    prev_arready = vif.arready;
    prev_arid = vif.arid;
    prev_araddr = vif.araddr;
    prev_arlen = vif.arlen;
    prev_awvalid = vif.awvalid;
    prev_awready = vif.awready;
    prev_awid = vif.awid;
    prev_awaddr = vif.awaddr;
    prev_awlen = vif.awlen;
    prev_wvalid = vif.wvalid;
    prev_wready = vif.wready;
    prev_wdata = vif.wdata;
    prev_wstrb = vif.wstrb;
    prev_wlast = vif.wlast;

    // completions first, so an ID may be reused in the cycle its last transfer completes

    // a write reaches the DRAM store only at its B
    if (vif.bvalid && vif.bready) begin
      mem_write_txn txn = write_active;
      if (trace) tb_note($sformatf("mem B id %0d addr %h resp %0d, data of beat 0 %h", txn.id, txn.addr, txn.resp,
                                   txn.data[0][127:0]));
      if (txn.resp == RESP_OKAY)
        for (int i = 0; i <= txn.len; i++) dram_write_line(longint'(txn.addr) + 64 * i, txn.data[i], txn.strobe[i]);
      else begin
        write_errors_sent++;
        failed_write_burst.push_back(longint'(txn.addr));
        failed_write_len.push_back(txn.len);
        failed_write_cycle.push_back(cycle);
      end
      if (txn == held_write) held_b_cycle = cycle;
      answered(txn.timing, txn.aw_cycle > txn.wlast_cycle ? txn.aw_cycle : txn.wlast_cycle);
      write_id_busy[txn.id] = 0;
      write_active = null;
      write_presented = 0;
      writes_outstanding--;
    end

    if (vif.rvalid && vif.rready) begin
      longint unsigned beat_addr = longint'(read_active.addr) + 64 * read_active.beat;
      r_beats++;
      if (read_active.beat == 0) answered(read_active.timing, read_active.ar_cycle);
      if (watch != null && beat_addr + 64 > watch.low && beat_addr < watch.high) begin
        watch_r_beats++;
        watch_last_r_cycle = cycle;
      end
      if (vif.rresp != RESP_OKAY) begin
        failed_read_burst.push_back(longint'(read_active.addr));
        failed_read_beat.push_back(longint'(read_active.addr) + 64 * read_active.beat);
        failed_read_cycle.push_back(cycle);
      end
      if (trace) tb_note($sformatf("mem R id %0d addr %h beat %0d resp %0d data %h", read_active.id,
                                   longint'(read_active.addr) + 64 * read_active.beat, read_active.beat, vif.rresp,
                                   vif.rdata[127:0]));
      read_presented = 0;
      if (++read_active.beat == read_active.len + 1) begin
        read_id_busy[read_active.id] = 0;
        foreach (read_started[i])
          if (read_started[i] == read_active) begin
            read_started.delete(i);
            break;
          end
        read_active = null;
        reads_outstanding--;
      end else if (interleave) begin
        read_active = null;
      end
    end

    if (vif.arvalid && vif.arready) begin
      mem_read_txn txn = new();
      check_burst("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      if (read_id_busy[vif.arid]) tb_error($sformatf("memory read id %0d reused while outstanding", vif.arid));
      read_id_busy[vif.arid] = 1;
      txn.id = vif.arid;
      txn.addr = vif.araddr;
      txn.len = vif.arlen;
      txn.ar_cycle = cycle;
      txn.timing = answer_time(0, txn.addr);
      if (txn.timing != null) txn.ready_cycle = cycle + $urandom_range(txn.timing.longest, txn.timing.shortest);
      else txn.ready_cycle = cycle + latency + extra_delay(txn.len) + slow_delay(txn.addr, txn.len);
      reads.push_back(txn);
      if (trace) tb_note($sformatf("mem AR id %0d addr %h len %0d", txn.id, txn.addr, txn.len));
      ar_count++;
      if (++reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
    end

    if (vif.awvalid && vif.awready) begin
      mem_write_txn txn = new();
      check_burst("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      if (write_id_busy[vif.awid]) tb_error($sformatf("memory write id %0d reused while outstanding", vif.awid));
      write_id_busy[vif.awid] = 1;
      txn.id = vif.awid;
      txn.addr = vif.awaddr;
      txn.len = vif.awlen;
      txn.aw_cycle = cycle;
      aw_count++;
      if (trace) tb_note($sformatf("mem AW id %0d addr %h len %0d", txn.id, txn.addr, txn.len));
      if (++writes_outstanding > writes_outstanding_max) writes_outstanding_max = writes_outstanding;
      while (orphan_data.size() > 0 && txn.data.size() <= txn.len) begin
        txn.data.push_back(orphan_data.pop_front());
        txn.strobe.push_back(orphan_strobe.pop_front());
        txn.last_seen.push_back(orphan_last.pop_front());
      end
      if (txn.data.size() == txn.len + 1) begin
        txn.wlast_cycle = orphan_last_cycle;
        complete_write(txn);
      end else begin
        write_fill.push_back(txn);
      end
    end

    if (vif.wvalid && vif.wready) begin
      w_beats++;
      if (trace) tb_note($sformatf("mem W strobe %h last %0d data %h", vif.wstrb, vif.wlast, vif.wdata[127:0]));
      if (write_fill.size() > 0) begin
        mem_write_txn txn = write_fill[0];
        txn.data.push_back(vif.wdata);
        txn.strobe.push_back(vif.wstrb);
        txn.last_seen.push_back(vif.wlast);
        if (txn.data.size() == txn.len + 1) begin
          txn.wlast_cycle = cycle;
          void'(write_fill.pop_front());
          complete_write(txn);
        end
      end else begin
        orphan_data.push_back(vif.wdata);
        orphan_strobe.push_back(vif.wstrb);
        orphan_last.push_back(vif.wlast);
        orphan_last_cycle = cycle;
      end
    end

  endfunction

  function automatic int pick(longint now, bit from_writes);
    int chosen = -1;
    int eligible = 0;
    bit chosen_ahead = 0;
    int size = from_writes ? writes.size() : reads.size();
    for (int i = 0; i < size; i++) begin
      longint ready = from_writes ? writes[i].ready_cycle : reads[i].ready_cycle;
      bit ahead = !from_writes && reads[i].timing != null && reads[i].timing.ahead;
      if (ready <= now && ahead && !chosen_ahead) begin
        chosen = i;
        eligible = 1;
        chosen_ahead = 1;
      end else if (ready <= now && ahead == chosen_ahead) begin
        eligible++;
        if (chosen < 0 || (reorder && $urandom_range(eligible - 1, 0) == 0)) chosen = i;
      end
    end
    return chosen;
  endfunction

  // With interleaving on, every beat goes to a burst already started or to a new one, chosen at random. Every
  // burst is kept as started until its last beat, so one that is mid-way when interleaving is switched on or off
  // is still finished, and with interleaving off such bursts go first.
  function automatic mem_read_txn next_read(longint now);
    mem_read_txn txn;
    int index = pick(now, 0);
    if (read_started.size() > 0 && (!interleave || index < 0 || $urandom_range(1, 0) == 0))
      return read_started[$urandom_range(read_started.size() - 1, 0)];
    if (index < 0) return null;
    txn = reads[index];
    reads.delete(index);
    read_started.push_back(txn);
    return txn;
  endfunction

  function automatic void present_read_beat();
    line_t data;
    longint unsigned addr = longint'(read_active.addr) + 64 * read_active.beat;
    bit error = in_ranges(read_errors, addr);
    dram_read_line(addr, data);
    vif.rid = 6'(read_active.id);
    vif.rdata = error ? random_line() : data;
    vif.rresp = error ? RESP_SLVERR : RESP_OKAY;
    vif.rlast = read_active.beat == read_active.len;
    if (error) read_errors_sent++;
    read_presented = 1;
  endfunction

  // negedge: drive the next cycle, taking read data from the store when it is sent
  function automatic void drive();
    longint now = cycle + 1;

    vif.arready = ar_ready_percent >= 100 || percent_roll() < ar_ready_percent;
    vif.awready = aw_ready_percent >= 100 || percent_roll() < aw_ready_percent;
    vif.wready = w_ready_percent >= 100 || percent_roll() < w_ready_percent;

    if (!read_presented) begin
      if (r_gap > 0) begin
        r_gap--;
      end else begin
        if (read_active == null) read_active = next_read(now);
        if (read_active != null) present_read_beat();
      end
      if (read_presented && r_gap_percent > 0 && percent_roll() < r_gap_percent) r_gap = $urandom_range(3, 1);
    end
    vif.rvalid = read_presented;

    if (!write_presented) begin
      int index = pick(now, 1);
      if (index >= 0) begin
        write_active = writes[index];
        writes.delete(index);
        vif.bid = 6'(write_active.id);
        vif.bresp = write_active.resp;
        write_presented = 1;
      end
    end
    vif.bvalid = write_presented;
  endfunction
endclass

class host_txn;
  bit write;
  int unsigned id;
  bit [37:0] addr;
  int unsigned len;
  int unsigned size = 6;
  int unsigned burst = BURST_INCR;
  line_t data[$];
  strobe_t strobe[$];
  int unsigned seq;

  // driver timing
  int unsigned aw_beats_sent;

  // observed
  bit aw_done;
  bit w_done;
  bit accepted;
  bit done;
  bit dropped;
  longint aw_cycle = -1;
  longint wlast_cycle = -1;
  longint accept_cycle = -1;
  longint first_cycle = -1;
  longint done_cycle = -1;
  int unsigned beats_seen;
  bit [1:0] resp_seen[$];
  longint resp_cycle[$];

  // expected
  bit [1:0] expect_resp;
  bit rejected;
  bit alloc_fail;
  bit stream_fail;
  bit no_space;
  line_t expect_data[$];
  bit expect_known[$];

  // test overrides
  bit allow_error;
  bit force_error;
  bit poison_on_error;
  bit check_resp = 1;

  function automatic bit [37:0] beat_addr(int unsigned beat);
    bit [37:0] line_addr = {addr[37:6], 6'd0};
    if (burst == BURST_WRAP) begin
      bit [37:0] window = 38'((len + 1) * 64);
      bit [37:0] base = line_addr & ~(window - 1);
      return base + ((line_addr - base + 38'(beat * 64)) & (window - 1));
    end
    return line_addr + 38'(beat * 64);
  endfunction

  function automatic string describe();
    return $sformatf("%s #%0d id %0d addr %h len %0d size %0d burst %0d", write ? "write" : "read", seq, id,
                     addr, len, size, burst);
  endfunction
endclass

class host_agent;
  virtual bic_host_if vif;

  host_txn aw_queue[$];
  host_txn w_queue[$];
  host_txn ar_queue[$];
  host_txn read_order[IDS][$];
  host_txn write_order[IDS][$];
  host_txn read_active;
  host_txn accept_candidates[$];

  bit aw_driving;
  bit w_driving;
  bit ar_driving;
  int unsigned w_beat;
  int unsigned aw_gap;
  int unsigned w_gap;
  int unsigned ar_gap;
  int unsigned seq_next;

  // knobs
  int unsigned gap_percent;
  int unsigned gap_max = 4;
  int unsigned rready_percent = 100;
  int unsigned bready_percent = 100;
  bit w_before_aw = 1;
  int unsigned max_reads = 1000;
  int unsigned max_writes = 1000;
  bit hold_responses;

  // in flight
  int unsigned reads_issued;
  int unsigned writes_issued;
  int unsigned reads_accepted;
  int unsigned writes_accepted;
  int unsigned read_beats_accepted;
  int unsigned write_beats_accepted;
  int unsigned pending;

  // measurements
  longint r_beats;
  longint w_beats;
  longint read_latency_sum;
  longint read_latency_count;
  longint read_latency_max;
  longint write_latency_sum;
  longint write_latency_count;
  longint write_latency_max;
  bit measure_latency;
  int unsigned completed_reads;
  int unsigned completed_writes;
  int unsigned error_responses;

  // previous cycle, for stability checks
  bit prev_rvalid;
  bit prev_rready;
  bit [ID_W-1:0] prev_rid;
  line_t prev_rdata;
  bit [1:0] prev_rresp;
  bit prev_rlast;
  bit prev_bvalid;
  bit prev_bready;
  bit [ID_W-1:0] prev_bid;
  bit [1:0] prev_bresp;

  function new(virtual bic_host_if vif);
    this.vif = vif;
  endfunction

  function automatic void submit(host_txn txn);
    txn.seq = seq_next++;
    pending++;
    if (txn.write) begin
      if (txn.data.size() != txn.len + 1 || txn.strobe.size() != txn.len + 1)
        tb_error($sformatf("testbench: %s has %0d data beats", txn.describe(), txn.data.size()));
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
    end
  endfunction

  function automatic bit idle();
    return pending == 0;
  endfunction

  // reset drops every transfer in flight on both sides
  function automatic void reset();
    foreach (aw_queue[i]) aw_queue[i].dropped = 1;
    foreach (w_queue[i]) w_queue[i].dropped = 1;
    foreach (ar_queue[i]) ar_queue[i].dropped = 1;
    for (int i = 0; i < IDS; i++) begin
      foreach (read_order[i][j]) read_order[i][j].dropped = 1;
      foreach (write_order[i][j]) write_order[i][j].dropped = 1;
      read_order[i].delete();
      write_order[i].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    accept_candidates.delete();
    read_active = null;
    aw_driving = 0;
    w_driving = 0;
    ar_driving = 0;
    w_beat = 0;
    reads_issued = 0;
    writes_issued = 0;
    reads_accepted = 0;
    writes_accepted = 0;
    read_beats_accepted = 0;
    write_beats_accepted = 0;
    pending = 0;
    prev_rvalid = 0;
    prev_bvalid = 0;
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.arvalid = 0;
    vif.rready = 0;
    vif.bready = 0;
  endfunction

  // the state of the oldest outstanding requests, printed when the watchdog fires
  function automatic void dump_pending();
    int unsigned shown = 0;
    $display("  host: AW queue %0d, W queue %0d (beat %0d), AR queue %0d, %0d reads and %0d writes accepted",
             aw_queue.size(), w_queue.size(), w_beat, ar_queue.size(), reads_accepted, writes_accepted);
    $display("  AWVALID %0d AWREADY %0d WVALID %0d WREADY %0d ARVALID %0d ARREADY %0d RVALID %0d BVALID %0d",
             vif.awvalid, vif.awready, vif.wvalid, vif.wready, vif.arvalid, vif.arready, vif.rvalid, vif.bvalid);
    for (int i = 0; i < IDS && shown < 8; i++) begin
      if (read_order[i].size() > 0) begin
        $display("  oldest read of id %0d: %s accepted at %0d, %0d beats seen", i, read_order[i][0].describe(),
                 read_order[i][0].accept_cycle, read_order[i][0].beats_seen);
        shown++;
      end
      if (write_order[i].size() > 0) begin
        $display("  oldest write of id %0d: %s AW at %0d, last W at %0d, accepted at %0d", i,
                 write_order[i][0].describe(), write_order[i][0].aw_cycle, write_order[i][0].wlast_cycle,
                 write_order[i][0].accept_cycle);
        shown++;
      end
    end
  endfunction

  function automatic int unsigned next_gap();
    if (gap_percent == 0 || percent_roll() >= gap_percent) return 0;
    return $urandom_range(gap_max, 1);
  endfunction

  // tag and buffer limits: the first excess is an error, later ones are only counted
  int unsigned limit_excess;

  // A tag and its buffer space are released when the response enters the output queue or register, so up to
  // RELEASED_EARLY unanswered requests may hold nothing. Their beats are bounded by the longest unanswered ones.
  function automatic int unsigned released_beats(bit write);
    int unsigned lengths[$];
    int unsigned total = 0;
    if ((write ? write_beats_accepted : read_beats_accepted) <= BUFFER_BEATS) return 0;
    for (int i = 0; i < IDS; i++) begin
      if (write) foreach (write_order[i][j]) if (write_order[i][j].accepted && !write_order[i][j].rejected)
        lengths.push_back(write_order[i][j].len + 1);
      if (!write) foreach (read_order[i][j]) if (!read_order[i][j].rejected) lengths.push_back(read_order[i][j].len + 1);
    end
    lengths.rsort();
    for (int i = 0; i < RELEASED_EARLY && i < lengths.size(); i++) total += lengths[i];
    return total;
  endfunction

  function automatic void limit_check(bit excess, string message);
    if (!excess) return;
    if (limit_excess++ == 0) tb_error({message, " (further excesses are counted, not listed)"});
  endfunction

  // acceptance and the reference model

  // a forced error stands for an error injected on purpose, which the model cannot predict
  function automatic void accept_write(host_txn txn);
    int code = txn.force_error ? 32'(RESP_SLVERR) : bm_write_accept(txn.addr, txn.size, txn.burst, txn.len);
    txn.accepted = 1;
    txn.accept_cycle = cycle;
    txn.expect_resp = code[1:0];
    txn.rejected = code[4];
    txn.alloc_fail = code[5];
    txn.stream_fail = code[6];
    if (txn.expect_resp == RESP_OKAY)
      for (int i = 0; i <= txn.len; i++) bm_write_line(txn.beat_addr(i), txn.data[i], txn.strobe[i]);
    writes_accepted++;
    if (trace) tb_note($sformatf("host accepts %s, expects %0d", txn.describe(), txn.expect_resp));
    if (!txn.rejected) write_beats_accepted += txn.len + 1;
    limit_check(writes_accepted > TAGS + RELEASED_EARLY, $sformatf("%0d writes accepted and unanswered",
                                                                   writes_accepted));
    // Write buffer space is not bounded here. The specification does not say when it is released, and a block may
    // free it once the data has gone to memory, long before B.
  endfunction

  function automatic void accept_read(host_txn txn);
    int code = txn.force_error ? 32'(RESP_SLVERR) : bm_read_accept(txn.addr, txn.size, txn.burst, txn.len);
    txn.accepted = 1;
    txn.accept_cycle = cycle;
    txn.expect_resp = code[1:0];
    txn.rejected = code[4];
    for (int i = 0; i <= txn.len; i++) begin
      line_t value = '0;
      int known = 1;
      if (txn.expect_resp == RESP_OKAY) known = bm_read_line(txn.beat_addr(i), value);
      txn.expect_data.push_back(value);
      txn.expect_known.push_back(known != 0);
    end
    reads_accepted++;
    if (trace) tb_note($sformatf("host accepts %s, expects %0d", txn.describe(), txn.expect_resp));
    // a short read of a compressed page may wait for its decode without buffer space
    txn.no_space = txn.rejected || (txn.len < COLD_SPACE_BEATS && bm_page_tier(txn.addr >> 12) == TIER_COLD);
    if (!txn.no_space) read_beats_accepted += txn.len + 1;
    read_order[txn.id].push_back(txn);
    limit_check(reads_accepted > TAGS + RELEASED_EARLY, $sformatf("%0d reads accepted and unanswered",
                                                                  reads_accepted));
    limit_check(read_beats_accepted > BUFFER_BEATS + released_beats(0),
                $sformatf("%0d read beats accepted and unanswered", read_beats_accepted));
  endfunction

  // responses

  function automatic void check_b();
    host_txn txn;
    bit [1:0] resp = vif.bresp;
    int unsigned id = int'(vif.bid);
    last_progress = cycle;
    if (write_order[id].size() == 0) begin
      tb_error($sformatf("B id %0d with no write outstanding", id));
      return;
    end
    txn = write_order[id].pop_front();
    if (trace) tb_note($sformatf("host B id %0d resp %0d for %s", id, resp, txn.describe()));
    if (!txn.accepted) tb_error($sformatf("B for %s before it was accepted", txn.describe()));
    txn.resp_seen.push_back(resp);
    txn.resp_cycle.push_back(cycle);
    txn.done = 1;
    txn.done_cycle = cycle;
    if (resp != RESP_OKAY) error_responses++;
    if (txn.check_resp && resp != txn.expect_resp && !(txn.allow_error && resp == RESP_SLVERR))
      tb_error($sformatf("B of %s is %0d, expected %0d", txn.describe(), resp, txn.expect_resp));
    if (resp != RESP_OKAY && txn.expect_resp == RESP_OKAY && txn.poison_on_error)
      for (int i = 0; i <= txn.len; i++) bm_poison_line(txn.beat_addr(i));
    if (measure_latency) begin
      longint added = cycle - txn.accept_cycle - DRAM_LATENCY;
      write_latency_sum += added;
      write_latency_count++;
      if (added > write_latency_max) write_latency_max = added;
    end
    writes_accepted--;
    if (!txn.rejected) write_beats_accepted -= txn.len + 1;
    writes_issued--;
    completed_writes++;
    pending--;
  endfunction

  function automatic void check_r();
    host_txn txn;
    bit [1:0] resp = vif.rresp;
    int unsigned id = int'(vif.rid);
    line_t data = vif.rdata;
    int unsigned beat;
    last_progress = cycle;
    r_beats++;
    if (read_active != null) begin
      txn = read_active;
      if (id != txn.id) begin
        tb_error($sformatf("R id %0d interleaved into the burst of %s", id, txn.describe()));
        return;
      end
    end else begin
      if (read_order[id].size() == 0) begin
        tb_error($sformatf("R id %0d with no read outstanding", id));
        return;
      end
      txn = read_order[id][0];
      read_active = txn;
      txn.first_cycle = cycle;
      if (measure_latency) begin
        longint added = cycle - txn.accept_cycle - DRAM_LATENCY;
        read_latency_sum += added;
        read_latency_count++;
        if (added > read_latency_max) read_latency_max = added;
      end
    end
    beat = txn.beats_seen++;
    if (trace) tb_note($sformatf("host R id %0d beat %0d resp %0d last %0d for %s", id, beat, resp, vif.rlast,
                                 txn.describe()));
    txn.resp_seen.push_back(resp);
    txn.resp_cycle.push_back(cycle);
    if (resp != RESP_OKAY) error_responses++;
    if (txn.check_resp && resp != txn.expect_resp && !(txn.allow_error && resp == RESP_SLVERR))
      tb_error($sformatf("R beat %0d of %s is %0d, expected %0d", beat, txn.describe(), resp, txn.expect_resp));
    if (resp != RESP_OKAY) begin
      if (data != '0) tb_error($sformatf("R beat %0d of %s has error response and nonzero data", beat, txn.describe()));
    end else if (txn.expect_resp == RESP_OKAY && txn.expect_known[beat] && data != txn.expect_data[beat]) begin
      tb_error($sformatf("R beat %0d of %s (line %h) data mismatch", beat, txn.describe(), txn.beat_addr(beat)));
      for (int i = 0; i < 64; i++)
        if (data[8*i+:8] != txn.expect_data[beat][8*i+:8]) begin
          $display("  first differing byte %0d: got %02h expected %02h", i, data[8*i+:8],
                   txn.expect_data[beat][8*i+:8]);
          break;
        end
    end
    if (vif.rlast != (beat == txn.len))
      tb_error($sformatf("R beat %0d of %s has RLAST %0d", beat, txn.describe(), vif.rlast));
    if (beat == txn.len || vif.rlast) begin
      void'(read_order[id].pop_front());
      read_active = null;
      txn.done = 1;
      txn.done_cycle = cycle;
      reads_accepted--;
      if (!txn.no_space) read_beats_accepted -= txn.len + 1;
      reads_issued--;
      completed_reads++;
      pending--;
    end
  endfunction

  // posedge: handshakes as seen just before the edge
  function automatic void sample();
    host_txn txn;

    // output stability
    if (prev_rvalid && !prev_rready) begin
      if (!vif.rvalid) tb_error("host RVALID dropped before RREADY");
      else if (vif.rid != prev_rid || vif.rdata != prev_rdata || vif.rresp != prev_rresp || vif.rlast != prev_rlast)
        tb_error("host R payload changed while stalled");
    end
    if (prev_bvalid && !prev_bready) begin
      if (!vif.bvalid) tb_error("host BVALID dropped before BREADY");
      else if (vif.bid != prev_bid || vif.bresp != prev_bresp) tb_error("host B payload changed while stalled");
    end
    prev_rvalid = vif.rvalid;
    prev_rready = vif.rready;
    prev_rid = vif.rid;
    prev_rdata = vif.rdata;
    prev_rresp = vif.rresp;
    prev_rlast = vif.rlast;
    prev_bvalid = vif.bvalid;
    prev_bready = vif.bready;
    prev_bid = vif.bid;
    prev_bresp = vif.bresp;

    // responses first, so a tag freed at this edge may be taken again at the same edge
    if (vif.bvalid && vif.bready) check_b();
    if (vif.rvalid && vif.rready) check_r();

    // requests, writes first
    if (vif.awvalid && vif.awready) begin
      txn = aw_queue.pop_front();
      txn.aw_done = 1;
      txn.aw_cycle = cycle;
      write_order[txn.id].push_back(txn);
      aw_driving = 0;
      aw_gap = next_gap();
      accept_candidates.push_back(txn);
      last_progress = cycle;
    end
    if (vif.wvalid && vif.wready) begin
      txn = w_queue[0];
      w_beats++;
      w_driving = 0;
      w_gap = next_gap();
      last_progress = cycle;
      if (++w_beat == txn.len + 1) begin
        void'(w_queue.pop_front());
        w_beat = 0;
        txn.w_done = 1;
        txn.wlast_cycle = cycle;
        accept_candidates.push_back(txn);
      end
    end
    accept_candidates.sort(t) with (t.seq);
    foreach (accept_candidates[i]) begin
      txn = accept_candidates[i];
      if (txn.aw_done && txn.w_done && !txn.accepted) accept_write(txn);
    end
    accept_candidates.delete();
    if (vif.arvalid && vif.arready) begin
      txn = ar_queue.pop_front();
      ar_driving = 0;
      ar_gap = next_gap();
      accept_read(txn);
      last_progress = cycle;
    end

  endfunction

  // negedge: drive the next cycle
  function automatic void drive();
    host_txn txn;
    if (!aw_driving) begin
      if (aw_gap > 0) aw_gap--;
      else if (aw_queue.size() > 0 && writes_issued < max_writes) begin
        txn = aw_queue[0];
        vif.awid = txn.id[ID_W-1:0];
        vif.awaddr = txn.addr;
        vif.awlen = 8'(txn.len);
        vif.awsize = 3'(txn.size);
        vif.awburst = 2'(txn.burst);
        aw_driving = 1;
        writes_issued++;
      end
    end
    vif.awvalid = aw_driving;

    if (!w_driving) begin
      if (w_gap > 0) w_gap--;
      else if (w_queue.size() > 0 && (w_before_aw || w_queue[0].aw_done || (aw_driving && aw_queue[0] == w_queue[0])))
      begin
        txn = w_queue[0];
        vif.wdata = txn.data[w_beat];
        vif.wstrb = txn.strobe[w_beat];
        vif.wlast = w_beat == txn.len;
        w_driving = 1;
      end
    end
    vif.wvalid = w_driving;

    if (!ar_driving) begin
      if (ar_gap > 0) ar_gap--;
      else if (ar_queue.size() > 0 && reads_issued < max_reads) begin
        txn = ar_queue[0];
        vif.arid = txn.id[ID_W-1:0];
        vif.araddr = txn.addr;
        vif.arlen = 8'(txn.len);
        vif.arsize = 3'(txn.size);
        vif.arburst = 2'(txn.burst);
        ar_driving = 1;
        reads_issued++;
      end
    end
    vif.arvalid = ar_driving;

    vif.rready = !hold_responses && (rready_percent >= 100 || percent_roll() < rready_percent);
    vif.bready = !hold_responses && (bready_percent >= 100 || percent_roll() < bready_percent);
  endfunction
endclass

`timescale 1ns / 1ps

module tb_mig_copy;
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_lz4_enc_pkg::*;

  localparam int PROMO_CREDITS = 32;
  localparam int MAX_PROMOS = 2048;
  localparam int MAX_CMDS = 2048;
  localparam int STALL_LIMIT = 20000;
  localparam int WATCHDOG = 2000000;
  localparam int REPORTS_MAX = 20;

  typedef struct {
    int     slot;
    longint frame;
    bit     ok[BLOCKS_PER_PAGE];
    int     lines[BLOCKS_PER_PAGE];
    int     code[BLOCKS_PER_PAGE];
    int     order[BLOCKS_PER_PAGE];
    int     next;
    int     completions;
    bit     started;
    bit     stream_err;
    bit     mem_err;
    int     open;
    int     written[LINES_PER_PAGE];
    bit     finished;
  } promo_t;

  typedef struct {
    int     slot;
    int     stage;
    longint ptr;
    int     lines;
    int     reads;
    bit     released;
    bit     granted;
    int     beats;
    bit     answered;
    bit     berr;
    bit     finished;
  } cmd_t;

  typedef struct {
    int     src;
    longint addr;
    int     len;
    int     slot;
    int     owner;
    int     beat;
  } burst_t;

  typedef struct {
    longint due;
    int     src;
    int     slot;
    int     owner;
  } bresp_t;

  // design under test
  logic                                       clk;
  logic                                       rst_n;
  logic        [       SLOTS-1:0]             host_cls;
  logic                                       start_valid;
  logic                                       start_ready;
  logic        [      SLOT_W-1:0]             start_slot;
  logic        [       PTR_W-1:0]             start_frame;
  logic                                       line_valid;
  dec_line_t                                  line;
  logic                                       done_valid;
  dec_done_t                                  done;
  logic                                       credit;
  logic                                       copy_done_valid;
  logic        [      SLOT_W-1:0]             copy_done_slot;
  logic                                       copy_done_ok;
  err_cause_e                                 copy_done_cause;
  logic                                       cmd_valid;
  logic                                       cmd_ready;
  logic        [      SLOT_W-1:0]             cmd_slot;
  logic        [STAGE_SLOT_W-1:0]             cmd_stage;
  logic        [       PTR_W-1:0]             cmd_ptr;
  logic        [  STAGE_LINE_W:0]             cmd_lines;
  logic                                       stage_read;
  logic        [STAGE_SLOT_W-1:0]             stage_read_slot;
  logic        [STAGE_LINE_W-1:0]             stage_read_line;
  logic        [      DATA_W-1:0]             stage_data;
  logic                                       stage_release;
  logic        [STAGE_SLOT_W-1:0]             stage_release_slot;
  logic                                       stage_done_valid;
  logic        [      SLOT_W-1:0]             stage_done_slot;
  logic                                       stage_done_ok;
  logic        [             1:0]             wr_req_valid;
  mem_req_t    [             1:0]             wr_req;
  logic        [             1:0]             wr_req_ready;
  logic        [             1:0]             wd_valid;
  logic        [             1:0][DATA_W-1:0] wd_data;
  logic        [             1:0][STRB_W-1:0] wd_strb;
  logic        [             1:0]             wd_ready;
  logic                                       wr_rsp_valid;
  mem_wr_rsp_t                                wr_rsp;
  logic                                       idle;
  logic        [       STATS-1:0]             stat;

  bic_mig_copy #(
      .PROMO_CREDITS(PROMO_CREDITS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_host_cls          (host_cls),
      .i_copy_start_valid  (start_valid),
      .o_copy_start_ready  (start_ready),
      .i_copy_start_slot   (start_slot),
      .i_copy_start_frame  (start_frame),
      .i_dec_line_valid    (line_valid),
      .i_dec_line          (line),
      .i_dec_done_valid    (done_valid),
      .i_dec_done          (done),
      .o_dec_credit        (credit),
      .o_copy_done_valid   (copy_done_valid),
      .o_copy_done_slot    (copy_done_slot),
      .o_copy_done_ok      (copy_done_ok),
      .o_copy_done_cause   (copy_done_cause),
      .i_stage_cmd_valid   (cmd_valid),
      .o_stage_cmd_ready   (cmd_ready),
      .i_stage_cmd_slot    (cmd_slot),
      .i_stage_cmd_stage   (cmd_stage),
      .i_stage_cmd_ptr     (cmd_ptr),
      .i_stage_cmd_lines   (cmd_lines),
      .o_stage_read        (stage_read),
      .o_stage_read_slot   (stage_read_slot),
      .o_stage_read_line   (stage_read_line),
      .i_stage_data        (stage_data),
      .o_stage_release     (stage_release),
      .o_stage_release_slot(stage_release_slot),
      .o_stage_done_valid  (stage_done_valid),
      .o_stage_done_slot   (stage_done_slot),
      .o_stage_done_ok     (stage_done_ok),
      .o_wr_req_valid      (wr_req_valid),
      .o_wr_req            (wr_req),
      .i_wr_req_ready      (wr_req_ready),
      .o_wd_valid          (wd_valid),
      .o_wd_data           (wd_data),
      .o_wd_strb           (wd_strb),
      .i_wd_ready          (wd_ready),
      .i_wr_rsp_valid      (wr_rsp_valid),
      .i_wr_rsp            (wr_rsp),
      .o_idle              (idle),
      .o_stat              (stat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int passed;
  int failed;
  int errors;
  longint cycle;
  longint progress_cycle;
  longint test_cycle;
  int bubbles;

  // cover points of the random tests
  int cover_starved;
  int cover_cross;
  int cover_promo_berr;
  int cover_stage_berr;
  int cover_zero;
  int cover_both_errors;

  // knobs of the current test, in percent unless named otherwise
  int promos_total;
  int cmds_total;
  int promos_made;
  int cmds_made;
  int concurrency;
  int fail_pct;
  int req_ready_pct;
  int wd_ready_pct;
  int line_pct;
  int start_pct;
  int cmd_pct;
  int berr_pct;
  int b_delay_max;
  int noise_pct;
  int cls_flip_pct;
  int zero_cmd_pct;
  int full_cmd_pct;
  bit force_fail;
  int force_block;
  int force_lines;
  int force_code;

  // reset requested by the test, and work to present in the first cycle after it
  int reset_hold;
  bit reset_seen;
  bit first_after_reset;
  bit reset_sampled;

  // promotions and the decoder model
  promo_t pr[MAX_PROMOS];
  int slot_owner[SLOTS];
  bit slot_is_promo[SLOTS];
  int start_queue[$];
  int dec_credits;
  bit job_valid;
  int job_pid;
  int job_index;
  int job_sent;
  int job_gap;

  // demotions and the staging model
  cmd_t cm[MAX_CMDS];
  logic [DATA_W-1:0] cmd_data[int];
  int cmd_queue[$];
  int stage_owner[STAGE_SLOTS];
  logic [DATA_W-1:0] stage_lines[STAGE_SLOTS][STAGE_LINES];

  // memory model
  burst_t w_queue[$];
  bresp_t b_queue[$];
  bit waiting_req[2];
  logic exp_cls[2];

  function automatic void report(string text);
    errors++;
    if (errors <= REPORTS_MAX) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic logic [DATA_W-1:0] line_pattern(int pid, int block, int index);
    logic [DATA_W-1:0] value;
    logic [31:0] word;
    word = 32'h9e37_79b9 * (pid + 1) ^ (block << 24) ^ (index << 16);
    for (int k = 0; k < DATA_W / 32; k++) begin
      word = word ^ (word << 13);
      word = word ^ (word >> 17);
      word = word ^ (word << 5);
      value[k*32+:32] = word;
    end
    return value;
  endfunction

  function automatic int free_slot();
    int choices[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_owner[s] < 0) choices.push_back(s);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic int busy_slots();
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_owner[s] >= 0) count++;
    end
    return count;
  endfunction

  // new work
  function automatic void make_promo();
    int slot;
    int pid;
    int crit;
    slot = free_slot();
    if (slot < 0) return;
    pid = promos_made++;
    pr[pid].slot = slot;
    pr[pid].frame = longint'($urandom_range(32'h0fff_ffff)) << 3;
    pr[pid].frame = pr[pid].frame & ((64'd1 << PTR_W) - 1);
    crit = $urandom_range(BLOCKS_PER_PAGE - 1);
    for (int b = 0; b < BLOCKS_PER_PAGE; b++) begin
      pr[pid].order[b] = (crit + b) % BLOCKS_PER_PAGE;
      pr[pid].ok[b] = ($urandom_range(99) >= fail_pct);
      pr[pid].lines[b] = LINES_PER_BLOCK;
      pr[pid].code[b] = DEC_OK;
      if (!pr[pid].ok[b]) begin
        pr[pid].lines[b] = $urandom_range(LINES_PER_BLOCK - 1);
        pr[pid].code[b]  = ($urandom_range(3) == 0) ? DEC_MEM : $urandom_range(1, 7);
      end
      if (force_fail && b == force_block) begin
        pr[pid].ok[b] = 1'b0;
        pr[pid].lines[b] = force_lines;
        pr[pid].code[b] = force_code;
      end
    end
    pr[pid].next = 0;
    pr[pid].completions = 0;
    pr[pid].started = 1'b0;
    pr[pid].stream_err = 1'b0;
    pr[pid].mem_err = 1'b0;
    pr[pid].open = 0;
    pr[pid].finished = 1'b0;
    for (int i = 0; i < LINES_PER_PAGE; i++) pr[pid].written[i] = 0;
    slot_owner[slot] = pid;
    slot_is_promo[slot] = 1'b1;
    start_queue.push_back(pid);
  endfunction

  function automatic void make_cmd();
    int slot;
    int cid;
    int stage;
    stage = -1;
    for (int s = STAGE_SLOTS - 1; s >= 0; s--) begin
      if (stage_owner[s] < 0) stage = s;
    end
    slot = free_slot();
    if (slot < 0 || stage < 0) return;
    cid = cmds_made++;
    cm[cid].slot = slot;
    cm[cid].stage = stage;
    cm[cid].ptr = longint'($urandom_range(32'h07ff_ffff));
    cm[cid].lines = $urandom_range(1, STAGE_LINES);
    if ($urandom_range(99) < zero_cmd_pct) cm[cid].lines = 0;
    else if ($urandom_range(99) < full_cmd_pct) cm[cid].lines = STAGE_LINES;
    cm[cid].reads = 0;
    cm[cid].released = 1'b0;
    cm[cid].granted = 1'b0;
    cm[cid].beats = 0;
    cm[cid].answered = 1'b0;
    cm[cid].berr = 1'b0;
    cm[cid].finished = 1'b0;
    for (int l = 0; l < STAGE_LINES; l++) begin
      for (int k = 0; k < DATA_W / 32; k++) stage_lines[stage][l][k*32+:32] = $urandom;
      cmd_data[cid*STAGE_LINES+l] = stage_lines[stage][l];
    end
    stage_owner[stage] = cid;
    slot_owner[slot] = cid;
    slot_is_promo[slot] = 1'b0;
    cmd_queue.push_back(cid);
  endfunction

  function automatic void clear_models();
    for (int s = 0; s < SLOTS; s++) slot_owner[s] = -1;
    for (int s = 0; s < STAGE_SLOTS; s++) stage_owner[s] = -1;
    for (int p = 0; p < promos_made; p++) pr[p].finished = 1'b1;
    for (int c = 0; c < cmds_made; c++) cm[c].finished = 1'b1;
    start_queue.delete();
    cmd_queue.delete();
    w_queue.delete();
    b_queue.delete();
    cmd_data.delete();
    dec_credits = PROMO_CREDITS;
    job_valid = 1'b0;
    waiting_req[0] = 1'b0;
    waiting_req[1] = 1'b0;
  endfunction

  // checks on what the design sends
  function automatic void check_grant(int src);
    burst_t burst;
    int slot;
    burst.src = src;
    burst.addr = longint'(wr_req[src].addr);
    burst.len = int'(wr_req[src].len);
    burst.slot = int'(wr_req[src].ctx);
    burst.beat = 0;
    slot = burst.slot;
    if (wr_req[src].cls != (exp_cls[src] ? CLS_HOST : CLS_MIG)) begin
      report($sformatf(
             "source %0d request class %0d, slot class was %0d", src, wr_req[src].cls, exp_cls[src]
             ));
    end
    if (slot >= SLOTS || slot_owner[slot] < 0 || slot_is_promo[slot] != (src == 0)) begin
      report($sformatf("source %0d request for slot %0d, which has no such migration", src, slot));
      return;
    end
    burst.owner = slot_owner[slot];
    if (src == 0) begin
      longint offset;
      int block;
      offset = burst.addr - pr[burst.owner].frame * UNIT_BYTES;
      block  = int'(offset / BLOCK_BYTES);
      if (offset < 0 || offset % BLOCK_BYTES != 0 || block >= BLOCKS_PER_PAGE || burst.len != 15 ||
          !pr[burst.owner].ok[block]) begin
        report($sformatf(
               "promotion %0d frame write at %0h len %0d does not match a good block",
               burst.owner,
               burst.addr,
               burst.len
               ));
      end
      pr[burst.owner].open++;
    end else begin
      cmd_t cmd;
      cmd = cm[burst.owner];
      if (burst.addr != cmd.ptr * UNIT_BYTES || burst.len != cmd.lines - 1 || cmd.granted) begin
        report($sformatf(
               "demotion %0d extent write at %0h len %0d, expected %0h len %0d",
               burst.owner,
               burst.addr,
               burst.len,
               cmd.ptr * UNIT_BYTES,
               cmd.lines - 1
               ));
      end
      cm[burst.owner].granted = 1'b1;
      if (burst.addr / PAGE_BYTES != (burst.addr + (burst.len + 1) * LINE_BYTES - 1) / PAGE_BYTES) begin
        cover_cross++;
      end
    end
    w_queue.push_back(burst);
  endfunction

  function automatic void check_beat();
    burst_t burst;
    logic [DATA_W-1:0] expected;
    int src;
    burst = w_queue[0];
    src   = burst.src;
    if (wd_strb[src] != '1) report("write strobe not all ones");
    if (src == 0) begin
      int block;
      int index;
      block = int'((burst.addr - pr[burst.owner].frame * UNIT_BYTES) / BLOCK_BYTES);
      index = block * LINES_PER_BLOCK + burst.beat;
      expected = line_pattern(burst.owner, block, burst.beat);
      if (index >= 0 && index < LINES_PER_PAGE) begin
        pr[burst.owner].written[index]++;
        if (pr[burst.owner].written[index] > 1) begin
          report($sformatf("promotion %0d line %0d written twice", burst.owner, index));
        end
      end
    end else begin
      expected = cmd_data[burst.owner*STAGE_LINES+burst.beat];
      cm[burst.owner].beats++;
    end
    if (wd_data[src] !== expected) begin
      report($sformatf(
             "source %0d burst at %0h beat %0d has wrong data", src, burst.addr, burst.beat));
    end
    w_queue[0].beat++;
    if (w_queue[0].beat > burst.len) begin
      b_queue.push_back('{cycle + 1 + $urandom_range(b_delay_max), src, burst.slot, burst.owner});
      void'(w_queue.pop_front());
    end
  endfunction

  function automatic void check_copy_done();
    int slot;
    int pid;
    bit expect_ok;
    slot = int'(copy_done_slot);
    pid  = slot_owner[slot];
    if (pid < 0 || !slot_is_promo[slot]) begin
      report($sformatf("promotion report for slot %0d, which has no promotion", slot));
      return;
    end
    expect_ok = !pr[pid].stream_err && !pr[pid].mem_err;
    if (pr[pid].completions != BLOCKS_PER_PAGE) begin
      report($sformatf("promotion %0d reported after %0d completions", pid, pr[pid].completions));
    end
    if (pr[pid].open != 0) begin
      report($sformatf("promotion %0d reported with %0d writes unanswered", pid, pr[pid].open));
    end
    if (copy_done_ok != expect_ok) begin
      report($sformatf("promotion %0d ok %0d, expected %0d", pid, copy_done_ok, expect_ok));
    end
    if (!copy_done_ok && !((copy_done_cause == ERR_STREAM && pr[pid].stream_err) ||
                           (copy_done_cause == ERR_MIG_MEM && pr[pid].mem_err))) begin
      report($sformatf(
             "promotion %0d cause %0d, stream error %0d, memory error %0d",
             pid,
             copy_done_cause,
             pr[pid].stream_err,
             pr[pid].mem_err
             ));
    end
    if (expect_ok) begin
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        if (pr[pid].written[i] != 1) begin
          report($sformatf("promotion %0d line %0d written %0d times", pid, i, pr[pid].written[i]));
          break;
        end
      end
    end
    pr[pid].finished = 1'b1;
    slot_owner[slot] = -1;
    progress_cycle   = cycle;
  endfunction

  function automatic void check_stage_done();
    int slot;
    int cid;
    slot = int'(stage_done_slot);
    cid  = slot_owner[slot];
    if (cid < 0 || slot_is_promo[slot]) begin
      report($sformatf("demotion report for slot %0d, which has no demotion", slot));
      return;
    end
    if (!cm[cid].released) report($sformatf("demotion %0d reported before its release", cid));
    if (cm[cid].lines != 0 && (!cm[cid].answered || cm[cid].beats != cm[cid].lines)) begin
      report($sformatf(
             "demotion %0d reported after %0d of %0d beats, answered %0d",
             cid,
             cm[cid].beats,
             cm[cid].lines,
             cm[cid].answered
             ));
    end
    if (stage_done_ok != !cm[cid].berr) begin
      report($sformatf("demotion %0d ok %0d, write error %0d", cid, stage_done_ok, cm[cid].berr));
    end
    if (cm[cid].lines == 0) cover_zero++;
    cm[cid].finished = 1'b1;
    slot_owner[slot] = -1;
    progress_cycle   = cycle;
  endfunction

  task automatic check_read();
    int stage;
    int cid;
    stage = int'(stage_read_slot);
    cid   = stage_owner[stage];
    if (cid < 0 || cm[cid].released || int'(stage_read_line) != cm[cid].reads ||
        cm[cid].reads >= cm[cid].lines) begin
      report($sformatf("staging read of slot %0d line %0d out of turn", stage, stage_read_line));
      return;
    end
    cm[cid].reads++;
    stage_data <= stage_lines[stage][stage_read_line];
  endtask

  function automatic void check_release();
    int stage;
    int cid;
    stage = int'(stage_release_slot);
    cid   = stage_owner[stage];
    if (cid < 0 || cm[cid].released || cm[cid].reads != cm[cid].lines) begin
      report($sformatf("staging slot %0d released out of turn", stage));
      return;
    end
    cm[cid].released   = 1'b1;
    stage_owner[stage] = -1;
  endfunction

  // decoder: one promotion job at a time, lines in order, a job starts on 16 credits
  task automatic drive_decoder();
    bit busy;
    busy = 1'b0;
    if (!job_valid) begin
      int choices[$];
      for (int p = 0; p < promos_made; p++) begin
        if (!pr[p].finished && pr[p].started && pr[p].next < BLOCKS_PER_PAGE) choices.push_back(p);
      end
      if (choices.size() > 0 && dec_credits < LINES_PER_BLOCK) cover_starved++;
      if (choices.size() > 0 && dec_credits >= LINES_PER_BLOCK) begin
        job_valid = 1'b1;
        job_pid   = choices[$urandom_range(choices.size()-1)];
        job_index = pr[job_pid].order[pr[job_pid].next];
        pr[job_pid].next++;
        job_sent = 0;
        job_gap  = $urandom_range(3);
        dec_credits -= LINES_PER_BLOCK;
      end
    end
    if (job_valid) begin
      if (job_gap > 0) begin
        job_gap--;
      end else if ($urandom_range(99) < line_pct) begin
        int slot;
        slot = pr[job_pid].slot;
        busy = 1'b1;
        if (job_sent < pr[job_pid].lines[job_index]) begin
          line_valid <= 1'b1;
          line.cls   <= DEC_PROMO;
          line.tag   <= DEC_TAG_W'({job_index[1:0], 3'b000, slot[2:0]});
          line.line  <= LINE_IDX_W'(job_sent);
          line.data  <= line_pattern(job_pid, job_index, job_sent);
          job_sent++;
        end else begin
          done_valid <= 1'b1;
          done.cls <= DEC_PROMO;
          done.tag <= DEC_TAG_W'({job_index[1:0], 3'b000, slot[2:0]});
          done.ok <= pr[job_pid].ok[job_index];
          done.code <= dec_code_e'(pr[job_pid].code[job_index]);
          pr[job_pid].completions++;
          if (!pr[job_pid].ok[job_index]) begin
            if (pr[job_pid].code[job_index] == DEC_MEM) pr[job_pid].mem_err = 1'b1;
            else pr[job_pid].stream_err = 1'b1;
          end
          dec_credits += LINES_PER_BLOCK - job_sent;
          job_valid = 1'b0;
        end
      end
    end

    // host class traffic on the same broadcast
    if (!busy && $urandom_range(99) < noise_pct) begin
      if ($urandom_range(1)) begin
        line_valid <= 1'b1;
        line.cls   <= DEC_HOST;
        line.tag   <= DEC_TAG_W'($urandom);
        line.line  <= LINE_IDX_W'($urandom);
        line.data  <= {DATA_W / 32{$urandom}};
      end else begin
        done_valid <= 1'b1;
        done.cls <= DEC_HOST;
        done.tag <= DEC_TAG_W'($urandom);
        done.ok <= 1'(($urandom));
        done.code <= DEC_MEM;
      end
    end
  endtask

  task automatic drive_memory();
    int pick;
    bresp_t choices[$];
    int index[$];

    // one request granted per cycle at most
    pick = $urandom_range(1);
    if ($urandom_range(99) < req_ready_pct) wr_req_ready[pick] <= 1'b1;

    if (w_queue.size() > 0 && $urandom_range(99) < wd_ready_pct) wd_ready[w_queue[0].src] <= 1'b1;

    // responses in random order, with other sources in between
    for (int i = 0; i < b_queue.size(); i++) begin
      if (b_queue[i].due <= cycle) index.push_back(i);
    end
    if (index.size() > 0) begin
      int i;
      bit err;
      i   = index[$urandom_range(index.size()-1)];
      err = ($urandom_range(99) < berr_pct);
      wr_rsp_valid <= 1'b1;
      wr_rsp.src   <= SRC_W'(b_queue[i].src == 0 ? WR_SRC_DEC : WR_SRC_ENC);
      wr_rsp.ctx   <= CTX_W'(b_queue[i].slot);
      wr_rsp.err   <= err;
      if (b_queue[i].src == 0) begin
        pr[b_queue[i].owner].open--;
        if (err) begin
          if (pr[b_queue[i].owner].stream_err) cover_both_errors++;
          pr[b_queue[i].owner].mem_err = 1'b1;
          cover_promo_berr++;
        end
      end else begin
        cm[b_queue[i].owner].answered = 1'b1;
        cm[b_queue[i].owner].berr = err;
        if (err) cover_stage_berr++;
      end
      b_queue.delete(i);
    end else if ($urandom_range(99) < noise_pct) begin
      wr_rsp_valid <= 1'b1;
      wr_rsp.src   <= SRC_W'($urandom_range(1) ? WR_SRC_HOST : WR_SRC_MIG);
      wr_rsp.ctx   <= CTX_W'($urandom);
      wr_rsp.err   <= 1'($urandom);
    end
  endtask

  // every model in a fixed order on each edge, driving with nonblocking assignments
  always @(posedge clk) begin
    cycle <= cycle + 1;

    line_valid <= 1'b0;
    done_valid <= 1'b0;
    wr_req_ready <= '0;
    wd_ready <= '0;
    wr_rsp_valid <= 1'b0;

    // the ready seen at the first edge that samples reset low still comes from the state
    // before reset, so it is checked from the next edge on
    if (!rst_n) begin
      if (reset_sampled && (start_ready || cmd_ready)) report("ready while in reset");
      reset_sampled = 1'b1;
    end else begin
      reset_sampled = 1'b0;
      if (start_valid && start_ready) begin
        pr[start_queue[0]].started = 1'b1;
        void'(start_queue.pop_front());
      end
      if (cmd_valid && cmd_ready) void'(cmd_queue.pop_front());
      if (credit) begin
        dec_credits++;
        if (dec_credits > PROMO_CREDITS) report("more credits returned than taken");
      end
      if (copy_done_valid) check_copy_done();
      if (stage_read) check_read();
      if (stage_release) check_release();
      if (stage_done_valid) check_stage_done();

      for (int s = 0; s < 2; s++) begin
        if (wr_req_valid[s] && !waiting_req[s]) exp_cls[s] = host_cls[wr_req[s].ctx[SLOT_W-1:0]];
        if (wr_req_valid[s] && wr_req_ready[s]) check_grant(s);
        waiting_req[s] = wr_req_valid[s] && !wr_req_ready[s];
      end

      for (int s = 0; s < 2; s++) begin
        if (wd_valid[s]) begin
          bit granted;
          granted = 1'b0;
          foreach (w_queue[i]) if (w_queue[i].src == s) granted = 1'b1;
          if (!granted) report($sformatf("source %0d offers a beat with no burst granted", s));
        end
      end
      if (w_queue.size() > 0 && wd_ready[w_queue[0].src] && !wd_valid[w_queue[0].src]) bubbles++;
      if (w_queue.size() > 0 && wd_valid[w_queue[0].src] && wd_ready[w_queue[0].src]) begin
        check_beat();
      end
    end

    // reset requested by the test
    if (reset_hold > 0) begin
      rst_n <= 1'b0;
      reset_hold--;
      reset_seen = 1'b1;
      start_valid <= 1'b0;
      cmd_valid   <= 1'b0;
      clear_models();
    end else begin
      rst_n <= 1'b1;
      if (reset_seen) begin
        reset_seen = 1'b0;
        first_after_reset = 1'b1;
      end

      // new work, and in the first cycle after a reset one of each at once
      if (first_after_reset) begin
        if (promos_made < promos_total) make_promo();
        if (cmds_made < cmds_total) make_cmd();
      end else if (busy_slots() < concurrency) begin
        if (promos_made < promos_total && (cmds_made >= cmds_total || $urandom_range(1)))
          make_promo();
        else if (cmds_made < cmds_total) make_cmd();
      end

      // a presented start or command stays until taken
      // an idle start port carries random payload, which the unit must ignore
      if (!(start_valid && !start_ready)) begin
        start_valid <= 1'b0;
        start_slot  <= SLOT_W'($urandom);
        start_frame <= PTR_W'($urandom);
        if (start_queue.size() > 0 && (first_after_reset || $urandom_range(99) < start_pct)) begin
          start_valid <= 1'b1;
          start_slot  <= SLOT_W'(pr[start_queue[0]].slot);
          start_frame <= PTR_W'(pr[start_queue[0]].frame);
        end
      end

      if (!(cmd_valid && !cmd_ready)) begin
        cmd_valid <= 1'b0;
        if (cmd_queue.size() > 0 && (first_after_reset || $urandom_range(99) < cmd_pct)) begin
          cmd_valid <= 1'b1;
          cmd_slot  <= SLOT_W'(cm[cmd_queue[0]].slot);
          cmd_stage <= STAGE_SLOT_W'(cm[cmd_queue[0]].stage);
          cmd_ptr   <= PTR_W'(cm[cmd_queue[0]].ptr);
          cmd_lines <= (STAGE_LINE_W + 1)'(cm[cmd_queue[0]].lines);
        end
      end
      first_after_reset = 1'b0;

      drive_decoder();
      drive_memory();

      if ($urandom_range(99) < cls_flip_pct) host_cls <= SLOTS'($urandom);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic defaults();
    promos_total = 0;
    cmds_total = 0;
    concurrency = 4;
    fail_pct = 0;
    req_ready_pct = 100;
    wd_ready_pct = 100;
    line_pct = 100;
    start_pct = 100;
    cmd_pct = 100;
    berr_pct = 0;
    b_delay_max = 4;
    noise_pct = 0;
    cls_flip_pct = 0;
    zero_cmd_pct = 0;
    full_cmd_pct = 0;
    force_fail = 1'b0;
  endtask

  task automatic begin_test();
    errors = 0;
    promos_made = 0;
    cmds_made = 0;
    progress_cycle = cycle;
    test_cycle = cycle;
    bubbles = 0;
    cover_starved = 0;
    cover_cross = 0;
    cover_promo_berr = 0;
    cover_stage_berr = 0;
    cover_zero = 0;
    cover_both_errors = 0;
  endtask

  function automatic void require_cover(string name, int count);
    if (count == 0) report($sformatf("cover point %s not reached", name));
  endfunction

  function automatic bit all_finished();
    if (promos_made < promos_total || cmds_made < cmds_total) return 1'b0;
    for (int p = 0; p < promos_made; p++) if (!pr[p].finished) return 1'b0;
    for (int c = 0; c < cmds_made; c++) if (!cm[c].finished) return 1'b0;
    return 1'b1;
  endfunction

  // run until every migration has reported, then check that nothing is left behind
  task automatic finish_test(input string name);
    while (!all_finished() && cycle - progress_cycle < STALL_LIMIT) step();
    if (!all_finished()) begin
      report($sformatf(
             "no progress for %0d cycles, %0d of %0d promotions and %0d of %0d demotions made",
             STALL_LIMIT,
             promos_made,
             promos_total,
             cmds_made,
             cmds_total
             ));
      promos_total = promos_made;
      cmds_total   = cmds_made;
      reset_hold   = 3;
      step(6);
    end else begin
      step(20);
      if (!idle) report("not idle after every migration reported");
      if (dec_credits != PROMO_CREDITS) begin
        report($sformatf(
               "decoder holds %0d credits at the end, expected %0d", dec_credits, PROMO_CREDITS));
      end
      if (w_queue.size() != 0 || b_queue.size() != 0) report("memory writes left over");
    end
    if (errors == 0) begin
      passed++;
      $display("test %-24s pass  (%0d promotions, %0d demotions, %0d cycles)", name, promos_made,
               cmds_made, cycle - test_cycle);
    end else begin
      failed++;
      $display("test %-24s FAIL (%0d errors)", name, errors);
    end
  endtask

  // with the memory always ready, every burst leaves at one beat per cycle
  task automatic test_promo_single();
    defaults();
    begin_test();
    promos_total = 2;
    concurrency  = 1;
    while (!all_finished() && cycle - progress_cycle < STALL_LIMIT) step();
    if (bubbles != 0) report($sformatf("%0d cycles without a beat inside a burst", bubbles));
    finish_test("promo_single");
  endtask

  task automatic test_stage_single();
    defaults();
    begin_test();
    cmds_total   = 4;
    concurrency  = 1;
    full_cmd_pct = 50;
    while (!all_finished() && cycle - progress_cycle < STALL_LIMIT) step();
    if (bubbles != 0) report($sformatf("%0d cycles without a beat inside a burst", bubbles));
    finish_test("stage_single");
  endtask

  // a failed job in every block position, with no lines, some lines, or a fetch error
  task automatic test_promo_fail();
    defaults();
    begin_test();
    force_fail  = 1'b1;
    concurrency = 1;
    for (int run = 0; run < 12; run++) begin
      force_block = run % BLOCKS_PER_PAGE;
      force_lines = (run < 4) ? 0 : (run < 8) ? LINES_PER_BLOCK - 1 : 5;
      force_code  = (run < 8) ? DEC_OFFSET_RANGE : DEC_MEM;
      promos_total++;
      while (!all_finished() && cycle - progress_cycle < STALL_LIMIT) step();
    end
    finish_test("promo_fail");
  endtask

  task automatic test_promo_random();
    defaults();
    begin_test();
    promos_total = 400;
    concurrency = 8;
    fail_pct = 8;
    req_ready_pct = 40;
    wd_ready_pct = 70;
    line_pct = 60;
    start_pct = 50;
    berr_pct = 3;
    b_delay_max = 60;
    noise_pct = 30;
    cls_flip_pct = 5;
    while (!all_finished() && cycle - progress_cycle < STALL_LIMIT) step();
    $display(
        "cover: decoder waits %0d, frame write errors %0d, stream and write errors together %0d",
        cover_starved, cover_promo_berr, cover_both_errors);
    require_cover("decoder waits for credits", cover_starved);
    require_cover("frame write error", cover_promo_berr);
    finish_test("promo_random");
  endtask

  task automatic test_stage_random();
    defaults();
    begin_test();
    cmds_total = 300;
    concurrency = 2;
    req_ready_pct = 40;
    wd_ready_pct = 70;
    cmd_pct = 50;
    berr_pct = 5;
    b_delay_max = 60;
    noise_pct = 20;
    cls_flip_pct = 5;
    zero_cmd_pct = 10;
    full_cmd_pct = 15;
    while (!all_finished() && cycle - progress_cycle < STALL_LIMIT) step();
    $display(
        "cover: extent writes across 4 KB %0d, extent write errors %0d, zero-line commands %0d",
        cover_cross, cover_stage_berr, cover_zero);
    require_cover("extent write across 4 KB", cover_cross);
    require_cover("extent write error", cover_stage_berr);
    require_cover("zero-line command", cover_zero);
    finish_test("stage_random");
  endtask

  task automatic test_mixed();
    defaults();
    begin_test();
    promos_total = 300;
    cmds_total = 200;
    concurrency = 8;
    fail_pct = 5;
    req_ready_pct = 60;
    wd_ready_pct = 80;
    line_pct = 80;
    start_pct = 70;
    cmd_pct = 70;
    berr_pct = 2;
    b_delay_max = 40;
    noise_pct = 20;
    cls_flip_pct = 10;
    zero_cmd_pct = 5;
    full_cmd_pct = 10;
    finish_test("mixed");
  endtask

  // two resets in mid-traffic, each followed by a start and a command in its first cycle
  task automatic test_reset_mid();
    defaults();
    begin_test();
    promos_total = 120;
    cmds_total = 80;
    concurrency = 8;
    fail_pct = 5;
    req_ready_pct = 60;
    wd_ready_pct = 80;
    line_pct = 80;
    berr_pct = 2;
    b_delay_max = 40;
    noise_pct = 10;
    cls_flip_pct = 5;
    for (int r = 0; r < 2; r++) begin
      step(300 + $urandom_range(700));
      reset_hold = 2 + $urandom_range(3);
      progress_cycle = cycle;
    end
    finish_test("reset_mid");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    errors = 0;
    cycle  = 0;
    defaults();
    clear_models();
    promos_made = 0;
    cmds_made = 0;
    first_after_reset = 1'b0;
    reset_seen = 1'b0;
    host_cls = '0;
    start_valid = 1'b0;
    start_slot = '0;
    start_frame = '0;
    line_valid = 1'b0;
    line = '0;
    done_valid = 1'b0;
    done = '0;
    cmd_valid = 1'b0;
    cmd_slot = '0;
    cmd_stage = '0;
    cmd_ptr = '0;
    cmd_lines = '0;
    stage_data = '0;
    wr_req_ready = '0;
    wd_ready = '0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    rst_n = 1'b0;
    reset_hold = 4;
    step(8);

    test_promo_single();
    test_promo_fail();
    test_stage_single();
    test_promo_random();
    test_stage_random();
    test_mixed();
    test_reset_mid();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

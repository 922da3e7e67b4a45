module bic_mig_copy_promo
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
#(
    parameter int PROMO_CREDITS = 32
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start_valid,
    output logic                        o_start_ready,
    input  logic       [    SLOT_W-1:0] i_start_slot,
    input  logic       [     PTR_W-1:0] i_start_frame,
    input  logic                        i_line_valid,
    input  dec_line_t                   i_line,
    input  logic                        i_done_valid,
    input  dec_done_t                   i_done,
    output logic                        o_credit,
    output logic                        o_copy_done_valid,
    output logic       [    SLOT_W-1:0] o_copy_done_slot,
    output logic                        o_copy_done_ok,
    output err_cause_e                  o_copy_done_cause,
    output logic                        o_req_valid,
    output logic       [    SLOT_W-1:0] o_req_slot,
    output logic       [MEM_ADDR_W-1:0] o_req_addr,
    input  logic                        i_req_ready,
    output logic                        o_wd_valid,
    output logic       [    DATA_W-1:0] o_wd_data,
    input  logic                        i_wd_ready,
    input  logic                        i_rsp_valid,
    input  logic       [    SLOT_W-1:0] i_rsp_slot,
    input  logic                        i_rsp_err,
    output logic                        o_idle
);

  localparam int REGIONS = PROMO_CREDITS / LINES_PER_BLOCK;
  localparam int REGION_W = (REGIONS > 1) ? $clog2(REGIONS) : 1;
  localparam int QUEUE_CNT_W = $clog2(REGIONS + 1);
  localparam int RAM_DEPTH = REGIONS * LINES_PER_BLOCK;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BLOCK_W = $clog2(BLOCKS_PER_PAGE);
  localparam int BLOCK_CNT_W = $clog2(BLOCKS_PER_PAGE + 1);
  localparam int OWED_W = $clog2(PROMO_CREDITS + 1);
  localparam int BEATS_W = LINE_W + 1;
  localparam logic [LINE_IDX_W:0] BLOCK_LINES = (LINE_IDX_W + 1)'(LINES_PER_BLOCK);
  localparam logic [BLOCK_CNT_W-1:0] ALL_BLOCKS = BLOCK_CNT_W'(BLOCKS_PER_PAGE);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PTR_W-1:0]  ptr;
  } write_t;

  // promotion slots
  logic       [      SLOTS-1:0]                  active_r;
  logic       [      SLOTS-1:0][      PTR_W-1:0] frame_r;
  logic       [      SLOTS-1:0][BLOCK_CNT_W-1:0] seen_r;
  logic       [      SLOTS-1:0][BLOCK_CNT_W-1:0] pending_r;
  logic       [      SLOTS-1:0]                  err_r;
  logic       [      SLOTS-1:0]                  mem_err_r;
  logic       [      SLOTS-1:0]                  active_nxt;
  logic       [      SLOTS-1:0][BLOCK_CNT_W-1:0] seen_nxt;
  logic       [      SLOTS-1:0][BLOCK_CNT_W-1:0] pending_nxt;
  logic       [      SLOTS-1:0]                  err_nxt;
  logic       [      SLOTS-1:0]                  mem_err_nxt;
  logic                                          live_r;

  // block being filled
  logic       [    REGIONS-1:0]                  busy_r;
  logic       [    REGIONS-1:0]                  busy_nxt;
  logic                                          fill_active_r;
  logic       [   REGION_W-1:0]                  fill_region_r;
  logic       [   LINE_IDX_W:0]                  fill_lines_r;
  logic       [   REGION_W-1:0]                  free_region;
  logic       [   REGION_W-1:0]                  line_region;

  // decoder traffic of the promotion class
  logic                                          line;
  logic                                          done;
  logic       [     SLOT_W-1:0]                  line_slot;
  logic       [     SLOT_W-1:0]                  done_slot;
  logic       [    BLOCK_W-1:0]                  done_block;
  logic                                          good;
  logic                                          drop;

  // write order, one queue for requests and one for the line reader
  write_t                                        write_in;
  logic                                          req_push_ready;
  logic                                          read_push_ready;
  write_t                                        req_head;
  logic       [   REGION_W-1:0]                  read_head;
  logic       [QUEUE_CNT_W-1:0]                  req_count;
  logic       [QUEUE_CNT_W-1:0]                  read_count;
  logic                                          read_valid;
  logic       [ LINE_IDX_W-1:0]                  read_line_r;
  logic                                          read;
  logic                                          read_last;
  logic                                          beats_idle;
  logic       [     DATA_W-1:0]                  rdata;

  // credits
  logic       [     OWED_W-1:0]                  owed_r;

  // reports
  logic       [      SLOTS-1:0]                  finished;
  logic                                          report;
  logic       [     SLOT_W-1:0]                  report_slot;
  logic                                          done_valid_r;
  logic       [     SLOT_W-1:0]                  done_slot_r;
  logic                                          done_ok_r;
  err_cause_e                                    done_cause_r;

  assign line = i_line_valid && (i_line.cls == DEC_PROMO);
  assign done = i_done_valid && (i_done.cls == DEC_PROMO);
  assign line_slot = i_line.tag[SLOT_W-1:0];
  assign done_slot = i_done.tag[SLOT_W-1:0];
  assign done_block = i_done.tag[DEC_TAG_W-1-:BLOCK_W];

  // a completed block is written only when whole and its promotion has not failed yet
  assign good = done && i_done.ok && (fill_lines_r == BLOCK_LINES) && !err_r[done_slot];
  assign drop = done && !good;

  // start
  assign o_start_ready = live_r && !active_r[i_start_slot];

  // region choice, a block always finds one free because it starts on 16 credits
  always_comb begin
    free_region = '0;
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (!busy_r[r]) begin
        free_region = REGION_W'(r);
      end
    end
  end

  assign line_region = fill_active_r ? fill_region_r : free_region;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_active_r <= 1'b0;
      fill_lines_r  <= '0;
    end else if (done) begin
      fill_active_r <= 1'b0;
      fill_lines_r  <= '0;
    end else if (line) begin
      fill_active_r <= 1'b1;
      fill_lines_r  <= fill_lines_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line) begin
      fill_region_r <= line_region;
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    if (line && !fill_active_r) begin
      busy_nxt[free_region] = 1'b1;
    end
    if (drop && fill_active_r) begin
      busy_nxt[fill_region_r] = 1'b0;
    end
    if (read && read_last) begin
      busy_nxt[read_head] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  // block buffer
  bic_ram_1r1w #(
      .WIDTH       (DATA_W),
      .DEPTH       (RAM_DEPTH),
      .FALL_CAPTURE(RAM_CAPTURE_ALL)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr(RAM_ADDR_W'({read_head, read_line_r})),
      .o_rdata(rdata),
      .i_we   (line),
      .i_waddr(RAM_ADDR_W'({line_region, i_line.line})),
      .i_wdata(i_line.data),
      .i_wmask('1)
  );

  // good blocks in completion order, and a frame is 4 KB aligned, so the block number fills
  // the low pointer bits
  assign write_in.slot = done_slot;
  assign write_in.ptr  = {frame_r[done_slot][PTR_W-1:BLOCK_W+1], done_block, 1'b0};

  bic_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(REGIONS)
  ) u_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(good),
      .o_ready(req_push_ready),
      .i_data (write_in),
      .o_valid(o_req_valid),
      .i_ready(i_req_ready),
      .o_data (req_head),
      .o_count(req_count)
  );

  bic_fifo #(
      .WIDTH(REGION_W),
      .DEPTH(REGIONS)
  ) u_read_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(good),
      .o_ready(read_push_ready),
      .i_data (fill_region_r),
      .o_valid(read_valid),
      .i_ready(read && read_last),
      .o_data (read_head),
      .o_count(read_count)
  );

  assign o_req_slot = req_head.slot;
  assign o_req_addr = ptr_addr(req_head.ptr);

  // frame writes
  assign read_last  = (read_line_r == LINE_IDX_W'(LINES_PER_BLOCK - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_line_r <= '0;
    end else if (read) begin
      read_line_r <= read_line_r + 1'b1;
    end
  end

  bic_mig_copy_beats #(
      .BEATS_W(BEATS_W)
  ) u_beats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_more       (read_valid),
      .o_read       (read),
      .i_rdata      (rdata),
      .i_grant      (o_req_valid && i_req_ready),
      .i_grant_beats(BEATS_W'(LINES_PER_BLOCK)),
      .o_wd_valid   (o_wd_valid),
      .o_wd_data    (o_wd_data),
      .i_wd_ready   (i_wd_ready),
      .o_idle       (beats_idle)
  );

  // a line slot is free once read out of the buffer, and a dropped block frees its lines at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(read) + (drop ? OWED_W'(fill_lines_r) : '0) - OWED_W'(o_credit);
    end
  end

  assign o_credit = (owed_r != '0);

  // slot table
  always_comb begin
    active_nxt = active_r;
    seen_nxt = seen_r;
    pending_nxt = pending_r;
    err_nxt = err_r;
    mem_err_nxt = mem_err_r;

    if (done) begin
      seen_nxt[done_slot] = seen_r[done_slot] + 1'b1;
      if (!i_done.ok && !err_r[done_slot]) begin
        err_nxt[done_slot] = 1'b1;
        mem_err_nxt[done_slot] = (i_done.code == DEC_MEM);
      end
    end

    if (good) begin
      pending_nxt[done_slot] = pending_nxt[done_slot] + 1'b1;
    end

    if (i_rsp_valid) begin
      pending_nxt[i_rsp_slot] = pending_nxt[i_rsp_slot] - 1'b1;
      if (i_rsp_err && !err_nxt[i_rsp_slot]) begin
        err_nxt[i_rsp_slot] = 1'b1;
        mem_err_nxt[i_rsp_slot] = 1'b1;
      end
    end

    if (report) begin
      active_nxt[report_slot] = 1'b0;
    end

    if (i_start_valid && o_start_ready) begin
      active_nxt[i_start_slot] = 1'b1;
      seen_nxt[i_start_slot] = '0;
      pending_nxt[i_start_slot] = '0;
      err_nxt[i_start_slot] = 1'b0;
      mem_err_nxt[i_start_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      active_r <= '0;
      seen_r <= '0;
      pending_r <= '0;
      err_r <= '0;
      mem_err_r <= '0;
    end else begin
      live_r <= 1'b1;
      active_r <= active_nxt;
      seen_r <= seen_nxt;
      pending_r <= pending_nxt;
      err_r <= err_nxt;
      mem_err_r <= mem_err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_valid && o_start_ready) begin
      frame_r[i_start_slot] <= i_start_frame;
    end
  end

  // one report per cycle, lowest slot first
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      finished[s] = active_r[s] && (seen_r[s] == ALL_BLOCKS) && (pending_r[s] == '0);
    end
    report = |finished;
    report_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (finished[s]) begin
        report_slot = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= report;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report) begin
      done_slot_r <= report_slot;
      done_ok_r <= !err_r[report_slot];
      done_cause_r <= !err_r[report_slot] ? ERR_NONE : mem_err_r[report_slot] ? ERR_MIG_MEM : ERR_STREAM;
    end
  end

  assign o_copy_done_valid = done_valid_r;
  assign o_copy_done_slot = done_slot_r;
  assign o_copy_done_ok = done_ok_r;
  assign o_copy_done_cause = done_cause_r;

  assign o_idle = (active_r == '0) && (busy_r == '0) && !fill_active_r && (req_count == '0) &&
      (read_count == '0) &&
      beats_idle && (owed_r == '0) && !done_valid_r;

`ifndef SYNTHESIS
  logic [OWED_W:0] held_lines;

  // lines held or owed back never exceed what the decoder was given
  always_comb begin
    held_lines = (OWED_W + 1)'(owed_r) + (OWED_W + 1)'(fill_lines_r);
    for (int r = 0; r < REGIONS; r++) begin
      if (busy_r[r] && !(fill_active_r && fill_region_r == REGION_W'(r))) begin
        held_lines = held_lines + (OWED_W + 1)'(LINES_PER_BLOCK);
      end
    end
    if (read_valid) begin
      held_lines = held_lines - (OWED_W + 1)'(read_line_r);
    end
  end

  initial begin
    assert (PROMO_CREDITS % LINES_PER_BLOCK == 0 && REGIONS >= 2)
    else $error("bic_mig_copy_promo: credits must be whole blocks, at least two");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_lines <= (OWED_W + 1)'(PROMO_CREDITS))
  else $error("bic_mig_copy_promo: more lines held than credits given");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(line && done))
  else $error("bic_mig_copy_promo: line and completion in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line |-> active_r[line_slot])
  else $error("bic_mig_copy_promo: line for an idle slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> active_r[done_slot] && seen_r[done_slot] < ALL_BLOCKS)
  else $error("bic_mig_copy_promo: completion for an idle slot or past four blocks");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line |-> {1'b0, i_line.line} == fill_lines_r)
  else $error("bic_mig_copy_promo: promotion lines out of order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line && !fill_active_r |-> !busy_r[free_region])
  else $error("bic_mig_copy_promo: no free region for a new block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) done && i_done.ok |-> fill_lines_r == BLOCK_LINES)
  else $error("bic_mig_copy_promo: good block without sixteen lines");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) good |-> req_push_ready && read_push_ready)
  else $error("bic_mig_copy_promo: write queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> active_r[i_rsp_slot] && pending_r[i_rsp_slot] != '0)
  else $error("bic_mig_copy_promo: write response without a write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req_addr
  ))
  else $error("bic_mig_copy_promo: request dropped or changed before ready");
`endif

endmodule

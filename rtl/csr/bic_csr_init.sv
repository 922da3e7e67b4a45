module bic_csr_init
  import bic_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic        [     PTR_W-1:0] i_meta_base,
    input  logic        [PAGE_CNT_W-1:0] i_host_pages,
    output logic                         o_busy,
    output logic                         o_done,
    output logic                         o_err,
    output logic                         o_wr_req_valid,
    output mem_req_t                     o_wr_req,
    input  logic                         i_wr_req_ready,
    output logic                         o_wd_valid,
    output logic        [    DATA_W-1:0] o_wd_data,
    output logic        [    STRB_W-1:0] o_wd_strb,
    input  logic                         i_wd_ready,
    input  logic                         i_wr_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // every clear burst carries context zero, so only source and error are read
    input  mem_wr_rsp_t                  i_wr_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  // four entries per line, so 2^26 pages need 2^24 lines
  localparam int LINES_W = PAGE_CNT_W - 1;
  localparam int BURST_BEATS = 64;
  localparam int BEATS_W = $clog2(BURST_BEATS + 1);
  localparam int PENDING_W = 8;
  localparam int OWED_W = PENDING_W + LINE_OFS_W + 1;
  localparam int ENTRY_OFS_W = 2;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  logic                       active_r;
  logic                       done_r;
  logic                       err_r;
  logic     [ MEM_LINE_W-1:0] line_r;
  logic     [    LINES_W-1:0] lines_left_r;
  logic     [    LINES_W-1:0] beats_left_r;
  logic     [     OWED_W-1:0] owed_r;
  logic     [     OWED_W-1:0] owed_nxt;
  logic     [  PENDING_W-1:0] pending_r;
  logic     [  PENDING_W-1:0] pending_nxt;
  logic     [ENTRY_OFS_W-1:0] tail_entries_r;
  logic                       req_valid_r;
  mem_req_t                   req_r;

  logic     [    BEATS_W-1:0] room;
  logic     [    BEATS_W-1:0] burst_beats;
  logic                       req_load;
  logic                       req_fire;
  logic                       beat_fire;
  logic                       rsp_fire;
  logic                       finished;
  logic     [     STRB_W-1:0] tail_strb;

  assign req_fire = req_valid_r && i_wr_req_ready;
  assign beat_fire = o_wd_valid && i_wd_ready;
  assign rsp_fire = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_INIT));

  // bursts stop at the next 4 KB boundary
  assign room = BEATS_W'(BURST_BEATS) - BEATS_W'(line_r[LINE_W-1:0]);
  assign burst_beats = (lines_left_r < LINES_W'(room)) ? BEATS_W'(lines_left_r) : room;
  assign req_load = active_r && (lines_left_r != '0) && (!req_valid_r || i_wr_req_ready) &&
      (pending_r != PENDING_MAX);

  always_comb begin
    owed_nxt = owed_r;
    if (req_fire) begin
      owed_nxt = owed_nxt + OWED_W'(req_r.len) + 1'b1;
    end
    if (beat_fire) begin
      owed_nxt = owed_nxt - 1'b1;
    end
  end

  always_comb begin
    pending_nxt = pending_r;
    if (req_fire) begin
      pending_nxt = pending_nxt + 1'b1;
    end
    if (rsp_fire) begin
      pending_nxt = pending_nxt - 1'b1;
    end
  end

  assign finished = active_r && (lines_left_r == '0) && !req_valid_r && (owed_r == '0) &&
      (pending_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      done_r         <= 1'b0;
      err_r          <= 1'b0;
      req_valid_r    <= 1'b0;
      lines_left_r   <= '0;
      beats_left_r   <= '0;
      owed_r         <= '0;
      pending_r      <= '0;
      line_r         <= '0;
      tail_entries_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start && !active_r) begin
        active_r       <= 1'b1;
        err_r          <= 1'b0;
        line_r         <= {i_meta_base, {(UNIT_OFS_W - LINE_OFS_W) {1'b0}}};
        lines_left_r   <= LINES_W'((i_host_pages + PAGE_CNT_W'(3)) >> ENTRY_OFS_W);
        beats_left_r   <= LINES_W'((i_host_pages + PAGE_CNT_W'(3)) >> ENTRY_OFS_W);
        tail_entries_r <= i_host_pages[ENTRY_OFS_W-1:0];
      end else if (finished) begin
        active_r <= 1'b0;
        done_r   <= 1'b1;
      end
      if (req_load) begin
        req_valid_r  <= 1'b1;
        line_r       <= line_r + MEM_LINE_W'(burst_beats);
        lines_left_r <= lines_left_r - LINES_W'(burst_beats);
      end else if (req_fire) begin
        req_valid_r <= 1'b0;
      end
      if (beat_fire) begin
        beats_left_r <= beats_left_r - 1'b1;
      end
      if (rsp_fire && i_wr_rsp.err) begin
        err_r <= 1'b1;
      end
      owed_r    <= owed_nxt;
      pending_r <= pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r.addr <= {line_r, {LINE_OFS_W{1'b0}}};
      req_r.len  <= AXI_LEN_W'(burst_beats - 1'b1);
      req_r.cls  <= CLS_HOST;
      req_r.ctx  <= '0;
    end
  end

  // a page count that is not a multiple of four ends in a partial line
  always_comb begin
    tail_strb = '1;
    if ((beats_left_r == LINES_W'(1)) && (tail_entries_r != '0)) begin
      for (int b = 0; b < STRB_W; b++) begin
        tail_strb[b] = (b < (int'(tail_entries_r) * ENTRY_BYTES));
      end
    end
  end

  assign o_busy         = active_r;
  assign o_done         = done_r;
  assign o_err          = err_r;
  assign o_wr_req_valid = req_valid_r;
  assign o_wr_req       = req_r;
  assign o_wd_valid     = (owed_r != '0);
  assign o_wd_data      = '0;
  assign o_wd_strb      = tail_strb;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("bic_csr_init: write request dropped or changed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> int'(o_wr_req.addr[PAGE_OFS_W-1:LINE_OFS_W]) + int'(o_wr_req.len) <
      LINES_PER_PAGE)
  else $error("bic_csr_init: clear burst crosses a 4 KB boundary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_fire |-> pending_r != '0)
  else $error("bic_csr_init: write response without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_fire |-> beats_left_r != '0)
  else $error("bic_csr_init: more data beats than lines");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r)
  else $error("bic_csr_init: start while busy");
`endif

endmodule

module bic_meta_wb
  import bic_pkg::*;
#(
    parameter int SLOT_COUNT = 16
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the metadata base is used
    input  cfg_t                                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_init,
    output logic                                   o_free_ok,
    output logic        [  $clog2(SLOT_COUNT)-1:0] o_free_index,
    output logic        [$clog2(SLOT_COUNT+1)-1:0] o_free_count,
    input  logic                                   i_alloc_valid,
    input  logic        [  $clog2(SLOT_COUNT)-1:0] i_alloc_index,
    input  logic        [              PAGE_W-1:0] i_alloc_page,
    input  logic                                   i_data_valid,
    input  logic        [  $clog2(SLOT_COUNT)-1:0] i_data_index,
    input  meta_entry_t                            i_data_entry,
    input  logic        [              PAGE_W-1:0] i_match_page,
    output logic        [          SLOT_COUNT-1:0] o_match,
    output logic                                   o_done_valid,
    output logic        [  $clog2(SLOT_COUNT)-1:0] o_done_index,
    output logic                                   o_wr_req_valid,
    output mem_req_t                               o_wr_req,
    input  logic                                   i_wr_req_ready,
    output logic                                   o_wd_valid,
    output logic        [              DATA_W-1:0] o_wd_data,
    output logic        [              STRB_W-1:0] o_wd_strb,
    input  logic                                   i_wd_ready,
    input  logic                                   i_wr_rsp_valid,
    input  mem_wr_rsp_t                            i_wr_rsp,
    output logic                                   o_err_valid,
    output err_rec_t                               o_err,
    output logic                                   o_stat_wb,
    output logic                                   o_busy
);

  localparam int SLOT_IDX_W = $clog2(SLOT_COUNT);
  localparam int FREE_W = $clog2(SLOT_COUNT + 1);
  localparam int QUEUE_COUNT_W = $clog2(SLOT_COUNT + 1);
  localparam logic [ENTRY_BYTES-1:0] ENTRY_STRB = '1;

  logic        [   SLOT_COUNT-1:0] valid_r;
  logic        [   SLOT_COUNT-1:0] wait_r      [SLOT_COUNT];
  logic        [   SLOT_COUNT-1:0] same_page;
  logic                            req_blocked;
  logic        [       PAGE_W-1:0] page_r      [SLOT_COUNT];
  logic        [   MEM_ADDR_W-1:0] addr_r      [SLOT_COUNT];
  meta_entry_t                     entry_r     [SLOT_COUNT];
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic                            req_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            req_valid;
  logic        [   SLOT_IDX_W-1:0] req_index;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic                            data_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            data_valid;
  logic        [   SLOT_IDX_W-1:0] data_index;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic        [QUEUE_COUNT_W-1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic        [QUEUE_COUNT_W-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            req_fire;
  logic                            done;
  logic        [   SLOT_IDX_W-1:0] done_index;
  logic        [      ENTRY_W-1:0] data_entry;

  // free slot
  always_comb begin
    o_free_ok = 1'b0;
    o_free_index = '0;
    o_free_count = '0;
    for (int s = SLOT_COUNT - 1; s >= 0; s--) begin
      if (!valid_r[s]) begin
        o_free_ok = 1'b1;
        o_free_index = SLOT_IDX_W'(s);
        o_free_count = o_free_count + FREE_W'(1);
      end
    end
  end

  // write responses
  assign done = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_META));
  assign done_index = i_wr_rsp.ctx[SLOT_IDX_W-1:0];
  assign o_done_valid = done;
  assign o_done_index = done_index;

  // slots in flight with a page, less the one answered now
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      o_match[s] = valid_r[s] && (page_r[s] == i_match_page) &&
          !(done && (done_index == SLOT_IDX_W'(s)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      valid_r <= '0;
    end else begin
      if (done) begin
        valid_r[done_index] <= 1'b0;
      end
      if (i_alloc_valid) begin
        valid_r[i_alloc_index] <= 1'b1;
      end
    end
  end

  // A cleaned entry can be dirtied and written back again while its first write is in
  // flight. The memory port may reorder two writes of one address, so a slot waits for the
  // B of every older slot of its page before its request is sent.
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      same_page[s] = valid_r[s] && (page_r[s] == page_r[i_data_index]) &&
          (s != int'(i_data_index)) && !(done && (done_index == SLOT_IDX_W'(s)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        wait_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (i_data_valid && (i_data_index == SLOT_IDX_W'(s))) begin
          wait_r[s] <= same_page;
        end else if (done) begin
          wait_r[s][done_index] <= 1'b0;
        end
      end
    end
  end

  assign req_blocked = wait_r[req_index] != '0;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      page_r[i_alloc_index] <= i_alloc_page;
    end
    if (i_data_valid) begin
      entry_r[i_data_index] <= i_data_entry;
      addr_r[i_data_index]  <= meta_line_addr(i_cfg.meta_base, page_r[i_data_index]);
    end
  end

  // request queue, then data queue in grant order
  bic_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(SLOT_COUNT)
  ) u_request (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_data_valid),
      .o_ready(req_ready),
      .i_data (i_data_index),
      .o_valid(req_valid),
      .i_ready(i_wr_req_ready && !req_blocked),
      .o_data (req_index),
      .o_count(req_count)
  );

  assign o_wr_req_valid = req_valid && !req_blocked;
  assign o_wr_req.addr = addr_r[req_index];
  assign o_wr_req.len = '0;
  assign o_wr_req.cls = CLS_HOST;
  assign o_wr_req.ctx = CTX_W'(req_index);
  assign req_fire = o_wr_req_valid && i_wr_req_ready;
  assign o_stat_wb = req_fire;

  bic_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(SLOT_COUNT)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_fire),
      .o_ready(data_ready),
      .i_data (req_index),
      .o_valid(data_valid),
      .i_ready(i_wd_ready),
      .o_data (data_index),
      .o_count(data_count)
  );

  // the entry sits at bytes 16k of its line, k from the low page bits
  assign data_entry = entry_r[data_index];
  assign o_wd_valid = data_valid;
  assign o_wd_data = {ENTRIES_PER_LINE{data_entry}};
  assign o_wd_strb = STRB_W'(ENTRY_STRB) << (ENTRY_BYTES * page_r[data_index][1:0]);

  // write-back errors
  assign o_err_valid = done && i_wr_rsp.err;
  assign o_err.cause = ERR_FATAL_WB;
  assign o_err.addr = HOST_ADDR_W'(addr_r[done_index]);
  assign o_err.id = '0;

  assign o_busy = |valid_r;

`ifndef SYNTHESIS
  logic [SLOT_COUNT-1:0] sent_r;
  logic [SLOT_COUNT-1:0] sent_same;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      sent_r <= '0;
    end else begin
      if (done) begin
        sent_r[done_index] <= 1'b0;
      end
      if (req_fire) begin
        sent_r[req_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      sent_same[s] = sent_r[s] && (page_r[s] == page_r[req_index]) &&
          !(done && (done_index == SLOT_IDX_W'(s)));
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !valid_r[i_alloc_index])
  else $error("bic_meta_wb: allocation of a busy slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> valid_r[i_data_index])
  else $error("bic_meta_wb: data for a free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> req_ready)
  else $error("bic_meta_wb: request queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> data_ready)
  else $error("bic_meta_wb: data queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> valid_r[done_index])
  else $error("bic_meta_wb: response for a free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> (sent_same == '0))
  else $error("bic_meta_wb: two write-backs of one page in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(req_count) + 32'(data_count) <= SLOT_COUNT)
  else $error("bic_meta_wb: more queued write-backs than slots");
`endif

endmodule

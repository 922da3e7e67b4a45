module bic_meta_fill
  import bic_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_t                      i_cfg,
    input  logic                      i_init,
    input  logic                      i_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // a fill is one beat, so the beat index is not needed
    input  mem_rd_info_t              i_rd_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [DATA_W-1:0] i_rd_data,
    output logic         [MSHR_W-1:0] o_part_mshr,
    input  logic         [       1:0] i_part,
    output logic                      o_valid,
    output logic         [MSHR_W-1:0] o_mshr,
    output meta_entry_t               o_entry,
    output logic                      o_bad,
    output logic                      o_err,
    input  logic                      i_pop,
    output logic                      o_pending_nxt,
    output logic                      o_busy
);

  localparam int FIFO_W = MSHR_W + ENTRY_W + 2;
  localparam int COUNT_W_FIFO = $clog2(MSHRS + 1);

  logic                           take;
  logic                           capture_valid_r;
  logic        [      MSHR_W-1:0] capture_mshr_r;
  meta_entry_t                    capture_entry_r;
  logic                           capture_err_r;
  logic                           capture_bad;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic                           fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      FIFO_W-1:0] fifo_out;
  logic        [COUNT_W_FIFO-1:0] fifo_count;
  logic                           pop;

  // line beat to entry
  assign take = i_rd_valid && (i_rd_info.src == SRC_W'(RD_SRC_META));
  assign o_part_mshr = i_rd_info.ctx[MSHR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      capture_valid_r <= 1'b0;
    end else begin
      capture_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      capture_mshr_r  <= i_rd_info.ctx[MSHR_W-1:0];
      capture_entry_r <= i_rd_data[ENTRY_W*i_part+:ENTRY_W];
      capture_err_r   <= i_rd_info.err;
    end
  end

  // validation
  bic_meta_check u_check (
      .i_cfg  (i_cfg),
      .i_entry(capture_entry_r),
      .o_bad  (capture_bad)
  );

  // one slot per miss register, so the queue never fills
  bic_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(MSHRS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(capture_valid_r),
      .o_ready(fifo_ready),
      .i_data ({capture_mshr_r, capture_entry_r, capture_bad, capture_err_r}),
      .o_valid(o_valid),
      .i_ready(i_pop),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  assign {o_mshr, o_entry, o_bad, o_err} = fifo_out;
  assign pop = o_valid && i_pop;
  assign o_pending_nxt = (fifo_count > COUNT_W_FIFO'(pop)) || capture_valid_r;
  assign o_busy = capture_valid_r || o_valid;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_valid_r |-> fifo_ready)
  else $error("bic_meta_fill: fill queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("bic_meta_fill: pop of an empty fill queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_rd_info.last)
  else $error("bic_meta_fill: metadata fill longer than one beat");
`endif

endmodule

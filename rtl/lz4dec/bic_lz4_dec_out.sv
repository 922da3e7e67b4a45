module bic_lz4_dec_out
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  window_t                  i_window,
    // job at the output of each context
    input  dec_info_t [ CLASSES-1:0] i_info,
    output logic      [ CLASSES-1:0] o_info_pop,
    // line credits not used by a job
    output logic      [ CLASSES-1:0] o_credit_return,
    output logic      [LINE_IDX_W:0] o_credit_count,
    // lines, completions and error records
    output logic                     o_line_valid,
    output dec_line_t                o_line,
    output logic                     o_done_valid,
    output dec_done_t                o_done,
    output logic                     o_err_valid,
    output err_rec_t                 o_err
);

  localparam int LINE_POS_W = LINE_OFS_W;

  logic [CLASSES-1:0][LINE_BYTES-1:0][7:0] buffer_r;
  logic [CLASSES-1:0][LINE_IDX_W:0] lines_r;
  logic line_valid_r;
  dec_line_t line_r;
  logic done_valid_r;
  dec_done_t done_r;
  logic err_valid_r;
  err_rec_t err_r;

  dec_class_e ctx;
  /* verilator lint_off UNUSEDSIGNAL */  // age and urgency serve the window planner only
  dec_info_t info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_POS_W-1:0] start;
  logic complete;
  logic [LINE_BYTES-1:0][7:0] line_data;
  logic [LINE_BYTES-1:0][7:0] merged;
  logic ok;

  assign ctx = i_window.ctx;
  assign info = i_info[ctx];
  assign start = i_window.pos[LINE_POS_W-1:0];
  assign complete = i_window.valid && !i_window.last &&
      ({1'b0, start} + (LINE_POS_W + 1)'(i_window.count) >= (LINE_POS_W + 1)'(LINE_BYTES));
  assign ok = (i_window.code == DEC_OK);

  // line assembly, a window adds at most sixteen bytes and ends at most one line
  always_comb begin
    logic [LINE_POS_W-1:0] lane;
    for (int q = 0; q < LINE_BYTES; q++) begin
      lane = LINE_POS_W'(q) - start;
      line_data[q] = (LINE_POS_W'(q) >= start) ? i_window.data[lane[LANE_W-1:0]] : buffer_r[ctx][q];
      merged[q] = ((LINE_POS_W + 1)'(lane) < (LINE_POS_W + 1)'(i_window.count)) ?
          i_window.data[lane[LANE_W-1:0]] : buffer_r[ctx][q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_window.valid && !i_window.last) begin
      buffer_r[ctx] <= merged;
    end
  end

  // lines emitted per job, and the job end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_r <= '0;
      line_valid_r <= 1'b0;
      done_valid_r <= 1'b0;
      err_valid_r <= 1'b0;
    end else begin
      line_valid_r <= complete;
      done_valid_r <= i_window.valid && i_window.last;
      err_valid_r  <= i_window.valid && i_window.last && !ok;
      if (complete) begin
        lines_r[ctx] <= lines_r[ctx] + 1'b1;
      end
      if (i_window.valid && i_window.last) begin
        lines_r[ctx] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    line_r.cls <= ctx;
    line_r.tag <= info.tag;
    line_r.line <= i_window.pos[LINE_OFS_W+LINE_IDX_W-1:LINE_OFS_W];
    line_r.data <= line_data;

    done_r.cls <= ctx;
    done_r.tag <= info.tag;
    done_r.ok <= ok;
    done_r.code <= i_window.code;

    err_r.cause <= (i_window.code != DEC_MEM) ? ERR_STREAM :
        (ctx == DEC_HOST) ? ERR_HOST_MEM : ERR_MIG_MEM;
    err_r.addr <= HOST_ADDR_W'(info.addr);
    err_r.id <= {i_window.code, 3'b000, ctx, info.tag};
  end

  always_comb begin
    o_info_pop = '0;
    o_credit_return = '0;
    if (i_window.valid && i_window.last) begin
      o_info_pop[ctx] = 1'b1;
      o_credit_return[ctx] = 1'b1;
    end
  end

  assign o_credit_count = (LINE_IDX_W + 1)'(LINES_PER_BLOCK) - lines_r[ctx];

  assign o_line_valid = line_valid_r;
  assign o_line = line_r;
  assign o_done_valid = done_valid_r;
  assign o_done = done_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete |-> lines_r[ctx] < (LINE_IDX_W + 1)'(LINES_PER_BLOCK))
  else $error("bic_lz4_dec_out: more than a block of lines");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete |-> LINE_IDX_W'(lines_r[ctx]) == i_window.pos[LINE_OFS_W+LINE_IDX_W-1:LINE_OFS_W])
  else $error("bic_lz4_dec_out: lines out of order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_window.valid && i_window.last && ok |-> lines_r[ctx] == (LINE_IDX_W + 1)'(LINES_PER_BLOCK))
  else $error("bic_lz4_dec_out: good job without a whole block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> o_done_valid && !o_done.ok)
  else $error("bic_lz4_dec_out: error record without a failed job");
`endif

endmodule

module bic_host_pipe_log
  import bic_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // memory broadcasts
    /* verilator lint_off UNUSEDSIGNAL */  // the beat index belongs to the front end
    input logic         i_rd_valid,
    input mem_rd_info_t i_rd_info,
    input logic         i_wr_rsp_valid,
    input mem_wr_rsp_t  i_wr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // errors found in stage 3 and at the end of a cold read
    input logic                   i_s3_log,
    input logic       [TAG_W-1:0] i_s3_tag,
    input err_cause_e             i_s3_cause,
    input logic                   i_cold_log,
    input logic       [TAG_W-1:0] i_cold_tag,
    input err_cause_e             i_cold_cause,

    // request fields from the hazard table, a cycle after the tag
    output logic              o_look_valid,
    output logic [ TAG_W-1:0] o_look_tag,
    input  logic [PAGE_W-1:0] i_look_page,
    input  logic [LINE_W-1:0] i_look_line_lo,

    output logic     o_backlog_any,
    output logic     o_err_valid,
    output err_rec_t o_err
);

  // A memory error on host data is logged once per request, at the last read beat or at the
  // write response. One record leaves per cycle and names its tag in the id field. Its
  // address is the page and first line of the tag, read from the table in the cycle of the
  // record and taken as the record leaves. Records that lose the arbitration wait in a
  // per-tag backlog, and intake stops while the backlog holds any, so no tag is loaded
  // again before its fields are read.
  logic rd_host_beat;
  logic [TAG_W-1:0] rd_tag;
  logic [TAG_W-1:0] wr_tag;
  logic rd_log;
  logic wr_log;
  logic [READ_TAGS-1:0] rd_err_r;
  logic [TAGS-1:0] backlog_r;
  err_cause_e backlog_cause_r[TAGS];
  logic [TAG_W-1:0] backlog_tag;
  logic [TAGS-1:0] backlog_set;
  logic [TAGS-1:0] backlog_clear;
  logic err_valid_nxt;
  err_cause_e cause_nxt;
  logic [TAG_W-1:0] tag_nxt;
  logic err_valid_r;
  err_cause_e cause_r;
  logic [TAG_W-1:0] tag_r;

  assign rd_host_beat = i_rd_valid && i_rd_info.src == SRC_W'(RD_SRC_HOST);
  assign rd_tag = i_rd_info.ctx[TAG_W-1:0];
  assign wr_tag = i_wr_rsp.ctx[TAG_W-1:0];
  assign rd_log = rd_host_beat && i_rd_info.last && (i_rd_info.err || rd_err_r[rd_tag[RTAG_W-1:0]]);
  assign wr_log = i_wr_rsp_valid && i_wr_rsp.src == SRC_W'(WR_SRC_HOST) && i_wr_rsp.err;
  assign o_backlog_any = |backlog_r;

  // read errors seen on earlier beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_err_r <= '0;
    end else if (rd_host_beat) begin
      rd_err_r[rd_tag[RTAG_W-1:0]] <= !i_rd_info.last && (i_rd_info.err ||
          rd_err_r[rd_tag[RTAG_W-1:0]]);
    end
  end

  always_comb begin
    backlog_tag = '0;
    for (int e = TAGS - 1; e >= 0; e--) begin
      if (backlog_r[e]) begin
        backlog_tag = TAG_W'(e);
      end
    end
  end

  // arbitration: read, backlog, write, stage 3, cold
  always_comb begin
    err_valid_nxt = 1'b1;
    cause_nxt = ERR_HOST_MEM;
    tag_nxt = '0;
    backlog_set = '0;
    backlog_clear = '0;
    if (rd_log) begin
      tag_nxt = rd_tag;
    end else if (o_backlog_any) begin
      cause_nxt = backlog_cause_r[backlog_tag];
      tag_nxt = backlog_tag;
      backlog_clear[backlog_tag] = 1'b1;
    end else if (wr_log) begin
      tag_nxt = wr_tag;
    end else if (i_s3_log) begin
      cause_nxt = i_s3_cause;
      tag_nxt   = i_s3_tag;
    end else if (i_cold_log) begin
      cause_nxt = i_cold_cause;
      tag_nxt   = i_cold_tag;
    end else begin
      err_valid_nxt = 1'b0;
    end
    if (wr_log && (rd_log || o_backlog_any)) begin
      backlog_set[wr_tag] = 1'b1;
    end
    if (i_s3_log && (rd_log || o_backlog_any || wr_log)) begin
      backlog_set[i_s3_tag] = 1'b1;
    end
    if (i_cold_log && (rd_log || o_backlog_any || wr_log || i_s3_log)) begin
      backlog_set[i_cold_tag] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else begin
      backlog_r <= (backlog_r & ~backlog_clear) | backlog_set;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < TAGS; e++) begin
      if (backlog_set[e]) begin
        if (wr_log && wr_tag == TAG_W'(e)) begin
          backlog_cause_r[e] <= ERR_HOST_MEM;
        end else if (i_cold_log && i_cold_tag == TAG_W'(e)) begin
          backlog_cause_r[e] <= i_cold_cause;
        end else begin
          backlog_cause_r[e] <= i_s3_cause;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cause_r <= cause_nxt;
    tag_r   <= tag_nxt;
  end

  assign o_look_valid = err_valid_nxt;
  assign o_look_tag = tag_nxt;

  assign o_err_valid = err_valid_r;
  assign o_err.cause = cause_r;
  assign o_err.addr = {i_look_page, i_look_line_lo, {LINE_OFS_W{1'b0}}};
  assign o_err.id = ERR_ID_W'(tag_r);

`ifndef SYNTHESIS
  // a tag holds at most one error record
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (backlog_set & backlog_r) == '0)
  else $error("bic_host_pipe_log: second error record for a tag in the backlog");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr_log && i_s3_log && wr_tag == i_s3_tag))
  else $error("bic_host_pipe_log: write response and stage 3 error for one tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_cold_log && i_s3_log && i_cold_tag == i_s3_tag))
  else $error("bic_host_pipe_log: cold and stage 3 error for one tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_log |-> !rd_tag[TAG_W-1])
  else $error("bic_host_pipe_log: host read data for a write tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cold_log |-> !i_cold_tag[TAG_W-1])
  else $error("bic_host_pipe_log: cold error for a write tag");
`endif

endmodule

module bic_host_axi_stream
  import bic_pkg::*;
  import bic_host_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  buf_block_t                     i_block       [WRITE_TAGS],
    input  logic       [   WRITE_TAGS-1:0] i_owns,
    input  logic       [   WRITE_TAGS-1:0] i_granted,
    input  logic                           i_wgrant_valid,
    input  logic       [       WTAG_W-1:0] i_wgrant_tag,
    input  logic                           i_next_valid,
    input  logic       [       WTAG_W-1:0] i_next_tag,
    output logic                           o_ram_read,
    output logic       [    BUF_IDX_W-1:0] o_ram_raddr,
    input  logic       [STRB_W+DATA_W-1:0] i_ram_rdata,
    output logic                           o_done_valid,
    output logic       [       WTAG_W-1:0] o_done_tag,
    output logic       [    BUF_IDX_W-1:0] o_done_base,
    output logic       [BLOCK_CLASS_W-1:0] o_done_class,
    output logic                           o_wd_valid,
    output logic       [       DATA_W-1:0] o_wd_data,
    output logic       [       STRB_W-1:0] o_wd_strb,
    input  logic                           i_wd_ready,
    output logic                           o_busy
);

  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int GRANT_COUNT_W = $clog2(WRITE_TAGS + 1);

  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } beat_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // used by assertions only
  logic                           grant_ready;
  logic                           out_ready;
  logic       [GRANT_COUNT_W-1:0] grant_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           queued_valid;
  logic       [       WTAG_W-1:0] queued_tag;
  logic                           queue_push;
  logic                           grant_valid;
  logic       [       WTAG_W-1:0] grant_tag;
  logic                           stream_valid_r;
  logic       [       WTAG_W-1:0] stream_tag_r;
  buf_block_t                     stream_info_r;
  logic       [       LINE_W-1:0] stream_beat_r;
  logic                           stream_take;
  logic       [       WTAG_W-1:0] stream_tag;
  buf_block_t                     stream_info;
  logic       [       LINE_W-1:0] stream_beat;
  logic                           stream_issue;
  logic                           stream_last;
  logic                           stream_done;
  logic                           stream_busy;
  logic                           out_credit;
  logic                           direct;
  logic                           hit_read;
  logic                           hit_hold;
  logic                           early_offer;
  logic                           early_take;
  logic                           land_nxt;
  logic                           land_r;
  logic                           next_fetch;
  logic       [       WTAG_W-1:0] idle_tag;
  logic                           hold_valid_r;
  logic       [       WTAG_W-1:0] hold_tag_r;
  beat_t                          ram_beat;
  logic                           out_valid;
  logic                           out_push;
  beat_t                          out_head;
  logic       [  OUT_COUNT_W-1:0] out_count;

  assign ram_beat   = i_ram_rdata;

  // grants in order, one burst streamed at a time
  // a grant that finds the stream idle and nothing queued starts it at once
  assign queue_push = i_wgrant_valid && (queued_valid || stream_valid_r);

  bic_fifo #(
      .WIDTH(WTAG_W),
      .DEPTH(WRITE_TAGS)
  ) u_grant (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(grant_ready),
      .i_data (i_wgrant_tag),
      .o_valid(queued_valid),
      .i_ready(stream_take),
      .o_data (queued_tag),
      .o_count(grant_count)
  );

  assign grant_valid = queued_valid || i_wgrant_valid;
  assign grant_tag = queued_valid ? queued_tag : i_wgrant_tag;
  assign stream_take = !stream_valid_r && grant_valid;
  assign stream_tag = stream_valid_r ? stream_tag_r : grant_tag;
  assign stream_info = stream_valid_r ? stream_info_r : i_block[grant_tag];
  assign stream_beat = stream_valid_r ? stream_beat_r : '0;
  assign stream_last = (stream_beat == stream_info.len);
  assign stream_busy = stream_valid_r || queued_valid;
  assign out_credit = (32'(out_count) + 32'(land_r)) < OUT_DEPTH;

  // While the stream is idle the RAM output holds the first beat of the write in pipeline
  // stage 2, which dispatches in the next cycle, so its grant can hand that beat over in its
  // own cycle. A beat held for an earlier write is still on the RAM output in the cycle it is
  // replaced, so a grant for that write takes it early or else streams it from the start.
  // With no beat held the RAM reads at the tag offered to the memory port, which comes from
  // registers, so the address and the enable never wait for the late grant valid.
  assign next_fetch = i_next_valid && i_owns[i_next_tag] && !i_granted[i_next_tag] &&
      !(hold_valid_r && hold_tag_r == i_next_tag);
  assign idle_tag = next_fetch ? i_next_tag : (hold_valid_r ? hold_tag_r : i_wgrant_tag);
  assign o_ram_raddr = stream_busy ? (stream_info.base | BUF_IDX_W'(stream_beat)) :
      i_block[idle_tag].base;
  assign o_ram_read = out_credit && (stream_busy || !hold_valid_r || next_fetch);

  assign direct = i_wgrant_valid && !stream_busy;
  assign hit_read = direct && !hold_valid_r && out_credit && (i_wgrant_tag == idle_tag);
  assign hit_hold = direct && hold_valid_r && (i_wgrant_tag == hold_tag_r);
  assign early_offer = hit_hold && !land_r && !out_valid;
  assign early_take = early_offer && i_wd_ready;

  always_comb begin
    if (stream_busy) begin
      stream_issue = out_credit;
      land_nxt     = out_credit;
    end else begin
      stream_issue = hit_read || (hit_hold && (early_take || (out_credit && !next_fetch)));
      land_nxt     = hit_read || (hit_hold && !early_take && out_credit && !next_fetch);
    end
  end

  assign stream_done = stream_issue && stream_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r <= 1'b0;
      stream_beat_r  <= '0;
      land_r         <= 1'b0;
      hold_valid_r   <= 1'b0;
    end else begin
      if (stream_take) begin
        stream_valid_r <= !stream_done;
        stream_beat_r  <= stream_issue ? LINE_W'(1) : '0;
      end else if (stream_valid_r && stream_issue) begin
        stream_valid_r <= !stream_last;
        stream_beat_r  <= stream_beat_r + 1'b1;
      end
      land_r <= land_nxt;
      if (stream_busy) begin
        hold_valid_r <= hold_valid_r && !o_ram_read;
      end else if (o_ram_read) begin
        hold_valid_r <= !hit_read && next_fetch;
      end else begin
        hold_valid_r <= hold_valid_r && !direct && i_owns[hold_tag_r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stream_busy && o_ram_read) begin
      hold_tag_r <= idle_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_take) begin
      stream_tag_r  <= grant_tag;
      stream_info_r <= i_block[grant_tag];
    end
  end

  // a landing beat goes out straight from the RAM when the queue is empty
  assign out_push = land_r && (out_valid || !i_wd_ready);

  bic_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (i_ram_rdata),
      .o_valid(out_valid),
      .i_ready(i_wd_ready),
      .o_data (out_head),
      .o_count(out_count)
  );

  assign o_wd_valid   = out_valid || land_r || early_offer;
  assign o_wd_data    = out_valid ? out_head.data : ram_beat.data;
  assign o_wd_strb    = out_valid ? out_head.strb : ram_beat.strb;

  assign o_done_valid = stream_done;
  assign o_done_tag   = stream_tag;
  assign o_done_base  = stream_info.base;
  assign o_done_class = stream_info.size_class;
  assign o_busy       = stream_valid_r || queued_valid || land_r || out_valid;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wgrant_valid |-> grant_ready)
  else $error("bic_host_axi_stream: grant queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready)
  else $error("bic_host_axi_stream: data queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(grant_count) <= WRITE_TAGS)
  else $error("bic_host_axi_stream: grant count beyond depth");
`endif

endmodule

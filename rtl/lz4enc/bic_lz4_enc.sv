module bic_lz4_enc
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // page jobs
    input  logic                            i_job_valid,
    output logic                            o_job_ready,
    input  enc_job_t                        i_job,
    input  mem_class_e                      i_cls,
    // frame reads through the memory port
    output logic                            o_rd_req_valid,
    output mem_req_t                        o_rd_req,
    input  logic                            i_rd_req_ready,
    input  logic                            i_rd_valid,
    input  mem_rd_info_t                    i_rd_info,
    input  logic         [      DATA_W-1:0] i_rd_data,
    // page results
    output logic                            o_done_valid,
    output enc_done_t                       o_done,
    // staged lines
    input  logic                            i_stage_read,
    input  logic         [STAGE_SLOT_W-1:0] i_stage_read_slot,
    input  logic         [STAGE_LINE_W-1:0] i_stage_read_line,
    output logic         [      DATA_W-1:0] o_stage_data,
    input  logic                            i_stage_release,
    input  logic         [STAGE_SLOT_W-1:0] i_stage_release_slot,
    // reports
    output logic                            o_err_valid,
    output err_rec_t                        o_err,
    output logic         [       STATS-1:0] o_stat,
    output logic                            o_idle
);

  // Each read port is a copy of the block buffer. The stream shares one with the last
  // probe and the continuation one with the first probe, because a lost probe costs only
  // compression. The literal reads keep their own, because every output cycle needs one.
  localparam int PORT_SCAN = 0;
  localparam int PORT_MATCH = 1;
  localparam int PORT_LIT = 2;
  localparam int BUF_PORTS = 3;

  logic                                          advance;
  logic                                          buf_we;
  logic       [  BUF_LINE_W-1:0]                 buf_wline;
  logic       [      DATA_W-1:0]                 buf_wdata;
  logic       [   BUF_PORTS-1:0]                 buf_re;
  logic       [   BUF_PORTS-1:0][BUF_HALF_W-1:0] buf_rhalf;
  logic       [   BUF_PORTS-1:0][    DATA_W-1:0] buf_rdata;
  logic       [   BUF_SLOTS-1:0]                 full;
  enc_block_t [   BUF_SLOTS-1:0]                 block;
  logic       [   BUF_SLOTS-1:0]                 release_slot;
  logic                                          fetch_idle;
  enc_word_t                                     word;
  logic                                          hash_busy;
  logic                                          probe_re;
  logic       [  BUF_HALF_W-1:0]                 probe_half;
  logic       [             1:0]                 push;
  enc_seq_t   [    SEQ_PUSH-1:0]                 seq;
  logic                                          match_busy;
  logic       [             1:0]                 seq_avail;
  enc_seq_t   [    SEQ_PUSH-1:0]                 seq_head;
  logic       [             1:0]                 seq_pop;
  logic                                          event_valid;
  enc_event_e                                    event_kind;
  logic       [ CHUNK_BYTES-1:0][           7:0] chunk;
  logic       [ CHUNK_CNT_W-1:0]                 count;
  logic       [STAGE_SLOT_W-1:0]                 event_slot;
  logic                                          page_begin;
  enc_done_t                                     result;
  logic                                          emit_busy;

  bic_lz4_enc_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (i_job_valid),
      .o_job_ready   (o_job_ready),
      .i_job         (i_job),
      .i_cls         (i_cls),
      .o_rd_req_valid(o_rd_req_valid),
      .o_rd_req      (o_rd_req),
      .i_rd_req_ready(i_rd_req_ready),
      .i_rd_valid    (i_rd_valid),
      .i_rd_info     (i_rd_info),
      .i_rd_data     (i_rd_data),
      .o_buf_we      (buf_we),
      .o_buf_line    (buf_wline),
      .o_buf_data    (buf_wdata),
      .o_full        (full),
      .o_block       (block),
      .i_release     (release_slot),
      .o_err_valid   (o_err_valid),
      .o_err         (o_err),
      .o_idle        (fetch_idle)
  );

  bic_lz4_enc_buf #(
      .PORTS(BUF_PORTS)
  ) u_buf (
      .i_clk  (i_clk),
      .i_we   (buf_we),
      .i_wline(buf_wline),
      .i_wdata(buf_wdata),
      .i_re   (buf_re),
      .i_rhalf(buf_rhalf),
      .o_rdata(buf_rdata)
  );

  bic_lz4_enc_hash u_hash (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (advance),
      .i_full      (full),
      .o_scan_re   (buf_re[PORT_SCAN]),
      .o_scan_half (buf_rhalf[PORT_SCAN]),
      .i_scan_data (buf_rdata[PORT_SCAN]),
      .o_probe_re  (probe_re),
      .o_probe_half(probe_half),
      .o_word      (word),
      .o_busy      (hash_busy)
  );

  bic_lz4_enc_match u_match (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (advance),
      .i_word      (word),
      .i_probe_re  (probe_re),
      .i_probe_half(probe_half),
      .o_read_re   (buf_re[PORT_MATCH]),
      .o_read_half (buf_rhalf[PORT_MATCH]),
      .i_read_data (buf_rdata[PORT_MATCH]),
      .i_scan_data (buf_rdata[PORT_SCAN]),
      .o_push      (push),
      .o_seq       (seq),
      .o_busy      (match_busy)
  );

  // the whole scan pipeline stalls together when the sequence queue cannot take a full push
  bic_lz4_enc_seqq u_seqq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_seq  (seq),
      .o_room (advance),
      .o_avail(seq_avail),
      .o_seq  (seq_head),
      .i_pop  (seq_pop)
  );

  bic_lz4_enc_emit u_emit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_seq_avail    (seq_avail),
      .i_seq          (seq_head),
      .o_seq_pop      (seq_pop),
      .i_block        (block),
      .o_release      (release_slot),
      .o_lit_re       (buf_re[PORT_LIT]),
      .o_lit_half     (buf_rhalf[PORT_LIT]),
      .i_lit_data     (buf_rdata[PORT_LIT]),
      .i_stage_release(i_stage_release),
      .i_stage_slot   (i_stage_release_slot),
      .o_event_valid  (event_valid),
      .o_event        (event_kind),
      .o_chunk        (chunk),
      .o_count        (count),
      .o_slot         (event_slot),
      .o_page_begin   (page_begin),
      .o_result       (result),
      .o_busy         (emit_busy)
  );

  bic_lz4_enc_stage u_stage (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event_valid(event_valid),
      .i_event      (event_kind),
      .i_chunk      (chunk),
      .i_count      (count),
      .i_slot       (event_slot),
      .i_page_begin (page_begin),
      .i_result     (result),
      .o_done_valid (o_done_valid),
      .o_done       (o_done),
      .i_read_valid (i_stage_read),
      .i_read_slot  (i_stage_read_slot),
      .i_read_line  (i_stage_read_line),
      .o_read_data  (o_stage_data)
  );

  always_comb begin
    o_stat = '0;
    o_stat[STAT_ENC_IN] = buf_we;
    o_stat[STAT_ENC_OUT] = i_stage_read;
  end

  assign o_idle = fetch_idle && !hash_busy && !match_busy && (seq_avail == '0) && !emit_busy;

`ifndef SYNTHESIS
  logic [STAGE_SLOTS-1:0] reported_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r <= '0;
    end else begin
      if (i_stage_release) begin
        reported_r[i_stage_release_slot] <= 1'b0;
      end
      if (o_done_valid) begin
        reported_r[o_done.slot] <= 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_read |-> reported_r[i_stage_read_slot])
  else $error("bic_lz4_enc: read of a staging slot that holds no reported page");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_release |-> reported_r[i_stage_release_slot])
  else $error("bic_lz4_enc: release of a staging slot that holds no reported page");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !reported_r[o_done.slot])
  else $error("bic_lz4_enc: page reported into a slot not yet released");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid |-> o_rd_req.addr[9:0] == '0)
  else $error("bic_lz4_enc: block request not 1 KB aligned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid && o_job_ready |-> i_job.frame[PAGE_OFS_W-1:0] == '0)
  else $error("bic_lz4_enc: frame address not 4 KB aligned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> o_done.len[0] != '0 && o_done.len[1] != '0 && o_done.len[2] != '0 && o_done.len[3] != '0)
  else $error("bic_lz4_enc: page result with an empty block");
`endif

endmodule

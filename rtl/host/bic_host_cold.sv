module bic_host_cold
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_host_pkg::*;
#(
    parameter int LINE_CREDITS = 32,
    parameter int REQUESTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // cold read decided in stage 3
    input logic                                        i_req_valid,
    input logic [         RTAG_W-1:0]                  i_req_tag,
    input logic [         LINE_W-1:0]                  i_req_line_lo,
    input logic [         LINE_W-1:0]                  i_req_line_hi,
    input logic [          PTR_W-1:0]                  i_req_loc,
    input logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] i_req_len,

    // decoder host class
    output logic      o_job_valid,
    output dec_job_t  o_job,
    input  logic      i_job_ready,
    input  logic      i_line_valid,
    input  dec_line_t i_line,
    input  logic      i_done_valid,
    input  dec_done_t i_done,
    output logic      o_credit,

    // read buffer block of the request about to start
    output logic              o_space_valid,
    output logic [RTAG_W-1:0] o_space_tag,
    input  logic              i_space_ready,

    // read buffer writes in cycles without a host memory beat
    input  logic                      i_port_busy,
    output logic                      o_beat_valid,
    output mem_rd_info_t              o_beat_info,
    output logic         [DATA_W-1:0] o_beat_data,

    // request complete, all lines in the read buffer
    output logic                    o_done_valid,
    output logic       [RTAG_W-1:0] o_done_tag,
    output logic                    o_done_err,
    output err_cause_e              o_done_cause,

    output logic o_idle
);

  localparam int BLOCK_W = $clog2(BLOCKS_PER_PAGE);
  localparam int BYTE_OFS_W = BLOCK_LEN_W + BLOCK_W;
  localparam int QUEUE_DEPTH = LINE_CREDITS + REQUESTS;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int OPEN_W = $clog2(REQUESTS + 1);
  localparam int OWED_W = $clog2(LINE_CREDITS + 1);
  localparam logic [QUEUE_W-1:0] QUEUE_LAST = QUEUE_W'(QUEUE_DEPTH - 1);

  typedef struct packed {
    logic [PTR_W-1:0]                            loc;
    logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] len;
    logic [LINE_W-1:0]                           line_lo;
    logic [LINE_W-1:0]                           line_hi;
  } record_t;

  typedef struct packed {
    logic [RTAG_W-1:0] tag;
    logic [LINE_W-1:0] line_lo;
    logic [LINE_W-1:0] line_hi;
  } range_t;

  // a queue entry is a line, or the end marker of a request
  typedef struct packed {
    logic              marker;
    logic              err;
    err_cause_e        cause;
    logic [RTAG_W-1:0] tag;
    logic [LINE_W-1:0] beat;
    logic [DATA_W-1:0] data;
  } entry_t;

  // requests from stage 3
  logic tag_valid;
  logic [RTAG_W-1:0] tag_head;
  logic tag_ready;
  logic tag_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue holds every read tag, so its fill is not needed
  logic [$clog2(READ_TAGS+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  record_t record_in;
  record_t record;

  always_comb begin
    record_in.loc = i_req_loc;
    record_in.len = i_req_len;
    record_in.line_lo = i_req_line_lo;
    record_in.line_hi = i_req_line_hi;
  end

  // the read enable follows the host's read address handshake in the same cycle, so only the
  // write side is captured
  bic_ram_1r1w #(
      .WIDTH       ($bits(record_t)),
      .DEPTH       (READ_TAGS),
      .FALL_CAPTURE(RAM_CAPTURE_WRITE)
  ) u_records (
      .i_clk  (i_clk),
      .i_re   (tag_pop),
      .i_raddr(tag_head),
      .o_rdata(record),
      .i_we   (i_req_valid),
      .i_waddr(i_req_tag),
      .i_wdata(record_in),
      .i_wmask('1)
  );

  bic_fifo #(
      .WIDTH(RTAG_W),
      .DEPTH(READ_TAGS)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .o_ready(tag_ready),
      .i_data (i_req_tag),
      .o_valid(tag_valid),
      .i_ready(tag_pop),
      .o_data (tag_head),
      .o_count(tag_count)
  );

  // job sequencer: record read, block offsets, one job per block
  logic [OPEN_W-1:0] open_r;
  logic fetch_valid_r;
  logic [RTAG_W-1:0] fetch_tag_r;
  logic fetch_take;
  logic cur_valid_r;
  logic [RTAG_W-1:0] cur_tag_r;
  logic [PTR_W-1:0] cur_loc_r;
  logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] cur_len_r;
  logic [BLOCKS_PER_PAGE-1:0][BYTE_OFS_W-1:0] cur_offset_r;
  logic [BLOCK_W-1:0] cur_block_r;
  logic [BLOCK_W-1:0] cur_block_hi_r;
  logic cur_last;
  logic job_load;
  logic job_valid_r;
  dec_job_t job_r;
  logic marker_pop;
  logic range_ready;

  assign job_load = cur_valid_r && (!job_valid_r || i_job_ready);
  assign cur_last = cur_block_r == cur_block_hi_r;
  assign fetch_take = fetch_valid_r && i_space_ready && (!cur_valid_r || (job_load && cur_last));
  assign tag_pop = tag_valid && (!fetch_valid_r || fetch_take) && (open_r < OPEN_W'(REQUESTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      fetch_valid_r <= 1'b0;
      cur_valid_r   <= 1'b0;
      job_valid_r   <= 1'b0;
    end else begin
      open_r <= open_r + OPEN_W'(tag_pop) - OPEN_W'(marker_pop);
      if (tag_pop || fetch_take) begin
        fetch_valid_r <= tag_pop;
      end
      if (fetch_take) begin
        cur_valid_r <= 1'b1;
      end else if (job_load && cur_last) begin
        cur_valid_r <= 1'b0;
      end
      if (job_load) begin
        job_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        job_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_pop) begin
      fetch_tag_r <= tag_head;
    end
    if (fetch_take) begin
      cur_tag_r <= fetch_tag_r;
      cur_loc_r <= record.loc;
      cur_len_r <= record.len;
      cur_offset_r[0] <= '0;
      cur_offset_r[1] <= BYTE_OFS_W'(record.len[0]);
      cur_offset_r[2] <= BYTE_OFS_W'(record.len[0]) + BYTE_OFS_W'(record.len[1]);
      cur_offset_r[3]   <= BYTE_OFS_W'(record.len[0]) + BYTE_OFS_W'(record.len[1]) +
          BYTE_OFS_W'(record.len[2]);
      cur_block_r <= record.line_lo[LINE_W-1-:BLOCK_W];
      cur_block_hi_r <= record.line_hi[LINE_W-1-:BLOCK_W];
    end else if (job_load) begin
      cur_block_r <= cur_block_r + 1'b1;
    end
    if (job_load) begin
      job_r.addr   <= ptr_addr(cur_loc_r) + MEM_ADDR_W'(cur_offset_r[cur_block_r]);
      job_r.len    <= cur_len_r[cur_block_r];
      job_r.raw    <= cur_len_r[cur_block_r] == BLOCK_LEN_W'(BLOCK_BYTES);
      job_r.urgent <= 1'b0;
      job_r.tag    <= {cur_block_r, cur_tag_r};
    end
  end

  assign o_space_valid = fetch_valid_r;
  assign o_space_tag = fetch_tag_r;

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;

  // ranges of the requests in the decoder, in job order
  range_t range_in;
  logic range_valid;
  range_t range;
  logic range_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the open count bounds the fill
  logic [OPEN_W-1:0] range_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    range_in.tag = fetch_tag_r;
    range_in.line_lo = record.line_lo;
    range_in.line_hi = record.line_hi;
  end

  bic_fifo #(
      .WIDTH($bits(range_t)),
      .DEPTH(REQUESTS)
  ) u_ranges (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fetch_take),
      .o_ready(range_ready),
      .i_data (range_in),
      .o_valid(range_valid),
      .i_ready(range_pop),
      .o_data (range),
      .o_count(range_count)
  );

  // line and completion intake
  // Host jobs complete in the order they were issued, so every line and completion of the
  // host class belongs to the request at the head of the range queue.
  logic host_line;
  logic host_done;
  logic [LINE_W-1:0] page_line;
  logic in_range;
  logic drop;
  logic done_last;
  logic fail_r;
  err_cause_e fail_cause_r;
  err_cause_e done_cause;
  logic push;
  entry_t push_entry;

  assign host_line = i_line_valid && i_line.cls == DEC_HOST;
  assign host_done = i_done_valid && i_done.cls == DEC_HOST;
  assign page_line = {i_line.tag[DEC_TAG_W-1-:BLOCK_W], i_line.line};
  assign in_range = page_line >= range.line_lo && page_line <= range.line_hi;
  assign drop = host_line && !in_range;
  assign done_last = i_done.tag[DEC_TAG_W-1-:BLOCK_W] == range.line_hi[LINE_W-1-:BLOCK_W];
  assign done_cause = (i_done.code == DEC_MEM) ? ERR_HOST_MEM : ERR_STREAM;
  assign range_pop = host_done && done_last;
  assign push = (host_line && in_range) || range_pop;

  always_comb begin
    push_entry.marker = !host_line;
    push_entry.err = fail_r || (host_done && !i_done.ok);
    push_entry.cause = fail_r ? fail_cause_r : done_cause;
    push_entry.tag = range.tag;
    push_entry.beat = host_line ? page_line - range.line_lo : '0;
    push_entry.data = i_line.data;
  end

  // the first failed job of a request gives its cause
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r <= 1'b0;
    end else if (host_done) begin
      fail_r <= !done_last && (fail_r || !i_done.ok);
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_done && !fail_r) begin
      fail_cause_r <= done_cause;
    end
  end

  // line queue, read a cycle ahead so its head is ready for a free write cycle
  logic [QUEUE_W-1:0] write_ptr_r;
  logic [QUEUE_W-1:0] read_ptr_r;
  logic [QUEUE_W-1:0] read_next;
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic head_valid_r;
  logic pop;
  logic queue_re;
  entry_t head;

  assign pop = head_valid_r && !i_port_busy;
  assign read_next = (read_ptr_r == QUEUE_LAST) ? '0 : read_ptr_r + 1'b1;
  assign queue_re = pop ? (queue_count_r > QUEUE_COUNT_W'(1)) :
      (!head_valid_r && queue_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r   <= '0;
      read_ptr_r    <= '0;
      queue_count_r <= '0;
      head_valid_r  <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_r <= (write_ptr_r == QUEUE_LAST) ? '0 : write_ptr_r + 1'b1;
      end
      if (pop) begin
        read_ptr_r <= read_next;
      end
      queue_count_r <= queue_count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
      head_valid_r  <= queue_re || (head_valid_r && !pop);
    end
  end

  bic_ram_1r1w #(
      .WIDTH       ($bits(entry_t)),
      .DEPTH       (QUEUE_DEPTH),
      .FALL_CAPTURE(RAM_CAPTURE_ALL)
  ) u_queue (
      .i_clk  (i_clk),
      .i_re   (queue_re),
      .i_raddr(pop ? read_next : read_ptr_r),
      .o_rdata(head),
      .i_we   (push),
      .i_waddr(write_ptr_r),
      .i_wdata(push_entry),
      .i_wmask('1)
  );

  assign marker_pop = pop && head.marker;

  always_comb begin
    o_beat_info                   = '0;
    o_beat_info.src               = SRC_W'(RD_SRC_HOST);
    o_beat_info.ctx               = CTX_W'(head.tag);
    o_beat_info.ctx[COLD_CTX_BIT] = 1'b1;
    o_beat_info.beat              = AXI_LEN_W'(head.beat);
    o_beat_info.last              = head.marker;
    o_beat_info.err               = head.marker && head.err;
  end

  assign o_beat_valid = pop;
  assign o_beat_data  = head.data;

  assign o_done_valid = marker_pop;
  assign o_done_tag   = head.tag;
  assign o_done_err   = head.err;
  assign o_done_cause = head.cause;

  // line credits, one returned per cycle
  logic [OWED_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(drop) + OWED_W'(pop && !head.marker) - OWED_W'(o_credit);
    end
  end

  assign o_credit = owed_r != '0;

  assign o_idle   = open_r == '0 && !tag_valid && owed_r == '0;

`ifndef SYNTHESIS
  logic [QUEUE_COUNT_W-1:0] lines_queued_r;
  logic [QUEUE_COUNT_W-1:0] markers_queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_queued_r   <= '0;
      markers_queued_r <= '0;
    end else begin
      lines_queued_r <= lines_queued_r + QUEUE_COUNT_W'(push && host_line) -
          QUEUE_COUNT_W'(pop && !head.marker);
      markers_queued_r <= markers_queued_r + QUEUE_COUNT_W'(range_pop) - QUEUE_COUNT_W'(marker_pop);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> tag_ready)
  else $error("bic_host_cold: request queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_take |-> range_ready)
  else $error("bic_host_cold: range queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> range_valid)
  else $error("bic_host_cold: decoder output without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (host_line || host_done) && range_valid |->
      (host_line ? i_line.tag[RTAG_W-1:0] : i_done.tag[RTAG_W-1:0]) == range.tag)
  else $error("bic_host_cold: decoder output out of job order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(host_line && host_done))
  else $error("bic_host_cold: line and completion of the host class in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r < QUEUE_COUNT_W'(QUEUE_DEPTH) || !push || pop)
  else $error("bic_host_cold: line queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lines_queued_r + QUEUE_COUNT_W'(owed_r) <= QUEUE_COUNT_W'(LINE_CREDITS))
  else $error("bic_host_cold: more lines than credits");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      markers_queued_r <= QUEUE_COUNT_W'(open_r))
  else $error("bic_host_cold: end markers beyond the open requests");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid && !i_job_ready |=>
      o_job_valid && $stable(
      o_job
  ))
  else $error("bic_host_cold: job changed before its handshake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid |-> o_job.len != '0 && o_job.len <= BLOCK_LEN_W'(BLOCK_BYTES))
  else $error("bic_host_cold: job length outside a block");
`endif

endmodule

module bic_lz4_enc_emit
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // the two oldest sequences
    input  logic       [             1:0]      i_seq_avail,
    input  enc_seq_t   [    SEQ_PUSH-1:0]      i_seq,
    output logic       [             1:0]      o_seq_pop,
    // blocks in the buffer
    input  enc_block_t [   BUF_SLOTS-1:0]      i_block,
    output logic       [   BUF_SLOTS-1:0]      o_release,
    // literal window read
    output logic                               o_lit_re,
    output logic       [  BUF_HALF_W-1:0]      o_lit_half,
    input  logic       [      DATA_W-1:0]      i_lit_data,
    // staging slots
    input  logic                               i_stage_release,
    input  logic       [STAGE_SLOT_W-1:0]      i_stage_slot,
    // events toward the staging buffer
    output logic                               o_event_valid,
    output enc_event_e                         o_event,
    output logic       [ CHUNK_BYTES-1:0][7:0] o_chunk,
    output logic       [ CHUNK_CNT_W-1:0]      o_count,
    output logic       [STAGE_SLOT_W-1:0]      o_slot,
    output logic                               o_page_begin,
    output enc_done_t                          o_result,
    output logic                               o_busy
);

  localparam int LEN_W = POS_W + 1;
  localparam int SEQ_LEN_W = POS_W + 2;
  localparam int INDEX_W = $clog2(LINE_BYTES);
  localparam logic [SEQ_LEN_W-1:0] RAW_LIMIT = SEQ_LEN_W'(BLOCK_BYTES);
  localparam int RAW_CHUNKS = BLOCK_BYTES / CHUNK_BYTES;
  localparam int RAW_IDX_W = $clog2(RAW_CHUNKS);
  localparam logic [BLOCK_IDX_W-1:0] LAST_BLOCK = BLOCK_IDX_W'(BLOCKS_PER_PAGE - 1);
  localparam logic [STAGE_PTR_W-1:0] STAGE_LIMIT = STAGE_PTR_W'(STAGE_BYTES);

  // Two records share one output cycle when neither has extension bytes and both fit in a
  // chunk. The literals of both then lie in the 64-byte window read for the first, and a
  // chunk byte of the second reads the window at its own index plus the first match length
  // less 3.
  localparam logic [SEQ_LEN_W-1:0] PAIR_LIT_MAX = SEQ_LEN_W'(CHUNK_BYTES - 6);
  localparam logic [LEN_W-1:0] PAIR_MATCH_MAX = LEN_W'(KEY_BYTES + 14);
  localparam logic [LEN_W-1:0] PAIR_GAP = LEN_W'(3);

  typedef enum logic [2:0] {
    MODE_IDLE   = 3'd0,
    MODE_LZ4    = 3'd1,
    MODE_REWIND = 3'd2,
    MODE_RAW    = 3'd3,
    MODE_PAGE   = 3'd4
  } mode_e;

  // bytes of one record: token, length extensions, literals, offset and match extensions
  typedef struct packed {
    logic [LEN_W-1:0]           lit;
    logic [HEAD_BYTES-1:0][7:0] head;
    logic [2:0]                 head_len;
    logic [TAIL_BYTES-1:0][7:0] tail;
    logic [SEQ_LEN_W-1:0]       total;
  } form_t;

  // one or two records emitted together, where gap places the literals of the second
  // record in the first one's window
  typedef struct packed {
    form_t                first;
    form_t                second;
    logic [POS_W-1:0]     read_base;
    logic [INDEX_W-1:0]   gap;
    logic                 pair;
    logic                 last;
    logic [SEQ_LEN_W-1:0] total;
  } job_t;

  typedef struct packed {
    form_t              first;
    form_t              second;
    logic [INDEX_W-1:0] gap;
    logic               pair;
    logic               last;
  } cur_t;

  typedef struct packed {
    logic       lit;
    logic [7:0] value;
  } out_byte_t;

  // one output cycle before the literal window is in
  typedef struct packed {
    logic                                valid;
    enc_event_e                          kind;
    logic                                page_begin;
    logic [CHUNK_BYTES-1:0]              lit;
    logic [CHUNK_BYTES-1:0][INDEX_W-1:0] index;
    logic [CHUNK_BYTES-1:0][7:0]         value;
    logic [CHUNK_CNT_W-1:0]              count;
  } plan_t;

  function automatic form_t shape(input logic [LEN_W-1:0] lit, input logic [LEN_W-1:0] match_len,
                                  input logic [POS_W-1:0] offset, input logic match);
    form_t form;
    logic [LEN_W-1:0] match_field;
    logic [2:0] lit_ext;
    logic [2:0] match_ext;
    match_field = match_len - LEN_W'(KEY_BYTES);
    lit_ext = ext_count(lit);
    match_ext = match ? ext_count(match_field) : 3'd0;
    form.lit = lit;
    form.head = '0;
    form.head[0][7:4] = (lit >= LEN_W'(15)) ? 4'hf : lit[3:0];
    if (match) begin
      form.head[0][3:0] = (match_field >= LEN_W'(15)) ? 4'hf : match_field[3:0];
    end
    for (int b = 1; b < HEAD_BYTES; b++) begin
      if (3'(b) < lit_ext) form.head[b] = 8'hff;
      else if (3'(b) == lit_ext) form.head[b] = ext_last(lit);
    end
    form.head_len = 3'd1 + lit_ext;
    form.tail = '0;
    form.tail[0] = offset[7:0];
    form.tail[1] = 8'(offset[POS_W-1:8]);
    for (int b = 2; b < TAIL_BYTES; b++) begin
      if (3'(b - 1) < match_ext) form.tail[b] = 8'hff;
      else if (3'(b - 1) == match_ext) form.tail[b] = ext_last(match_field);
    end
    form.total = SEQ_LEN_W'(form.head_len) + SEQ_LEN_W'(lit) +
        (match ? SEQ_LEN_W'(3'd2 + match_ext) : '0);
    return form;
  endfunction

  // byte of a record at an output index, a literal when it comes from the window
  function automatic out_byte_t record_byte(input logic [HEAD_BYTES-1:0][7:0] head,
                                            input logic [2:0] head_len, input logic [LEN_W-1:0] lit,
                                            input logic [TAIL_BYTES-1:0][7:0] tail,
                                            input logic [SEQ_LEN_W-1:0] index);
    out_byte_t result;
    logic [SEQ_LEN_W-1:0] tail_index;
    tail_index = index - SEQ_LEN_W'(head_len) - SEQ_LEN_W'(lit);
    result.lit = 1'b0;
    if (index < SEQ_LEN_W'(head_len)) begin
      result.value = head[index[2:0]];
    end else if (index < SEQ_LEN_W'(head_len) + SEQ_LEN_W'(lit)) begin
      result.lit   = 1'b1;
      result.value = 8'h00;
    end else begin
      result.value = (tail_index < SEQ_LEN_W'(TAIL_BYTES)) ? tail[tail_index[2:0]] : 8'h00;
    end
    return result;
  endfunction

  mode_e                                             mode_r;
  logic                                              slot_r;
  logic                                              job_valid_r;
  job_t                                              job_r;
  logic                                              cur_valid_r;
  cur_t                                              cur_r;
  logic       [      SEQ_LEN_W-1:0]                  done_r;
  logic       [      SEQ_LEN_W-1:0]                  remain_r;
  logic       [          POS_W-1:0]                  base_r;
  logic       [      SEQ_LEN_W-1:0]                  block_len_r;
  logic       [      RAW_IDX_W-1:0]                  raw_index_r;
  logic                                              raw_copied_r;
  logic       [    STAGE_SLOTS-1:0]                  stage_busy_r;
  logic       [   STAGE_SLOT_W-1:0]                  stage_slot_r;
  logic       [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] page_len_r;
  logic                                              page_zero_r;
  logic                                              page_err_r;
  logic       [    STAGE_PTR_W-1:0]                  page_total_r;
  plan_t                                             plan_r;

  enc_block_t                                        block;
  logic                                              stage_free;
  logic       [   STAGE_SLOT_W-1:0]                  free_slot;
  logic                                              start_block;
  logic                                              emitting;
  logic                                              finishing;
  logic                                              load;
  logic                                              job_fill;
  logic                                              pairable;
  logic       [       SEQ_PUSH-1:0][      LEN_W-1:0] lit_len;
  logic       [       SEQ_PUSH-1:0][      LEN_W-1:0] match_len;
  form_t      [       SEQ_PUSH-1:0]                  form;
  job_t                                              job_new;
  logic                                              go_raw;
  logic                                              block_done;
  logic       [      SEQ_LEN_W-1:0]                  block_len;
  logic       [          POS_W-1:0]                  base;
  logic                                              raw_chunk;
  plan_t                                             plan;
  out_byte_t  [    CHUNK_BYTES-1:0]                  first_byte;
  out_byte_t  [    CHUNK_BYTES-1:0]                  second_byte;
  logic       [    CHUNK_BYTES-1:0]                  in_second;
  logic       [    STAGE_PTR_W-1:0]                  page_total;

  assign block = i_block[slot_r];

  // staging slot for the next page
  always_comb begin
    stage_free = 1'b0;
    free_slot  = '0;
    for (int s = STAGE_SLOTS - 1; s >= 0; s--) begin
      if (!stage_busy_r[s]) begin
        stage_free = 1'b1;
        free_slot  = STAGE_SLOT_W'(s);
      end
    end
  end

  // next job, taken from the one or two oldest sequences
  always_comb begin
    for (int k = 0; k < SEQ_PUSH; k++) begin
      lit_len[k]   = i_seq[k].match_start - i_seq[k].lit_start;
      match_len[k] = i_seq[k].match_end - i_seq[k].match_start;
      form[k]      = shape(lit_len[k], match_len[k], i_seq[k].offset, i_seq[k].match);
    end
    pairable = (i_seq_avail == 2'd2) && i_seq[0].match && !i_seq[0].last &&
        (SEQ_LEN_W'(lit_len[0]) + SEQ_LEN_W'(lit_len[1]) <= PAIR_LIT_MAX) &&
        (match_len[0] <= PAIR_MATCH_MAX) && (!i_seq[1].match || (match_len[1] <= PAIR_MATCH_MAX));
    job_new.first = form[0];
    job_new.second = form[1];
    job_new.read_base = POS_W'(i_seq[0].lit_start) - POS_W'(form[0].head_len);
    job_new.gap = INDEX_W'(match_len[0] - PAIR_GAP);
    job_new.pair = pairable;
    job_new.last = pairable ? i_seq[1].last : i_seq[0].last;
    job_new.total = form[0].total + (pairable ? form[1].total : '0);
  end

  assign job_fill  = (!job_valid_r || load) && (i_seq_avail != 2'd0);
  assign o_seq_pop = !job_fill ? 2'd0 : pairable ? 2'd2 : 2'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (job_fill) begin
      job_valid_r <= 1'b1;
    end else if (load) begin
      job_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_fill) begin
      job_r <= job_new;
    end
  end

  assign start_block = (mode_r == MODE_IDLE) && job_valid_r && (block.index != '0 || stage_free);

  // current job: one output cycle per 16 bytes of token, literals, offset and length
  assign emitting = (mode_r == MODE_LZ4) && cur_valid_r;
  assign finishing = emitting && (remain_r <= SEQ_LEN_W'(CHUNK_BYTES));
  assign load = (mode_r == MODE_LZ4) && (!cur_valid_r || (finishing && !cur_r.last)) && job_valid_r;

  // A block whose compressed form reaches 1,024 bytes is stored raw. This can only happen
  // at its last record, because every match of four or more bytes pays for its token and
  // offset and the literal extensions of a block add at most four bytes.
  assign go_raw = load && (block_len_r + job_r.total >= RAW_LIMIT);
  assign raw_chunk = (mode_r == MODE_RAW) && !raw_copied_r;

  always_comb begin
    block_done = 1'b0;
    block_len  = block_len_r;
    if (finishing && cur_r.last) begin
      block_done = 1'b1;
    end
    if (mode_r == MODE_RAW && (raw_copied_r || raw_index_r == '1)) begin
      block_done = 1'b1;
      block_len  = RAW_LIMIT;
    end
  end

  assign page_total = page_total_r + STAGE_PTR_W'(block_len);

  // literal window read
  assign base = raw_chunk ? {raw_index_r, 4'b0000} : base_r;
  assign o_lit_re = emitting || raw_chunk;
  assign o_lit_half = {slot_r, base[POS_W-1:HALF_OFS_W]};

  // bytes of the current chunk, from the first record or from the paired second one
  always_comb begin
    for (int q = 0; q < CHUNK_BYTES; q++) begin
      first_byte[q] = record_byte(
        cur_r.first.head,
        cur_r.first.head_len,
        cur_r.first.lit,
        cur_r.first.tail,
        done_r + SEQ_LEN_W'(q)
      );
      second_byte[q] = record_byte(
        cur_r.second.head,
        cur_r.second.head_len,
        cur_r.second.lit,
        cur_r.second.tail,
        SEQ_LEN_W'(q) - cur_r.first.total
      );
      in_second[q] = cur_r.pair && (SEQ_LEN_W'(q) >= cur_r.first.total);
    end
  end

  always_comb begin
    plan = '0;
    if (start_block) begin
      plan.valid = 1'b1;
      plan.kind = EV_BLOCK;
      plan.page_begin = (block.index == '0);
    end else if (mode_r == MODE_REWIND) begin
      plan.valid = 1'b1;
      plan.kind  = EV_REWIND;
    end else if (mode_r == MODE_PAGE) begin
      plan.valid = 1'b1;
      plan.kind  = EV_PAGE;
    end else if (raw_chunk) begin
      plan.valid = 1'b1;
      plan.kind  = EV_CHUNK;
      plan.lit   = '1;
      plan.count = CHUNK_CNT_W'(CHUNK_BYTES);
      for (int q = 0; q < CHUNK_BYTES; q++) begin
        plan.index[q] = INDEX_W'(base[HALF_OFS_W-1:0]) + INDEX_W'(q);
      end
    end else if (emitting) begin
      plan.valid = 1'b1;
      plan.kind  = EV_CHUNK;
      plan.count = finishing ? CHUNK_CNT_W'(remain_r) : CHUNK_CNT_W'(CHUNK_BYTES);
      for (int q = 0; q < CHUNK_BYTES; q++) begin
        plan.lit[q] = in_second[q] ? second_byte[q].lit : first_byte[q].lit;
        plan.value[q] = in_second[q] ? second_byte[q].value : first_byte[q].value;
        plan.index[q] = INDEX_W'(base[HALF_OFS_W-1:0]) + INDEX_W'(q) +
            (in_second[q] ? cur_r.gap : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r.valid <= 1'b0;
    end else begin
      plan_r <= plan;
    end
  end

  // job registers
  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_r    <= '{job_r.first, job_r.second, job_r.gap, job_r.pair, job_r.last};
      done_r   <= '0;
      remain_r <= job_r.total;
      base_r   <= job_r.read_base;
    end else if (emitting) begin
      done_r   <= done_r + SEQ_LEN_W'(CHUNK_BYTES);
      remain_r <= remain_r - SEQ_LEN_W'(CHUNK_BYTES);
      base_r   <= base_r + POS_W'(CHUNK_BYTES);
    end
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
      slot_r <= 1'b0;
      cur_valid_r <= 1'b0;
      raw_copied_r <= 1'b0;
      raw_index_r <= '0;
      stage_busy_r <= '0;
      stage_slot_r <= '0;
      block_len_r <= '0;
    end else begin
      if (i_stage_release) begin
        stage_busy_r[i_stage_slot] <= 1'b0;
      end
      case (mode_r)
        MODE_IDLE: begin
          if (start_block) begin
            mode_r <= MODE_LZ4;
            block_len_r <= '0;
            cur_valid_r <= 1'b0;
            if (block.index == '0) begin
              stage_busy_r[free_slot] <= 1'b1;
              stage_slot_r <= free_slot;
            end
          end
        end
        MODE_LZ4: begin
          if (go_raw) begin
            mode_r <= MODE_REWIND;
            cur_valid_r <= 1'b0;
            raw_copied_r <= 1'b0;
            raw_index_r <= '0;
          end else if (load) begin
            cur_valid_r <= 1'b1;
            block_len_r <= block_len_r + job_r.total;
          end else if (block_done) begin
            cur_valid_r <= 1'b0;
            mode_r <= (block.index == LAST_BLOCK) ? MODE_PAGE : MODE_IDLE;
            slot_r <= !slot_r;
          end else if (finishing) begin
            cur_valid_r <= 1'b0;
          end
        end
        MODE_REWIND: begin
          mode_r <= MODE_RAW;
        end
        MODE_RAW: begin
          if (raw_chunk) begin
            raw_index_r <= raw_index_r + 1'b1;
            if (raw_index_r == '1) begin
              raw_copied_r <= 1'b1;
            end
          end
          if (block_done) begin
            mode_r <= (block.index == LAST_BLOCK) ? MODE_PAGE : MODE_IDLE;
            slot_r <= !slot_r;
          end
        end
        MODE_PAGE: begin
          mode_r <= MODE_IDLE;
        end
        default: begin
          mode_r <= MODE_IDLE;
        end
      endcase
    end
  end

  // page result
  always_ff @(posedge i_clk) begin
    if (start_block && block.index == '0) begin
      page_zero_r  <= 1'b1;
      page_err_r   <= 1'b0;
      page_total_r <= '0;
    end else if (block_done) begin
      page_len_r[block.index] <= BLOCK_LEN_W'(block_len);
      page_zero_r <= page_zero_r && block.zero;
      page_err_r <= page_err_r || block.err;
      page_total_r <= page_total;
      o_result.tag <= block.tag;
    end
  end

  always_comb begin
    o_release = '0;
    if (block_done) begin
      o_release[slot_r] = 1'b1;
    end
  end

  // output assembly once the literal window is in
  always_comb begin
    logic [LINE_BYTES-1:0][7:0] lines;
    lines = i_lit_data;
    for (int q = 0; q < CHUNK_BYTES; q++) begin
      o_chunk[q] = plan_r.lit[q] ? lines[plan_r.index[q]] : plan_r.value[q];
    end
  end

  assign o_event_valid = plan_r.valid;
  assign o_event = plan_r.kind;
  assign o_count = plan_r.count;
  assign o_slot = stage_slot_r;
  assign o_page_begin = plan_r.page_begin;
  assign o_result.slot = stage_slot_r;
  assign o_result.len = page_len_r;
  assign o_result.zero = page_zero_r;
  assign o_result.err = page_err_r;
  assign o_result.over = (page_total_r > STAGE_LIMIT);
  assign o_busy = (mode_r != MODE_IDLE) || plan_r.valid;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_release |-> stage_busy_r[i_stage_slot])
  else $error("bic_lz4_enc_emit: release of a staging slot that is not in use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_raw |-> job_r.last)
  else $error("bic_lz4_enc_emit: raw decision before the last record of the block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && job_r.pair |-> job_r.total <= SEQ_LEN_W'(CHUNK_BYTES))
  else $error("bic_lz4_enc_emit: paired records overflow a chunk");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) emitting |-> remain_r != '0)
  else $error("bic_lz4_enc_emit: record overrun");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_done && block_len != RAW_LIMIT |-> block_len < RAW_LIMIT)
  else $error("bic_lz4_enc_emit: compressed block not shorter than raw");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_block |-> !$isunknown(block))
  else $error("bic_lz4_enc_emit: records for an unknown block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mode_r == MODE_IDLE) |-> !cur_valid_r || !emitting)
  else $error("bic_lz4_enc_emit: record left over between blocks");
`endif

endmodule

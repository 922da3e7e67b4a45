module bic_lz4_enc_emit
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // sequences
    input  logic                               i_seq_valid,
    input  enc_seq_t                           i_seq,
    output logic                               o_seq_pop,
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
  localparam logic [LEN_W-1:0] BLOCK_END = LEN_W'(BLOCK_BYTES);
  localparam logic [SEQ_LEN_W-1:0] RAW_LIMIT = SEQ_LEN_W'(BLOCK_BYTES);
  localparam int RAW_CHUNKS = BLOCK_BYTES / CHUNK_BYTES;
  localparam int RAW_IDX_W = $clog2(RAW_CHUNKS);
  localparam logic [BLOCK_IDX_W-1:0] LAST_BLOCK = BLOCK_IDX_W'(BLOCKS_PER_PAGE - 1);
  localparam logic [STAGE_PTR_W-1:0] STAGE_LIMIT = STAGE_PTR_W'(STAGE_BYTES);

  typedef enum logic [2:0] {
    MODE_IDLE   = 3'd0,
    MODE_LZ4    = 3'd1,
    MODE_REWIND = 3'd2,
    MODE_RAW    = 3'd3,
    MODE_PAGE   = 3'd4
  } mode_e;

  // record being emitted, with its token, length extensions and offset worked out
  typedef struct packed {
    logic [LEN_W-1:0]           lit;
    logic                       last;
    logic                       match;
    logic [POS_W-1:0]           read_base;
    logic [HEAD_BYTES-1:0][7:0] head;
    logic [2:0]                 head_len;
    logic [TAIL_BYTES-1:0][7:0] tail;
    logic [SEQ_LEN_W-1:0]       total;
  } record_t;

  // fields of the current record that the output needs
  typedef struct packed {
    logic [LEN_W-1:0]           lit;
    logic                       last;
    logic [HEAD_BYTES-1:0][7:0] head;
    logic [2:0]                 head_len;
    logic [TAIL_BYTES-1:0][7:0] tail;
  } emit_t;

  // one output cycle before the literal data is in
  typedef struct packed {
    logic                       valid;
    enc_event_e                 kind;
    logic                       page_begin;
    logic [SEQ_LEN_W-1:0]       done;
    logic [2:0]                 head_len;
    logic [LEN_W-1:0]           lit;
    logic [HEAD_BYTES-1:0][7:0] head;
    logic [TAIL_BYTES-1:0][7:0] tail;
    logic [HALF_OFS_W-1:0]      shift;
    logic [CHUNK_CNT_W-1:0]     count;
  } plan_t;

  function automatic record_t prepare(input enc_seq_t seq);
    record_t rec;
    logic [LEN_W-1:0] match_field;
    logic [2:0] lit_ext;
    logic [2:0] match_ext;
    rec.lit = seq.match_start - seq.lit_start;
    rec.last = seq.last;
    rec.match = seq.match;
    match_field = seq.match_end - seq.match_start - LEN_W'(KEY_BYTES);
    lit_ext = ext_count(rec.lit);
    match_ext = seq.match ? ext_count(match_field) : 3'd0;
    rec.head = '0;
    rec.head[0][7:4] = (rec.lit >= LEN_W'(15)) ? 4'hf : rec.lit[3:0];
    if (seq.match) begin
      rec.head[0][3:0] = (match_field >= LEN_W'(15)) ? 4'hf : match_field[3:0];
    end
    for (int b = 1; b < HEAD_BYTES; b++) begin
      if (3'(b) < lit_ext) rec.head[b] = 8'hff;
      else if (3'(b) == lit_ext) rec.head[b] = ext_last(rec.lit);
    end
    rec.head_len = 3'd1 + lit_ext;
    rec.read_base = POS_W'(seq.lit_start) - POS_W'(rec.head_len);
    rec.tail = '0;
    rec.tail[0] = seq.offset[7:0];
    rec.tail[1] = 8'(seq.offset[POS_W-1:8]);
    for (int b = 2; b < TAIL_BYTES; b++) begin
      if (3'(b - 1) < match_ext) rec.tail[b] = 8'hff;
      else if (3'(b - 1) == match_ext) rec.tail[b] = ext_last(match_field);
    end
    rec.total = SEQ_LEN_W'(rec.head_len) + SEQ_LEN_W'(rec.lit) +
        (seq.match ? SEQ_LEN_W'(3'd2 + match_ext) : '0);
    return rec;
  endfunction

  mode_e                                             mode_r;
  logic                                              slot_r;
  logic                                              prep_valid_r;
  record_t                                           prep_r;
  record_t                                           prep_tail_r;
  logic                                              cur_valid_r;
  emit_t                                             cur_r;
  record_t                                           tail_r;
  logic       [      SEQ_LEN_W-1:0]                  done_r;
  logic       [      SEQ_LEN_W-1:0]                  remain_r;
  logic       [          POS_W-1:0]                  base_r;
  logic       [      SEQ_LEN_W-1:0]                  block_len_r;
  logic                                              tail_next_r;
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
  logic                                              load_tail;
  logic                                              prep_take;
  logic                                              prep_fill;
  enc_seq_t                                          tail_seq;
  record_t                                           next_rec;
  logic                                              go_raw;
  logic                                              block_done;
  logic       [      SEQ_LEN_W-1:0]                  block_len;
  logic       [          POS_W-1:0]                  base;
  logic                                              raw_chunk;
  plan_t                                             plan;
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

  // prepared record, one ahead of the one being emitted. A last record that ends in a
  // match also has the trailing literal record prepared with it.
  assign prep_fill = (!prep_valid_r || prep_take) && i_seq_valid;
  assign o_seq_pop = prep_fill;

  always_comb begin
    tail_seq = i_seq;
    tail_seq.lit_start = i_seq.match_end;
    tail_seq.match_start = BLOCK_END;
    tail_seq.match_end = BLOCK_END;
    tail_seq.match = 1'b0;
    tail_seq.last = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_valid_r <= 1'b0;
    end else if (prep_fill) begin
      prep_valid_r <= 1'b1;
    end else if (prep_take) begin
      prep_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_fill) begin
      prep_r <= prepare(i_seq);
      prep_tail_r <= prepare(tail_seq);
    end
  end

  assign start_block = (mode_r == MODE_IDLE) && prep_valid_r && (block.index != '0 || stage_free);

  // current record: one output cycle per 16 bytes of token, literals, offset and length
  assign emitting = (mode_r == MODE_LZ4) && cur_valid_r;
  assign finishing = emitting && (remain_r <= SEQ_LEN_W'(CHUNK_BYTES));
  assign load_tail = finishing && tail_next_r;
  assign load = (mode_r == MODE_LZ4) && (!cur_valid_r || (finishing && !cur_r.last)) && prep_valid_r;
  assign next_rec = load_tail ? tail_r : prep_r;

  // A block whose compressed form reaches 1,024 bytes is stored raw. This can only happen
  // at its last record, because every match of four or more bytes pays for its token and
  // offset and the literal extensions of a block add at most four bytes.
  assign go_raw = (load || load_tail) && (block_len_r + next_rec.total >= RAW_LIMIT);
  assign raw_chunk = (mode_r == MODE_RAW) && !raw_copied_r;
  assign prep_take = load;

  always_comb begin
    block_done = 1'b0;
    block_len  = block_len_r;
    if (finishing && cur_r.last && !tail_next_r) begin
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
      plan.done  = SEQ_LEN_W'({raw_index_r, 4'b0000});
      plan.lit   = BLOCK_END;
      plan.shift = base[HALF_OFS_W-1:0];
      plan.count = CHUNK_CNT_W'(CHUNK_BYTES);
    end else if (emitting) begin
      plan.valid = 1'b1;
      plan.kind = EV_CHUNK;
      plan.done = done_r;
      plan.head_len = cur_r.head_len;
      plan.lit = cur_r.lit;
      plan.head = cur_r.head;
      plan.tail = cur_r.tail;
      plan.shift = base[HALF_OFS_W-1:0];
      plan.count = finishing ? CHUNK_CNT_W'(remain_r) : CHUNK_CNT_W'(CHUNK_BYTES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r.valid <= 1'b0;
    end else begin
      plan_r <= plan;
    end
  end

  // record registers
  always_ff @(posedge i_clk) begin
    if (load || load_tail) begin
      cur_r.lit <= next_rec.lit;
      cur_r.last <= next_rec.last;
      cur_r.head <= next_rec.head;
      cur_r.head_len <= next_rec.head_len;
      cur_r.tail <= next_rec.tail;
      done_r <= '0;
      remain_r <= next_rec.total;
      base_r <= next_rec.read_base;
    end else if (emitting) begin
      done_r   <= done_r + SEQ_LEN_W'(CHUNK_BYTES);
      remain_r <= remain_r - SEQ_LEN_W'(CHUNK_BYTES);
      base_r   <= base_r + POS_W'(CHUNK_BYTES);
    end
    if (load) begin
      tail_r <= prep_tail_r;
    end
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
      slot_r <= 1'b0;
      cur_valid_r <= 1'b0;
      tail_next_r <= 1'b0;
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
            tail_next_r <= 1'b0;
            raw_copied_r <= 1'b0;
            raw_index_r <= '0;
          end else if (load || load_tail) begin
            cur_valid_r <= 1'b1;
            block_len_r <= block_len_r + next_rec.total;
            tail_next_r <= next_rec.last && next_rec.match;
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
      logic [SEQ_LEN_W-1:0] index;
      logic [SEQ_LEN_W-1:0] tail_index;
      index = plan_r.done + SEQ_LEN_W'(q);
      tail_index = index - SEQ_LEN_W'(plan_r.head_len) - SEQ_LEN_W'(plan_r.lit);
      if (index < SEQ_LEN_W'(plan_r.head_len)) begin
        o_chunk[q] = plan_r.head[index[2:0]];
      end else if (index < SEQ_LEN_W'(plan_r.head_len) + SEQ_LEN_W'(plan_r.lit)) begin
        o_chunk[q] = lines[{1'b0, plan_r.shift}+6'(q)];
      end else begin
        o_chunk[q] = (tail_index < SEQ_LEN_W'(TAIL_BYTES)) ? plan_r.tail[tail_index[2:0]] : 8'h00;
      end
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_raw |-> next_rec.last)
  else $error("bic_lz4_enc_emit: raw decision before the last record of the block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !load_tail)
  else $error("bic_lz4_enc_emit: two records loaded at once");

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

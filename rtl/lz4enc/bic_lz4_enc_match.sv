module bic_lz4_enc_match
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_advance,
    input  enc_word_t                  i_word,
    // first candidate's window requested by the hash pipeline
    input  logic                       i_probe_re,
    input  logic      [BUF_HALF_W-1:0] i_probe_half,
    // port shared by that window and the continuation window, which goes first
    output logic                       o_read_re,
    output logic      [BUF_HALF_W-1:0] o_read_half,
    input  logic      [    DATA_W-1:0] i_read_data,
    // last candidate's window, on the port of the stream
    input  logic      [    DATA_W-1:0] i_scan_data,
    // sequences, at most two per word
    output logic      [           1:0] o_push,
    output enc_seq_t  [  SEQ_PUSH-1:0] o_seq,
    output logic                       o_busy
);

  localparam int IDX_W = $clog2(WORD_BYTES);
  localparam int BACK_W = $clog2(2 * WORD_BYTES + 1);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(BLOCK_WORDS - 1);
  localparam logic [WORD_W-1:0] CONT_WORD_MAX = WORD_W'(BLOCK_WORDS - 2);
  localparam logic signed [WINDOW_W-1:0] END_LIMIT = WINDOW_W'(MATCH_END_MAX);
  localparam logic [POS_W:0] BLOCK_END = (POS_W + 1)'(BLOCK_BYTES);

  typedef enum logic [1:0] {
    AGE_NEW   = 2'd0,
    AGE_ONE   = 2'd1,
    AGE_TWO   = 2'd2,
    AGE_OLDER = 2'd3
  } age_e;

  // compare stage
  logic     [ LINE_BYTES-1:0][            7:0]      cont_lines;
  logic     [     PROBES-1:0][PROBE_BYTES-1:0][7:0] probe;
  logic     [PROBE_BYTES-1:0][            7:0]      current;
  logic     [ WORD_BYTES-1:0][            7:0]      cont;
  logic     [     PROBES-1:0][PROBE_BYTES-1:0]      probe_eq;
  logic     [ WORD_BYTES-1:0]                       cont_eq;
  logic     [ WORD_BYTES-1:0][            7:0]      prev_word_r;
  logic     [ HALF_OFS_W-1:0]                       cont_ofs_r;

  logic                                             x_valid_r;
  logic                                             x_slot_r;
  logic     [     WORD_W-1:0]                       x_word_r;
  logic                                             x_cand_r;
  logic     [     PROBES-1:0][      IDX_W-1:0]      x_index_r;
  logic     [     PROBES-1:0][      POS_W-1:0]      x_offset_r;
  logic     [     PROBES-1:0][PROBE_BYTES-1:0]      x_probe_eq_r;
  logic     [      IDX_W-1:0]                       new_first;
  logic     [      POS_W-1:0]                       new_offset;
  logic     [PROBE_BYTES-1:0]                       new_eq;
  logic                                             use_last;
  logic     [ WORD_BYTES-1:0]                       x_cont_eq_r;

  // match state
  logic                                             on_r;
  age_e                                             age_r;
  logic     [      POS_W-1:0]                       offset_r;
  logic     [        POS_W:0]                       start_r;
  logic     [        POS_W:0]                       anchor_r;
  logic     [ WORD_BYTES-1:0]                       save_one_r;
  logic     [ WORD_BYTES-1:0]                       save_two_r;

  logic     [ WORD_BYTES-1:0]                       run_eq;
  logic                                             ended;
  logic     [        IDX_W:0]                       end_index;
  logic     [        POS_W:0]                       end_pos;
  logic     [        POS_W:0]                       anchor_mid;
  logic                                             begin_new;
  logic     [        POS_W:0]                       new_start;
  logic                                             new_ends;
  logic     [        POS_W:0]                       new_end;
  logic     [        IDX_W:0]                       new_end_index;
  logic                                             last_word;
  enc_seq_t                                         old_seq;
  enc_seq_t                                         new_seq;
  enc_seq_t                                         tail_seq;
  logic                                             begin_next;
  logic     [        POS_W:0]                       next_start;
  logic     [      POS_W-1:0]                       cont_start;
  logic                                             cont_re;
  logic                                             cont_took_r;
  logic     [     PROBES-1:0][     DATA_W-1:0]      probe_data;
  logic                                             first_ok;
  logic     [     PROBES-1:0]                       probe_from;

  assign cont_lines = i_read_data;
  assign probe_data[PROBE_FIRST] = i_read_data;
  assign probe_data[PROBE_LAST] = i_scan_data;

  // A probe whose port was taken stands in for the other, and a word with neither has no
  // candidate. Backward extension from the next word recovers most of a match lost this way.
  assign first_ok = !cont_took_r;
  assign probe_from[PROBE_FIRST] = first_ok ? 1'(PROBE_FIRST) : 1'(PROBE_LAST);
  assign probe_from[PROBE_LAST] = i_word.last_ok ? 1'(PROBE_LAST) : 1'(PROBE_FIRST);

  // compare stage
  always_comb begin
    current = {i_word.bytes, prev_word_r};
    for (int p = 0; p < PROBES; p++) begin
      logic [LINE_BYTES-1:0][7:0] lines;
      lines = probe_data[p];
      for (int j = 0; j < PROBE_BYTES; j++) begin
        logic signed [WINDOW_W-1:0] source;
        logic signed [WINDOW_W-1:0] target;
        probe[p][j] = lines[{1'b0, i_word.probe[p].window[HALF_OFS_W-1:0]}+6'(j)];
        source = i_word.probe[p].window + WINDOW_W'(j);
        target = $signed({2'b00, i_word.word, 3'b000}) - WINDOW_W'(WORD_BYTES) + WINDOW_W'(j);
        probe_eq[p][j] = (probe[p][j] == current[j]) && (source >= 0) && (target < END_LIMIT);
      end
    end
    for (int i = 0; i < WORD_BYTES; i++) begin
      logic signed [WINDOW_W-1:0] target;
      cont[i] = cont_lines[{1'b0, cont_ofs_r}+6'(i)];
      target = $signed({2'b00, i_word.word, 3'b000}) + WINDOW_W'(i);
      cont_eq[i] = (cont[i] == i_word.bytes[i]) && (target < END_LIMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
    end else if (i_advance) begin
      x_valid_r <= i_word.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      x_slot_r <= i_word.slot;
      x_word_r <= i_word.word;
      x_cand_r <= i_word.cand && (first_ok || i_word.last_ok);
      for (int p = 0; p < PROBES; p++) begin
        x_index_r[p]    <= i_word.probe[probe_from[p]].index;
        x_offset_r[p]   <= i_word.probe[probe_from[p]].offset;
        x_probe_eq_r[p] <= probe_eq[probe_from[p]];
      end
      x_cont_eq_r <= cont_eq;
      if (i_word.valid) begin
        prev_word_r <= i_word.bytes[WORD_BYTES-1:0];
      end
    end
  end

  // ongoing match against this word
  always_comb begin
    case (age_r)
      AGE_ONE: run_eq = save_one_r;
      AGE_TWO: run_eq = save_two_r;
      default: run_eq = x_cont_eq_r;
    endcase
    ended = 1'b0;
    end_index = (IDX_W + 1)'(WORD_BYTES);
    for (int i = WORD_BYTES - 1; i >= 0; i--) begin
      if (!run_eq[i]) begin
        end_index = (IDX_W + 1)'(i);
      end
    end
    ended   = on_r && !end_index[IDX_W];
    end_pos = {1'b0, x_word_r, end_index[IDX_W-1:0]};
  end

  assign anchor_mid = ended ? end_pos : anchor_r;

  // start of a match found at index of this word, extended backward over the previous
  // word and this one but not below floor
  function automatic logic [POS_W:0] back_start(
      input logic [2*WORD_BYTES-1:0] eq, input logic [IDX_W-1:0] index, input logic [POS_W:0] floor,
      input logic [WORD_W-1:0] word);
    logic [POS_W:0] base;
    logic [BACK_W-1:0] low;
    logic [BACK_W-1:0] top;
    logic [BACK_W-1:0] start;
    base = {1'b0, word, 3'b000} - (POS_W + 1)'(WORD_BYTES);
    if (word == '0 || floor >= {1'b0, word, 3'b000}) begin
      low = BACK_W'(floor - {1'b0, word, 3'b000}) + BACK_W'(WORD_BYTES);
    end else if (floor <= base) begin
      low = '0;
    end else begin
      low = BACK_W'(floor - base);
    end
    top   = {2'b01, index};
    start = low;
    for (int j = 0; j < 2 * WORD_BYTES; j++) begin
      if (BACK_W'(j) < top && (!eq[j] || BACK_W'(j) < low)) begin
        start = BACK_W'(j + 1);
      end
    end
    return base + (POS_W + 1)'(start);
  endfunction

  // first mismatch at or after index inside this word, WORD_BYTES when there is none
  function automatic logic [IDX_W:0] forward_end(input logic [WORD_BYTES-1:0] eq,
                                                 input logic [IDX_W-1:0] index);
    logic [IDX_W:0] stop;
    stop = (IDX_W + 1)'(WORD_BYTES);
    for (int i = WORD_BYTES - 1; i >= 0; i--) begin
      if (!eq[i] && IDX_W'(i) >= index) begin
        stop = (IDX_W + 1)'(i);
      end
    end
    return stop;
  endfunction

  // A new match starts at the first candidate of the word unless a match covers it. When a
  // match ends inside the word behind the first candidate, the last candidate is used instead,
  // and when the first candidate's match ends inside the word, the last one may follow it.
  assign use_last = ended && (end_index[IDX_W-1:0] > x_index_r[PROBE_FIRST]);
  assign new_first = use_last ? x_index_r[PROBE_LAST] : x_index_r[PROBE_FIRST];
  assign new_offset = use_last ? x_offset_r[PROBE_LAST] : x_offset_r[PROBE_FIRST];
  assign new_eq = use_last ? x_probe_eq_r[PROBE_LAST] : x_probe_eq_r[PROBE_FIRST];
  assign begin_new = x_valid_r && x_cand_r && (!on_r || (ended && end_index[IDX_W-1:0] <= new_first));

  assign new_start = back_start(new_eq[2*WORD_BYTES-1:0], new_first, anchor_mid, x_word_r);
  assign new_end_index = forward_end(new_eq[WORD_BYTES+:WORD_BYTES], new_first);
  assign new_ends = !new_end_index[IDX_W];
  assign new_end = {1'b0, x_word_r, new_end_index[IDX_W-1:0]};

  // the following match always runs past the word, since both matches are four bytes or more
  assign begin_next = begin_new && !use_last && new_ends &&
      ({1'b0, x_index_r[PROBE_LAST]} >= new_end_index);
  assign next_start = back_start(
      x_probe_eq_r[PROBE_LAST][2*WORD_BYTES-1:0], x_index_r[PROBE_LAST], new_end, x_word_r
  );

  assign last_word = x_valid_r && (x_word_r == LAST_WORD);

  always_comb begin
    old_seq.lit_start = anchor_r;
    old_seq.match_start = start_r;
    old_seq.match_end = end_pos;
    old_seq.offset = offset_r;
    old_seq.match = 1'b1;
    old_seq.last = 1'b0;

    new_seq.lit_start = anchor_mid;
    new_seq.match_start = new_start;
    new_seq.match_end = new_end;
    new_seq.offset = new_offset;
    new_seq.match = 1'b1;
    new_seq.last = 1'b0;

    tail_seq.lit_start = anchor_mid;
    tail_seq.match_start = BLOCK_END;
    tail_seq.match_end = BLOCK_END;
    tail_seq.offset = '0;
    tail_seq.match = 1'b0;
    tail_seq.last = 1'b1;
  end

  // sequences in block order, where the last word can end a match but never start one
  // because of the start limit, so it pushes at most the ended match and the tail
  always_comb begin
    logic [1:0] count;
    count = '0;
    o_seq = '0;
    if (x_valid_r && ended) begin
      o_seq[count] = old_seq;
      count = count + 1'b1;
    end
    if (x_valid_r && begin_new && new_ends) begin
      o_seq[count] = new_seq;
      count = count + 1'b1;
    end
    if (last_word) begin
      o_seq[count] = tail_seq;
      count = count + 1'b1;
    end
    o_push = i_advance ? count : 2'd0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_r <= 1'b0;
      age_r <= AGE_NEW;
      anchor_r <= '0;
    end else if (i_advance && x_valid_r) begin
      if (last_word) begin
        on_r <= 1'b0;
        age_r <= AGE_NEW;
        anchor_r <= '0;
      end else if (begin_next) begin
        on_r <= 1'b1;
        age_r <= AGE_ONE;
        anchor_r <= new_end;
      end else if (begin_new && !new_ends) begin
        on_r <= 1'b1;
        age_r <= AGE_ONE;
        anchor_r <= anchor_mid;
      end else if (begin_new) begin
        on_r <= 1'b0;
        anchor_r <= new_end;
      end else if (ended) begin
        on_r <= 1'b0;
        anchor_r <= end_pos;
      end else if (on_r && age_r != AGE_OLDER) begin
        age_r <= age_e'(age_r + 2'd1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && x_valid_r && begin_next) begin
      offset_r   <= x_offset_r[PROBE_LAST];
      start_r    <= next_start;
      save_one_r <= x_probe_eq_r[PROBE_LAST][2*WORD_BYTES+:WORD_BYTES];
      save_two_r <= x_probe_eq_r[PROBE_LAST][3*WORD_BYTES+:WORD_BYTES];
    end else if (i_advance && x_valid_r && begin_new) begin
      offset_r   <= new_offset;
      start_r    <= new_start;
      save_one_r <= new_eq[2*WORD_BYTES+:WORD_BYTES];
      save_two_r <= new_eq[3*WORD_BYTES+:WORD_BYTES];
    end
  end

  // the continuation window is read for the word two ahead of this one
  assign cont_start = {x_word_r, 3'b000} + POS_W'(2 * WORD_BYTES) - offset_r;
  // no continuation read for a match already known to end before the word it would serve,
  // or for a word past the block, so the first probe keeps its port
  assign cont_re = i_advance && x_valid_r && on_r && !ended && (x_word_r < CONT_WORD_MAX) &&
      ((age_r != AGE_ONE) || (&save_two_r));
  assign o_read_re = cont_re || i_probe_re;
  assign o_read_half = cont_re ? {x_slot_r, cont_start[POS_W-1:HALF_OFS_W]} : i_probe_half;

  always_ff @(posedge i_clk) begin
    if (cont_re) begin
      cont_ofs_r <= cont_start[HALF_OFS_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cont_took_r <= 1'b0;
    end else if (i_advance) begin
      cont_took_r <= cont_re;
    end
  end

  assign o_busy = x_valid_r || on_r;

`ifndef SYNTHESIS
  logic [IDX_W:0] next_end_index;

  assign next_end_index = forward_end(
      x_probe_eq_r[PROBE_LAST][WORD_BYTES+:WORD_BYTES], x_index_r[PROBE_LAST]
  );

  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r && begin_next |-> next_end_index[IDX_W])
  else $error("bic_lz4_enc_match: following match ends inside the word");

  logic [POS_W:0] new_pos;

  assign new_pos = {1'b0, x_word_r, new_first};

  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r && last_word |-> !begin_new)
  else $error("bic_lz4_enc_match: match started in the last word");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r && last_word && on_r |-> ended)
  else $error("bic_lz4_enc_match: match runs past the last word");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r && begin_new |-> new_start >= anchor_mid && new_start <= new_pos)
  else $error("bic_lz4_enc_match: backward extension past the anchor");

  for (genvar k = 0; k < SEQ_PUSH; k++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push > 2'(k) && o_seq[k].match |-> o_seq[k].match_end - o_seq[k].match_start >= (POS_W + 1)'(KEY_BYTES) && o_seq[k].match_end <= (POS_W + 1)'(MATCH_END_MAX) && o_seq[k].match_start <= (POS_W + 1)'(MATCH_START_MAX) && o_seq[k].match_start >= o_seq[k].lit_start)
    else $error("bic_lz4_enc_match: sequence breaks the block rules");

    if (k > 0) begin : g_order
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push > 2'(k) |-> o_seq[k].lit_start == o_seq[k-1].match_end)
      else $error("bic_lz4_enc_match: sequences out of order");
    end
  end
`endif

endmodule

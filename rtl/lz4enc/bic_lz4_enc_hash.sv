module bic_lz4_enc_hash
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_advance,
    input  logic      [ BUF_SLOTS-1:0] i_full,
    // stream reads, and the last candidate's window in the cycles the stream leaves free
    output logic                       o_scan_re,
    output logic      [BUF_HALF_W-1:0] o_scan_half,
    input  logic      [    DATA_W-1:0] i_scan_data,
    // first candidate's window, through the matcher
    output logic                       o_probe_re,
    output logic      [BUF_HALF_W-1:0] o_probe_half,
    // word toward the matcher
    output enc_word_t                  o_word,
    output logic                       o_busy
);

  localparam int POSITIONS = WORD_BYTES;
  localparam int IDX_W = $clog2(WORD_BYTES);
  localparam int HALF_WORD_W = $clog2(HALF_BYTES / WORD_BYTES);
  localparam int TABLE_ENTRY_W = POS_W + KEY_W;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(BLOCK_WORDS - 1);
  localparam logic [POS_W-1:0] START_MAX = POS_W'(MATCH_START_MAX);

  // stream
  logic                                          run_r;
  logic                                          slot_r;
  logic      [    WORD_W-1:0]                    word_r;
  logic      [ BUF_SLOTS-1:0]                    scanned_r;
  logic      [           7:0]                    last_byte_r;
  logic                                          next_ready;
  logic                                          produce;
  logic                                          block_end;
  logic                                          stream_re;
  logic      [BUF_HALF_W-1:0]                    stream_half;
  logic                                          start;
  logic                                          half_end;
  logic                                          last_half;
  logic      [BUF_HALF_W-1:0]                    ahead_half;
  logic                                          ahead_want;
  logic                                          last_free;
  logic                                          ahead_early;
  logic                                          ahead_late;
  logic                                          next_window;
  logic                                          stream_fresh_r;
  logic                                          ahead_fresh_r;
  logic                                          ahead_valid_r;
  logic      [    DATA_W-1:0]                    window_r;
  logic      [    DATA_W-1:0]                    ahead_r;
  logic      [LINE_BYTES-1:0][              7:0] lines;

  // stage registers: s = stream, h = hashed, c = compared
  logic                                          s_valid_r;
  logic                                          s_slot_r;
  logic      [    WORD_W-1:0]                    s_word_r;
  logic      [SCAN_BYTES-1:0][              7:0] s_bytes_r;
  logic      [           7:0]                    s_prev_r;

  logic                                          h_valid_r;
  logic                                          h_slot_r;
  logic      [    WORD_W-1:0]                    h_word_r;
  logic      [SCAN_BYTES-1:0][              7:0] h_bytes_r;
  logic      [ POSITIONS-1:0]                    h_lookup_r;
  logic      [ POSITIONS-1:0]                    h_near_r;
  logic      [ POSITIONS-1:0][  HASH_BANK_W-1:0] h_bank_r;

  logic                                          c_valid_r;
  logic                                          c_slot_r;
  logic      [    WORD_W-1:0]                    c_word_r;
  logic      [SCAN_BYTES-1:0][              7:0] c_bytes_r;
  logic      [ POSITIONS-1:0]                    c_cand_r;
  logic      [ POSITIONS-1:0][        POS_W-1:0] c_offset_r;
  logic      [ POSITIONS-1:0][     WINDOW_W-1:0] c_window_r;

  enc_word_t                                     p_word_r;

  // hash stage signals
  logic      [ POSITIONS-1:0][        POS_W-1:0] position;
  logic      [ POSITIONS-1:0]                    eligible;
  logic      [ POSITIONS-1:0][        KEY_W-1:0] key;
  logic      [ POSITIONS-1:0][       HASH_W-1:0] hash;
  logic      [ POSITIONS-1:0]                    winner;
  logic      [ POSITIONS-1:0]                    valid_bit;
  logic      [ POSITIONS-1:0]                    near;
  logic      [HASH_BANKS-1:0]                    bank_sel;
  logic      [HASH_BANKS-1:0][ HASH_INDEX_W-1:0] bank_index;
  logic      [HASH_BANKS-1:0][TABLE_ENTRY_W-1:0] bank_wdata;
  logic      [HASH_BANKS-1:0][TABLE_ENTRY_W-1:0] bank_rdata;
  logic      [HASH_BANKS-1:0][ HASH_ENTRIES-1:0] valid_r;
  logic      [  SCAN_BYTES:0][              7:0] run_bytes;
  logic      [SCAN_BYTES-1:0]                    same_next;

  // compare stage signals
  logic      [ POSITIONS-1:0]                    hit;
  logic      [ POSITIONS-1:0][        POS_W-1:0] cand_pos;

  // priority stage signals
  logic      [    PROBES-1:0][        IDX_W-1:0] pick;
  logic                                          any_cand;

  // stream: the window holds the 64 bytes from the half line of the current word, and the
  // next half is read ahead into a second window
  assign next_ready = i_full[!slot_r] && !scanned_r[!slot_r];
  assign produce = i_advance && run_r;
  assign block_end = produce && (word_r == LAST_WORD);
  assign start = i_advance && !run_r && i_full[slot_r] && !scanned_r[slot_r];
  assign half_end = (word_r[HALF_WORD_W-1:0] == '1);
  assign last_half = (word_r[WORD_W-1:HALF_WORD_W] == '1);
  assign ahead_half = last_half ? {!slot_r, {(BUF_HALF_W - 1) {1'b0}}} :
      {slot_r, word_r[WORD_W-1:HALF_WORD_W] + 1'b1};
  assign ahead_want = produce && (!last_half || next_ready) && !ahead_valid_r && !ahead_fresh_r;

  // The stream shares its port with the last probe. It reads ahead in a cycle whose word
  // has at most one candidate, where the last probe repeats the first, and takes the port
  // from the last probe only on the last word of a half.
  assign last_free = !c_valid_r || (pick[PROBE_LAST] == pick[PROBE_FIRST]);
  assign ahead_early = ahead_want && !half_end && last_free;
  assign ahead_late = ahead_want && half_end;
  assign stream_re = start || ahead_early || ahead_late;
  assign stream_half = start ? {slot_r, {(BUF_HALF_W - 1) {1'b0}}} : ahead_half;
  assign next_window = produce && half_end && (ahead_valid_r || ahead_fresh_r);

  // the RAM output changes with every probe read, so each window is kept from the cycle
  // after its read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_fresh_r <= 1'b0;
      ahead_fresh_r  <= 1'b0;
      ahead_valid_r  <= 1'b0;
    end else begin
      stream_fresh_r <= start || ahead_late;
      ahead_fresh_r  <= ahead_early;
      if (next_window) begin
        ahead_valid_r <= 1'b0;
      end else if (ahead_fresh_r) begin
        ahead_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_fresh_r) begin
      window_r <= i_scan_data;
    end else if (next_window) begin
      window_r <= ahead_valid_r ? ahead_r : i_scan_data;
    end
    if (ahead_fresh_r) begin
      ahead_r <= i_scan_data;
    end
  end

  assign lines = stream_fresh_r ? i_scan_data : window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      slot_r <= 1'b0;
      word_r <= '0;
      scanned_r <= '0;
    end else begin
      for (int s = 0; s < BUF_SLOTS; s++) begin
        if (!i_full[s]) begin
          scanned_r[s] <= 1'b0;
        end
      end
      if (start) begin
        run_r  <= 1'b1;
        word_r <= '0;
      end else if (block_end) begin
        scanned_r[slot_r] <= 1'b1;
        slot_r <= !slot_r;
        word_r <= '0;
        run_r <= next_ready;
      end else if (produce) begin
        word_r <= word_r + 1'b1;
      end
    end
  end

  // stream register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else if (i_advance) begin
      s_valid_r <= run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (produce) begin
      s_slot_r <= slot_r;
      s_word_r <= word_r;
      s_prev_r <= last_byte_r;
      for (int b = 0; b < SCAN_BYTES; b++) begin
        s_bytes_r[b] <= lines[6'({word_r[HALF_WORD_W-1:0], 3'b000})+6'(b)];
      end
      last_byte_r <= lines[{1'b0, word_r[HALF_WORD_W-1:0], 3'b111}];
    end
  end

  // hash stage
  always_comb begin
    for (int i = 0; i < POSITIONS; i++) begin
      position[i] = {s_word_r, IDX_W'(i)};
      eligible[i] = s_valid_r && (position[i] <= START_MAX);
      key[i] = {s_bytes_r[i+3], s_bytes_r[i+2], s_bytes_r[i+1], s_bytes_r[i]};
      hash[i] = key_hash(key[i]);
    end
  end

  // A later position that picks a bank already taken this cycle is dropped. An earlier
  // loser always shares its bank with an earlier winner, so eligibility alone decides.
  always_comb begin
    for (int i = 0; i < POSITIONS; i++) begin
      winner[i] = eligible[i];
      for (int j = 0; j < i; j++) begin
        if (eligible[j] && hash[j][HASH_BANK_W-1:0] == hash[i][HASH_BANK_W-1:0]) begin
          winner[i] = 1'b0;
        end
      end
    end
  end

  // one-hot selection of each bank's winner
  always_comb begin
    bank_sel   = '0;
    bank_index = '0;
    bank_wdata = '0;
    for (int i = 0; i < POSITIONS; i++) begin
      if (winner[i]) begin
        bank_sel[hash[i][HASH_BANK_W-1:0]] = 1'b1;
      end
    end
    for (int b = 0; b < HASH_BANKS; b++) begin
      for (int i = 0; i < POSITIONS; i++) begin
        if (winner[i] && hash[i][HASH_BANK_W-1:0] == HASH_BANK_W'(b)) begin
          bank_index[b] = bank_index[b] | hash[i][HASH_W-1:HASH_BANK_W];
          bank_wdata[b] = bank_wdata[b] | {position[i], key[i]};
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < POSITIONS; i++) begin
      valid_bit[i] = valid_r[hash[i][HASH_BANK_W-1:0]][hash[i][HASH_W-1:HASH_BANK_W]] &&
          (s_word_r != '0);
    end
  end

  // a run of five equal bytes gives an offset-1 candidate without the table
  always_comb begin
    run_bytes = {s_bytes_r, s_prev_r};
    for (int b = 0; b < SCAN_BYTES; b++) begin
      same_next[b] = (run_bytes[b] == run_bytes[b+1]);
    end
    for (int i = 0; i < POSITIONS; i++) begin
      near[i] = eligible[i] && (position[i] != '0) && (&same_next[i+:KEY_BYTES]);
    end
  end

  for (genvar b = 0; b < HASH_BANKS; b++) begin : g_bank
    bic_ram_1r1w #(
        .WIDTH(TABLE_ENTRY_W),
        .DEPTH(HASH_ENTRIES)
    ) u_bank (
        .i_clk  (i_clk),
        .i_re   (i_advance && bank_sel[b]),
        .i_raddr(bank_index[b]),
        .o_rdata(bank_rdata[b]),
        .i_we   (i_advance && bank_sel[b]),
        .i_waddr(bank_index[b]),
        .i_wdata(bank_wdata[b]),
        .i_wmask('1)
    );
  end

  // the first word of a block clears every valid bit, so a block never sees another
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_advance && s_valid_r) begin
      for (int b = 0; b < HASH_BANKS; b++) begin
        if (s_word_r == '0) begin
          valid_r[b] <= '0;
        end
        if (bank_sel[b]) begin
          valid_r[b][bank_index[b]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_valid_r <= 1'b0;
    end else if (i_advance) begin
      h_valid_r <= s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      h_slot_r  <= s_slot_r;
      h_word_r  <= s_word_r;
      h_bytes_r <= s_bytes_r;
      for (int i = 0; i < POSITIONS; i++) begin
        h_lookup_r[i] <= winner[i] && valid_bit[i];
        h_near_r[i]   <= near[i];
        h_bank_r[i]   <= hash[i][HASH_BANK_W-1:0];
      end
    end
  end

  // compare stage: the stored key confirms the candidate
  always_comb begin
    for (int i = 0; i < POSITIONS; i++) begin
      logic [TABLE_ENTRY_W-1:0] entry;
      entry = bank_rdata[h_bank_r[i]];
      hit[i] = h_lookup_r[i] &&
          (entry[KEY_W-1:0] == {h_bytes_r[i+3], h_bytes_r[i+2], h_bytes_r[i+1], h_bytes_r[i]});
      cand_pos[i] = hit[i] ? entry[TABLE_ENTRY_W-1:KEY_W] : ({h_word_r, IDX_W'(i)} - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else if (i_advance) begin
      c_valid_r <= h_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      c_slot_r  <= h_slot_r;
      c_word_r  <= h_word_r;
      c_bytes_r <= h_bytes_r;
      for (int i = 0; i < POSITIONS; i++) begin
        c_cand_r[i]   <= hit[i] || h_near_r[i];
        c_offset_r[i] <= {h_word_r, IDX_W'(i)} - cand_pos[i];
        c_window_r[i] <= {2'b00, cand_pos[i]} - WINDOW_W'(i + WORD_BYTES);
      end
    end
  end

  // priority stage: the first and the last candidate of the word are probed
  always_comb begin
    pick = '0;
    for (int i = POSITIONS - 1; i >= 0; i--) begin
      if (c_cand_r[i]) begin
        pick[PROBE_FIRST] = IDX_W'(i);
      end
    end
    for (int i = 0; i < POSITIONS; i++) begin
      if (c_cand_r[i]) begin
        pick[PROBE_LAST] = IDX_W'(i);
      end
    end
    any_cand = c_valid_r && (c_cand_r != '0);
  end

  // the stream goes first on the shared port, and the word then has no last probe
  assign o_scan_re = stream_re || (i_advance && c_valid_r);
  assign o_scan_half = stream_re ? stream_half :
      {c_slot_r, c_window_r[pick[PROBE_LAST]][POS_W-1:HALF_OFS_W]};
  assign o_probe_re = i_advance && c_valid_r;
  assign o_probe_half = {c_slot_r, c_window_r[pick[PROBE_FIRST]][POS_W-1:HALF_OFS_W]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_word_r.valid <= 1'b0;
    end else if (i_advance) begin
      p_word_r.valid <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      p_word_r.slot <= c_slot_r;
      p_word_r.word <= c_word_r;
      p_word_r.bytes <= c_bytes_r;
      p_word_r.cand <= any_cand;
      p_word_r.last_ok <= !stream_re;
      for (int p = 0; p < PROBES; p++) begin
        p_word_r.probe[p].index  <= pick[p];
        p_word_r.probe[p].offset <= c_offset_r[pick[p]];
        p_word_r.probe[p].window <= c_window_r[pick[p]];
      end
    end
  end

  assign o_word = p_word_r;
  assign o_busy = run_r || s_valid_r || h_valid_r || c_valid_r || p_word_r.valid;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> i_full[slot_r])
  else $error("bic_lz4_enc_hash: streaming a slot that is not full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) produce && half_end && (!last_half || next_ready) |-> next_window || ahead_late)
  else $error("bic_lz4_enc_hash: next half line neither read ahead nor read now");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_valid_r && i_advance |-> ((hit & ~h_lookup_r) == '0))
  else $error("bic_lz4_enc_hash: hit without a lookup");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && any_cand |-> c_offset_r[pick[PROBE_FIRST]] != '0 && c_offset_r[pick[PROBE_LAST]] != '0 && pick[PROBE_FIRST] <= pick[PROBE_LAST])
  else $error("bic_lz4_enc_hash: candidate at offset zero");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      bank_sel
  ) == $countones(
      winner
  ))
  else $error("bic_lz4_enc_hash: two positions in one bank");
`endif

endmodule

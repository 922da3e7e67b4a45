module bic_lz4_dec_parse
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // job start
    output logic                            o_ready,
    input  logic                            i_start,
    input  dec_start_t                      i_job,
    output logic                            o_release,
    // input slot read port
    output logic                            o_ram_re,
    output logic       [               5:0] o_ram_addr,
    input  logic       [        DATA_W-1:0] i_ram_rdata,
    // runs toward the run queue
    input  logic                            i_space,
    output logic       [$clog2(RUNS+1)-1:0] o_push,
    output run_t       [          RUNS-1:0] o_runs
);

  localparam int PUSH_W = $clog2(RUNS + 1);
  localparam int BEAT_W = 5;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(SLOT_BEATS - 1);
  localparam logic [OUT_POS_W-1:0] BLOCK_END = OUT_POS_W'(BLOCK_BYTES);

  typedef enum logic [1:0] {
    P_IDLE  = 2'd0,
    P_TOKEN = 2'd1,
    P_COPY  = 2'd2,
    P_MATCH = 2'd3
  } parse_state_e;

  // length extension bytes, at most four for a run inside one block
  typedef struct packed {
    logic       found;
    logic [1:0] count;
    logic [9:0] value;
  } ext_t;

  function automatic ext_t ext_decode(input logic [7:0] b0, input logic [7:0] b1,
                                      input logic [7:0] b2, input logic [7:0] b3);
    ext_t ext;
    ext.found = 1'b1;
    if (b0 != 8'hFF) begin
      ext.count = 2'd0;
      ext.value = 10'(b0);
    end else if (b1 != 8'hFF) begin
      ext.count = 2'd1;
      ext.value = 10'd255 + 10'(b1);
    end else if (b2 != 8'hFF) begin
      ext.count = 2'd2;
      ext.value = 10'd510 + 10'(b2);
    end else begin
      ext.found = (b3 != 8'hFF);
      ext.count = 2'd3;
      ext.value = 10'd765 + 10'(b3);
    end
    return ext;
  endfunction

  // match checks against the block start and the end-of-block rules
  function automatic dec_code_e match_check(
      input logic [OUT_POS_W-1:0] at, input logic [15:0] offset, input logic [OUT_POS_W-1:0] len);
    logic [OUT_POS_W:0] match_end;
    dec_code_e code;
    match_end = {1'b0, at} + {1'b0, len};
    code = DEC_OK;
    if (offset == '0) begin
      code = DEC_OFFSET_ZERO;
    end else if (offset > 16'(at)) begin
      code = DEC_OFFSET_RANGE;
    end else if (match_end > (OUT_POS_W + 1)'(BLOCK_BYTES)) begin
      code = DEC_OUT_OVERRUN;
    end else if (at > OUT_POS_W'(MATCH_START_MAX) ||
                 match_end > (OUT_POS_W + 1)'(MATCH_END_MAX)) begin
      code = DEC_END_RULE;
    end
    return code;
  endfunction

  parse_state_e state_r;
  parse_state_e state_nxt;
  logic [5:0] base_r;
  logic [IN_POS_W-1:0] pos_r;
  logic [IN_POS_W-1:0] pos_nxt;
  logic [IN_POS_W-1:0] end_r;
  logic [OUT_POS_W-1:0] out_r;
  logic [OUT_POS_W-1:0] out_nxt;
  logic [OUT_POS_W-1:0] lit_rem_r;
  logic [OUT_POS_W-1:0] lit_rem_nxt;
  logic [3:0] nibble_r;
  logic [3:0] nibble_nxt;
  logic raw_r;
  logic err_r;
  logic [2:0][DATA_W-1:0] beat_r;
  logic [1:0] beat_count_r;
  logic [BEAT_W-1:0] read_beat_r;
  logic inflight_r;

  logic [2*DATA_W-1:0] pair;
  /* verilator lint_off UNUSEDSIGNAL */  // only the view at the front of the shifted pair is used
  logic [2*DATA_W-1:0] pair_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VIEW_BYTES-1:0][7:0] view;
  logic go;
  logic [IN_POS_W-1:0] remain;
  logic beat_pop;
  logic beat_push;
  logic read_issue;
  logic [1:0] beat_count_pop;
  logic done;

  // sequence A at the head of the view
  logic [3:0] lit_a;
  logic [3:0] nib_a;
  ext_t lit_ext_a;
  ext_t match_ext_a;
  logic [IN_POS_W-1:0] lit_hdr_a;
  logic [OUT_POS_W-1:0] lit_len_a;
  logic [15:0] offset_a;
  logic [OUT_POS_W-1:0] match_len_a;
  logic [OUT_POS_W-1:0] match_at_a;
  logic [IN_POS_W-1:0] match_hdr_a;
  dec_code_e code_a;

  // sequence B right after a plain sequence A
  logic [5:0] start_b;
  logic [7:0] token_b;
  logic [3:0] lit_b;
  logic [3:0] nib_b;
  logic [IN_POS_W-1:0] remain_b;
  logic [OUT_POS_W-1:0] out_b;
  logic [15:0] offset_b;
  logic [WIN_BYTES-1:0][7:0] data_b;
  logic [OUT_POS_W-1:0] end_b;
  logic last_b;
  logic full_b;

  // sequences C and D, bare matches behind a bare match B
  logic [5:0] start_c;
  logic [3:0] nib_c;
  logic [6:0] advance_c;
  logic [OUT_POS_W-1:0] out_c;
  logic [15:0] offset_c;
  dec_code_e code_c;
  logic full_c;
  logic [5:0] start_d;
  logic [3:0] nib_d;
  logic [6:0] advance_d;
  logic [OUT_POS_W-1:0] out_d;
  logic [15:0] offset_d;
  logic [OUT_POS_W-1:0] end_d;
  dec_code_e code_d;
  logic full_d;

  // first chunk of a long literal run
  logic [4:0] first_chunk;
  logic [WIN_BYTES-1:0][7:0] first_data;
  logic [IN_POS_W-1:0] first_end;

  // copy and match states
  logic [4:0] chunk;
  logic [15:0] offset_copy;
  logic [OUT_POS_W-1:0] end_copy;
  dec_code_e code_copy;
  logic match_copy;
  logic [15:0] offset_m;
  ext_t match_ext_m;
  logic [OUT_POS_W-1:0] match_len_m;
  logic [IN_POS_W-1:0] match_hdr_m;
  dec_code_e code_m;

  run_t [RUNS-1:0] runs;
  logic [PUSH_W-1:0] push;

  // view of the input from the current position
  assign pair = {beat_r[1], beat_r[0]};
  assign pair_shifted = pair >> {pos_r[5:0], 3'b000};
  assign view = pair_shifted[VIEW_BYTES*8-1:0];

  assign remain = end_r - pos_r;
  assign go = (state_r != P_IDLE) && i_space && (err_r || beat_count_r >= 2'd2);

  // sequence A
  assign lit_a = view[0][7:4];
  assign nib_a = view[0][3:0];
  assign lit_ext_a = ext_decode(view[1], view[2], view[3], view[4]);
  assign lit_hdr_a = IN_POS_W'(lit_ext_a.count) + IN_POS_W'(2);
  assign lit_len_a = OUT_POS_W'(lit_ext_a.value) + OUT_POS_W'(15);
  assign offset_a = {view[6'(lit_a)+6'd2], view[6'(lit_a)+6'd1]};
  assign match_ext_a = ext_decode(
      view[6'(lit_a)+6'd3], view[6'(lit_a)+6'd4], view[6'(lit_a)+6'd5], view[6'(lit_a)+6'd6]
  );
  assign match_len_a = (nib_a == 4'hF) ? OUT_POS_W'(match_ext_a.value) + OUT_POS_W'(19) :
      OUT_POS_W'(nib_a) + OUT_POS_W'(4);
  assign match_hdr_a = (nib_a == 4'hF) ?
      IN_POS_W'(lit_a) + IN_POS_W'(match_ext_a.count) + IN_POS_W'(4) :
      IN_POS_W'(lit_a) + IN_POS_W'(3);
  assign match_at_a = out_r + OUT_POS_W'(lit_a);
  assign code_a = match_check(match_at_a, offset_a, match_len_a);

  // sequence B
  assign start_b = 6'(lit_a) + 6'd3;
  assign token_b = view[start_b];
  assign lit_b = token_b[7:4];
  assign nib_b = token_b[3:0];
  assign remain_b = remain - IN_POS_W'(start_b);
  assign out_b = match_at_a + match_len_a;
  assign offset_b = {view[start_b+6'(lit_b)+6'd2], view[start_b+6'(lit_b)+6'd1]};
  assign end_b = out_b + OUT_POS_W'(lit_b) + OUT_POS_W'(nib_b) + OUT_POS_W'(4);
  assign last_b = (remain_b == IN_POS_W'(lit_b) + IN_POS_W'(1)) &&
      (out_b + OUT_POS_W'(lit_b) == BLOCK_END);
  assign full_b = (remain_b >= IN_POS_W'(lit_b) + IN_POS_W'(3)) && (nib_b != 4'hF) && (match_check(
      out_b + OUT_POS_W'(lit_b), offset_b, OUT_POS_W'(nib_b) + OUT_POS_W'(4)
  ) == DEC_OK);

  always_comb begin
    for (int i = 0; i < WIN_BYTES; i++) begin
      data_b[i] = view[start_b+6'd1+6'(i)];
    end
  end

  // sequences C and D, positions summed from the nibbles so that one add follows out_r
  assign start_c = start_b + 6'd3;
  assign nib_c = view[start_c][3:0];
  assign advance_c = 7'(lit_a) + 7'(nib_a) + 7'(nib_b) + 7'd8;
  assign out_c = out_r + OUT_POS_W'(advance_c);
  assign offset_c = {view[start_c+6'd2], view[start_c+6'd1]};
  assign code_c = match_check(out_c, offset_c, OUT_POS_W'(nib_c) + OUT_POS_W'(4));
  assign full_c = full_b && (lit_b == '0) && (view[start_c][7:4] == '0) && (nib_c != 4'hF) &&
      (remain_b >= IN_POS_W'(6)) && (code_c == DEC_OK);

  assign start_d = start_b + 6'd6;
  assign nib_d = view[start_d][3:0];
  assign advance_d = advance_c + 7'(nib_c) + 7'd4;
  assign out_d = out_r + OUT_POS_W'(advance_d);
  assign offset_d = {view[start_d+6'd2], view[start_d+6'd1]};
  assign end_d = out_d + OUT_POS_W'(nib_d) + OUT_POS_W'(4);
  assign code_d = match_check(out_d, offset_d, OUT_POS_W'(nib_d) + OUT_POS_W'(4));
  assign full_d = full_c && (lit_a == '0) && (view[start_d][7:4] == '0) && (nib_d != 4'hF) &&
      (remain_b >= IN_POS_W'(9)) && (code_d == DEC_OK);

  // long literal run, the first chunk goes out with the token
  assign first_chunk = (lit_len_a >= OUT_POS_W'(WIN_BYTES)) ? 5'd16 : lit_len_a[4:0];
  assign first_end = lit_hdr_a + IN_POS_W'(first_chunk);

  always_comb begin
    for (int i = 0; i < WIN_BYTES; i++) begin
      first_data[i] = view[6'(lit_ext_a.count)+6'd2+6'(i)];
    end
  end

  // copy and match states
  assign chunk = (lit_rem_r >= OUT_POS_W'(WIN_BYTES)) ? 5'd16 : lit_rem_r[4:0];
  assign offset_copy = {view[6'(chunk)+6'd1], view[6'(chunk)]};
  assign end_copy = out_r + OUT_POS_W'(chunk) + OUT_POS_W'(nibble_r) + OUT_POS_W'(4);
  assign code_copy = match_check(
      out_r + OUT_POS_W'(chunk), offset_copy, OUT_POS_W'(nibble_r) + OUT_POS_W'(4)
  );
  assign match_copy = (nibble_r != 4'hF) && (remain >= IN_POS_W'(chunk) + IN_POS_W'(2)) &&
      (code_copy == DEC_OK);
  assign offset_m = {view[1], view[0]};
  assign match_ext_m = ext_decode(view[2], view[3], view[4], view[5]);
  assign match_len_m = (nibble_r == 4'hF) ? OUT_POS_W'(match_ext_m.value) + OUT_POS_W'(19) :
      OUT_POS_W'(nibble_r) + OUT_POS_W'(4);
  assign match_hdr_m = (nibble_r == 4'hF) ? IN_POS_W'(match_ext_m.count) + IN_POS_W'(3) :
      IN_POS_W'(2);
  assign code_m = match_check(out_r, offset_m, match_len_m);

  // run builders
  function automatic run_t lit_run(input logic [OUT_POS_W-1:0] len,
                                   input logic [OUT_POS_W-1:0] end_pos,
                                   input logic [WIN_BYTES-1:0][7:0] data);
    run_t run;
    run.kind = RUN_LIT;
    run.len = len;
    run.end_pos = end_pos;
    run.offset = '0;
    run.code = DEC_OK;
    run.data = data;
    return run;
  endfunction

  function automatic run_t match_run(input logic [OUT_POS_W-1:0] len,
                                     input logic [OUT_POS_W-1:0] end_pos,
                                     input logic [OFFSET_W-1:0] offset);
    run_t run;
    run.kind = RUN_MATCH;
    run.len = len;
    run.end_pos = end_pos;
    run.offset = offset;
    run.code = DEC_OK;
    run.data = '0;
    return run;
  endfunction

  function automatic run_t end_run(input dec_code_e code);
    run_t run;
    run.kind = RUN_END;
    run.len = '0;
    run.end_pos = '0;
    run.offset = '0;
    run.code = code;
    run.data = '0;
    return run;
  endfunction

  // decode
  always_comb begin
    state_nxt = state_r;
    pos_nxt = pos_r;
    out_nxt = out_r;
    lit_rem_nxt = lit_rem_r;
    nibble_nxt = nibble_r;
    runs = '0;
    push = '0;
    done = 1'b0;

    if (go) begin
      unique case (state_r)
        P_TOKEN: begin
          if (err_r) begin
            runs[0] = end_run(DEC_MEM);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (remain == '0) begin
            runs[0] = end_run((out_r == '0) ? DEC_SHORT : DEC_END_MATCH);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (lit_a == 4'hF) begin
            // long literal run, copied in the following cycles
            if (!lit_ext_a.found) begin
              runs[0] = end_run(DEC_OUT_OVERRUN);
              push = PUSH_W'(1);
              done = 1'b1;
            end else if (remain < lit_hdr_a) begin
              runs[0] = end_run(DEC_IN_OVERRUN);
              push = PUSH_W'(1);
              done = 1'b1;
            end else if ({1'b0, out_r} + {1'b0, lit_len_a} > (OUT_POS_W + 1)'(BLOCK_BYTES)) begin
              runs[0] = end_run(DEC_OUT_OVERRUN);
              push = PUSH_W'(1);
              done = 1'b1;
            end else if (remain - lit_hdr_a < IN_POS_W'(lit_len_a)) begin
              runs[0] = end_run(DEC_IN_OVERRUN);
              push = PUSH_W'(1);
              done = 1'b1;
            end else begin
              runs[0] =
                  lit_run(OUT_POS_W'(first_chunk), out_r + OUT_POS_W'(first_chunk), first_data);
              push = PUSH_W'(1);
              pos_nxt = pos_r + first_end;
              out_nxt = out_r + OUT_POS_W'(first_chunk);
              lit_rem_nxt = lit_len_a - OUT_POS_W'(first_chunk);
              nibble_nxt = nib_a;
              if (lit_len_a != OUT_POS_W'(first_chunk)) begin
                state_nxt = P_COPY;
              end else if (remain == first_end) begin
                runs[1] = end_run((out_nxt == BLOCK_END) ? DEC_OK : DEC_SHORT);
                push = PUSH_W'(2);
                done = 1'b1;
              end else begin
                state_nxt = P_MATCH;
              end
            end
          end else if (remain < IN_POS_W'(lit_a) + IN_POS_W'(1)) begin
            runs[0] = end_run(DEC_IN_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (match_at_a > BLOCK_END) begin
            runs[0] = end_run(DEC_OUT_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (remain == IN_POS_W'(lit_a) + IN_POS_W'(1)) begin
            // last sequence, literals only
            if (match_at_a != BLOCK_END) begin
              runs[0] = end_run(DEC_SHORT);
              push = PUSH_W'(1);
            end else if (lit_a == '0) begin
              runs[0] = end_run(DEC_OK);
              push = PUSH_W'(1);
            end else begin
              runs[0] = lit_run(OUT_POS_W'(lit_a), match_at_a, view[WIN_BYTES:1]);
              runs[1] = end_run(DEC_OK);
              push = PUSH_W'(2);
            end
            done = 1'b1;
          end else if (remain < IN_POS_W'(lit_a) + IN_POS_W'(3)) begin
            runs[0] = end_run(DEC_IN_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (nib_a == 4'hF && !match_ext_a.found) begin
            runs[0] = end_run(DEC_OUT_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (remain < match_hdr_a) begin
            runs[0] = end_run(DEC_IN_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (code_a != DEC_OK) begin
            runs[0] = end_run(code_a);
            push = PUSH_W'(1);
            done = 1'b1;
          end else begin
            // sequence A is whole, then try sequence B
            if (lit_a != '0) begin
              runs[push] = lit_run(OUT_POS_W'(lit_a), match_at_a, view[WIN_BYTES:1]);
              push = push + 1'b1;
            end
            runs[push] = match_run(match_len_a, out_b, OFFSET_W'(offset_a));
            push = push + 1'b1;
            pos_nxt = pos_r + match_hdr_a;
            out_nxt = out_b;
            if (nib_a != 4'hF && remain_b != '0 && lit_b != 4'hF) begin
              if (last_b) begin
                if (lit_b != '0) begin
                  runs[push] = lit_run(OUT_POS_W'(lit_b), out_b + OUT_POS_W'(lit_b), data_b);
                  push = push + 1'b1;
                end
                runs[push] = end_run(DEC_OK);
                push = push + 1'b1;
                done = 1'b1;
              end else if (full_b) begin
                if (lit_b != '0) begin
                  runs[push] = lit_run(OUT_POS_W'(lit_b), out_b + OUT_POS_W'(lit_b), data_b);
                  push = push + 1'b1;
                end
                runs[push] =
                    match_run(OUT_POS_W'(nib_b) + OUT_POS_W'(4), end_b, OFFSET_W'(offset_b));
                push = push + 1'b1;
                pos_nxt = pos_r + IN_POS_W'(start_b) + IN_POS_W'(lit_b) + IN_POS_W'(3);
                out_nxt = end_b;
                if (full_c) begin
                  runs[push] =
                      match_run(OUT_POS_W'(nib_c) + OUT_POS_W'(4), out_d, OFFSET_W'(offset_c));
                  push = push + 1'b1;
                  pos_nxt = pos_r + IN_POS_W'(start_d);
                  out_nxt = out_d;
                end
                if (full_d) begin
                  runs[push] =
                      match_run(OUT_POS_W'(nib_d) + OUT_POS_W'(4), end_d, OFFSET_W'(offset_d));
                  push = push + 1'b1;
                  pos_nxt = pos_r + IN_POS_W'(start_d) + IN_POS_W'(3);
                  out_nxt = end_d;
                end
              end
            end
          end
        end

        P_COPY: begin
          runs[0] = lit_run(OUT_POS_W'(chunk), out_r + OUT_POS_W'(chunk), view[WIN_BYTES-1:0]);
          push = PUSH_W'(1);
          pos_nxt = pos_r + IN_POS_W'(chunk);
          out_nxt = out_r + OUT_POS_W'(chunk);
          lit_rem_nxt = lit_rem_r - OUT_POS_W'(chunk);
          if (lit_rem_r == OUT_POS_W'(chunk)) begin
            if (raw_r || remain == IN_POS_W'(chunk)) begin
              runs[1] = end_run((out_nxt == BLOCK_END) ? DEC_OK : DEC_SHORT);
              push = PUSH_W'(2);
              done = 1'b1;
            end else if (match_copy) begin
              // offset right after the literals, taken in the same cycle
              runs[1] =
                  match_run(OUT_POS_W'(nibble_r) + OUT_POS_W'(4), end_copy, OFFSET_W'(offset_copy));
              push = PUSH_W'(2);
              pos_nxt = pos_r + IN_POS_W'(chunk) + IN_POS_W'(2);
              out_nxt = end_copy;
              state_nxt = P_TOKEN;
            end else begin
              state_nxt = P_MATCH;
            end
          end
        end

        P_MATCH: begin
          if (remain < IN_POS_W'(2)) begin
            runs[0] = end_run(DEC_IN_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (nibble_r == 4'hF && !match_ext_m.found) begin
            runs[0] = end_run(DEC_OUT_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (remain < match_hdr_m) begin
            runs[0] = end_run(DEC_IN_OVERRUN);
            push = PUSH_W'(1);
            done = 1'b1;
          end else if (code_m != DEC_OK) begin
            runs[0] = end_run(code_m);
            push = PUSH_W'(1);
            done = 1'b1;
          end else begin
            runs[0] = match_run(match_len_m, out_r + match_len_m, OFFSET_W'(offset_m));
            push = PUSH_W'(1);
            pos_nxt = pos_r + match_hdr_m;
            out_nxt = out_r + match_len_m;
            state_nxt = P_TOKEN;
          end
        end

        default: begin
        end
      endcase
    end

    if (done) begin
      state_nxt = P_IDLE;
    end
  end

  // input beats, two ahead of the position
  assign beat_pop = go && !done && (pos_nxt[IN_POS_W-1:6] != pos_r[IN_POS_W-1:6]);
  assign beat_count_pop = beat_count_r - {1'b0, beat_pop};
  assign beat_push = inflight_r && !i_start;
  assign read_issue = i_start ||
      ((state_r != P_IDLE) && ({1'b0, beat_count_pop} + {2'b00, inflight_r} < 3'd3));
  assign o_ram_re = read_issue;
  assign o_ram_addr = i_start ? i_job.base : base_r + 6'(read_beat_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= P_IDLE;
      beat_count_r <= '0;
      read_beat_r <= '0;
      inflight_r <= 1'b0;
      err_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      inflight_r <= read_issue;
      if (i_start) begin
        state_r <= i_job.raw ? P_COPY : P_TOKEN;
        beat_count_r <= '0;
        read_beat_r <= BEAT_W'(1);
        err_r <= i_job.err;
      end else begin
        beat_count_r <= beat_count_pop + {1'b0, beat_push};
        if (read_issue && read_beat_r != LAST_BEAT) begin
          read_beat_r <= read_beat_r + 1'b1;
        end
      end
    end
  end

  // job fields and beat storage
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      base_r <= i_job.base;
      pos_r <= IN_POS_W'(i_job.first);
      end_r <= IN_POS_W'(i_job.first) + (i_job.raw ? IN_POS_W'(BLOCK_BYTES) : IN_POS_W'(i_job.len));
      out_r <= '0;
      raw_r <= i_job.raw;
      lit_rem_r <= OUT_POS_W'(BLOCK_BYTES);
      nibble_r <= '0;
    end else begin
      pos_r <= pos_nxt;
      out_r <= out_nxt;
      lit_rem_r <= lit_rem_nxt;
      nibble_r <= nibble_nxt;
    end

    if (beat_pop) begin
      beat_r[0] <= beat_r[1];
      beat_r[1] <= beat_r[2];
    end
    if (beat_push) begin
      beat_r[beat_count_pop] <= i_ram_rdata;
    end
  end

  assign o_ready = (state_r == P_IDLE);
  assign o_release = done;
  assign o_push = push;
  assign o_runs = runs;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == P_IDLE)
  else $error("bic_lz4_dec_parse: start while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != P_IDLE |-> pos_r <= end_r)
  else $error("bic_lz4_dec_parse: position past the end of the input");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != P_IDLE |-> out_r <= BLOCK_END)
  else $error("bic_lz4_dec_parse: output position past the block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat_push && beat_count_pop == 2'd3))
  else $error("bic_lz4_dec_parse: beat buffer overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) push != '0 |-> i_space)
  else $error("bic_lz4_dec_parse: runs pushed without space");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && state_r == P_COPY |-> chunk != '0)
  else $error("bic_lz4_dec_parse: empty literal chunk");
`endif

endmodule

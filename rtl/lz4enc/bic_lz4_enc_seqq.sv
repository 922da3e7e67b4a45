module bic_lz4_enc_seqq
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
#(
    parameter int DEPTH = SEQ_DEPTH
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic     [         1:0] i_push,
    input  enc_seq_t [SEQ_PUSH-1:0] i_seq,
    output logic                    o_room,
    output logic     [         1:0] o_avail,
    output enc_seq_t [SEQ_PUSH-1:0] o_seq,
    input  logic     [         1:0] i_pop
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam logic [FILL_W-1:0] ROOM_LIMIT = FILL_W'(DEPTH - SEQ_PUSH);

  enc_seq_t [DEPTH-1:0] entry_r;
  logic [INDEX_W-1:0] write_r;
  logic [INDEX_W-1:0] read_r;
  logic [FILL_W-1:0] count_r;
  logic [FILL_W-1:0] count_nxt;
  logic room_r;

  assign count_nxt = count_r + FILL_W'(i_push) - FILL_W'(i_pop);

  // room is registered for a full push, so the scan pipeline sees it from a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
      read_r  <= '0;
      count_r <= '0;
      room_r  <= 1'b0;
    end else begin
      write_r <= write_r + INDEX_W'(i_push);
      read_r  <= read_r + INDEX_W'(i_pop);
      count_r <= count_nxt;
      room_r  <= (count_nxt <= ROOM_LIMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SEQ_PUSH; k++) begin
      if (i_push > 2'(k)) begin
        entry_r[write_r+INDEX_W'(k)] <= i_seq[k];
      end
    end
  end

  // the two oldest entries
  assign o_room  = room_r;
  assign o_avail = (count_r >= FILL_W'(SEQ_PUSH)) ? 2'(SEQ_PUSH) : 2'(count_r);
  for (genvar k = 0; k < SEQ_PUSH; k++) begin : g_head
    assign o_seq[k] = entry_r[read_r+INDEX_W'(k)];
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push != 2'd0 |-> room_r)
  else $error("bic_lz4_enc_seqq: push without room");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FILL_W'(DEPTH))
  else $error("bic_lz4_enc_seqq: overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop <= o_avail)
  else $error("bic_lz4_enc_seqq: pop beyond the filled entries");
`endif

endmodule

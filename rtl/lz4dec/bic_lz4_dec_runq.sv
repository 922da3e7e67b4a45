module bic_lz4_dec_runq
  import bic_lz4_dec_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [ $clog2(RUNS+1)-1:0] i_push,
    input  run_t [           RUNS-1:0] i_runs,
    output logic                       o_space,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output run_t [           RUNS-1:0] o_heads,
    input  logic [ $clog2(RUNS+1)-1:0] i_pop
);

  localparam int SLOTS = DEPTH / RUNS;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Entry i sits in bank i % RUNS at slot i / RUNS, so each bank takes at most one push
  // and gives one head a cycle. Every bank and slot position is one-hot, so the steering
  // is an and-or behind flops and no pointer has to be decoded.
  run_t [   RUNS-1:0][SLOTS-1:0] entry_r;
  logic [   RUNS-1:0][SLOTS-1:0] write_slot_r;
  logic [   RUNS-1:0][SLOTS-1:0] read_slot_r;
  logic [   RUNS-1:0]            write_bank_r;
  logic [   RUNS-1:0]            read_bank_r;
  logic [COUNT_W-1:0]            count_r;

  logic [   RUNS-1:0]            push_lane;
  logic [   RUNS-1:0]            pop_lane;
  logic [   RUNS-1:0]            bank_push;
  logic [   RUNS-1:0]            bank_pop;
  run_t [   RUNS-1:0]            bank_run;
  run_t [   RUNS-1:0]            bank_head;

  // lanes taken this cycle
  always_comb begin
    for (int k = 0; k < RUNS; k++) begin
      push_lane[k] = k < 32'(i_push);
      pop_lane[k]  = k < 32'(i_pop);
    end
  end

  // lanes to banks
  always_comb begin
    bank_run  = '0;
    bank_push = '0;
    bank_pop  = '0;
    for (int b = 0; b < RUNS; b++) begin
      for (int k = 0; k < RUNS; k++) begin
        if (write_bank_r[(b+RUNS-k)%RUNS]) begin
          bank_run[b]  = bank_run[b] | i_runs[k];
          bank_push[b] = bank_push[b] | push_lane[k];
        end
        if (read_bank_r[(b+RUNS-k)%RUNS]) begin
          bank_pop[b] = bank_pop[b] | pop_lane[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < RUNS; b++) begin
        write_slot_r[b] <= SLOTS'(1);
        read_slot_r[b]  <= SLOTS'(1);
      end
      write_bank_r <= RUNS'(1);
      read_bank_r <= RUNS'(1);
      count_r <= '0;
    end else begin
      for (int b = 0; b < RUNS; b++) begin
        if (bank_push[b]) begin
          write_slot_r[b] <= SLOTS'({write_slot_r[b], write_slot_r[b][SLOTS-1]});
        end
        if (bank_pop[b]) begin
          read_slot_r[b] <= SLOTS'({read_slot_r[b], read_slot_r[b][SLOTS-1]});
        end
      end
      write_bank_r <= (write_bank_r << i_push) | (write_bank_r >> (RUNS - 32'(i_push)));
      read_bank_r <= (read_bank_r << i_pop) | (read_bank_r >> (RUNS - 32'(i_pop)));
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < RUNS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (bank_push[b] && write_slot_r[b][s]) begin
          entry_r[b][s] <= bank_run[b];
        end
      end
    end
  end

  // bank (read position + k) % RUNS to head k
  always_comb begin
    bank_head = '0;
    o_heads   = '0;
    for (int b = 0; b < RUNS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (read_slot_r[b][s]) begin
          bank_head[b] = bank_head[b] | entry_r[b][s];
        end
      end
    end
    for (int k = 0; k < RUNS; k++) begin
      for (int b = 0; b < RUNS; b++) begin
        if (read_bank_r[(b+RUNS-k)%RUNS]) begin
          o_heads[k] = o_heads[k] | bank_head[b];
        end
      end
    end
  end

  assign o_space = (count_r <= COUNT_W'(DEPTH - RUNS));
  assign o_count = count_r;

  if (DEPTH % RUNS != 0) begin : g_depth_check
    $error("bic_lz4_dec_runq: DEPTH must be a multiple of RUNS");
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push != '0 |-> o_space)
  else $error("bic_lz4_dec_runq: push without space");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(i_push) <= RUNS && 32'(i_pop) <= RUNS)
  else $error("bic_lz4_dec_runq: more than RUNS pushes or pops");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(i_pop) <= count_r)
  else $error("bic_lz4_dec_runq: pop of more runs than held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("bic_lz4_dec_runq: count past depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(write_bank_r))
  else $error("bic_lz4_dec_runq: write bank not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(read_bank_r))
  else $error("bic_lz4_dec_runq: read bank not one-hot");

  for (genvar b = 0; b < RUNS; b++) begin : g_slot_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(write_slot_r[b]))
    else $error("bic_lz4_dec_runq: write slot not one-hot");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(read_slot_r[b]))
    else $error("bic_lz4_dec_runq: read slot not one-hot");
  end
`endif

endmodule

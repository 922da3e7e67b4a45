module bic_host_pipe_load
  import bic_pkg::*;
  import bic_host_pkg::*;
#(
    parameter  int DISPATCH_DEPTH = 8,
    localparam int FILL_W         = $clog2(DISPATCH_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mc_hold,

    // sources, highest first
    input  logic                    i_replay_valid,
    input  logic       [ TAG_W-1:0] i_replay_tag,
    input  logic       [PAGE_W-1:0] i_replay_page,
    input  logic       [LINE_W-1:0] i_replay_line_lo,
    input  logic       [LINE_W-1:0] i_replay_line_hi,
    input  logic       [ SEQ_W-1:0] i_replay_seq,
    input  logic                    i_replay_err,
    input  err_cause_e              i_replay_cause,
    output logic                    o_take_replay,
    input  logic                    i_mg_op_valid,
    input  mig_op_t                 i_mg_op,
    output logic                    o_mg_op_ready,
    input  logic                    i_iq_valid,
    input  host_req_t               i_iq,
    output logic                    o_iq_ready,
    output logic                    o_take_intake,
    input  logic       [ SEQ_W-1:0] i_load_seq,
    input  logic                    i_load_stop,
    input  logic                    i_backlog_any,

    // host ops of each direction in stages 1 to 3, and the dispatch FIFO fill
    input logic [       1:0] i_reads_in_flight,
    input logic [       1:0] i_writes_in_flight,
    input logic [FILL_W-1:0] i_rd_count,
    input logic [FILL_W-1:0] i_wr_count,

    // a hit counts once per accepted request
    input logic             i_counted,
    input logic [TAG_W-1:0] i_counted_tag,

    output logic      o_load_valid,
    output stage_op_t o_load_op
);

  logic            run_r;
  logic            mig_turn_r;
  logic            room_read;
  logic            room_write;
  logic            can_load;
  logic            take_mig;
  logic [TAGS-1:0] counted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // every host op of a direction in flight may still need a dispatch FIFO slot
  assign room_read = (i_rd_count + FILL_W'(i_reads_in_flight)) < FILL_W'(DISPATCH_DEPTH);
  assign room_write = (i_wr_count + FILL_W'(i_writes_in_flight)) < FILL_W'(DISPATCH_DEPTH);

  // A migration op that waited behind a replay goes first in the next load cycle. Retry and
  // fill wake-ups can keep a replay ready in every cycle, and a commit stuck behind them
  // would keep its pins and slot, which is what those replays wait for.
  assign can_load = run_r && !i_mc_hold;
  assign o_take_replay = can_load && i_replay_valid &&
      (i_replay_tag[TAG_W-1] ? room_write : room_read) && !(mig_turn_r && i_mg_op_valid);
  assign o_mg_op_ready = can_load && !o_take_replay;
  assign take_mig = o_mg_op_ready && i_mg_op_valid;
  assign o_iq_ready = can_load && !i_replay_valid && !i_mg_op_valid && room_read && room_write &&
      !i_load_stop && !i_backlog_any;
  assign o_take_intake = o_iq_ready && i_iq_valid;
  assign o_load_valid = o_take_replay || take_mig || o_take_intake;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mig_turn_r <= 1'b0;
    end else if (can_load) begin
      mig_turn_r <= o_take_replay && i_mg_op_valid;
    end
  end

  always_comb begin
    o_load_op = '0;
    if (o_take_replay) begin
      o_load_op.host    = 1'b1;
      o_load_op.op      = i_replay_tag[TAG_W-1] ? OP_HOST_WRITE : OP_HOST_READ;
      o_load_op.tag     = i_replay_tag;
      o_load_op.write   = i_replay_tag[TAG_W-1];
      o_load_op.page    = i_replay_page;
      o_load_op.line_lo = i_replay_line_lo;
      o_load_op.line_hi = i_replay_line_hi;
      o_load_op.seq     = i_replay_seq;
      o_load_op.err     = i_replay_err;
      o_load_op.cause   = i_replay_cause;
      o_load_op.cache   = !i_replay_err;
      o_load_op.count   = !counted_r[i_replay_tag];
    end else if (take_mig) begin
      o_load_op.op    = i_mg_op.op;
      o_load_op.page  = i_mg_op.page;
      o_load_op.slot  = i_mg_op.slot;
      o_load_op.entry = i_mg_op.entry;
      o_load_op.cache = 1'b1;
    end else begin
      o_load_op.host    = 1'b1;
      o_load_op.op      = i_iq.write ? OP_HOST_WRITE : OP_HOST_READ;
      o_load_op.tag     = i_iq.tag;
      o_load_op.write   = i_iq.write;
      o_load_op.page    = i_iq.page;
      o_load_op.line_lo = i_iq.line_lo;
      o_load_op.line_hi = i_iq.line_hi;
      o_load_op.seq     = i_load_seq;
      o_load_op.cache   = 1'b1;
      o_load_op.count   = 1'b1;
    end
  end

  // also set when stage 2 parked the request, because the cache counted its hit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r <= '0;
    end else begin
      if (o_take_intake) begin
        counted_r[i_iq.tag] <= 1'b0;
      end
      if (i_counted) begin
        counted_r[i_counted_tag] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_r |-> !o_iq_ready && !o_mg_op_ready)
  else $error("bic_host_pipe_load: intake ready out of reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_intake |-> !i_backlog_any)
  else $error("bic_host_pipe_load: intake while error records wait");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_take_replay, take_mig, o_take_intake}
  ))
  else $error("bic_host_pipe_load: two sources loaded in one cycle");
`endif

endmodule

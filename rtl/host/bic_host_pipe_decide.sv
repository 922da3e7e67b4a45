module bic_host_pipe_decide
  import bic_pkg::*;
  import bic_host_pkg::*;
#(
    parameter int DISPATCH_DEPTH = 8,
    localparam int FILL_W = $clog2(DISPATCH_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fatal,

    // stage 3 operation and its cache response
    input logic                  i_s3_valid,
    input logic                  i_s3_killed,
    /* verilator lint_off UNUSEDSIGNAL */  // stage 3 needs neither the age nor the op's entry
    input stage_op_t             i_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the way is the cache's own business
    input mc_rsp_t               i_mc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [SLOTS-1:0] i_slot_match,

    // parking and slot creation
    output logic                    o_park_valid,
    output logic       [       1:0] o_park_kind,
    output logic       [ TAG_W-1:0] o_park_index,
    output logic                    o_create_valid,
    output logic       [SLOT_W-1:0] o_create_slot,
    output logic                    o_error,
    output err_cause_e              o_error_cause,

    // completions and write grants to the front end
    output logic                  o_cpl_valid,
    output logic                  o_cpl_zero,
    output logic [AXI_RESP_W-1:0] o_cpl_resp,
    output logic                  o_wgrant_valid,
    output logic [     TAG_W-1:0] o_wgrant_tag,

    // memory requests
    output logic                  o_rd_req_valid,
    output mem_req_t              o_rd_req,
    input  logic                  i_rd_req_ready,
    output logic                  o_wr_req_valid,
    output mem_req_t              o_wr_req,
    input  logic                  i_wr_req_ready,
    output logic     [FILL_W-1:0] o_rd_count,
    output logic     [FILL_W-1:0] o_wr_count,

    // cold reads
    output logic o_cold_valid,

    // migration engine
    input  logic                     i_mg_host_slot_ok,
    input  logic        [SLOT_W-1:0] i_mg_host_slot,
    output logic                     o_mg_claim_valid,
    output mig_kind_e                o_mg_claim_kind,
    output logic        [       1:0] o_mg_claim_block,
    output logic                     o_mc_s3_pin,
    output logic                     o_mg_op_rsp_valid,
    output mig_op_rsp_t              o_mg_op_rsp,
    output logic        [ SLOTS-1:0] o_mg_host_write,

    // hotness of every counted hit
    output logic               o_counted,
    output logic               o_hot_valid,
    output logic  [PAGE_W-1:0] o_hot_page,
    output tier_e              o_hot_tier,
    output logic  [ HOT_W-1:0] o_hot_count,

    output logic             o_idle,
    output logic [STATS-1:0] o_stat,

    /* verilator lint_off UNUSEDSIGNAL */  // for assertions only
    input logic [ TAGS-1:0]           i_issued,
    input logic [SLOTS-1:0]           i_slot_live,
    input logic [SLOTS-1:0][TAGS-1:0] i_slot_members
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic s3_host;
  logic s3_mig;
  logic s3_slot_hit;
  logic [SLOT_W-1:0] s3_slot;
  logic claim_allowed;
  decision_e decision;
  err_cause_e decision_cause;
  logic pin_create;
  logic pin_duplicate;
  tier_e s3_tier;

  assign s3_host = i_s3_valid && i_s3.host && !i_s3_killed;
  assign s3_mig = i_s3_valid && !i_s3.host;
  assign s3_slot_hit = |i_slot_match;
  assign s3_tier = i_mc_rsp.entry.tier;
  assign claim_allowed = i_mg_host_slot_ok && i_mc_rsp.pin_ok;

  always_comb begin
    s3_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (i_slot_match[s]) begin
        s3_slot = SLOT_W'(s);
      end
    end
  end

  // decision on the entry
  always_comb begin
    decision = DECIDE_NONE;
    decision_cause = ERR_NONE;
    if (s3_host) begin
      if (i_s3.err) begin
        decision = DECIDE_ERROR;
        decision_cause = i_s3.cause;
      end else if (i_fatal) begin
        decision = DECIDE_ERROR;
        decision_cause = ERR_FATAL_STATE;
      end else begin
        case (i_mc_rsp.status)
          MC_HIT: begin
            decision = DECIDE_ERROR;
            decision_cause = ERR_META;
            if (!i_s3.write && s3_tier == TIER_COLD) begin
              // a page under promotion is read from its extent until the commit
              decision = DECIDE_COLD;
            end else if (s3_slot_hit) begin
              // a page under migration: writes wait unless the frame stays valid
              if (i_s3.write) begin
                if (s3_tier == TIER_HOT) begin
                  decision = DECIDE_WRITE;
                end else if (s3_tier == TIER_ZERO || s3_tier == TIER_COLD) begin
                  decision = DECIDE_PARK_SLOT;
                end
              end else if (s3_tier == TIER_ZERO) begin
                decision = DECIDE_ZERO;
              end else if (s3_tier == TIER_HOT) begin
                decision = DECIDE_READ;
              end
            end else begin
              case (s3_tier)
                TIER_ZERO: begin
                  if (!i_s3.write) begin
                    decision = DECIDE_ZERO;
                  end else begin
                    decision = claim_allowed ? DECIDE_CLAIM : DECIDE_PARK_RETRY;
                  end
                end
                TIER_HOT: decision = i_s3.write ? DECIDE_WRITE : DECIDE_READ;
                TIER_COLD: decision = claim_allowed ? DECIDE_CLAIM : DECIDE_PARK_RETRY;
                default:  ;
              endcase
            end
          end
          MC_MISS: decision = DECIDE_PARK_MSHR;
          MC_RETRY, MC_PIN_NO: decision = DECIDE_PARK_RETRY;
          default: begin
            decision = DECIDE_ERROR;
            decision_cause = ERR_META;
          end
        endcase
      end
    end
  end

  assign o_error = decision == DECIDE_ERROR;
  assign o_error_cause = decision_cause;

  // parking
  always_comb begin
    o_park_valid = 1'b0;
    o_park_kind  = PARK_RETRY;
    o_park_index = '0;
    case (decision)
      DECIDE_PARK_MSHR: begin
        o_park_valid = 1'b1;
        o_park_kind  = PARK_MSHR;
        o_park_index = TAG_W'(i_mc_rsp.mshr);
      end
      DECIDE_PARK_RETRY: begin
        o_park_valid = 1'b1;
      end
      DECIDE_PARK_SLOT: begin
        o_park_valid = 1'b1;
        o_park_kind  = PARK_SLOT;
        o_park_index = TAG_W'(s3_slot);
      end
      DECIDE_CLAIM: begin
        o_park_valid = 1'b1;
        o_park_kind  = PARK_SLOT;
        o_park_index = TAG_W'(i_mg_host_slot);
      end
      default: ;
    endcase
  end

  // claim of a host slot
  assign o_mg_claim_valid = decision == DECIDE_CLAIM;
  assign o_mg_claim_kind = (s3_tier == TIER_COLD) ? MIG_KIND_WPROMO : MIG_KIND_ZFILL;
  assign o_mg_claim_block = i_s3.line_lo[LINE_W-1-:$bits(o_mg_claim_block)];

  // migration op responses; a pin of a page that already has a slot is refused
  assign pin_create = s3_mig && i_s3.op == OP_MIG_PIN && i_mc_rsp.status == MC_HIT &&
      i_mc_rsp.pinned && !s3_slot_hit;
  assign pin_duplicate = s3_mig && i_s3.op == OP_MIG_PIN && i_mc_rsp.status == MC_HIT &&
      s3_slot_hit;

  // the cache sets a pin only for a slot created here
  assign o_mc_s3_pin = o_mg_claim_valid || pin_create;
  assign o_mg_op_rsp_valid = s3_mig;
  assign o_mg_op_rsp.slot = i_s3.slot;
  assign o_mg_op_rsp.status = pin_duplicate ? MC_PIN_NO : i_mc_rsp.status;
  assign o_mg_op_rsp.entry = i_mc_rsp.entry;

  assign o_create_valid = o_mg_claim_valid || pin_create;
  assign o_create_slot = o_mg_claim_valid ? i_mg_host_slot : i_s3.slot;

  // completions at stage 3 are access done
  assign o_cpl_valid = decision == DECIDE_ZERO || decision == DECIDE_ERROR;
  assign o_cpl_zero = decision == DECIDE_ZERO;
  assign o_cpl_resp = (decision == DECIDE_ZERO) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;

  assign o_cold_valid = decision == DECIDE_COLD;

  // memory request, frames are 4 KB aligned
  mem_req_t s3_mem_req;
  logic rd_fifo_valid;
  logic rd_fifo_ready;
  mem_req_t rd_fifo_data;
  logic wr_fifo_valid;
  logic wr_fifo_ready;
  mem_req_t wr_fifo_data;
  logic rd_push;
  logic wr_push;

  always_comb begin
    s3_mem_req.addr = ptr_addr(i_mc_rsp.entry.loc) |
        MEM_ADDR_W'({i_s3.line_lo, {LINE_OFS_W{1'b0}}});
    s3_mem_req.len = AXI_LEN_W'(i_s3.line_hi - i_s3.line_lo);
    s3_mem_req.cls = CLS_HOST;
    s3_mem_req.ctx = CTX_W'(i_s3.tag);
  end

  // dispatch with bypass while the FIFO is empty
  assign rd_push = decision == DECIDE_READ && (rd_fifo_valid || !i_rd_req_ready);
  assign wr_push = decision == DECIDE_WRITE && (wr_fifo_valid || !i_wr_req_ready);
  assign o_rd_req_valid = rd_fifo_valid || decision == DECIDE_READ;
  assign o_rd_req = rd_fifo_valid ? rd_fifo_data : s3_mem_req;
  assign o_wr_req_valid = wr_fifo_valid || decision == DECIDE_WRITE;
  assign o_wr_req = wr_fifo_valid ? wr_fifo_data : s3_mem_req;
  assign o_wgrant_valid = o_wr_req_valid && i_wr_req_ready;
  assign o_wgrant_tag = o_wr_req.ctx[TAG_W-1:0];

  bic_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(DISPATCH_DEPTH)
  ) u_rd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_push),
      .o_ready(rd_fifo_ready),
      .i_data (s3_mem_req),
      .o_valid(rd_fifo_valid),
      .i_ready(i_rd_req_ready),
      .o_data (rd_fifo_data),
      .o_count(o_rd_count)
  );

  bic_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(DISPATCH_DEPTH)
  ) u_wr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_push),
      .o_ready(wr_fifo_ready),
      .i_data (s3_mem_req),
      .o_valid(wr_fifo_valid),
      .i_ready(i_wr_req_ready),
      .o_data (wr_fifo_data),
      .o_count(o_wr_count)
  );

  assign o_idle = !rd_fifo_valid && !wr_fifo_valid;

  // statistics, hotness and host write notices, registered
  logic [STATS-1:0] stat_nxt;
  logic [STATS-1:0] stat_r;
  logic [SLOTS-1:0] host_write_r;
  logic hot_valid_r;
  logic [PAGE_W-1:0] hot_page_r;
  tier_e hot_tier_r;
  logic [HOT_W-1:0] hot_count_r;

  always_comb begin
    stat_nxt = '0;
    stat_nxt[STAT_RD_ZERO] = decision == DECIDE_ZERO;
    stat_nxt[STAT_RD_HOT] = decision == DECIDE_READ;
    stat_nxt[STAT_RD_COLD] = decision == DECIDE_COLD;
    stat_nxt[STAT_WR_HOT] = decision == DECIDE_WRITE;
    stat_nxt[STAT_WR_ZERO] = decision == DECIDE_CLAIM && s3_tier == TIER_ZERO;
    stat_nxt[STAT_WR_COLD] = i_s3.write && s3_tier == TIER_COLD && i_mc_rsp.status == MC_HIT &&
        ((decision == DECIDE_ERROR && decision_cause == ERR_META) || decision == DECIDE_CLAIM);
  end

  // the cache counted the hit even when stage 2 parked the request
  assign o_counted = i_s3_valid && i_s3.host && i_s3.cache && i_s3.count &&
      i_mc_rsp.status == MC_HIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r       <= '0;
      host_write_r <= '0;
      hot_valid_r  <= 1'b0;
    end else begin
      stat_r <= stat_nxt;
      // a write to the frame abandons a demotion, and a parked one raises a promotion's class
      host_write_r <= (decision == DECIDE_WRITE || decision == DECIDE_PARK_SLOT) ?
          i_slot_match : '0;
      hot_valid_r <= o_counted;
    end
  end

  always_ff @(posedge i_clk) begin
    hot_page_r  <= i_s3.page;
    hot_tier_r  <= s3_tier;
    hot_count_r <= i_mc_rsp.entry.hot;
  end

  assign o_stat = stat_r;
  assign o_mg_host_write = host_write_r;
  assign o_hot_valid = hot_valid_r;
  assign o_hot_page = hot_page_r;
  assign o_hot_tier = hot_tier_r;
  assign o_hot_count = hot_count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_push |-> rd_fifo_ready)
  else $error("bic_host_pipe_decide: read dispatch FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_push |-> wr_fifo_ready)
  else $error("bic_host_pipe_decide: write dispatch FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("bic_host_pipe_decide: read request dropped before its handshake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("bic_host_pipe_decide: write request dropped before its handshake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_host |-> i_issued[i_s3.tag])
  else $error("bic_host_pipe_decide: stage 3 request is not issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_fifo_valid |->
      i_issued[rd_fifo_data.ctx[TAG_W-1:0]])
  else $error("bic_host_pipe_decide: queued read is not issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fifo_valid |->
      i_issued[wr_fifo_data.ctx[TAG_W-1:0]])
  else $error("bic_host_pipe_decide: queued write is not issued");

  // no memory request for a page whose slot holds its writes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision == DECIDE_WRITE && s3_slot_hit |-> s3_tier == TIER_HOT)
  else $error("bic_host_pipe_decide: write dispatched to a page held by its slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decision == DECIDE_READ || decision == DECIDE_COLD || decision == DECIDE_WRITE) &&
      s3_slot_hit |-> i_slot_members[s3_slot][i_s3.tag])
  else $error("bic_host_pipe_decide: dispatch to a page under migration outside its member set");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision == DECIDE_READ || decision == DECIDE_WRITE |->
      i_mc_rsp.entry.loc[UNIT_OFS_W-LINE_OFS_W-1:0] == '0)
  else $error("bic_host_pipe_decide: hot frame not 4 KB aligned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mg_claim_valid |->
      i_mg_host_slot_ok && i_mc_rsp.pin_ok && !s3_slot_hit && !i_slot_live[i_mg_host_slot])
  else $error("bic_host_pipe_decide: claim without a free host slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pin_create |-> !i_slot_live[i_s3.slot])
  else $error("bic_host_pipe_decide: pin of a live slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_mig && i_s3.op == OP_MIG_PIN && o_mg_op_rsp.status == MC_HIT |-> o_mc_s3_pin)
  else $error("bic_host_pipe_decide: pin granted to the engine but not set in the cache");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cold_valid |-> !i_s3.tag[TAG_W-1])
  else $error("bic_host_pipe_decide: cold read for a write tag");

  // pin ownership: every pin in the cache belongs to exactly one live slot, and only that
  // slot unpins it
  logic [SLOTS-1:0] slot_pin_r;
  logic unpin_valid;

  assign unpin_valid = o_mg_op_rsp_valid && (i_s3.op == OP_MIG_WRITE || i_s3.op == OP_MIG_UNPIN) &&
      o_mg_op_rsp.status == MC_HIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_pin_r <= '0;
    end else begin
      if (unpin_valid) begin
        slot_pin_r[i_s3.slot] <= 1'b0;
      end
      if (o_mc_s3_pin) begin
        slot_pin_r[o_create_slot] <= 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mc_s3_pin == o_create_valid)
  else $error("bic_host_pipe_decide: slot created without its pin, or pin set without a slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mc_s3_pin |-> !i_slot_live[o_create_slot] && !s3_slot_hit)
  else $error("bic_host_pipe_decide: pin set for a page that a live slot holds");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s3_valid && i_s3.host && i_s3.cache && i_mc_rsp.status == MC_HIT && i_mc_rsp.pinned |->
      s3_slot_hit)
  else $error("bic_host_pipe_decide: page %0h pinned in the cache without a live slot", i_s3.page);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpin_valid |-> slot_pin_r[i_s3.slot])
  else $error("bic_host_pipe_decide: unpin by slot %0d that holds no pin", i_s3.slot);
`endif

endmodule

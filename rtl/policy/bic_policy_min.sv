module bic_policy_min
  import bic_pkg::*;
  import bic_policy_pkg::*;
#(
    parameter int ENTRIES = CAND_SLOTS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic [ENTRIES-1:0]            i_slot_valid,
    input  logic [ENTRIES-1:0][HOT_W-1:0] i_slot_count,
    input  logic                          i_write,
    input  logic [ CAND_W-1:0]            i_write_slot,
    output logic                          o_result_valid,
    output logic [ CAND_W-1:0]            o_result_slot
);

  localparam int STAGE1_NODES = ENTRIES / 8;
  localparam int STAGE2_NODES = STAGE1_NODES / 8;
  localparam int WARM_W = 2;
  localparam logic [WARM_W-1:0] WARM_DONE = WARM_W'(3);

  min_node_t [     ENTRIES-1:0] leaf;
  min_node_t [STAGE1_NODES-1:0] stage1_nxt;
  min_node_t [STAGE1_NODES-1:0] stage1_r;
  min_node_t [STAGE2_NODES-1:0] stage2_nxt;
  min_node_t [STAGE2_NODES-1:0] stage2_r;
  min_node_t                    result_nxt;
  min_node_t                    result_r;
  logic      [      WARM_W-1:0] warm_r;
  logic                         last_write_r;
  logic      [      CAND_W-1:0] last_write_slot_r;

  function automatic min_node_t mask_node(input min_node_t node, input logic write,
                                          input logic [CAND_W-1:0] write_slot);
    min_node_t masked_node;
    masked_node = node;
    if (write && (node.slot == write_slot)) begin
      masked_node.key.masked = 1'b1;
    end
    return masked_node;
  endfunction

  function automatic min_node_t min_of8(input min_node_t [7:0] nodes);
    min_node_t level1[4];
    min_node_t level2[2];
    for (int i = 0; i < 4; i++) begin
      level1[i] = min_pick(nodes[2*i], nodes[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level2[i] = min_pick(level1[2*i], level1[2*i+1]);
    end
    return min_pick(level2[0], level2[1]);
  endfunction

  // leaves, free slots first
  always_comb begin
    for (int s = 0; s < ENTRIES; s++) begin
      leaf[s].slot = CAND_W'(s);
      leaf[s].key.valid = i_slot_valid[s];
      leaf[s].key.count = i_slot_valid[s] ? i_slot_count[s] : '0;
      leaf[s].key.masked = 1'b0;
    end
  end

  // levels 1 to 3
  always_comb begin
    for (int n = 0; n < STAGE1_NODES; n++) begin
      stage1_nxt[n] = min_of8(leaf[8*n+:8]);
    end
  end

  // every stage masks against the registered write of the cycle before, so the table
  // write port is never on a compare path, and the result itself is checked against the
  // write of the cycle before it is used

  // levels 4 to 6
  always_comb begin
    min_node_t [STAGE1_NODES-1:0] masked;
    for (int n = 0; n < STAGE1_NODES; n++) begin
      masked[n] = mask_node(stage1_r[n], last_write_r, last_write_slot_r);
    end
    for (int n = 0; n < STAGE2_NODES; n++) begin
      stage2_nxt[n] = min_of8(masked[8*n+:8]);
    end
  end

  // levels 7 and 8
  always_comb begin
    min_node_t [STAGE2_NODES-1:0] masked;
    for (int n = 0; n < STAGE2_NODES; n++) begin
      masked[n] = mask_node(stage2_r[n], last_write_r, last_write_slot_r);
    end
    for (int width = STAGE2_NODES / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        masked[n] = min_pick(masked[2*n], masked[2*n+1]);
      end
    end
    result_nxt = masked[0];
  end

  always_ff @(posedge i_clk) begin
    stage1_r <= stage1_nxt;
    stage2_r <= stage2_nxt;
    result_r <= result_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_r <= 1'b0;
    end else begin
      last_write_r <= i_write;
    end
  end

  always_ff @(posedge i_clk) begin
    last_write_slot_r <= i_write_slot;
  end

  // a result is trusted once it was computed wholly after reset or clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      warm_r <= '0;
    end else if (warm_r != WARM_DONE) begin
      warm_r <= warm_r + 1'b1;
    end
  end

  assign o_result_valid = (warm_r == WARM_DONE) && !result_r.key.masked &&
      !(last_write_r && (last_write_slot_r == result_r.slot));
  assign o_result_slot = result_r.slot;

`ifndef SYNTHESIS
  // one write per cycle never masks every node of the last levels
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r == WARM_DONE |->
                   !result_r.key.masked)
  else $error("bic_policy_min: result masked");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid && result_r.key.valid |->
                   i_slot_valid[result_r.slot] && i_slot_count[result_r.slot] == result_r.key.count)
  else $error("bic_policy_min: result out of date");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid && !result_r.key.valid |->
                   !i_slot_valid[result_r.slot])
  else $error("bic_policy_min: free result names a valid slot");
`endif

endmodule

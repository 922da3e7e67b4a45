module bic_hazard_slots
  import bic_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // page compares
    input  logic [PAGE_W-1:0] i_s1_page,
    output logic [ SLOTS-1:0] o_s1_match,
    input  logic [PAGE_W-1:0] i_s3_page,
    output logic [ SLOTS-1:0] o_s3_match,

    // a request leaving stage 1 joins the sets of the slots it matched
    input logic             i_add_valid,
    input logic [TAG_W-1:0] i_add_tag,
    input logic [SLOTS-1:0] i_add_slots,

    // slot becomes visible
    input logic              i_create_valid,
    input logic [SLOT_W-1:0] i_create_slot,
    input logic [PAGE_W-1:0] i_create_page,
    input logic [  TAGS-1:0] i_create_members,

    input logic              i_release_valid,
    input logic [SLOT_W-1:0] i_release_slot,

    // requests that park or reach access done leave every set
    input logic [TAGS-1:0] i_unissue,

    output logic [SLOTS-1:0]           o_live,
    output logic [SLOTS-1:0][TAGS-1:0] o_members,
    output logic [SLOTS-1:0]           o_quiet
);

  logic [SLOTS-1:0] live_r;
  logic [SLOTS-1:0][PAGE_W-1:0] page_r;
  logic [SLOTS-1:0][TAGS-1:0] member_r;
  logic [SLOTS-1:0][TAGS-1:0] member_nxt;
  logic [TAGS-1:0] add_vector;

  // compares
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_s1_match[s] = live_r[s] && page_r[s] == i_s1_page;
      o_s3_match[s] = live_r[s] && page_r[s] == i_s3_page;
    end
  end

  // member sets
  always_comb begin
    add_vector = '0;
    if (i_add_valid) begin
      add_vector[i_add_tag] = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (i_release_valid && i_release_slot == SLOT_W'(s)) begin
        member_nxt[s] = '0;
      end else if (i_create_valid && i_create_slot == SLOT_W'(s)) begin
        member_nxt[s] = i_create_members & ~i_unissue;
      end else if (i_add_slots[s]) begin
        member_nxt[s] = (member_r[s] | add_vector) & ~i_unissue;
      end else begin
        member_nxt[s] = member_r[s] & ~i_unissue;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      member_r <= '0;
    end else begin
      member_r <= member_nxt;
      for (int s = 0; s < SLOTS; s++) begin
        if (i_release_valid && i_release_slot == SLOT_W'(s)) begin
          live_r[s] <= 1'b0;
        end else if (i_create_valid && i_create_slot == SLOT_W'(s)) begin
          live_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_create_valid) begin
      page_r[i_create_slot] <= i_create_page;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_quiet[s] = ~|member_r[s];
    end
  end

  assign o_live    = live_r;
  assign o_members = member_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_create_valid |-> !live_r[i_create_slot])
  else $error("bic_hazard_slots: second claim of a live slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> live_r[i_release_slot])
  else $error("bic_hazard_slots: release of a slot that is not live");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_create_valid && i_release_valid |-> i_create_slot != i_release_slot)
  else $error("bic_hazard_slots: claim and release of one slot in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add_valid |-> (i_add_slots & ~live_r) == '0)
  else $error("bic_hazard_slots: request joined a slot that is not live");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_create_valid |-> (o_s3_match == '0 ||
      i_create_page != i_s3_page))
  else $error("bic_hazard_slots: second slot for one page");

  generate
    for (genvar s = 0; s < SLOTS; s++) begin : gen_slot_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !live_r[s] |-> member_r[s] == '0)
      else $error("bic_hazard_slots: members in a free slot %0d", s);

      for (genvar t = s + 1; t < SLOTS; t++) begin : gen_pair
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            live_r[s] && live_r[t] |-> page_r[s] != page_r[t])
        else $error("bic_hazard_slots: slots %0d and %0d hold one page", s, t);
      end
    end
  endgenerate
`endif

endmodule

module bic_host_axi_order #(
    parameter  int TAGS    = 64,
    parameter  int ID_W    = 8,
    localparam int INDEX_W = $clog2(TAGS)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic               o_tag_avail,
    output logic [INDEX_W-1:0] o_new_tag,
    input  logic               i_accept,
    input  logic [   ID_W-1:0] i_accept_id,
    input  logic [   TAGS-1:0] i_ready,
    output logic               o_pick_valid,
    output logic [INDEX_W-1:0] o_pick_tag,
    input  logic               i_advance,
    input  logic [INDEX_W-1:0] i_advance_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // the order check only
    input  logic               i_start,
    input  logic [INDEX_W-1:0] i_start_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_release,
    input  logic [INDEX_W-1:0] i_release_tag,
    input  logic               i_cold,
    input  logic [INDEX_W-1:0] i_cold_tag,
    output logic               o_cold_chain,
    output logic [   ID_W-1:0] o_tag_id     [TAGS],
    output logic [   TAGS-1:0] o_busy,
    output logic [   TAGS-1:0] o_blocked
);

  logic [   TAGS-1:0] busy_r;
  logic [   TAGS-1:0] blocked_r;
  logic [   TAGS-1:0] youngest_r;
  logic [   TAGS-1:0] follower_valid_r;
  logic [   TAGS-1:0] chain_r;
  logic [   TAGS-1:0] lead_chain_r;
  logic [INDEX_W-1:0] follower_r       [TAGS];
  logic [   ID_W-1:0] id_r             [TAGS];
  logic [   TAGS-1:0] leader;
  logic               new_blocked;
  logic               new_chain;
  logic [INDEX_W-1:0] pointer_r;
  logic [   TAGS-1:0] pick_req;
  logic [   TAGS-1:0] pick_upper;
  logic               pick_upper_valid;
  logic [INDEX_W-1:0] pick_upper_tag;
  logic [INDEX_W-1:0] pick_any_tag;

  bic_host_axi_prio #(
      .WIDTH  (TAGS),
      .HIGHEST(1'b0)
  ) u_free_tag (
      .i_req  (~busy_r),
      .o_valid(o_tag_avail),
      .o_index(o_new_tag)
  );

  // A tag is in a cold chain once it is a cold read and every older busy tag of its ID is
  // one as well, because those were all queued for decoding before it.
  assign o_cold_chain = !blocked_r[i_cold_tag] || lead_chain_r[i_cold_tag];
  assign new_chain = |(leader & chain_r) || (i_cold && o_cold_chain && leader[i_cold_tag]);

  // a new tag follows the youngest busy tag of its ID, unless that one is released now
  always_comb begin
    new_blocked = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      leader[tag] = busy_r[tag] && youngest_r[tag] && (id_r[tag] == i_accept_id);
      if (leader[tag] && !(i_release && i_release_tag == INDEX_W'(tag))) begin
        new_blocked = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r           <= '0;
      blocked_r        <= '0;
      youngest_r       <= '0;
      follower_valid_r <= '0;
      chain_r          <= '0;
      lead_chain_r     <= '0;
    end else begin
      if (i_release) begin
        busy_r[i_release_tag] <= 1'b0;
        if (follower_valid_r[i_release_tag]) begin
          blocked_r[follower_r[i_release_tag]] <= 1'b0;
        end
      end
      if (i_accept) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          if (leader[tag]) begin
            youngest_r[tag]       <= 1'b0;
            follower_valid_r[tag] <= 1'b1;
          end
        end
        busy_r[o_new_tag]           <= 1'b1;
        blocked_r[o_new_tag]        <= new_blocked;
        youngest_r[o_new_tag]       <= 1'b1;
        follower_valid_r[o_new_tag] <= 1'b0;
        chain_r[o_new_tag]          <= 1'b0;
        lead_chain_r[o_new_tag]     <= new_chain;
      end
      if (i_cold && o_cold_chain) begin
        chain_r[i_cold_tag] <= 1'b1;
        if (follower_valid_r[i_cold_tag]) begin
          lead_chain_r[follower_r[i_cold_tag]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (leader[tag]) begin
          follower_r[tag] <= o_new_tag;
        end
      end
      id_r[o_new_tag] <= i_accept_id;
    end
  end

  // next response, round robin over unblocked tags
  assign pick_req = busy_r & ~blocked_r & i_ready;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      pick_upper[tag] = pick_req[tag] && (INDEX_W'(tag) >= pointer_r);
    end
  end

  bic_host_axi_prio #(
      .WIDTH  (TAGS),
      .HIGHEST(1'b0)
  ) u_pick_upper (
      .i_req  (pick_upper),
      .o_valid(pick_upper_valid),
      .o_index(pick_upper_tag)
  );

  bic_host_axi_prio #(
      .WIDTH  (TAGS),
      .HIGHEST(1'b0)
  ) u_pick_any (
      .i_req  (pick_req),
      .o_valid(o_pick_valid),
      .o_index(pick_any_tag)
  );

  assign o_pick_tag = pick_upper_valid ? pick_upper_tag : pick_any_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (i_advance) begin
      pointer_r <= i_advance_tag + 1'b1;
    end
  end

  assign o_tag_id  = id_r;
  assign o_busy    = busy_r;
  assign o_blocked = blocked_r;

`ifndef SYNTHESIS
  int unsigned age_r[TAGS];
  int unsigned age_count_r;
  logic older_same_id;
  logic [TAGS-1:0] cold_seen_r;
  logic older_not_cold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_count_r <= 0;
    end else if (i_accept) begin
      age_r[o_new_tag] <= age_count_r;
      age_count_r <= age_count_r + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cold_seen_r <= '0;
    end else begin
      if (i_accept) begin
        cold_seen_r[o_new_tag] <= 1'b0;
      end
      if (i_cold) begin
        cold_seen_r[i_cold_tag] <= 1'b1;
      end
    end
  end

  always_comb begin
    older_not_cold = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (busy_r[tag] && !cold_seen_r[tag] && id_r[tag] == id_r[i_cold_tag] &&
          age_r[tag] < age_r[i_cold_tag]) begin
        older_not_cold = 1'b1;
      end
    end
  end

  always_comb begin
    older_same_id = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (busy_r[tag] && INDEX_W'(tag) != i_start_tag && id_r[tag] == id_r[i_start_tag] &&
          age_r[tag] < age_r[i_start_tag]) begin
        older_same_id = 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> !busy_r[o_new_tag])
  else $error("bic_host_axi_order: tag allocated twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |->
      busy_r[i_start_tag] && !blocked_r[i_start_tag] && !older_same_id)
  else $error("bic_host_axi_order: response started ahead of an older request of its ID");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> busy_r[i_release_tag])
  else $error("bic_host_axi_order: release of a free tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cold |->
      busy_r[i_cold_tag] && !cold_seen_r[i_cold_tag])
  else $error("bic_host_axi_order: cold decision for a free tag or twice for one tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cold && o_cold_chain |-> !older_not_cold)
  else $error("bic_host_axi_order: cold chain behind an older tag that is not cold");
`endif

endmodule

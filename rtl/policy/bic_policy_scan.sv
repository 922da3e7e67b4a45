module bic_policy_scan
  import bic_pkg::*;
  import bic_policy_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic         [     PTR_W-1:0] i_meta_base,
    input  logic         [PAGE_CNT_W-1:0] i_host_pages,
    input  logic         [     HOT_W-1:0] i_demote_thresh,
    input  logic         [   EPOCH_W-1:0] i_epoch,
    input  logic                          i_active,
    input  logic                          i_cap_zero,
    output logic                          o_rd_req_valid,
    output mem_req_t                      o_rd_req,
    input  logic                          i_rd_req_ready,
    input  logic                          i_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // beat and last are checked by assertions only
    input  mem_rd_info_t                  i_rd_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [    DATA_W-1:0] i_rd_data,
    output logic                          o_demote_valid,
    output logic         [    PAGE_W-1:0] o_demote_page,
    input  logic                          i_demote_ready,
    output logic                          o_idle
);

  typedef struct packed {
    tier_e              tier;
    mig_state_e         mig;
    logic [HOT_W-1:0]   hot;
    logic [EPOCH_W-1:0] epoch;
  } scan_entry_t;

  // line slots
  line_state_e [      SCAN_LINES-1:0]                       line_state_r;
  logic        [      SCAN_LINES-1:0][     LINE_PAGE_W-1:0] line_page_r;
  logic        [      SCAN_LINES-1:0][ENTRIES_PER_LINE-1:0] line_mask_r;
  logic        [      SCAN_LINES-1:0]                       line_free;
  logic        [      SCAN_LINES-1:0]                       line_ready;
  logic        [          SCAN_W-1:0]                       free_slot;
  logic        [          SCAN_W-1:0]                       ready_slot;

  // request
  logic        [     LINE_PAGE_W-1:0]                       cursor_r;
  logic        [      PAGE_CNT_W-1:0]                       cursor_next;
  logic                                                     req_valid_r;
  mem_req_t                                                 req_r;
  logic                                                     req_fire;
  logic                                                     issue;

  // decode
  logic                                                     beat;
  logic                                                     decode_valid_r;
  logic        [          SCAN_W-1:0]                       decode_slot_r;
  logic                                                     decode_err_r;
  /* verilator lint_off UNUSEDSIGNAL */  // four fields of each entry decide
  meta_entry_t [ENTRIES_PER_LINE-1:0]                       line_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  scan_entry_t [ENTRIES_PER_LINE-1:0]                       beat_entry;
  scan_entry_t [ENTRIES_PER_LINE-1:0]                       decode_entry_r;
  logic        [ENTRIES_PER_LINE-1:0]                       decode_mask;

  // offer
  logic                                                     demote_valid_r;
  logic        [          PAGE_W-1:0]                       demote_page_r;
  logic                                                     demote_fire;
  logic                                                     offer_load;
  logic        [ENTRIES_PER_LINE-1:0]                       offer_bit;
  logic        [          PAGE_W-1:0]                       offer_page;

  function automatic logic [SCAN_W-1:0] lowest(input logic [SCAN_LINES-1:0] vector);
    logic [SCAN_W-1:0] index;
    index = '0;
    for (int i = SCAN_LINES - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = SCAN_W'(i);
      end
    end
    return index;
  endfunction

  always_comb begin
    for (int i = 0; i < SCAN_LINES; i++) begin
      line_free[i]  = (line_state_r[i] == LINE_FREE);
      line_ready[i] = (line_state_r[i] == LINE_READY);
    end
  end

  assign free_slot = lowest(line_free);
  assign ready_slot = lowest(line_ready);

  // request, only with a line slot to take its beat
  assign req_fire = req_valid_r && i_rd_req_ready;
  assign issue = i_active && (line_free != '0) && (!req_valid_r || req_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (issue) begin
      req_valid_r <= 1'b1;
    end else if (req_fire) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_r.addr <= meta_line_addr(i_meta_base, {cursor_r, 2'b00});
      req_r.len  <= '0;
      req_r.cls  <= CLS_MIG;
      req_r.ctx  <= CTX_W'(free_slot);
    end
  end

  // wrapping cursor over the host pages, in lines of four entries
  assign cursor_next = {1'b0, cursor_r, 2'b00} + PAGE_CNT_W'(ENTRIES_PER_LINE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cursor_r <= '0;
    end else if (issue) begin
      cursor_r <= (cursor_next >= i_host_pages) ? '0 : cursor_next[2+:LINE_PAGE_W];
    end
  end

  // decode the four entries of a returned line
  assign beat = i_rd_valid && (i_rd_info.src == SRC_W'(RD_SRC_SCAN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_valid_r <= 1'b0;
    end else begin
      decode_valid_r <= beat;
    end
  end

  // entries are little-endian in the line, entry k in bytes 16k to 16k+15
  always_comb begin
    for (int k = 0; k < ENTRIES_PER_LINE; k++) begin
      line_entry[k] = meta_entry_t'(i_rd_data[k*ENTRY_W+:ENTRY_W]);
      beat_entry[k].tier = line_entry[k].tier;
      beat_entry[k].mig = line_entry[k].mig;
      beat_entry[k].hot = line_entry[k].hot;
      beat_entry[k].epoch = line_entry[k].epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      decode_slot_r  <= i_rd_info.ctx[SCAN_W-1:0];
      decode_err_r   <= i_rd_info.err;
      decode_entry_r <= beat_entry;
    end
  end

  // hot, no migration state, cool enough, and inside the host space
  always_comb begin
    for (int k = 0; k < ENTRIES_PER_LINE; k++) begin
      logic [PAGE_CNT_W-1:0] page;
      page = {1'b0, line_page_r[decode_slot_r], 2'(k)};
      decode_mask[k] = (decode_entry_r[k].tier == TIER_HOT) &&
          (decode_entry_r[k].mig == MIG_NONE) &&
          (hot_decay(decode_entry_r[k].hot, decode_entry_r[k].epoch, i_epoch) <= i_demote_thresh) &&
          (page < i_host_pages);
    end
  end

  // offer the lowest candidate of the lowest ready line
  assign demote_fire = demote_valid_r && i_demote_ready;
  assign offer_load  = i_active && (line_ready != '0) && (!demote_valid_r || demote_fire);

  always_comb begin
    offer_bit = '0;
    for (int k = ENTRIES_PER_LINE - 1; k >= 0; k--) begin
      if (line_mask_r[ready_slot][k]) begin
        offer_bit = '0;
        offer_bit[k] = 1'b1;
      end
    end
  end

  always_comb begin
    offer_page = {line_page_r[ready_slot], 2'b00};
    for (int k = 0; k < ENTRIES_PER_LINE; k++) begin
      if (offer_bit[k]) begin
        offer_page[1:0] = 2'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      demote_valid_r <= 1'b0;
    end else if (offer_load) begin
      demote_valid_r <= 1'b1;
    end else if (demote_fire) begin
      demote_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_load) begin
      demote_page_r <= offer_page;
    end
  end

  // line slots
  // lines read while the scanner is stopped are dropped, and a slot waiting for its beat
  // is kept through a clear so that the beat cannot land in a new line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_state_r <= {SCAN_LINES{LINE_FREE}};
    end else begin
      for (int i = 0; i < SCAN_LINES; i++) begin
        if (issue && (free_slot == SCAN_W'(i))) begin
          line_state_r[i] <= LINE_WAIT;
        end else if (decode_valid_r && (decode_slot_r == SCAN_W'(i))) begin
          line_state_r[i] <= (!decode_err_r && i_active && !i_clear && (decode_mask != '0)) ?
              LINE_READY : LINE_FREE;
        end else if (line_ready[i] && (!i_active || i_clear)) begin
          line_state_r[i] <= LINE_FREE;
        end else if (offer_load && (ready_slot == SCAN_W'(i)) &&
                     ((line_mask_r[i] & ~offer_bit) == '0)) begin
          line_state_r[i] <= LINE_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SCAN_LINES; i++) begin
      if (issue && (free_slot == SCAN_W'(i))) begin
        line_page_r[i] <= cursor_r;
      end
      if (decode_valid_r && (decode_slot_r == SCAN_W'(i))) begin
        line_mask_r[i] <= decode_mask;
      end else if (offer_load && (ready_slot == SCAN_W'(i))) begin
        line_mask_r[i] <= line_mask_r[i] & ~offer_bit;
      end
    end
  end

  // a read still waiting when the cap drops to zero finishes in the host class
  assign o_rd_req_valid = req_valid_r;

  always_comb begin
    o_rd_req = req_r;
    o_rd_req.cls = i_cap_zero ? CLS_HOST : CLS_MIG;
  end
  assign o_demote_valid = demote_valid_r;
  assign o_demote_page  = demote_page_r;

  always_comb begin
    o_idle = !req_valid_r && !decode_valid_r;
    for (int i = 0; i < SCAN_LINES; i++) begin
      o_idle = o_idle && (line_state_r[i] != LINE_WAIT);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid && !i_rd_req_ready |=>
                   o_rd_req_valid && $stable(
      req_r
  ))
  else $error("bic_policy_scan: read request withdrawn");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_demote_valid && !i_demote_ready |=>
                   o_demote_valid && $stable(
      o_demote_page
  ))
  else $error("bic_policy_scan: demotion offer withdrawn");

  // one beat per line, into a slot that waits for it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |->
                   i_rd_info.last && (i_rd_info.beat == '0) &&
                   (i_rd_info.ctx < CTX_W'(SCAN_LINES)) &&
                   (line_state_r[i_rd_info.ctx[SCAN_W-1:0]] == LINE_WAIT))
  else $error("bic_policy_scan: beat for no waiting line");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid |->
                   line_state_r[o_rd_req.ctx[SCAN_W-1:0]] == LINE_WAIT)
  else $error("bic_policy_scan: request without a line slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_ready[ready_slot] |->
                   line_mask_r[ready_slot] != '0)
  else $error("bic_policy_scan: ready line without candidates");
`endif

endmodule

module bic_meta_mshr
  import bic_pkg::*;
#(
    parameter int WB_SLOTS = 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the metadata base is used
    input  cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_init,
    input  logic     [          PAGE_W-1:0] i_lookup_page,
    output logic     [           MSHRS-1:0] o_lookup_match,
    input  logic     [           SET_W-1:0] i_row_set,
    output logic     [       META_WAYS-1:0] o_row_pending,
    output logic     [           MSHRS-1:0] o_valid,
    output logic                            o_free_ok,
    output logic     [          MSHR_W-1:0] o_free_index,
    output logic                            o_spare_ok,
    input  logic                            i_alloc_valid,
    input  logic     [          MSHR_W-1:0] i_alloc_index,
    input  logic     [          PAGE_W-1:0] i_alloc_page,
    input  logic     [           WAY_W-1:0] i_alloc_way,
    input  logic                            i_arm_valid,
    input  logic     [          MSHR_W-1:0] i_arm_index,
    input  logic     [        WB_SLOTS-1:0] i_arm_wait,
    input  logic                            i_wb_done_valid,
    input  logic     [$clog2(WB_SLOTS)-1:0] i_wb_done_slot,
    input  logic                            i_release_valid,
    input  logic     [          MSHR_W-1:0] i_release_index,
    input  logic     [          MSHR_W-1:0] i_fill_index,
    output logic     [          PAGE_W-1:0] o_fill_page,
    output logic     [           WAY_W-1:0] o_fill_way,
    input  logic     [          MSHR_W-1:0] i_part_index,
    output logic     [                 1:0] o_part,
    output logic                            o_rd_req_valid,
    output mem_req_t                        o_rd_req,
    input  logic                            i_rd_req_ready,
    output logic                            o_busy
);

  logic     [   MSHRS-1:0] valid_r;
  logic     [   MSHRS-1:0] armed_r;
  logic     [   MSHRS-1:0] sent_r;
  logic     [WB_SLOTS-1:0] wait_r      [MSHRS];
  logic     [  PAGE_W-1:0] page_r      [MSHRS];
  logic     [   WAY_W-1:0] way_r       [MSHRS];
  logic     [   MSHRS-1:0] issuable;
  logic                    issue_ok;
  logic     [  MSHR_W-1:0] issue_index;
  logic                    load;
  logic                    req_valid_r;
  mem_req_t                req_r;

  assign o_valid = valid_r;
  assign o_busy = |valid_r;
  assign o_fill_page = page_r[i_fill_index];
  assign o_fill_way = way_r[i_fill_index];
  assign o_part = page_r[i_part_index][1:0];

  // page compare for secondary misses
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      o_lookup_match[m] = valid_r[m] && (page_r[m] == i_lookup_page);
    end
  end

  // ways of a set that wait for their fill
  always_comb begin
    o_row_pending = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (valid_r[m] && (page_r[m][SET_W-1:0] == i_row_set)) begin
        o_row_pending[way_r[m]] = 1'b1;
      end
    end
  end

  // free register
  always_comb begin
    o_free_ok = 1'b0;
    o_free_index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (!valid_r[m]) begin
        o_free_ok = 1'b1;
        o_free_index = MSHR_W'(m);
      end
    end
  end

  assign o_spare_ok = $countones(~valid_r) > 1;

  // read issue, lowest ready register first
  always_comb begin
    issue_ok = 1'b0;
    issue_index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      issuable[m] = valid_r[m] && armed_r[m] && !sent_r[m] && (wait_r[m] == '0);
      if (issuable[m]) begin
        issue_ok = 1'b1;
        issue_index = MSHR_W'(m);
      end
    end
  end

  assign load = issue_ok && (!req_valid_r || i_rd_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      req_valid_r <= 1'b0;
    end else if (load) begin
      req_valid_r <= 1'b1;
    end else if (i_rd_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      req_r.addr <= meta_line_addr(i_cfg.meta_base, page_r[issue_index]);
      req_r.len  <= '0;
      req_r.cls  <= CLS_HOST;
      req_r.ctx  <= CTX_W'(issue_index);
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req = req_r;

  // register state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      valid_r <= '0;
      armed_r <= '0;
      sent_r  <= '0;
      for (int m = 0; m < MSHRS; m++) begin
        wait_r[m] <= '0;
      end
    end else begin
      if (i_wb_done_valid) begin
        for (int m = 0; m < MSHRS; m++) begin
          wait_r[m][i_wb_done_slot] <= 1'b0;
        end
      end
      if (i_arm_valid) begin
        armed_r[i_arm_index] <= 1'b1;
        wait_r[i_arm_index]  <= i_arm_wait;
      end
      if (load) begin
        sent_r[issue_index] <= 1'b1;
      end
      if (i_release_valid) begin
        valid_r[i_release_index] <= 1'b0;
      end
      if (i_alloc_valid) begin
        valid_r[i_alloc_index] <= 1'b1;
        armed_r[i_alloc_index] <= 1'b0;
        sent_r[i_alloc_index]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      page_r[i_alloc_index] <= i_alloc_page;
      way_r[i_alloc_index]  <= i_alloc_way;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !valid_r[i_alloc_index])
  else $error("bic_meta_mshr: allocation of a busy register");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |=> i_arm_valid)
  else $error("bic_meta_mshr: allocation not armed in the next cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arm_valid |-> valid_r[i_arm_index] && !armed_r[i_arm_index])
  else $error("bic_meta_mshr: arm of a register that is not newly allocated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> valid_r[i_release_index] && sent_r[i_release_index])
  else $error("bic_meta_mshr: release of a register with no read");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("bic_meta_mshr: read request dropped or changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_valid && i_release_valid))
  else $error("bic_meta_mshr: allocation and release in one cycle");
`endif

endmodule

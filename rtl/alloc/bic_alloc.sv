module bic_alloc
  import bic_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the pool layout and frame thresholds are used here
    input  cfg_t                                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_alloc_valid,
    input  pool_e                                  i_alloc_pool,
    input  alloc_kind_e                            i_alloc_kind,
    output logic                                   o_alloc_ready,
    output logic                                   o_alloc_rsp_valid,
    output logic                                   o_alloc_rsp_ok,
    output logic         [ PTR_W-1:0]              o_alloc_rsp_ptr,
    input  logic                                   i_free_valid,
    input  pool_e                                  i_free_pool,
    input  logic         [ PTR_W-1:0]              i_free_ptr,
    output logic                                   o_free_ready,
    output logic                                   o_rd_req_valid,
    output mem_req_t                               o_rd_req,
    input  logic                                   i_rd_req_ready,
    input  logic                                   i_rd_valid,
    input  mem_rd_info_t                           i_rd_info,
    input  logic         [DATA_W-1:0]              i_rd_data,
    output logic                                   o_wr_req_valid,
    output mem_req_t                               o_wr_req,
    input  logic                                   i_wr_req_ready,
    output logic                                   o_wd_valid,
    output logic         [DATA_W-1:0]              o_wd_data,
    output logic         [STRB_W-1:0]              o_wd_strb,
    input  logic                                   i_wd_ready,
    input  logic                                   i_wr_rsp_valid,
    input  mem_wr_rsp_t                            i_wr_rsp,
    input  logic                                   i_init,
    output logic                                   o_init_done,
    input  logic                                   i_flush,
    output logic                                   o_flush_done,
    output logic                                   o_idle,
    output logic                                   o_err_valid,
    output err_rec_t                               o_err,
    output logic         [ STATS-1:0]              o_stat,
    output logic         [ POOLS-1:0][COUNT_W-1:0] o_free_count,
    output logic         [ POOLS-1:0][COUNT_W-1:0] o_stack_depth,
    output logic         [ POOLS-1:0][COUNT_W-1:0] o_bump,
    output logic         [ POOLS-1:0][COUNT_W-1:0] o_cached
);

  localparam int POOL_INDEX_W = $clog2(POOLS);

  // pools
  logic     [       POOLS-1:0]                 pool_alloc;
  logic     [       POOLS-1:0]                 alloc_avail;
  logic     [       POOLS-1:0][     PTR_W-1:0] alloc_ptr;
  logic     [       POOLS-1:0]                 pool_free;
  logic     [       POOLS-1:0]                 free_ready;
  logic     [       POOLS-1:0]                 want_spill;
  logic     [       POOLS-1:0]                 want_refill;
  logic     [       POOLS-1:0]                 spill_select;
  logic     [       POOLS-1:0]                 refill_select;
  logic     [       POOLS-1:0]                 spill_issue;
  logic     [       POOLS-1:0]                 refill_issue;
  logic     [       POOLS-1:0]                 spill_done;
  logic     [       POOLS-1:0]                 refill_valid;
  logic     [       POOLS-1:0][MEM_ADDR_W-1:0] spill_addr;
  logic     [       POOLS-1:0][    DATA_W-1:0] spill_data;
  logic     [       POOLS-1:0][    STRB_W-1:0] spill_strb;
  logic     [       POOLS-1:0][MEM_ADDR_W-1:0] refill_addr;
  logic     [       POOLS-1:0][MEM_ADDR_W-1:0] op_addr;
  logic     [       POOLS-1:0]                 busy;

  // allocation requests
  logic     [     COUNT_W-1:0]                 pool_free_count;
  logic     [     COUNT_W-1:0]                 policy_floor;
  logic                                        refuse;
  logic                                        alloc_accept;
  logic                                        rsp_valid_r;
  logic                                        rsp_ok_r;
  logic     [       PTR_W-1:0]                 rsp_ptr_r;
  logic                                        fail_r;

  // line operations, selected in one cycle and issued in the next
  logic                                        refill_sel_valid_r;
  logic     [POOL_INDEX_W-1:0]                 refill_sel_pool_r;
  logic                                        refill_pick;
  logic     [       POOLS-1:0]                 refill_grant;
  logic     [POOL_INDEX_W-1:0]                 refill_grant_index;
  logic                                        spill_sel_valid_r;
  logic     [POOL_INDEX_W-1:0]                 spill_sel_pool_r;
  logic                                        spill_pick;
  logic     [       POOLS-1:0]                 spill_grant;
  logic     [POOL_INDEX_W-1:0]                 spill_grant_index;
  logic                                        rd_req_valid_r;
  mem_req_t                                    rd_req_r;
  logic                                        wr_req_valid_r;
  mem_req_t                                    wr_req_r;
  logic                                        wd_valid_r;
  logic     [      DATA_W-1:0]                 wd_data_r;
  logic     [      STRB_W-1:0]                 wd_strb_r;

  // responses from memory
  logic                                        refill_arrive;
  logic     [POOL_INDEX_W-1:0]                 refill_pool;
  logic                                        spill_arrive;
  logic     [POOL_INDEX_W-1:0]                 spill_pool;

  // commands and errors
  logic                                        flush_r;
  logic                                        parked_r;
  logic                                        flush_end;
  logic                                        init_done_r;
  logic                                        flush_done_r;
  logic                                        spill_err;
  logic                                        refill_err;
  err_rec_t                                    spill_rec;
  err_rec_t                                    refill_rec;
  logic                                        err_valid_r;
  err_rec_t                                    err_r;
  logic                                        err_held_r;
  err_rec_t                                    err_held_rec_r;

  for (genvar p = 0; p < POOLS; p++) begin : g_pool
    bic_alloc_pool #(
        .POOL(POOL_W'(p))
    ) u_pool (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cfg_pool    (i_cfg.pool[p]),
        .i_init        (i_init),
        .i_flush       (flush_r),
        .i_parked      (parked_r),
        .i_alloc       (pool_alloc[p]),
        .o_alloc_avail (alloc_avail[p]),
        .o_alloc_ptr   (alloc_ptr[p]),
        .i_free        (pool_free[p]),
        .i_free_ptr    (i_free_ptr),
        .o_free_ready  (free_ready[p]),
        .o_want_spill  (want_spill[p]),
        .o_want_refill (want_refill[p]),
        .i_select      (spill_select[p] || refill_select[p]),
        .i_spill_issue (spill_issue[p]),
        .o_spill_addr  (spill_addr[p]),
        .o_spill_data  (spill_data[p]),
        .o_spill_strb  (spill_strb[p]),
        .i_spill_done  (spill_done[p]),
        .i_refill_issue(refill_issue[p]),
        .o_refill_addr (refill_addr[p]),
        .i_refill_valid(refill_valid[p]),
        .i_refill_err  (i_rd_info.err),
        .i_refill_data (i_rd_data),
        .o_op_addr     (op_addr[p]),
        .o_busy        (busy[p]),
        .o_free_count  (o_free_count[p]),
        .o_depth       (o_stack_depth[p]),
        .o_bump        (o_bump[p]),
        .o_cached      (o_cached[p])
    );
  end

  // refusal rules
  assign pool_free_count = o_free_count[i_alloc_pool];
  assign policy_floor = (i_cfg.frame_reserve > i_cfg.frame_low_wm) ? i_cfg.frame_reserve : i_cfg.frame_low_wm;

  always_comb begin
    case (i_alloc_kind)
      ALLOC_ZFILL:  refuse = pool_free_count <= i_cfg.frame_reserve;
      ALLOC_POLICY: refuse = pool_free_count <= policy_floor;
      default:      refuse = pool_free_count == '0;
    endcase
  end

  // a pool with free items but an empty cache and no never used item waits for its refill
  assign o_alloc_ready = !i_init && !flush_r && (refuse || alloc_avail[i_alloc_pool]);
  assign alloc_accept  = i_alloc_valid && o_alloc_ready;

  always_comb begin
    pool_alloc = '0;
    pool_alloc[i_alloc_pool] = alloc_accept && !refuse;
    pool_free = '0;
    pool_free[i_free_pool] = i_free_valid && o_free_ready;
  end

  assign o_free_ready = !i_init && !flush_r && free_ready[i_free_pool];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      fail_r      <= 1'b0;
    end else begin
      rsp_valid_r <= alloc_accept;
      fail_r      <= alloc_accept && refuse && (i_alloc_kind inside {ALLOC_ZFILL, ALLOC_HOST});
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_accept) begin
      rsp_ok_r  <= !refuse;
      rsp_ptr_r <= refuse ? '0 : alloc_ptr[i_alloc_pool];
    end
  end

  assign o_alloc_rsp_valid = rsp_valid_r;
  assign o_alloc_rsp_ok    = rsp_ok_r;
  assign o_alloc_rsp_ptr   = rsp_ptr_r;

  always_comb begin
    o_stat = '0;
    o_stat[STAT_ALLOC_FAIL] = fail_r;
  end

  // refill selection and read request
  assign refill_pick = !refill_sel_valid_r && !rd_req_valid_r && !i_init;

  bic_rr_arb #(
      .N(POOLS)
  ) u_refill_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (want_refill),
      .i_advance    (refill_pick),
      .o_grant      (refill_grant),
      .o_grant_index(refill_grant_index)
  );

  assign refill_select = refill_pick ? refill_grant : '0;

  always_comb begin
    refill_issue = '0;
    refill_issue[refill_sel_pool_r] = refill_sel_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_sel_valid_r <= 1'b0;
      rd_req_valid_r     <= 1'b0;
    end else begin
      refill_sel_valid_r <= refill_pick && (want_refill != '0);
      if (refill_sel_valid_r) begin
        rd_req_valid_r <= 1'b1;
      end else if (i_rd_req_ready) begin
        rd_req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill_pick) begin
      refill_sel_pool_r <= refill_grant_index;
    end
    if (refill_sel_valid_r) begin
      rd_req_r.addr <= refill_addr[refill_sel_pool_r];
      rd_req_r.len  <= '0;
      rd_req_r.cls  <= CLS_HOST;
      rd_req_r.ctx  <= CTX_W'(refill_sel_pool_r);
    end
  end

  assign o_rd_req_valid = rd_req_valid_r;
  assign o_rd_req = rd_req_r;

  // spill selection, write request and its one data beat
  assign spill_pick = !spill_sel_valid_r && !wr_req_valid_r && !wd_valid_r && !i_init;

  bic_rr_arb #(
      .N(POOLS)
  ) u_spill_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (want_spill),
      .i_advance    (spill_pick),
      .o_grant      (spill_grant),
      .o_grant_index(spill_grant_index)
  );

  // a pool that wants both takes the spill, because the refill condition is then false
  assign spill_select = spill_pick ? spill_grant : '0;

  always_comb begin
    spill_issue = '0;
    spill_issue[spill_sel_pool_r] = spill_sel_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_sel_valid_r <= 1'b0;
      wr_req_valid_r    <= 1'b0;
      wd_valid_r        <= 1'b0;
    end else begin
      spill_sel_valid_r <= spill_pick && (want_spill != '0);
      if (spill_sel_valid_r) begin
        wr_req_valid_r <= 1'b1;
        wd_valid_r     <= 1'b1;
      end else begin
        if (i_wr_req_ready) begin
          wr_req_valid_r <= 1'b0;
        end
        if (i_wd_ready) begin
          wd_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (spill_pick) begin
      spill_sel_pool_r <= spill_grant_index;
    end
    if (spill_sel_valid_r) begin
      wr_req_r.addr <= spill_addr[spill_sel_pool_r];
      wr_req_r.len  <= '0;
      wr_req_r.cls  <= CLS_HOST;
      wr_req_r.ctx  <= CTX_W'(spill_sel_pool_r);
      wd_data_r     <= spill_data[spill_sel_pool_r];
      wd_strb_r     <= spill_strb[spill_sel_pool_r];
    end
  end

  assign o_wr_req_valid = wr_req_valid_r;
  assign o_wr_req = wr_req_r;
  assign o_wd_valid = wd_valid_r;
  assign o_wd_data = wd_data_r;
  assign o_wd_strb = wd_strb_r;

  // memory responses addressed to the allocator
  assign refill_arrive = i_rd_valid && (i_rd_info.src == SRC_W'(RD_SRC_ALLOC));
  assign refill_pool = i_rd_info.ctx[POOL_INDEX_W-1:0];
  assign spill_arrive = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_ALLOC));
  assign spill_pool = i_wr_rsp.ctx[POOL_INDEX_W-1:0];

  always_comb begin
    refill_valid = '0;
    refill_valid[refill_pool] = refill_arrive;
    spill_done = '0;
    spill_done[spill_pool] = spill_arrive;
  end

  // commands
  assign flush_end = flush_r && (busy == '0) && (want_spill == '0) && !spill_sel_valid_r && !wr_req_valid_r
      && !wd_valid_r;

  // after a flush the stacks stay in DRAM until the next request, so that the status
  // registers and the DRAM image agree while software looks at them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r      <= 1'b0;
      parked_r     <= 1'b0;
      init_done_r  <= 1'b0;
      flush_done_r <= 1'b0;
    end else begin
      init_done_r  <= i_init;
      flush_done_r <= flush_end;
      if (i_flush) begin
        flush_r <= 1'b1;
      end else if (flush_end) begin
        flush_r <= 1'b0;
      end
      if (flush_end) begin
        parked_r <= 1'b1;
      end else if (i_alloc_valid || i_free_valid || i_init) begin
        parked_r <= 1'b0;
      end
    end
  end

  assign o_init_done = init_done_r;
  assign o_flush_done = flush_done_r;
  // idle also means that no pool is about to start a line operation by itself, so that an
  // INIT issued on idle never meets one
  assign o_idle = (busy == '0) && (want_spill == '0) && (want_refill == '0) && !refill_sel_valid_r
      && !spill_sel_valid_r && !rd_req_valid_r && !wr_req_valid_r && !wd_valid_r && !flush_r && !rsp_valid_r;

  // fatal errors; a second one in the same cycle is held for one cycle
  assign spill_err = spill_arrive && i_wr_rsp.err;
  assign refill_err = refill_arrive && i_rd_info.err;

  always_comb begin
    spill_rec.cause  = ERR_FATAL_SPILL;
    spill_rec.addr   = HOST_ADDR_W'(op_addr[spill_pool]);
    spill_rec.id     = ERR_ID_W'(spill_pool);
    refill_rec.cause = ERR_FATAL_REFILL;
    refill_rec.addr  = HOST_ADDR_W'(op_addr[refill_pool]);
    refill_rec.id    = ERR_ID_W'(refill_pool);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_held_r  <= 1'b0;
    end else begin
      err_valid_r <= err_held_r || spill_err || refill_err;
      err_held_r  <= (err_held_r && (spill_err || refill_err)) || (spill_err && refill_err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_held_r) begin
      err_r <= err_held_rec_r;
    end else if (spill_err) begin
      err_r <= spill_rec;
    end else if (refill_err) begin
      err_r <= refill_rec;
    end
    if (spill_err && refill_err) begin
      err_held_rec_r <= refill_rec;
    end else if (err_held_r && spill_err) begin
      err_held_rec_r <= spill_rec;
    end else if (err_held_r && refill_err) begin
      err_held_rec_r <= refill_rec;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> i_alloc_pool < POOL_W'(POOLS))
  else $error("bic_alloc: allocation from an unknown pool");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> i_free_pool < POOL_W'(POOLS))
  else $error("bic_alloc: free into an unknown pool");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid && !o_alloc_ready |=> i_alloc_valid && $stable(
      i_alloc_pool
  ) && $stable(
      i_alloc_kind
  ))
  else $error("bic_alloc: allocation request dropped before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("bic_alloc: read request changed before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("bic_alloc: write request changed before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wd_valid && !i_wd_ready |=> o_wd_valid && $stable(
      o_wd_data
  ) && $stable(
      o_wd_strb
  ))
  else $error("bic_alloc: write data changed before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spill_select & refill_select) == '0)
  else $error("bic_alloc: pool selected for spill and refill at once");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_arrive |-> busy[refill_pool] && i_rd_info.last
      && i_rd_info.beat == '0)
  else $error("bic_alloc: refill data for a pool without a refill");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) spill_arrive |-> busy[spill_pool])
  else $error("bic_alloc: write response for a pool without a spill");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> o_idle)
  else $error("bic_alloc: INIT while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !flush_r)
  else $error("bic_alloc: FLUSH while a flush runs");
`endif

endmodule

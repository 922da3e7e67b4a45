module bic_csr_cmd
  import bic_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_write,
    input  logic        [     APB_ADDR_W-1:0] i_addr,
    input  logic        [                1:0] i_wdata,
    input  logic                              i_enable,
    input  logic        [     PAGE_CNT_W-1:0] i_host_pages,
    input  logic        [DRAM_PAGE_CNT_W-1:0] i_dram_pages,
    input  logic        [          PTR_W-1:0] i_meta_base,
    input  logic        [          PTR_W-1:0] i_pool_base       [POOLS],
    input  logic        [        COUNT_W-1:0] i_pool_count      [POOLS],
    input  logic        [          PTR_W-1:0] i_pool_stack      [POOLS],
    output logic        [            PTR_W:0] o_pool_limit      [POOLS],
    input  logic                              i_all_idle,
    input  logic                              i_err_fatal,
    output logic                              o_busy,
    output logic                              o_enable_ok,
    output logic                              o_init_accept,
    output logic                              o_done,
    output logic                              o_fatal,
    output logic        [     APB_DATA_W-1:0] o_status,
    output logic                              o_meta_init,
    input  logic                              i_meta_init_done,
    output logic                              o_meta_flush,
    input  logic                              i_meta_flush_done,
    output logic                              o_alloc_init,
    input  logic                              i_alloc_init_done,
    output logic                              o_alloc_flush,
    input  logic                              i_alloc_flush_done,
    output logic                              o_wr_req_valid,
    output mem_req_t                          o_wr_req,
    input  logic                              i_wr_req_ready,
    output logic                              o_wd_valid,
    output logic        [         DATA_W-1:0] o_wd_data,
    output logic        [         STRB_W-1:0] o_wd_strb,
    input  logic                              i_wd_ready,
    input  logic                              i_wr_rsp_valid,
    input  mem_wr_rsp_t                       i_wr_rsp,
    output logic        [                1:0] o_err_valid,
    output err_rec_t    [                1:0] o_err
);

  typedef enum logic [1:0] {
    CMD_IDLE  = 2'd0,
    CMD_CHECK = 2'd1,
    CMD_INIT  = 2'd2,
    CMD_FLUSH = 2'd3
  } cmd_state_e;

  // register fields
  localparam int CTRL_ENABLE = 0;
  localparam int CMD_INIT_BIT = 0;
  localparam int CMD_FLUSH_BIT = 1;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_INITIALIZED = 1;
  localparam int STATUS_INIT_BUSY = 2;
  localparam int STATUS_FLUSH_BUSY = 3;
  localparam int STATUS_FATAL = 4;
  localparam int STATUS_INIT_CFG_ERR = 5;
  localparam int STATUS_INIT_MEM_ERR = 6;

  // layout checks, one bit each in the id of the INIT error record
  localparam int CHECK_HOST_PAGES = 0;
  localparam int CHECK_DRAM_PAGES = 1;
  localparam int CHECK_FRAME_ALIGN = 2;
  localparam int CHECK_FRAME_COUNT = 3;
  localparam int CHECK_META_REGION = 4;
  localparam int CHECK_POOL_REGION = 5;
  localparam int CHECK_STACK_REGION = 6;
  localparam int CHECK_CLEAR_MEM = 15;
  localparam int CHECKS_W = 7;

  localparam int END_W = 32;
  localparam int MIN_PAGES = 256;
  localparam int MAX_HOST_PAGES = 1 << 26;
  localparam int MAX_DRAM_PAGES = 1 << 24;
  localparam int MIN_FRAMES = 16;
  localparam int STACK_ITEMS_PER_UNIT_W = 7;
  localparam int ENTRIES_PER_UNIT_W = 5;
  localparam int REC_REFUSED = 0;
  localparam int REC_INIT = 1;

  // layout ends in 512-byte units
  logic       [   END_W-1:0] pool_end_r       [POOLS];
  logic       [   END_W-1:0] stack_end_r      [POOLS];
  logic       [   END_W-1:0] pool_scaled      [POOLS];
  logic       [         3:0] pool_unit_count  [POOLS];
  logic       [   END_W-1:0] meta_end_r;
  logic       [   END_W-1:0] dram_units_r;
  logic       [CHECKS_W-1:0] check_fail;

  // commands
  cmd_state_e                cmd_state_r;
  logic                      initialized_r;
  logic                      init_cfg_err_r;
  logic                      init_mem_err_r;
  logic                      fatal_r;
  logic                      cmd_write;
  logic                      cmd_init;
  logic                      cmd_flush;
  logic                      cmd_refused;
  logic                      enable_refused;
  logic                      init_start_r;
  logic                      flush_start_r;
  logic                      meta_done_r;
  logic                      alloc_done_r;
  logic                      clear_done_r;
  logic                      clear_busy;
  logic                      clear_done;
  logic                      clear_err;

  // own error records
  logic                      refuse_valid_r;
  err_rec_t                  refuse_rec_r;
  logic                      init_err_valid_r;
  err_rec_t                  init_err_rec_r;

  // layout ends, shifts and adds only
  always_comb begin
    for (int p = 0; p < POOLS; p++) begin
      pool_unit_count[p] = pool_units(POOL_W'(p));
      pool_scaled[p] = '0;
      for (int k = 0; k < 4; k++) begin
        if (pool_unit_count[p][k]) begin
          pool_scaled[p] = pool_scaled[p] + (END_W'(i_pool_count[p]) << k);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < POOLS; p++) begin
      pool_end_r[p] <= END_W'(i_pool_base[p]) + pool_scaled[p];
      stack_end_r[p] <= END_W'(i_pool_stack[p]) +
          ((END_W'(i_pool_count[p]) + END_W'((1 << STACK_ITEMS_PER_UNIT_W) - 1)) >>
           STACK_ITEMS_PER_UNIT_W);
    end
    meta_end_r <= END_W'(i_meta_base) +
        ((END_W'(i_host_pages) + END_W'((1 << ENTRIES_PER_UNIT_W) - 1)) >> ENTRIES_PER_UNIT_W);
    dram_units_r <= END_W'(i_dram_pages) << $clog2(UNITS_PER_FRAME);
  end

  always_comb begin
    for (int p = 0; p < POOLS; p++) begin
      o_pool_limit[p] = pool_end_r[p][PTR_W:0];
    end
  end

  always_comb begin
    check_fail = '0;
    check_fail[CHECK_HOST_PAGES] = (i_host_pages < PAGE_CNT_W'(MIN_PAGES)) ||
        (i_host_pages > PAGE_CNT_W'(MAX_HOST_PAGES));
    check_fail[CHECK_DRAM_PAGES] = (i_dram_pages < DRAM_PAGE_CNT_W'(MIN_PAGES)) ||
        (i_dram_pages > DRAM_PAGE_CNT_W'(MAX_DRAM_PAGES));
    check_fail[CHECK_FRAME_ALIGN] = (i_pool_base[POOL_FRAME][$clog2(UNITS_PER_FRAME)-1:0] != '0);
    check_fail[CHECK_FRAME_COUNT] = (i_pool_count[POOL_FRAME] < COUNT_W'(MIN_FRAMES));
    check_fail[CHECK_META_REGION] = (meta_end_r > dram_units_r);
    for (int p = 0; p < POOLS; p++) begin
      if (pool_end_r[p] > dram_units_r) begin
        check_fail[CHECK_POOL_REGION] = 1'b1;
      end
      if (stack_end_r[p] > dram_units_r) begin
        check_fail[CHECK_STACK_REGION] = 1'b1;
      end
    end
  end

  // commands
  assign cmd_write = i_write && (i_addr == REG_CMD) && (i_wdata[CMD_FLUSH_BIT:CMD_INIT_BIT] != '0);
  assign cmd_refused = cmd_write && (i_enable || !i_all_idle || (cmd_state_r != CMD_IDLE) ||
      (i_wdata[CMD_INIT_BIT] && i_wdata[CMD_FLUSH_BIT]) ||
      (i_wdata[CMD_FLUSH_BIT] && !initialized_r));
  assign cmd_init = cmd_write && !cmd_refused && i_wdata[CMD_INIT_BIT];
  assign cmd_flush = cmd_write && !cmd_refused && i_wdata[CMD_FLUSH_BIT];
  assign enable_refused = !initialized_r || (cmd_state_r != CMD_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_state_r    <= CMD_IDLE;
      initialized_r  <= 1'b0;
      init_cfg_err_r <= 1'b0;
      init_mem_err_r <= 1'b0;
      init_start_r   <= 1'b0;
      flush_start_r  <= 1'b0;
      meta_done_r    <= 1'b0;
      alloc_done_r   <= 1'b0;
      clear_done_r   <= 1'b0;
      fatal_r        <= 1'b0;
    end else begin
      init_start_r  <= 1'b0;
      flush_start_r <= 1'b0;
      if (i_meta_init_done || i_meta_flush_done) begin
        meta_done_r <= 1'b1;
      end
      if (i_alloc_init_done || i_alloc_flush_done) begin
        alloc_done_r <= 1'b1;
      end
      if (clear_done) begin
        clear_done_r <= 1'b1;
      end
      if (i_err_fatal) begin
        fatal_r <= 1'b1;
      end
      case (cmd_state_r)
        CMD_IDLE: begin
          meta_done_r  <= 1'b0;
          alloc_done_r <= 1'b0;
          clear_done_r <= 1'b0;
          if (cmd_init) begin
            cmd_state_r    <= CMD_CHECK;
            initialized_r  <= 1'b0;
            init_cfg_err_r <= 1'b0;
            init_mem_err_r <= 1'b0;
            fatal_r        <= 1'b0;
          end else if (cmd_flush) begin
            cmd_state_r   <= CMD_FLUSH;
            flush_start_r <= 1'b1;
          end
        end
        CMD_CHECK: begin
          if (check_fail != '0) begin
            cmd_state_r    <= CMD_IDLE;
            init_cfg_err_r <= 1'b1;
          end else begin
            cmd_state_r  <= CMD_INIT;
            init_start_r <= 1'b1;
          end
        end
        CMD_INIT: begin
          if (meta_done_r && alloc_done_r && clear_done_r) begin
            cmd_state_r    <= CMD_IDLE;
            initialized_r  <= !clear_err;
            init_mem_err_r <= clear_err;
          end
        end
        default: begin
          if (meta_done_r && alloc_done_r) begin
            cmd_state_r <= CMD_IDLE;
          end
        end
      endcase
    end
  end

  assign o_done = ((cmd_state_r == CMD_CHECK) && (check_fail != '0)) ||
      ((cmd_state_r == CMD_INIT) && meta_done_r && alloc_done_r && clear_done_r) ||
      ((cmd_state_r == CMD_FLUSH) && meta_done_r && alloc_done_r);

  bic_csr_init u_init (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (init_start_r),
      .i_meta_base   (i_meta_base),
      .i_host_pages  (i_host_pages),
      .o_busy        (clear_busy),
      .o_done        (clear_done),
      .o_err         (clear_err),
      .o_wr_req_valid(o_wr_req_valid),
      .o_wr_req      (o_wr_req),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wd_valid    (o_wd_valid),
      .o_wd_data     (o_wd_data),
      .o_wd_strb     (o_wd_strb),
      .i_wd_ready    (i_wd_ready),
      .i_wr_rsp_valid(i_wr_rsp_valid),
      .i_wr_rsp      (i_wr_rsp)
  );

  // own error records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refuse_valid_r   <= 1'b0;
      init_err_valid_r <= 1'b0;
    end else begin
      refuse_valid_r <= cmd_refused ||
          (i_write && (i_addr == REG_CTRL) && i_wdata[CTRL_ENABLE] &&
           !i_enable && enable_refused);
      init_err_valid_r <= ((cmd_state_r == CMD_CHECK) && (check_fail != '0)) ||
          ((cmd_state_r == CMD_INIT) && meta_done_r && alloc_done_r && clear_done_r &&
           clear_err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write && (i_addr == REG_CTRL)) begin
      refuse_rec_r.cause <= ERR_CMD_REFUSED;
      refuse_rec_r.addr  <= '0;
      refuse_rec_r.id    <= ERR_ID_W'(3'b100);
    end else if (i_write && (i_addr == REG_CMD)) begin
      refuse_rec_r.cause <= ERR_CMD_REFUSED;
      refuse_rec_r.addr  <= '0;
      refuse_rec_r.id    <= ERR_ID_W'(i_wdata[CMD_FLUSH_BIT:CMD_INIT_BIT]);
    end
    if (cmd_state_r == CMD_CHECK) begin
      init_err_rec_r.cause <= ERR_INIT_CFG;
      init_err_rec_r.addr  <= '0;
      init_err_rec_r.id    <= ERR_ID_W'(check_fail);
    end else if (cmd_state_r == CMD_INIT) begin
      init_err_rec_r.cause <= ERR_INIT_CFG;
      init_err_rec_r.addr  <= HOST_ADDR_W'(ptr_addr(i_meta_base));
      init_err_rec_r.id    <= ERR_ID_W'(1 << CHECK_CLEAR_MEM);
    end
  end

  assign o_err_valid[REC_REFUSED] = refuse_valid_r;
  assign o_err[REC_REFUSED] = refuse_rec_r;
  assign o_err_valid[REC_INIT] = init_err_valid_r;
  assign o_err[REC_INIT] = init_err_rec_r;

  // status
  always_comb begin
    o_status                      = '0;
    o_status[STATUS_IDLE]         = i_all_idle && (cmd_state_r == CMD_IDLE);
    o_status[STATUS_INITIALIZED]  = initialized_r;
    o_status[STATUS_INIT_BUSY]    = (cmd_state_r == CMD_CHECK) || (cmd_state_r == CMD_INIT);
    o_status[STATUS_FLUSH_BUSY]   = (cmd_state_r == CMD_FLUSH);
    o_status[STATUS_FATAL]        = fatal_r;
    o_status[STATUS_INIT_CFG_ERR] = init_cfg_err_r;
    o_status[STATUS_INIT_MEM_ERR] = init_mem_err_r;
  end

  assign o_busy        = cmd_state_r != CMD_IDLE;
  assign o_enable_ok   = !enable_refused;
  assign o_init_accept = cmd_init;
  assign o_fatal       = fatal_r;
  assign o_meta_init   = init_start_r;
  assign o_alloc_init  = init_start_r;
  assign o_meta_flush  = flush_start_r;
  assign o_alloc_flush = flush_start_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_state_r != CMD_IDLE |-> !i_enable)
  else $error("bic_csr_cmd: enabled during a command");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable |-> initialized_r)
  else $error("bic_csr_cmd: enabled without a completed INIT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_busy |-> cmd_state_r == CMD_INIT)
  else $error("bic_csr_cmd: metadata clear outside INIT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta_init_done || i_alloc_init_done) |-> cmd_state_r == CMD_INIT)
  else $error("bic_csr_cmd: init done without INIT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta_flush_done || i_alloc_flush_done) |-> cmd_state_r == CMD_FLUSH)
  else $error("bic_csr_cmd: flush done without FLUSH");
`endif

endmodule

module bic_csr
  import bic_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_apb_psel,
    input  logic                                        i_apb_penable,
    input  logic                                        i_apb_pwrite,
    input  logic        [  APB_ADDR_W-1:0]              i_apb_paddr,
    input  logic        [  APB_DATA_W-1:0]              i_apb_pwdata,
    input  logic        [APB_DATA_W/8-1:0]              i_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // every register is open to every protection level
    input  logic        [             2:0]              i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [  APB_DATA_W-1:0]              o_apb_prdata,
    output logic                                        o_apb_pready,
    output logic                                        o_apb_pslverr,
    output cfg_t                                        o_cfg,
    output logic        [     EPOCH_W-1:0]              o_epoch,
    output logic                                        o_meta_init,
    input  logic                                        i_meta_init_done,
    output logic                                        o_meta_flush,
    input  logic                                        i_meta_flush_done,
    output logic                                        o_alloc_init,
    input  logic                                        i_alloc_init_done,
    output logic                                        o_alloc_flush,
    input  logic                                        i_alloc_flush_done,
    output logic                                        o_wr_req_valid,
    output mem_req_t                                    o_wr_req,
    input  logic                                        i_wr_req_ready,
    output logic                                        o_wd_valid,
    output logic        [      DATA_W-1:0]              o_wd_data,
    output logic        [      STRB_W-1:0]              o_wd_strb,
    input  logic                                        i_wd_ready,
    input  logic                                        i_wr_rsp_valid,
    input  mem_wr_rsp_t                                 i_wr_rsp,
    input  logic        [       POOLS-1:0][COUNT_W-1:0] i_pool_free,
    input  logic        [       POOLS-1:0][COUNT_W-1:0] i_pool_depth,
    input  logic        [       POOLS-1:0][COUNT_W-1:0] i_pool_bump,
    input  logic        [       POOLS-1:0][COUNT_W-1:0] i_pool_cached,
    input  logic        [    ERR_SRCS-1:0]              i_err_valid,
    input  err_rec_t    [    ERR_SRCS-1:0]              i_err,
    input  logic        [       STATS-1:0]              i_stat,
    input  logic                                        i_host_idle,
    input  logic                                        i_mig_idle,
    input  logic                                        i_mem_idle,
    input  logic                                        i_meta_idle,
    input  logic                                        i_alloc_idle,
    output logic                                        o_irq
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
  localparam int THRESH_DEMOTE_LSB = 8;
  localparam int CAP_UNLIMITED_BIT = 31;
  localparam int POOL_STRIDE_W = 4;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_LAST = REG_POOL0 + 12'(POOLS * 16);
  localparam logic [APB_ADDR_W-1:0] REG_POOL_STAT_LAST = REG_POOL_STAT0 + 12'(POOLS * 16);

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
  localparam int OWN_SRCS = 2;
  localparam int LOG_SRCS = ERR_SRCS + OWN_SRCS;

  // configuration registers
  logic                             enable_r;
  logic       [     PAGE_CNT_W-1:0] host_pages_r;
  logic       [DRAM_PAGE_CNT_W-1:0] dram_pages_r;
  logic       [          PTR_W-1:0] meta_base_r;
  logic       [        COUNT_W-1:0] frame_reserve_r;
  logic       [        COUNT_W-1:0] frame_low_wm_r;
  logic       [        COUNT_W-1:0] frame_high_wm_r;
  logic       [        COUNT_W-1:0] ext_low_wm_r;
  logic       [               31:0] epoch_len_r;
  logic       [          HOT_W-1:0] promote_thresh_r;
  logic       [          HOT_W-1:0] demote_thresh_r;
  logic                             cap_unlimited_r;
  logic       [          CAP_W-1:0] cap_beats_r;
  logic       [          CAP_W-1:0] cap_interval_r;
  logic       [          PTR_W-1:0] pool_base_r      [POOLS];
  logic       [        COUNT_W-1:0] pool_count_r     [POOLS];
  logic       [          PTR_W-1:0] pool_stack_r     [POOLS];
  logic       [           IRQS-1:0] irq_status_r;
  logic       [           IRQS-1:0] irq_enable_r;
  logic                             fatal_r;

  // layout ends in 512-byte units
  logic       [          END_W-1:0] pool_end_r       [POOLS];
  logic       [          END_W-1:0] stack_end_r      [POOLS];
  logic       [          END_W-1:0] pool_scaled      [POOLS];
  logic       [                3:0] pool_unit_count  [POOLS];
  logic       [          END_W-1:0] meta_end_r;
  logic       [          END_W-1:0] dram_units_r;
  logic       [       CHECKS_W-1:0] check_fail;

  // APB
  logic                             setup;
  logic                             access;
  logic                             ready_r;
  logic                             write;
  logic                             read;
  logic       [     APB_DATA_W-1:0] write_mask;
  logic       [     APB_DATA_W-1:0] rdata;
  logic                             hit;
  logic       [     APB_DATA_W-1:0] prdata_r;
  logic                             pslverr_r;
  logic                             layout_open;
  logic       [     APB_DATA_W-1:0] status_word;
  logic       [         POOL_W-1:0] pool_slot;
  logic       [         POOL_W-1:0] pool_stat_slot;
  logic                             pool_window;
  logic                             pool_stat_window;
  logic                             log_hit;
  logic       [     APB_DATA_W-1:0] log_rdata;

  // commands
  cmd_state_e                       cmd_state_r;
  logic                             initialized_r;
  logic                             init_cfg_err_r;
  logic                             init_mem_err_r;
  logic                             all_idle;
  logic                             cmd_write;
  logic                             cmd_init;
  logic                             cmd_flush;
  logic                             cmd_refused;
  logic                             enable_refused;
  logic                             init_start_r;
  logic                             flush_start_r;
  logic                             meta_done_r;
  logic                             alloc_done_r;
  logic                             clear_done_r;
  logic                             clear_busy;
  logic                             clear_done;
  logic                             clear_err;
  logic                             cmd_done;

  // own error records
  logic                             refuse_valid_r;
  err_rec_t                         refuse_rec_r;
  logic                             init_err_valid_r;
  err_rec_t                         init_err_rec_r;
  logic       [       LOG_SRCS-1:0] log_valid;
  err_rec_t   [       LOG_SRCS-1:0] log_rec;
  logic                             err_any;
  logic                             err_alloc;
  logic                             err_fatal;
  logic                             err_decode;

  // epoch
  logic       [               31:0] epoch_last_r;
  logic       [               31:0] epoch_cycles_r;
  logic       [        EPOCH_W-1:0] epoch_r;

  assign setup       = i_apb_psel && !i_apb_penable;
  assign access      = i_apb_psel && i_apb_penable;
  assign write       = access && ready_r && i_apb_pwrite && !pslverr_r;
  assign read        = access && ready_r && !i_apb_pwrite;

  // no transfer completes while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end
  assign layout_open = !enable_r && (cmd_state_r == CMD_IDLE);
  assign all_idle    = i_host_idle && i_mig_idle && i_mem_idle && i_meta_idle && i_alloc_idle;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      write_mask[b*8+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // pool decode, 16 bytes per pool
  assign pool_slot        = POOL_W'(i_apb_paddr[APB_ADDR_W-1:POOL_STRIDE_W] -
      REG_POOL0[APB_ADDR_W-1:POOL_STRIDE_W]);
  assign pool_stat_slot   = POOL_W'(i_apb_paddr[APB_ADDR_W-1:POOL_STRIDE_W] -
      REG_POOL_STAT0[APB_ADDR_W-1:POOL_STRIDE_W]);
  assign pool_window = (i_apb_paddr >= REG_POOL0) && (i_apb_paddr < REG_POOL_LAST);
  assign pool_stat_window = (i_apb_paddr >= REG_POOL_STAT0) && (i_apb_paddr < REG_POOL_STAT_LAST);

  // configuration writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r         <= 1'b0;
      host_pages_r     <= '0;
      dram_pages_r     <= '0;
      meta_base_r      <= '0;
      frame_reserve_r  <= '0;
      frame_low_wm_r   <= '0;
      frame_high_wm_r  <= '0;
      ext_low_wm_r     <= '0;
      epoch_len_r      <= '0;
      promote_thresh_r <= '0;
      demote_thresh_r  <= '0;
      cap_unlimited_r  <= 1'b1;
      cap_beats_r      <= '0;
      cap_interval_r   <= CAP_W'(1);
      irq_enable_r     <= '0;
      for (int p = 0; p < POOLS; p++) begin
        pool_base_r[p]  <= '0;
        pool_count_r[p] <= '0;
        pool_stack_r[p] <= '0;
      end
    end else if (write) begin
      case (i_apb_paddr)
        REG_CTRL: begin
          if (i_apb_pstrb[0] && !i_apb_pwdata[CTRL_ENABLE]) begin
            enable_r <= 1'b0;
          end else if (i_apb_pstrb[0] && !enable_refused) begin
            enable_r <= 1'b1;
          end
        end
        REG_HOST_PAGES: begin
          if (layout_open) begin
            host_pages_r <= PAGE_CNT_W'(merge(32'(host_pages_r), i_apb_pwdata, write_mask));
          end
        end
        REG_DRAM_PAGES: begin
          if (layout_open) begin
            dram_pages_r <= DRAM_PAGE_CNT_W'(merge(32'(dram_pages_r), i_apb_pwdata, write_mask));
          end
        end
        REG_META_BASE: begin
          if (layout_open) begin
            meta_base_r <= PTR_W'(merge(32'(meta_base_r), i_apb_pwdata, write_mask));
          end
        end
        REG_FRAME_RESERVE: begin
          frame_reserve_r <= COUNT_W'(merge(32'(frame_reserve_r), i_apb_pwdata, write_mask));
        end
        REG_FRAME_LOW_WM: begin
          frame_low_wm_r <= COUNT_W'(merge(32'(frame_low_wm_r), i_apb_pwdata, write_mask));
        end
        REG_FRAME_HIGH_WM: begin
          frame_high_wm_r <= COUNT_W'(merge(32'(frame_high_wm_r), i_apb_pwdata, write_mask));
        end
        REG_EXT_LOW_WM: begin
          ext_low_wm_r <= COUNT_W'(merge(32'(ext_low_wm_r), i_apb_pwdata, write_mask));
        end
        REG_EPOCH_LEN: begin
          epoch_len_r <= merge(epoch_len_r, i_apb_pwdata, write_mask);
        end
        REG_THRESH: begin
          if (i_apb_pstrb[0]) begin
            promote_thresh_r <= i_apb_pwdata[HOT_W-1:0];
          end
          if (i_apb_pstrb[1]) begin
            demote_thresh_r <= i_apb_pwdata[THRESH_DEMOTE_LSB+:HOT_W];
          end
        end
        REG_CAP: begin
          cap_beats_r <= CAP_W'(merge(32'(cap_beats_r), i_apb_pwdata, write_mask));
          if (i_apb_pstrb[3]) begin
            cap_unlimited_r <= i_apb_pwdata[CAP_UNLIMITED_BIT];
          end
        end
        REG_CAP_INTERVAL: begin
          cap_interval_r <= CAP_W'(merge(32'(cap_interval_r), i_apb_pwdata, write_mask));
        end
        REG_IRQ_ENABLE: begin
          if (i_apb_pstrb[0]) begin
            irq_enable_r <= i_apb_pwdata[IRQS-1:0];
          end
        end
        default: begin
          if (pool_window && layout_open) begin
            case (i_apb_paddr[POOL_STRIDE_W-1:0])
              4'h0: begin
                pool_base_r[pool_slot] <=
                    PTR_W'(merge(32'(pool_base_r[pool_slot]), i_apb_pwdata, write_mask));
              end
              4'h4: begin
                pool_count_r[pool_slot] <=
                    COUNT_W'(merge(32'(pool_count_r[pool_slot]), i_apb_pwdata, write_mask));
              end
              4'h8: begin
                pool_stack_r[pool_slot] <=
                    PTR_W'(merge(32'(pool_stack_r[pool_slot]), i_apb_pwdata, write_mask));
              end
              default: begin
              end
            endcase
          end
        end
      endcase
    end
  end

  // layout ends, shifts and adds only
  always_comb begin
    for (int p = 0; p < POOLS; p++) begin
      pool_unit_count[p] = pool_units(POOL_W'(p));
      pool_scaled[p] = '0;
      for (int k = 0; k < 4; k++) begin
        if (pool_unit_count[p][k]) begin
          pool_scaled[p] = pool_scaled[p] + (END_W'(pool_count_r[p]) << k);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < POOLS; p++) begin
      pool_end_r[p] <= END_W'(pool_base_r[p]) + pool_scaled[p];
      stack_end_r[p] <= END_W'(pool_stack_r[p]) +
          ((END_W'(pool_count_r[p]) + END_W'((1 << STACK_ITEMS_PER_UNIT_W) - 1)) >>
           STACK_ITEMS_PER_UNIT_W);
    end
    meta_end_r <= END_W'(meta_base_r) +
        ((END_W'(host_pages_r) + END_W'((1 << ENTRIES_PER_UNIT_W) - 1)) >> ENTRIES_PER_UNIT_W);
    dram_units_r <= END_W'(dram_pages_r) << $clog2(UNITS_PER_FRAME);
  end

  always_comb begin
    check_fail = '0;
    check_fail[CHECK_HOST_PAGES] = (host_pages_r < PAGE_CNT_W'(MIN_PAGES)) ||
        (host_pages_r > PAGE_CNT_W'(MAX_HOST_PAGES));
    check_fail[CHECK_DRAM_PAGES] = (dram_pages_r < DRAM_PAGE_CNT_W'(MIN_PAGES)) ||
        (dram_pages_r > DRAM_PAGE_CNT_W'(MAX_DRAM_PAGES));
    check_fail[CHECK_FRAME_ALIGN] = (pool_base_r[POOL_FRAME][$clog2(UNITS_PER_FRAME)-1:0] != '0);
    check_fail[CHECK_FRAME_COUNT] = (pool_count_r[POOL_FRAME] < COUNT_W'(MIN_FRAMES));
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
  assign cmd_write = write && (i_apb_paddr == REG_CMD) && i_apb_pstrb[0] &&
      (i_apb_pwdata[CMD_FLUSH_BIT:CMD_INIT_BIT] != '0);
  assign cmd_refused = cmd_write && (enable_r || !all_idle || (cmd_state_r != CMD_IDLE) ||
      (i_apb_pwdata[CMD_INIT_BIT] && i_apb_pwdata[CMD_FLUSH_BIT]) ||
      (i_apb_pwdata[CMD_FLUSH_BIT] && !initialized_r));
  assign cmd_init = cmd_write && !cmd_refused && i_apb_pwdata[CMD_INIT_BIT];
  assign cmd_flush = cmd_write && !cmd_refused && i_apb_pwdata[CMD_FLUSH_BIT];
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
      if (err_fatal) begin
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

  assign cmd_done = ((cmd_state_r == CMD_CHECK) && (check_fail != '0)) ||
      ((cmd_state_r == CMD_INIT) && meta_done_r && alloc_done_r && clear_done_r) ||
      ((cmd_state_r == CMD_FLUSH) && meta_done_r && alloc_done_r);

  bic_csr_init u_init (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (init_start_r),
      .i_meta_base   (meta_base_r),
      .i_host_pages  (host_pages_r),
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
          (write && (i_apb_paddr == REG_CTRL) && i_apb_pstrb[0] && i_apb_pwdata[CTRL_ENABLE] &&
           !enable_r && enable_refused);
      init_err_valid_r <= ((cmd_state_r == CMD_CHECK) && (check_fail != '0)) ||
          ((cmd_state_r == CMD_INIT) && meta_done_r && alloc_done_r && clear_done_r &&
           clear_err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (write && (i_apb_paddr == REG_CTRL)) begin
      refuse_rec_r.cause <= ERR_CMD_REFUSED;
      refuse_rec_r.addr  <= '0;
      refuse_rec_r.id    <= ERR_ID_W'(3'b100);
    end else if (write && (i_apb_paddr == REG_CMD)) begin
      refuse_rec_r.cause <= ERR_CMD_REFUSED;
      refuse_rec_r.addr  <= '0;
      refuse_rec_r.id    <= ERR_ID_W'(i_apb_pwdata[CMD_FLUSH_BIT:CMD_INIT_BIT]);
    end
    if (cmd_state_r == CMD_CHECK) begin
      init_err_rec_r.cause <= ERR_INIT_CFG;
      init_err_rec_r.addr  <= '0;
      init_err_rec_r.id    <= ERR_ID_W'(check_fail);
    end else if (cmd_state_r == CMD_INIT) begin
      init_err_rec_r.cause <= ERR_INIT_CFG;
      init_err_rec_r.addr  <= HOST_ADDR_W'(ptr_addr(meta_base_r));
      init_err_rec_r.id    <= ERR_ID_W'(1 << CHECK_CLEAR_MEM);
    end
  end

  assign log_valid = {init_err_valid_r, refuse_valid_r, i_err_valid};
  assign log_rec   = {init_err_rec_r, refuse_rec_r, i_err};

  bic_csr_log #(
      .SOURCES(LOG_SRCS)
  ) u_log (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_err_valid (log_valid),
      .i_err       (log_rec),
      .i_stat      (i_stat),
      .i_addr      (i_apb_paddr),
      .i_read      (read),
      .i_write     (write),
      .i_wdata     (i_apb_pwdata),
      .i_wstrb     (i_apb_pstrb),
      .o_hit       (log_hit),
      .o_rdata     (log_rdata),
      .o_err_any   (err_any),
      .o_err_alloc (err_alloc),
      .o_err_fatal (err_fatal),
      .o_err_decode(err_decode)
  );

  // interrupts, a new event wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      if (write && (i_apb_paddr == REG_IRQ_STATUS) && i_apb_pstrb[0]) begin
        irq_status_r <= irq_status_r & ~i_apb_pwdata[IRQS-1:0];
      end
      if (err_alloc) begin
        irq_status_r[IRQ_ALLOC_FAIL] <= 1'b1;
      end
      if (err_any) begin
        irq_status_r[IRQ_ERROR] <= 1'b1;
      end
      if (err_fatal) begin
        irq_status_r[IRQ_FATAL] <= 1'b1;
      end
      if (cmd_done) begin
        irq_status_r[IRQ_CMD_DONE] <= 1'b1;
      end
      if (err_decode) begin
        irq_status_r[IRQ_DECODE] <= 1'b1;
      end
    end
  end

  // epoch counter, a shorter length written mid-epoch ends the epoch at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_last_r   <= '0;
      epoch_cycles_r <= '0;
      epoch_r        <= '0;
    end else begin
      epoch_last_r <= epoch_len_r - 1'b1;
      if (cmd_init) begin
        epoch_cycles_r <= '0;
        epoch_r        <= '0;
      end else if (epoch_len_r == '0) begin
        epoch_cycles_r <= '0;
      end else if (epoch_cycles_r >= epoch_last_r) begin
        epoch_cycles_r <= '0;
        epoch_r        <= epoch_r + 1'b1;
      end else begin
        epoch_cycles_r <= epoch_cycles_r + 1'b1;
      end
    end
  end

  // read data, decoded in the setup phase and held for the access phase
  always_comb begin
    status_word                      = '0;
    status_word[STATUS_IDLE]         = all_idle && (cmd_state_r == CMD_IDLE);
    status_word[STATUS_INITIALIZED]  = initialized_r;
    status_word[STATUS_INIT_BUSY]    = (cmd_state_r == CMD_CHECK) || (cmd_state_r == CMD_INIT);
    status_word[STATUS_FLUSH_BUSY]   = (cmd_state_r == CMD_FLUSH);
    status_word[STATUS_FATAL]        = fatal_r;
    status_word[STATUS_INIT_CFG_ERR] = init_cfg_err_r;
    status_word[STATUS_INIT_MEM_ERR] = init_mem_err_r;
  end

  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    case (i_apb_paddr)
      REG_ID:            rdata = BIC_ID_VALUE;
      REG_CTRL:          rdata[CTRL_ENABLE] = enable_r;
      REG_CMD:           rdata = '0;
      REG_STATUS:        rdata = status_word;
      REG_HOST_PAGES:    rdata = 32'(host_pages_r);
      REG_DRAM_PAGES:    rdata = 32'(dram_pages_r);
      REG_META_BASE:     rdata = 32'(meta_base_r);
      REG_FRAME_RESERVE: rdata = 32'(frame_reserve_r);
      REG_FRAME_LOW_WM:  rdata = 32'(frame_low_wm_r);
      REG_FRAME_HIGH_WM: rdata = 32'(frame_high_wm_r);
      REG_EXT_LOW_WM:    rdata = 32'(ext_low_wm_r);
      REG_EPOCH_LEN:     rdata = epoch_len_r;
      REG_THRESH: begin
        rdata[HOT_W-1:0] = promote_thresh_r;
        rdata[THRESH_DEMOTE_LSB+:HOT_W] = demote_thresh_r;
      end
      REG_CAP: begin
        rdata[CAP_W-1:0] = cap_beats_r;
        rdata[CAP_UNLIMITED_BIT] = cap_unlimited_r;
      end
      REG_CAP_INTERVAL:  rdata = 32'(cap_interval_r);
      REG_IRQ_STATUS:    rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE:    rdata = 32'(irq_enable_r);
      default: begin
        if (pool_window) begin
          case (i_apb_paddr[POOL_STRIDE_W-1:0])
            4'h0:    rdata = 32'(pool_base_r[pool_slot]);
            4'h4:    rdata = 32'(pool_count_r[pool_slot]);
            4'h8:    rdata = 32'(pool_stack_r[pool_slot]);
            default: hit = 1'b0;
          endcase
        end else if (pool_stat_window) begin
          case (i_apb_paddr[POOL_STRIDE_W-1:0])
            4'h0:    rdata = 32'(i_pool_free[pool_stat_slot]);
            4'h4:    rdata = 32'(i_pool_depth[pool_stat_slot]);
            4'h8:    rdata = 32'(i_pool_bump[pool_stat_slot]);
            4'hC:    rdata = 32'(i_pool_cached[pool_stat_slot]);
            default: hit = 1'b0;
          endcase
        end else begin
          hit   = log_hit;
          rdata = log_rdata;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else if (setup) begin
      prdata_r  <= i_apb_pwrite ? '0 : rdata;
      pslverr_r <= !hit;
    end
  end

  // configuration out
  always_comb begin
    o_cfg                = '0;
    o_cfg.enable         = enable_r;
    o_cfg.fatal          = fatal_r;
    o_cfg.host_pages     = host_pages_r;
    o_cfg.dram_pages     = dram_pages_r;
    o_cfg.meta_base      = meta_base_r;
    o_cfg.frame_reserve  = frame_reserve_r;
    o_cfg.frame_low_wm   = frame_low_wm_r;
    o_cfg.frame_high_wm  = frame_high_wm_r;
    o_cfg.ext_low_wm     = ext_low_wm_r;
    o_cfg.epoch_len      = epoch_len_r;
    o_cfg.promote_thresh = promote_thresh_r;
    o_cfg.demote_thresh  = demote_thresh_r;
    o_cfg.cap_unlimited  = cap_unlimited_r;
    o_cfg.cap_beats      = cap_beats_r;
    o_cfg.cap_interval   = cap_interval_r;
    for (int p = 0; p < POOLS; p++) begin
      o_cfg.pool[p].base       = pool_base_r[p];
      o_cfg.pool[p].count      = pool_count_r[p];
      o_cfg.pool[p].limit      = pool_end_r[p][PTR_W:0];
      o_cfg.pool[p].stack_base = pool_stack_r[p];
    end
  end

  assign o_epoch       = epoch_r;
  assign o_meta_init   = init_start_r;
  assign o_alloc_init  = init_start_r;
  assign o_meta_flush  = flush_start_r;
  assign o_alloc_flush = flush_start_r;
  assign o_irq         = |(irq_status_r & irq_enable_r);
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pready  = ready_r;
  assign o_apb_pslverr = access && pslverr_r;

`ifndef SYNTHESIS
  // APB protocol
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(i_apb_psel))
  else $error("bic_csr: access phase without setup phase");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ))
  else $error("bic_csr: address or direction changed between setup and access");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && i_apb_pwrite |-> $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))
  else $error("bic_csr: write data changed between setup and access");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_apb_psel && i_apb_penable)
  else $error("bic_csr: setup phase not followed by access phase");

  // commands
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_state_r != CMD_IDLE |-> !enable_r)
  else $error("bic_csr: enabled during a command");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r |-> initialized_r)
  else $error("bic_csr: enabled without a completed INIT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_busy |-> cmd_state_r == CMD_INIT)
  else $error("bic_csr: metadata clear outside INIT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta_init_done || i_alloc_init_done) |-> cmd_state_r == CMD_INIT)
  else $error("bic_csr: init done without INIT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta_flush_done || i_alloc_flush_done) |-> cmd_state_r == CMD_FLUSH)
  else $error("bic_csr: flush done without FLUSH");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r))
  else $error("bic_csr: interrupt out of step with status");
`endif

endmodule

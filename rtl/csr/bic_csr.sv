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

  // register fields
  localparam int CTRL_ENABLE = 0;
  localparam int THRESH_DEMOTE_LSB = 8;
  localparam int CAP_UNLIMITED_BIT = 31;
  localparam int POOL_STRIDE_W = 4;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_LAST = REG_POOL0 + 12'(POOLS * 16);
  localparam logic [APB_ADDR_W-1:0] REG_POOL_STAT_LAST = REG_POOL_STAT0 + 12'(POOLS * 16);

  localparam int OWN_SRCS = 2;
  localparam int LOG_SRCS = ERR_SRCS + OWN_SRCS;

  // configuration registers
  logic                           enable_r;
  logic     [     PAGE_CNT_W-1:0] host_pages_r;
  logic     [DRAM_PAGE_CNT_W-1:0] dram_pages_r;
  logic     [          PTR_W-1:0] meta_base_r;
  logic     [        COUNT_W-1:0] frame_reserve_r;
  logic     [        COUNT_W-1:0] frame_low_wm_r;
  logic     [        COUNT_W-1:0] frame_high_wm_r;
  logic     [        COUNT_W-1:0] ext_low_wm_r;
  logic     [               31:0] epoch_len_r;
  logic     [          HOT_W-1:0] promote_thresh_r;
  logic     [          HOT_W-1:0] demote_thresh_r;
  logic                           cap_unlimited_r;
  logic     [          CAP_W-1:0] cap_beats_r;
  logic     [          CAP_W-1:0] cap_interval_r;
  logic     [          PTR_W-1:0] pool_base_r      [POOLS];
  logic     [        COUNT_W-1:0] pool_count_r     [POOLS];
  logic     [          PTR_W-1:0] pool_stack_r     [POOLS];
  logic     [           IRQS-1:0] irq_status_r;
  logic     [           IRQS-1:0] irq_enable_r;
  logic     [           IRQS-1:0] irq_event;
  logic     [           IRQS-1:0] irq_clear;
  logic                           fatal;

  // APB
  logic                           setup;
  logic                           access;
  logic                           ready_r;
  logic                           write;
  logic                           read;
  logic     [     APB_DATA_W-1:0] write_mask;
  logic     [     APB_DATA_W-1:0] rdata;
  logic                           hit;
  logic     [     APB_DATA_W-1:0] prdata_r;
  logic                           pslverr_r;
  logic                           layout_open;
  logic                           all_idle;
  logic     [         POOL_W-1:0] pool_slot;
  logic     [         POOL_W-1:0] pool_stat_slot;
  logic                           pool_window;
  logic                           pool_stat_window;
  logic                           log_hit;
  logic     [     APB_DATA_W-1:0] log_rdata;

  // commands
  logic                           cmd_busy;
  logic                           enable_ok;
  logic                           init_accept;
  logic                           cmd_done;
  logic     [     APB_DATA_W-1:0] status_word;
  logic     [            PTR_W:0] pool_limit       [POOLS];
  logic     [       OWN_SRCS-1:0] own_valid;
  err_rec_t [       OWN_SRCS-1:0] own_rec;
  logic     [       LOG_SRCS-1:0] log_valid;
  err_rec_t [       LOG_SRCS-1:0] log_rec;
  logic                           err_any;
  logic                           err_alloc;
  logic                           err_fatal;
  logic                           err_decode;

  // epoch
  logic     [               31:0] epoch_last_r;
  logic     [               31:0] epoch_cycles_r;
  logic     [        EPOCH_W-1:0] epoch_r;

  assign setup  = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable;
  assign write  = access && ready_r && i_apb_pwrite && !pslverr_r;
  assign read   = access && ready_r && !i_apb_pwrite;

  // no transfer completes while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end
  assign layout_open = !enable_r && !cmd_busy;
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
          end else if (i_apb_pstrb[0] && enable_ok) begin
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

  bic_csr_cmd u_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_write           (write && i_apb_pstrb[0]),
      .i_addr            (i_apb_paddr),
      .i_wdata           (i_apb_pwdata[1:0]),
      .i_enable          (enable_r),
      .i_host_pages      (host_pages_r),
      .i_dram_pages      (dram_pages_r),
      .i_meta_base       (meta_base_r),
      .i_pool_base       (pool_base_r),
      .i_pool_count      (pool_count_r),
      .i_pool_stack      (pool_stack_r),
      .o_pool_limit      (pool_limit),
      .i_all_idle        (all_idle),
      .i_err_fatal       (err_fatal),
      .o_busy            (cmd_busy),
      .o_enable_ok       (enable_ok),
      .o_init_accept     (init_accept),
      .o_done            (cmd_done),
      .o_fatal           (fatal),
      .o_status          (status_word),
      .o_meta_init       (o_meta_init),
      .i_meta_init_done  (i_meta_init_done),
      .o_meta_flush      (o_meta_flush),
      .i_meta_flush_done (i_meta_flush_done),
      .o_alloc_init      (o_alloc_init),
      .i_alloc_init_done (i_alloc_init_done),
      .o_alloc_flush     (o_alloc_flush),
      .i_alloc_flush_done(i_alloc_flush_done),
      .o_wr_req_valid    (o_wr_req_valid),
      .o_wr_req          (o_wr_req),
      .i_wr_req_ready    (i_wr_req_ready),
      .o_wd_valid        (o_wd_valid),
      .o_wd_data         (o_wd_data),
      .o_wd_strb         (o_wd_strb),
      .i_wd_ready        (i_wd_ready),
      .i_wr_rsp_valid    (i_wr_rsp_valid),
      .i_wr_rsp          (i_wr_rsp),
      .o_err_valid       (own_valid),
      .o_err             (own_rec)
  );

  assign log_valid = {own_valid, i_err_valid};
  assign log_rec   = {own_rec, i_err};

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
  always_comb begin
    irq_event                 = '0;
    irq_event[IRQ_ALLOC_FAIL] = err_alloc;
    irq_event[IRQ_ERROR]      = err_any;
    irq_event[IRQ_FATAL]      = err_fatal;
    irq_event[IRQ_CMD_DONE]   = cmd_done;
    irq_event[IRQ_DECODE]     = err_decode;
    irq_clear                 = '0;
    if (write && (i_apb_paddr == REG_IRQ_STATUS) && i_apb_pstrb[0]) begin
      irq_clear = i_apb_pwdata[IRQS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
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
      if (init_accept) begin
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
    end else if (access) begin
      pslverr_r <= 1'b0;
    end
  end

  // configuration out
  always_comb begin
    o_cfg                = '0;
    o_cfg.enable         = enable_r;
    o_cfg.fatal          = fatal;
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
      o_cfg.pool[p].limit      = pool_limit[p];
      o_cfg.pool[p].stack_base = pool_stack_r[p];
    end
  end

  assign o_epoch       = epoch_r;
  assign o_irq         = |(irq_status_r & irq_enable_r);
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pready  = ready_r;
  assign o_apb_pslverr = pslverr_r;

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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r))
  else $error("bic_csr: interrupt out of step with status");
`endif

endmodule

module bic_csr_log
  import bic_pkg::*;
#(
    parameter int SOURCES = ERR_SRCS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic     [     SOURCES-1:0] i_err_valid,
    input  err_rec_t [     SOURCES-1:0] i_err,
    input  logic     [       STATS-1:0] i_stat,
    /* verilator lint_off UNUSEDSIGNAL */
    // the block decodes only its own window of the register space
    input  logic     [  APB_ADDR_W-1:0] i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_read,
    input  logic                        i_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the clear bit of ERR_CLEAR is written here
    input  logic     [  APB_DATA_W-1:0] i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [APB_DATA_W/8-1:0] i_wstrb,
    output logic                        o_hit,
    output logic     [  APB_DATA_W-1:0] o_rdata,
    output logic                        o_err_any,
    output logic                        o_err_alloc,
    output logic                        o_err_fatal,
    output logic                        o_err_decode
);

  localparam int COUNT_BITS = 16;
  localparam int SUM_W = COUNT_BITS + 1;
  localparam int STAT_IDX_W = $clog2(STATS);
  localparam int STAT_HI_W = STAT_W - APB_DATA_W;
  localparam logic [COUNT_BITS-1:0] COUNT_MAX = '1;

  // register words of the error log
  localparam logic [APB_ADDR_W-1:0] OFS_REC_CAUSE = 12'h0;
  localparam logic [APB_ADDR_W-1:0] OFS_REC_ADDR_LO = 12'h4;
  localparam logic [APB_ADDR_W-1:0] OFS_REC_ADDR_HI = 12'h8;

  logic     [COUNT_BITS-1:0] count_r;
  logic                      overflow_r;
  logic                      record_valid_r;
  err_rec_t                  first_r;
  err_rec_t                  last_r;
  logic     [    STAT_W-1:0] stat_r         [STATS];
  logic     [ STAT_HI_W-1:0] shadow_r;
  logic     [ STAT_HI_W-1:0] setup_high_r;
  logic     [STAT_IDX_W-1:0] shadow_index_r;
  logic                      shadow_valid_r;

  logic                      any_err;
  err_rec_t                  lowest_err;
  logic     [     SUM_W-1:0] err_sum;
  logic                      clear_log;
  logic                      stat_window;
  logic     [STAT_IDX_W-1:0] stat_index;
  logic                      stat_hit;
  logic                      stat_high;
  logic                      stat_clear;
  logic     [    STAT_W-1:0] stat_selected;

  // errors of this cycle
  always_comb begin
    any_err      = 1'b0;
    lowest_err   = '0;
    err_sum      = SUM_W'(count_r);
    o_err_alloc  = 1'b0;
    o_err_fatal  = 1'b0;
    o_err_decode = 1'b0;
    for (int i = SOURCES - 1; i >= 0; i--) begin
      if (i_err_valid[i]) begin
        any_err    = 1'b1;
        lowest_err = i_err[i];
        err_sum    = err_sum + 1'b1;
        if (i_err[i].cause == ERR_ALLOC) begin
          o_err_alloc = 1'b1;
        end
        if ((i_err[i].cause == ERR_FATAL_WB) || (i_err[i].cause == ERR_FATAL_SPILL) ||
            (i_err[i].cause == ERR_FATAL_REFILL)) begin
          o_err_fatal = 1'b1;
        end
        if (i_err[i].cause == ERR_STREAM) begin
          o_err_decode = 1'b1;
        end
      end
    end
  end

  assign o_err_any = any_err;
  assign clear_log = i_write && (i_addr == REG_ERR_CLEAR) && i_wstrb[0] && i_wdata[0];

  // error log, a clear in the same cycle as new errors keeps the new ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      overflow_r     <= 1'b0;
      record_valid_r <= 1'b0;
    end else begin
      if (clear_log) begin
        count_r        <= '0;
        overflow_r     <= 1'b0;
        record_valid_r <= 1'b0;
      end
      if (any_err) begin
        record_valid_r <= 1'b1;
        if (clear_log) begin
          count_r <= COUNT_BITS'(err_sum - SUM_W'(count_r));
        end else if (err_sum > SUM_W'(COUNT_MAX)) begin
          count_r    <= COUNT_MAX;
          overflow_r <= 1'b1;
        end else begin
          count_r <= err_sum[COUNT_BITS-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
      last_r  <= '0;
    end else if (any_err) begin
      last_r <= lowest_err;
      if (clear_log || !record_valid_r) begin
        first_r <= lowest_err;
      end
    end else if (clear_log) begin
      first_r <= '0;
      last_r  <= '0;
    end
  end

  // statistics counters
  assign stat_window = (i_addr[APB_ADDR_W-1:8] == REG_STAT0[APB_ADDR_W-1:8]);
  assign stat_index = i_addr[STAT_IDX_W+2:3];
  assign stat_high = i_addr[2];
  assign stat_hit = stat_window && (i_addr[1:0] == 2'b00) && (i_addr[7:3] < STAT_IDX_W'(STATS));
  assign stat_clear = i_write && stat_hit && !stat_high && (i_wstrb != '0);
  assign stat_selected = stat_r[stat_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < STATS; n++) begin
        stat_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < STATS; n++) begin
        if (stat_clear && (stat_index == STAT_IDX_W'(n))) begin
          stat_r[n] <= '0;
        end else if (i_stat[n]) begin
          stat_r[n] <= stat_r[n] + 1'b1;
        end
      end
    end
  end

  // reading a low word holds the high bits of that counter for the next high read. The low
  // word is sampled in the setup phase, so the high bits are taken from that cycle as well, to
  // avoid pairing them with a carry out of the low word in the access phase.
  always_ff @(posedge i_clk) begin
    setup_high_r <= stat_selected[STAT_W-1:APB_DATA_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= 1'b0;
      shadow_index_r <= '0;
      shadow_r       <= '0;
    end else if (i_read && stat_hit && !stat_high) begin
      shadow_valid_r <= 1'b1;
      shadow_index_r <= stat_index;
      shadow_r       <= setup_high_r;
    end else if (stat_clear) begin
      shadow_valid_r <= 1'b0;
    end
  end

  // read data, the two records share one layout
  function automatic logic [APB_DATA_W-1:0] record_word(input err_rec_t record,
                                                        input logic [3:0] offset);
    case (offset)
      OFS_REC_CAUSE[3:0]:   return {record.id, 7'd0, record_valid_r, 3'd0, record.cause};
      OFS_REC_ADDR_LO[3:0]: return record.addr[APB_DATA_W-1:0];
      default:              return APB_DATA_W'(record.addr[HOST_ADDR_W-1:APB_DATA_W]);
    endcase
  endfunction

  always_comb begin
    o_hit   = 1'b0;
    o_rdata = '0;
    if (stat_hit) begin
      o_hit = 1'b1;
      if (!stat_high) begin
        o_rdata = stat_selected[APB_DATA_W-1:0];
      end else if (shadow_valid_r && (shadow_index_r == stat_index)) begin
        o_rdata = APB_DATA_W'(shadow_r);
      end else begin
        o_rdata = APB_DATA_W'(stat_selected[STAT_W-1:APB_DATA_W]);
      end
    end else begin
      case (i_addr)
        REG_ERR_COUNT: begin
          o_hit   = 1'b1;
          o_rdata = {overflow_r, {(APB_DATA_W - COUNT_BITS - 1) {1'b0}}, count_r};
        end
        REG_ERR_CLEAR: begin
          o_hit = 1'b1;
        end
        REG_ERR_FIRST + OFS_REC_CAUSE, REG_ERR_FIRST + OFS_REC_ADDR_LO,
            REG_ERR_FIRST + OFS_REC_ADDR_HI: begin
          o_hit   = 1'b1;
          o_rdata = record_word(first_r, i_addr[3:0]);
        end
        REG_ERR_LAST + OFS_REC_CAUSE, REG_ERR_LAST + OFS_REC_ADDR_LO,
            REG_ERR_LAST + OFS_REC_ADDR_HI: begin
          o_hit   = 1'b1;
          o_rdata = record_word(last_r, i_addr[3:0]);
        end
        default: begin
          o_hit = 1'b0;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_r |-> count_r == COUNT_MAX)
  else $error("bic_csr_log: overflow flag with a count below its maximum");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_err && !clear_log |=> count_r != '0)
  else $error("bic_csr_log: error not counted");
`endif

endmodule

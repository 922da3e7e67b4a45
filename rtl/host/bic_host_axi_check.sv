module bic_host_axi_check
  import bic_pkg::*;
#(
    parameter int CLASS_W = 3
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // only enable, fatal and the host size matter here
    input  cfg_t                                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [HOST_ADDR_W-1:LINE_OFS_W] i_line_addr,
    input  logic       [           AXI_LEN_W-1:0] i_len,
    input  logic       [          AXI_SIZE_W-1:0] i_size,
    input  logic       [         AXI_BURST_W-1:0] i_burst,
    output logic                                  o_shape_bad,
    output logic                                  o_reject,
    output err_cause_e                            o_cause,
    output logic       [          AXI_RESP_W-1:0] o_resp,
    output logic       [              PAGE_W-1:0] o_page,
    output logic       [              LINE_W-1:0] o_line_lo,
    output logic       [              LINE_W-1:0] o_line_hi,
    output logic       [              LINE_W-1:0] o_start,
    output logic       [             CLASS_W-1:0] o_class
);

  logic [LINE_W-1:0] start_line;
  logic [LINE_W-1:0] beats_less_one;
  logic              long_burst;
  logic [  LINE_W:0] end_line;
  logic              incr_ok;
  logic              wrap_ok;
  logic              range_bad;

  assign start_line = i_line_addr[PAGE_OFS_W-1:LINE_OFS_W];
  assign beats_less_one = i_len[LINE_W-1:0];
  assign long_burst = (i_len[AXI_LEN_W-1:LINE_W] != '0);
  assign end_line = {1'b0, start_line} + {1'b0, beats_less_one};
  assign o_page = i_line_addr[HOST_ADDR_W-1:PAGE_OFS_W];

  // shape: full-width beats, INCR inside the page, WRAP of 2, 4, 8 or 16
  assign incr_ok = !long_burst && !end_line[LINE_W];
  assign wrap_ok = !long_burst && (beats_less_one == 6'd1 || beats_less_one == 6'd3 ||
                                   beats_less_one == 6'd7 || beats_less_one == 6'd15);

  always_comb begin
    o_shape_bad = 1'b1;
    if (i_size == AXI_SIZE_FULL) begin
      if (i_burst == AXI_BURST_INCR) begin
        o_shape_bad = !incr_ok;
      end else if (i_burst == AXI_BURST_WRAP) begin
        o_shape_bad = !wrap_ok;
      end
    end
  end

  // line window, and the first beat inside a wrap window
  always_comb begin
    if (i_burst == AXI_BURST_WRAP) begin
      o_line_lo = start_line & ~beats_less_one;
      o_line_hi = start_line | beats_less_one;
      o_start   = start_line & beats_less_one;
    end else begin
      o_line_lo = start_line;
      o_line_hi = end_line[LINE_W-1:0];
      o_start   = '0;
    end
  end

  // buffer block of 2 to the power of class beats
  always_comb begin
    o_class = '0;
    for (int bit_index = 0; bit_index < LINE_W; bit_index++) begin
      if (beats_less_one[bit_index]) begin
        o_class = CLASS_W'(bit_index + 1);
      end
    end
  end

  assign range_bad = ({1'b0, o_page} >= i_cfg.host_pages);

  // cause priority: fatal state, disabled, burst shape, range
  always_comb begin
    o_reject = 1'b1;
    o_cause  = ERR_NONE;
    o_resp   = AXI_RESP_SLVERR;
    if (i_cfg.fatal) begin
      o_cause = ERR_FATAL_STATE;
    end else if (!i_cfg.enable) begin
      o_cause = ERR_DISABLED;
    end else if (o_shape_bad) begin
      o_cause = ERR_BURST;
    end else if (range_bad) begin
      o_cause = ERR_RANGE;
      o_resp  = AXI_RESP_DECERR;
    end else begin
      o_reject = 1'b0;
      o_resp   = AXI_RESP_OKAY;
    end
  end

endmodule

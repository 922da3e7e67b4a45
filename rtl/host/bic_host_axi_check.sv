module bic_host_axi_check
  import bic_pkg::*;
  import bic_host_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // only enable, fatal and the host size matter here
    input  cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [        TAG_W-1:0] i_tag,
    input  logic      [     ERR_ID_W-1:0] i_id,
    input  logic      [  HOST_ADDR_W-1:0] i_addr,
    input  logic      [    AXI_LEN_W-1:0] i_len,
    input  logic      [   AXI_SIZE_W-1:0] i_size,
    input  logic      [  AXI_BURST_W-1:0] i_burst,
    output logic                          o_shape_bad,
    output logic                          o_reject,
    output logic      [   AXI_RESP_W-1:0] o_resp,
    output logic      [       LINE_W-1:0] o_start,
    output logic      [BLOCK_CLASS_W-1:0] o_class,
    output host_req_t                     o_req,
    output err_rec_t                      o_err
);

  logic [LINE_W-1:0] start_line;
  logic [LINE_W-1:0] beats_less_one;
  logic              long_burst;
  logic [  LINE_W:0] end_line;
  logic              incr_ok;
  logic              wrap_ok;
  logic              range_bad;

  assign start_line = i_addr[PAGE_OFS_W-1:LINE_OFS_W];
  assign beats_less_one = i_len[LINE_W-1:0];
  assign long_burst = (i_len[AXI_LEN_W-1:LINE_W] != '0);
  assign end_line = {1'b0, start_line} + {1'b0, beats_less_one};
  assign o_req.tag = i_tag;
  assign o_req.write = i_tag[TAG_W-1];
  assign o_req.page = i_addr[HOST_ADDR_W-1:PAGE_OFS_W];
  assign o_err.addr = i_addr;
  assign o_err.id = i_id;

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
      o_req.line_lo = start_line & ~beats_less_one;
      o_req.line_hi = start_line | beats_less_one;
      o_start = start_line & beats_less_one;
    end else begin
      o_req.line_lo = start_line;
      o_req.line_hi = end_line[LINE_W-1:0];
      o_start = '0;
    end
  end

  // buffer block of 2 to the power of class beats
  always_comb begin
    o_class = '0;
    for (int bit_index = 0; bit_index < LINE_W; bit_index++) begin
      if (beats_less_one[bit_index]) begin
        o_class = BLOCK_CLASS_W'(bit_index + 1);
      end
    end
  end

  assign range_bad = ({1'b0, o_req.page} >= i_cfg.host_pages);

  // cause priority: fatal state, disabled, burst shape, range
  always_comb begin
    o_reject = 1'b1;
    o_err.cause = ERR_NONE;
    o_resp = AXI_RESP_SLVERR;
    if (i_cfg.fatal) begin
      o_err.cause = ERR_FATAL_STATE;
    end else if (!i_cfg.enable) begin
      o_err.cause = ERR_DISABLED;
    end else if (o_shape_bad) begin
      o_err.cause = ERR_BURST;
    end else if (range_bad) begin
      o_err.cause = ERR_RANGE;
      o_resp = AXI_RESP_DECERR;
    end else begin
      o_reject = 1'b0;
      o_resp   = AXI_RESP_OKAY;
    end
  end

endmodule

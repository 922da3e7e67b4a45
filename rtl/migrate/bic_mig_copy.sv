module bic_mig_copy
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_lz4_enc_pkg::*;
#(
    parameter int PROMO_CREDITS = 32
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic        [       SLOTS-1:0]             i_host_cls,
    // promotion
    input  logic                                       i_copy_start_valid,
    output logic                                       o_copy_start_ready,
    input  logic        [      SLOT_W-1:0]             i_copy_start_slot,
    input  logic        [       PTR_W-1:0]             i_copy_start_frame,
    input  logic                                       i_dec_line_valid,
    input  dec_line_t                                  i_dec_line,
    input  logic                                       i_dec_done_valid,
    input  dec_done_t                                  i_dec_done,
    output logic                                       o_dec_credit,
    output logic                                       o_copy_done_valid,
    output logic        [      SLOT_W-1:0]             o_copy_done_slot,
    output logic                                       o_copy_done_ok,
    output err_cause_e                                 o_copy_done_cause,
    // demotion
    input  logic                                       i_stage_cmd_valid,
    output logic                                       o_stage_cmd_ready,
    input  logic        [      SLOT_W-1:0]             i_stage_cmd_slot,
    input  logic        [STAGE_SLOT_W-1:0]             i_stage_cmd_stage,
    input  logic        [       PTR_W-1:0]             i_stage_cmd_ptr,
    input  logic        [  STAGE_LINE_W:0]             i_stage_cmd_lines,
    output logic                                       o_stage_read,
    output logic        [STAGE_SLOT_W-1:0]             o_stage_read_slot,
    output logic        [STAGE_LINE_W-1:0]             o_stage_read_line,
    input  logic        [      DATA_W-1:0]             i_stage_data,
    output logic                                       o_stage_release,
    output logic        [STAGE_SLOT_W-1:0]             o_stage_release_slot,
    output logic                                       o_stage_done_valid,
    output logic        [      SLOT_W-1:0]             o_stage_done_slot,
    output logic                                       o_stage_done_ok,
    // memory writes, 0 promotion frames, 1 demotion extents
    output logic        [             1:0]             o_wr_req_valid,
    output mem_req_t    [             1:0]             o_wr_req,
    input  logic        [             1:0]             i_wr_req_ready,
    output logic        [             1:0]             o_wd_valid,
    output logic        [             1:0][DATA_W-1:0] o_wd_data,
    output logic        [             1:0][STRB_W-1:0] o_wd_strb,
    input  logic        [             1:0]             i_wd_ready,
    input  logic                                       i_wr_rsp_valid,
    input  mem_wr_rsp_t                                i_wr_rsp,
    output logic                                       o_idle,
    output logic        [       STATS-1:0]             o_stat
);

  localparam int PROMO = 0;
  localparam int STAGE = 1;
  localparam int WRITERS = 2;

  logic       [WRITERS-1:0][    SLOT_W-1:0] req_slot;
  logic       [WRITERS-1:0][MEM_ADDR_W-1:0] req_addr;
  logic       [WRITERS-1:0][ AXI_LEN_W-1:0] req_len;
  logic       [WRITERS-1:0]                 waiting_r;
  mem_class_e [WRITERS-1:0]                 cls_r;
  mem_class_e [WRITERS-1:0]                 cls;
  logic       [WRITERS-1:0]                 rsp;
  logic       [ SLOT_W-1:0]                 rsp_slot;
  logic                                     promo_idle;
  logic                                     stage_idle;

  assign rsp[PROMO] = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_DEC));
  assign rsp[STAGE] = i_wr_rsp_valid && (i_wr_rsp.src == SRC_W'(WR_SRC_ENC));
  assign rsp_slot   = i_wr_rsp.ctx[SLOT_W-1:0];

  bic_mig_copy_promo #(
      .PROMO_CREDITS(PROMO_CREDITS)
  ) u_promo (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start_valid    (i_copy_start_valid),
      .o_start_ready    (o_copy_start_ready),
      .i_start_slot     (i_copy_start_slot),
      .i_start_frame    (i_copy_start_frame),
      .i_line_valid     (i_dec_line_valid),
      .i_line           (i_dec_line),
      .i_done_valid     (i_dec_done_valid),
      .i_done           (i_dec_done),
      .o_credit         (o_dec_credit),
      .o_copy_done_valid(o_copy_done_valid),
      .o_copy_done_slot (o_copy_done_slot),
      .o_copy_done_ok   (o_copy_done_ok),
      .o_copy_done_cause(o_copy_done_cause),
      .o_req_valid      (o_wr_req_valid[PROMO]),
      .o_req_slot       (req_slot[PROMO]),
      .o_req_addr       (req_addr[PROMO]),
      .i_req_ready      (i_wr_req_ready[PROMO]),
      .o_wd_valid       (o_wd_valid[PROMO]),
      .o_wd_data        (o_wd_data[PROMO]),
      .i_wd_ready       (i_wd_ready[PROMO]),
      .i_rsp_valid      (rsp[PROMO]),
      .i_rsp_slot       (rsp_slot),
      .i_rsp_err        (i_wr_rsp.err),
      .o_idle           (promo_idle)
  );

  assign req_len[PROMO] = AXI_LEN_W'(LINES_PER_BLOCK - 1);

  bic_mig_copy_stage u_stage (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (i_stage_cmd_valid),
      .o_cmd_ready   (o_stage_cmd_ready),
      .i_cmd_slot    (i_stage_cmd_slot),
      .i_cmd_stage   (i_stage_cmd_stage),
      .i_cmd_ptr     (i_stage_cmd_ptr),
      .i_cmd_lines   (i_stage_cmd_lines),
      .o_read        (o_stage_read),
      .o_read_slot   (o_stage_read_slot),
      .o_read_line   (o_stage_read_line),
      .i_read_data   (i_stage_data),
      .o_release     (o_stage_release),
      .o_release_slot(o_stage_release_slot),
      .o_done_valid  (o_stage_done_valid),
      .o_done_slot   (o_stage_done_slot),
      .o_done_ok     (o_stage_done_ok),
      .o_req_valid   (o_wr_req_valid[STAGE]),
      .o_req_slot    (req_slot[STAGE]),
      .o_req_addr    (req_addr[STAGE]),
      .o_req_len     (req_len[STAGE]),
      .i_req_ready   (i_wr_req_ready[STAGE]),
      .o_wd_valid    (o_wd_valid[STAGE]),
      .o_wd_data     (o_wd_data[STAGE]),
      .i_wd_ready    (i_wd_ready[STAGE]),
      .i_rsp_valid   (rsp[STAGE]),
      .i_rsp_slot    (rsp_slot),
      .i_rsp_err     (i_wr_rsp.err),
      .o_idle        (stage_idle)
  );

  // the class is taken from the slot in the first cycle of a request and then held,
  // because the memory port wants a waiting request to stay unchanged.
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      cls[w] = waiting_r[w] ? cls_r[w] : i_host_cls[req_slot[w]] ? CLS_HOST : CLS_MIG;
      o_wr_req[w].addr = req_addr[w];
      o_wr_req[w].len = req_len[w];
      o_wr_req[w].cls = cls[w];
      o_wr_req[w].ctx = CTX_W'(req_slot[w]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      waiting_r <= o_wr_req_valid & ~i_wr_req_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    cls_r <= cls;
  end

  assign o_wd_strb = '1;
  assign o_idle = promo_idle && stage_idle;

  // migration beats are counted by the memory port
  assign o_stat = '0;

`ifndef SYNTHESIS
  for (genvar w = 0; w < WRITERS; w++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req_valid[w] && !i_wr_req_ready[w] |=>
        o_wr_req_valid[w] && $stable(
        o_wr_req[w]
    ))
    else $error("bic_mig_copy: write request dropped or changed before ready");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_rsp_valid && (rsp != '0) |-> i_wr_rsp.ctx < CTX_W'(SLOTS))
  else $error("bic_mig_copy: write response for an unknown slot");
`endif

endmodule

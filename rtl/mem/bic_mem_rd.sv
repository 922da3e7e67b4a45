module bic_mem_rd
  import bic_pkg::*;
#(
    parameter int TOKEN_W = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic         [    RD_SRCS-1:0] i_req_valid,
    input  mem_req_t     [    RD_SRCS-1:0] i_req,
    output logic         [    RD_SRCS-1:0] o_req_ready,
    input  logic         [    TOKEN_W-1:0] i_tokens,
    input  logic                           i_token_turn,
    input  logic                           i_unlimited,
    output logic                           o_take_tokens,
    output logic         [  AXI_LEN_W-1:0] o_take_len,
    output logic                           o_mem_arvalid,
    input  logic                           i_mem_arready,
    output logic         [   MEM_ID_W-1:0] o_mem_arid,
    output logic         [ MEM_ADDR_W-1:0] o_mem_araddr,
    output logic         [  AXI_LEN_W-1:0] o_mem_arlen,
    output logic         [ AXI_SIZE_W-1:0] o_mem_arsize,
    output logic         [AXI_BURST_W-1:0] o_mem_arburst,
    input  logic                           i_mem_rvalid,
    output logic                           o_mem_rready,
    input  logic         [   MEM_ID_W-1:0] i_mem_rid,
    input  logic         [     DATA_W-1:0] i_mem_rdata,
    input  logic         [ AXI_RESP_W-1:0] i_mem_rresp,
    input  logic                           i_mem_rlast,
    output logic                           o_rd_valid,
    output mem_rd_info_t                   o_rd_info,
    output logic         [     DATA_W-1:0] o_rd_data,
    output logic                           o_mig_beat,
    output logic                           o_idle
);

  localparam int BASE_W = LINE_W + 1;

  // grant
  logic                                           grant_valid;
  logic                                           grant_cross;
  logic         [         LINE_W-1:0]             grant_line;
  logic         [       MEM_ID_W-1:0]             id_a;
  logic         [       MEM_ID_W-1:0]             id_b;
  logic         [      MEM_READS-1:0]             busy;
  logic                                           split_valid;

  // id table
  logic         [      MEM_READS-1:0][BASE_W-1:0] base_r;
  logic         [      MEM_READS-1:0][LINE_W-1:0] count_r;

  // data channel
  logic                                           rready_r;
  logic                                           beat;
  logic                                           request_last;
  logic         [          SRC_W-1:0]             beat_src;
  logic         [          CTX_W-1:0]             beat_ctx;
  logic                                           beat_mig;
  /* verilator lint_off UNUSEDSIGNAL */
  // a read part ends on its own RLAST, and the R path needs no source of a push
  logic         [$clog2(RD_SRCS)-1:0]             grant_index;
  logic                                           push;
  logic         [      AXI_LEN_W-1:0]             push_len;
  logic         [          SRC_W-1:0]             push_src;
  logic                                           push_mig;
  logic                                           beat_split;
  logic         [       MEM_ID_W-1:0]             beat_partner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           rd_valid_r;
  mem_rd_info_t                                   rd_info_r;
  logic         [         DATA_W-1:0]             rd_data_r;

  bic_mem_split #(
      .N      (RD_SRCS),
      .IDS    (MEM_READS),
      .TOKEN_W(TOKEN_W)
  ) u_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .i_req        (i_req),
      .o_req_ready  (o_req_ready),
      .i_tokens     (i_tokens),
      .i_token_turn (i_token_turn),
      .i_unlimited  (i_unlimited),
      .o_take_tokens(o_take_tokens),
      .o_take_len   (o_take_len),
      .o_mem_avalid (o_mem_arvalid),
      .i_mem_aready (i_mem_arready),
      .o_mem_aid    (o_mem_arid),
      .o_mem_aaddr  (o_mem_araddr),
      .o_mem_alen   (o_mem_arlen),
      .o_mem_asize  (o_mem_arsize),
      .o_mem_aburst (o_mem_arburst),
      .o_push       (push),
      .o_push_len   (push_len),
      .o_push_src   (push_src),
      .o_push_mig   (push_mig),
      .o_split_valid(split_valid),
      .o_grant_valid(grant_valid),
      .o_grant_index(grant_index),
      .o_grant_cross(grant_cross),
      .o_grant_line (grant_line),
      .o_id_a       (id_a),
      .o_id_b       (id_b),
      .i_end_valid  (beat),
      .i_end_last   (i_mem_rlast),
      .i_end_id     (i_mem_rid),
      .o_end_request(request_last),
      .o_end_split  (beat_split),
      .o_end_partner(beat_partner),
      .o_end_src    (beat_src),
      .o_end_ctx    (beat_ctx),
      .o_end_mig    (beat_mig),
      .o_busy       (busy)
  );

  // read data, a request is complete when the last beat of both its parts has arrived
  assign o_mem_rready = rready_r;
  assign beat = i_mem_rvalid && o_mem_rready;

  // id table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      if (beat) begin
        count_r[i_mem_rid] <= i_mem_rlast ? '0 : count_r[i_mem_rid] + 1'b1;
      end
      if (grant_valid) begin
        count_r[id_a] <= '0;
        if (grant_cross) begin
          count_r[id_b] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      base_r[id_a] <= '0;
      if (grant_cross) begin
        base_r[id_b] <= BASE_W'(LINES_PER_PAGE) - BASE_W'(grant_line);
      end
    end
  end

  // broadcast register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r   <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      rready_r   <= 1'b1;
      rd_valid_r <= beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      rd_info_r.src  <= beat_src;
      rd_info_r.ctx  <= beat_ctx;
      rd_info_r.beat <= AXI_LEN_W'(base_r[i_mem_rid]) + AXI_LEN_W'(count_r[i_mem_rid]);
      rd_info_r.last <= request_last;
      rd_info_r.err  <= i_mem_rresp != AXI_RESP_OKAY;
      rd_data_r      <= i_mem_rdata;
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_info  = rd_info_r;
  assign o_rd_data  = rd_data_r;
  assign o_mig_beat = beat && beat_mig;
  assign o_idle     = (busy == '0) && !split_valid && !o_mem_arvalid && !rd_valid_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat && !i_mem_rlast |-> count_r[i_mem_rid] != '1)
  else $error("bic_mem_rd: burst longer than one page");

`endif

endmodule

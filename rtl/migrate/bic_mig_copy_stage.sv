module bic_mig_copy_stage
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_cmd_valid,
    output logic                    o_cmd_ready,
    input  logic [      SLOT_W-1:0] i_cmd_slot,
    input  logic [STAGE_SLOT_W-1:0] i_cmd_stage,
    input  logic [       PTR_W-1:0] i_cmd_ptr,
    input  logic [  STAGE_LINE_W:0] i_cmd_lines,
    output logic                    o_read,
    output logic [STAGE_SLOT_W-1:0] o_read_slot,
    output logic [STAGE_LINE_W-1:0] o_read_line,
    input  logic [      DATA_W-1:0] i_read_data,
    output logic                    o_release,
    output logic [STAGE_SLOT_W-1:0] o_release_slot,
    output logic                    o_done_valid,
    output logic [      SLOT_W-1:0] o_done_slot,
    output logic                    o_done_ok,
    output logic                    o_req_valid,
    output logic [      SLOT_W-1:0] o_req_slot,
    output logic [  MEM_ADDR_W-1:0] o_req_addr,
    output logic [   AXI_LEN_W-1:0] o_req_len,
    input  logic                    i_req_ready,
    output logic                    o_wd_valid,
    output logic [      DATA_W-1:0] o_wd_data,
    input  logic                    i_wd_ready,
    input  logic                    i_rsp_valid,
    input  logic [      SLOT_W-1:0] i_rsp_slot,
    input  logic                    i_rsp_err,
    output logic                    o_idle
);

  localparam int BEATS_W = STAGE_LINE_W + 1;

  logic                    live_r;
  logic                    cmd_valid_r;
  logic [      SLOT_W-1:0] slot_r;
  logic [STAGE_SLOT_W-1:0] stage_r;
  logic [       PTR_W-1:0] ptr_r;
  logic [  STAGE_LINE_W:0] lines_r;
  logic [  STAGE_LINE_W:0] last_r;
  logic                    req_pending_r;
  logic [  STAGE_LINE_W:0] read_line_r;
  logic [       SLOTS-1:0] writing_r;
  logic                    release_r;
  logic [STAGE_SLOT_W-1:0] release_slot_r;
  logic                    done_valid_r;
  logic [      SLOT_W-1:0] done_slot_r;
  logic                    done_ok_r;

  logic                    accept;
  logic                    grant;
  logic                    empty;
  logic                    more;
  logic                    read_last;
  logic                    release_only;
  logic                    finish;
  logic                    beats_idle;

  assign o_cmd_ready = live_r && !cmd_valid_r;
  assign accept = i_cmd_valid && o_cmd_ready;
  assign grant = o_req_valid && i_req_ready;
  assign empty = (lines_r == '0);
  assign more = cmd_valid_r && (read_line_r != lines_r);
  assign read_last = (read_line_r == last_r);

  // a zero-line command releases and reports at once, unless a write response takes the
  // report this cycle
  assign release_only = cmd_valid_r && empty && !i_rsp_valid;
  assign finish = release_only || (cmd_valid_r && !empty && !req_pending_r && !more);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      cmd_valid_r <= 1'b0;
      req_pending_r <= 1'b0;
      read_line_r <= '0;
    end else begin
      live_r <= 1'b1;
      if (accept) begin
        cmd_valid_r   <= 1'b1;
        req_pending_r <= (i_cmd_lines != '0);
        read_line_r   <= '0;
      end else begin
        if (finish) begin
          cmd_valid_r <= 1'b0;
        end
        if (grant) begin
          req_pending_r <= 1'b0;
        end
        if (o_read) begin
          read_line_r <= read_line_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      slot_r  <= i_cmd_slot;
      stage_r <= i_cmd_stage;
      ptr_r   <= i_cmd_ptr;
      lines_r <= i_cmd_lines;
      last_r  <= i_cmd_lines - 1'b1;
    end
  end

  // extent write
  assign o_req_valid = cmd_valid_r && req_pending_r;
  assign o_req_slot  = slot_r;
  assign o_req_addr  = ptr_addr(ptr_r);
  assign o_req_len   = AXI_LEN_W'(last_r);

  assign o_read_slot = stage_r;
  assign o_read_line = read_line_r[STAGE_LINE_W-1:0];

  bic_mig_copy_beats #(
      .BEATS_W(BEATS_W)
  ) u_beats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_more       (more),
      .o_read       (o_read),
      .i_rdata      (i_read_data),
      .i_grant      (grant),
      .i_grant_beats(lines_r),
      .o_wd_valid   (o_wd_valid),
      .o_wd_data    (o_wd_data),
      .i_wd_ready   (i_wd_ready),
      .o_idle       (beats_idle)
  );

  // staging release after the last read, report after the write response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
      done_valid_r <= 1'b0;
      writing_r <= '0;
    end else begin
      release_r <= release_only || (o_read && read_last);
      done_valid_r <= i_rsp_valid || release_only;
      if (grant) begin
        writing_r[slot_r] <= 1'b1;
      end
      if (i_rsp_valid) begin
        writing_r[i_rsp_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    release_slot_r <= stage_r;
    if (i_rsp_valid) begin
      done_slot_r <= i_rsp_slot;
      done_ok_r   <= !i_rsp_err;
    end else if (release_only) begin
      done_slot_r <= slot_r;
      done_ok_r   <= 1'b1;
    end
  end

  assign o_release = release_r;
  assign o_release_slot = release_slot_r;
  assign o_done_valid = done_valid_r;
  assign o_done_slot = done_slot_r;
  assign o_done_ok = done_ok_r;

  assign o_idle = !cmd_valid_r && (writing_r == '0) && beats_idle && !release_r && !done_valid_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_cmd_lines <= (STAGE_LINE_W + 1)'(STAGE_LINES))
  else $error("bic_mig_copy_stage: command longer than a staging slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !writing_r[i_cmd_slot])
  else $error("bic_mig_copy_stage: second command of a slot before its report");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> writing_r[i_rsp_slot])
  else $error("bic_mig_copy_stage: write response without a write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req_addr
  ) && $stable(
      o_req_len
  ))
  else $error("bic_mig_copy_stage: request dropped or changed before ready");
`endif

endmodule

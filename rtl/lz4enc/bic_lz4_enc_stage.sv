module bic_lz4_enc_stage
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // events from the emitter
    input  logic                               i_event_valid,
    input  enc_event_e                         i_event,
    input  logic       [ CHUNK_BYTES-1:0][7:0] i_chunk,
    input  logic       [ CHUNK_CNT_W-1:0]      i_count,
    input  logic       [STAGE_SLOT_W-1:0]      i_slot,
    input  logic                               i_page_begin,
    input  enc_done_t                          i_result,
    // page results
    output logic                               o_done_valid,
    output enc_done_t                          o_done,
    // line reads
    input  logic                               i_read_valid,
    input  logic       [STAGE_SLOT_W-1:0]      i_read_slot,
    input  logic       [STAGE_LINE_W-1:0]      i_read_line,
    output logic       [      DATA_W-1:0]      o_read_data
);

  localparam int RAM_DEPTH = STAGE_SLOTS * STAGE_LINES;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int ROW_W = STAGE_PTR_W - LINE_OFS_W;
  localparam int SPAN_BYTES = LINE_BYTES + CHUNK_BYTES;

  logic [ STAGE_PTR_W-1:0]      ptr_r;
  logic [  LINE_BYTES-1:0][7:0] row_r;
  logic [ STAGE_PTR_W-1:0]      mark_ptr_r;
  logic [  LINE_BYTES-1:0][7:0] mark_row_r;
  logic [STAGE_SLOT_W-1:0]      slot_r;

  logic                         chunk;
  logic [  SPAN_BYTES-1:0][7:0] span;
  logic [    LINE_OFS_W:0]      fill;
  logic                         row_full;
  logic [       ROW_W-1:0]      row_index;
  logic                         write;
  logic [  RAM_ADDR_W-1:0]      write_addr;
  logic [  RAM_ADDR_W-1:0]      read_addr;

  assign chunk = i_event_valid && (i_event == EV_CHUNK);

  // append the chunk at the write pointer, across the row boundary when it spills
  always_comb begin
    span = {{CHUNK_BYTES{8'h00}}, row_r};
    for (int b = 0; b < SPAN_BYTES; b++) begin
      logic [LINE_OFS_W:0] rel;
      rel = (LINE_OFS_W + 1)'(b) - {1'b0, ptr_r[LINE_OFS_W-1:0]};
      if ((LINE_OFS_W + 1)'(b) >= {1'b0, ptr_r[LINE_OFS_W-1:0]} && rel < (LINE_OFS_W + 1)'(i_count)) begin
        span[b] = i_chunk[rel[3:0]];
      end
    end
    fill = {1'b0, ptr_r[LINE_OFS_W-1:0]} + (LINE_OFS_W + 1)'(i_count);
    row_full = chunk && fill[LINE_OFS_W];
  end

  // full rows are written as they close, the open row at the end of the page
  assign row_index = ptr_r[STAGE_PTR_W-1:LINE_OFS_W];
  assign write = (row_full || (i_event_valid && i_event == EV_PAGE && ptr_r[LINE_OFS_W-1:0] != '0)) &&
      (row_index < ROW_W'(STAGE_LINES));
  assign write_addr = RAM_ADDR_W'(slot_r * STAGE_LINES) + RAM_ADDR_W'(row_index);
  assign read_addr = RAM_ADDR_W'(i_read_slot * STAGE_LINES) + RAM_ADDR_W'(i_read_line);

  bic_ram_1r1w #(
      .WIDTH       (DATA_W),
      .DEPTH       (RAM_DEPTH),
      .FALL_CAPTURE(RAM_CAPTURE_ALL)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_read_valid),
      .i_raddr(read_addr),
      .o_rdata(o_read_data),
      .i_we   (write),
      .i_waddr(write_addr),
      .i_wdata(row_full ? span[LINE_BYTES-1:0] : row_r),
      .i_wmask('1)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      slot_r <= '0;
      mark_ptr_r <= '0;
    end else if (i_event_valid) begin
      case (i_event)
        EV_CHUNK: begin
          ptr_r <= ptr_r + STAGE_PTR_W'(i_count);
        end
        EV_BLOCK: begin
          if (i_page_begin) begin
            ptr_r <= '0;
            slot_r <= i_slot;
            mark_ptr_r <= '0;
          end else begin
            mark_ptr_r <= ptr_r;
          end
        end
        EV_REWIND: begin
          ptr_r <= mark_ptr_r;
        end
        default: begin
        end
      endcase
    end
  end

  // the open row, and its copy at the start of each block for a raw rewrite
  always_ff @(posedge i_clk) begin
    if (chunk) begin
      row_r <= row_full ? {{(LINE_BYTES - CHUNK_BYTES) {8'h00}}, span[SPAN_BYTES-1:LINE_BYTES]} :
          span[LINE_BYTES-1:0];
    end else if (i_event_valid && i_event == EV_BLOCK) begin
      mark_row_r <= row_r;
    end else if (i_event_valid && i_event == EV_REWIND) begin
      row_r <= mark_row_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= i_event_valid && (i_event == EV_PAGE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_event_valid && i_event == EV_PAGE) begin
      o_done <= i_result;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk |-> i_count != '0 && i_count <= CHUNK_CNT_W'(CHUNK_BYTES))
  else $error("bic_lz4_enc_stage: chunk size out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> i_read_line < STAGE_LINE_W'(STAGE_LINES))
  else $error("bic_lz4_enc_stage: read beyond the staged lines");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_valid && i_event == EV_PAGE |-> i_result.slot == slot_r)
  else $error("bic_lz4_enc_stage: page result for another slot");
`endif

endmodule

module bic_meta_hot
  import bic_pkg::*;
#(
    parameter int SETS = META_SETS,
    parameter int INDEX_W = $clog2(SETS),
    parameter int FIELD_W = HOT_W + EPOCH_W + 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_rd_valid,
    input  logic [  INDEX_W-1:0]              i_rd_set,
    input  logic [  INDEX_W-1:0]              i_set,
    output logic [META_WAYS-1:0][FIELD_W-1:0] o_row,
    input  logic                              i_wr_valid,
    input  logic [  INDEX_W-1:0]              i_wr_set,
    input  logic [META_WAYS-1:0][FIELD_W-1:0] i_wr_row
);

  localparam int ROW_W = META_WAYS * FIELD_W;

  logic                              write_valid_r;
  logic [  INDEX_W-1:0]              write_set_r;
  logic [META_WAYS-1:0][FIELD_W-1:0] write_row_r;
  logic                              last_valid_r;
  logic [  INDEX_W-1:0]              last_set_r;
  logic [META_WAYS-1:0][FIELD_W-1:0] last_row_r;
  logic [    ROW_W-1:0]              ram_row;

  // the update computed in stage 2 is written in stage 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      last_valid_r  <= 1'b0;
    end else begin
      write_valid_r <= i_wr_valid;
      last_valid_r  <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    write_set_r <= i_wr_set;
    write_row_r <= i_wr_row;
    last_set_r  <= write_set_r;
    last_row_r  <= write_row_r;
  end

  bic_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(SETS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_set),
      .o_rdata(ram_row),
      .i_we   (write_valid_r),
      .i_waddr(write_set_r),
      .i_wdata(write_row_r),
      .i_wmask('1)
  );

  // the row was read a cycle ago, so it misses the write of this cycle and of the last one
  always_comb begin
    if (write_valid_r && (write_set_r == i_set)) begin
      o_row = write_row_r;
    end else if (last_valid_r && (last_set_r == i_set)) begin
      o_row = last_row_r;
    end else begin
      o_row = ram_row;
    end
  end

endmodule

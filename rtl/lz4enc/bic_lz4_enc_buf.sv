module bic_lz4_enc_buf
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
#(
    parameter int PORTS = 4
) (
    input  logic                                  i_clk,
    // line write from the fetch
    input  logic                                  i_we,
    input  logic [BUF_LINE_W-1:0]                 i_wline,
    input  logic [    DATA_W-1:0]                 i_wdata,
    // read ports, each returning the 64 bytes from the start of the addressed half line
    input  logic [     PORTS-1:0]                 i_re,
    input  logic [     PORTS-1:0][BUF_HALF_W-1:0] i_rhalf,
    output logic [     PORTS-1:0][    DATA_W-1:0] o_rdata
);

  localparam int ROWS = BUF_SLOTS * BLOCK_LINES;
  localparam int HALF_DATA_W = DATA_W / 2;

  // one low-half and one high-half RAM per read port, so a window never needs two rows of one RAM
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [BLOCK_LINE_W-1:0] line;
    logic [BUF_LINE_W-1:0] low_row;
    logic [BUF_LINE_W-1:0] high_row;
    logic high_first_r;
    logic [HALF_DATA_W-1:0] low_data;
    logic [HALF_DATA_W-1:0] high_data;

    assign line     = i_rhalf[p][BLOCK_LINE_W:1];
    assign low_row  = {i_rhalf[p][BUF_HALF_W-1], line + BLOCK_LINE_W'(i_rhalf[p][0])};
    assign high_row = {i_rhalf[p][BUF_HALF_W-1], line};

    always_ff @(posedge i_clk) begin
      if (i_re[p]) begin
        high_first_r <= i_rhalf[p][0];
      end
    end

    bic_ram_1r1w #(
        .WIDTH       (HALF_DATA_W),
        .DEPTH       (ROWS),
        .FALL_CAPTURE(RAM_CAPTURE_ALL)
    ) u_low (
        .i_clk  (i_clk),
        .i_re   (i_re[p]),
        .i_raddr(low_row),
        .o_rdata(low_data),
        .i_we   (i_we),
        .i_waddr(i_wline),
        .i_wdata(i_wdata[HALF_DATA_W-1:0]),
        .i_wmask('1)
    );

    bic_ram_1r1w #(
        .WIDTH       (HALF_DATA_W),
        .DEPTH       (ROWS),
        .FALL_CAPTURE(RAM_CAPTURE_ALL)
    ) u_high (
        .i_clk  (i_clk),
        .i_re   (i_re[p]),
        .i_raddr(high_row),
        .o_rdata(high_data),
        .i_we   (i_we),
        .i_waddr(i_wline),
        .i_wdata(i_wdata[DATA_W-1:HALF_DATA_W]),
        .i_wmask('1)
    );

    assign o_rdata[p] = high_first_r ? {low_data, high_data} : {high_data, low_data};
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_wline))
  else $error("bic_lz4_enc_buf: unknown write line");
`endif

endmodule

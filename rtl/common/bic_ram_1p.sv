module bic_ram_1p
  import bic_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter ram_capture_e FALL_CAPTURE = RAM_CAPTURE_NONE
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  // simulation keeps flops unless BIC_RAM_MACROS asks for the macro models
`ifdef SYNTHESIS
  localparam bit MACRO_VIEW = 1'b1;
`elsif BIC_RAM_MACROS
  localparam bit MACRO_VIEW = 1'b1;
`else
  localparam bit MACRO_VIEW = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_VIEW && (WIDTH * DEPTH > RAM_MACRO_MIN_BITS);

  // inputs as the RAM sees them
  logic                  ram_en;
  logic                  ram_we;
  logic [ADDR_WIDTH-1:0] ram_addr;
  logic [     WIDTH-1:0] ram_wdata;

  // The one port is captured whole on the falling edge where it comes straight from the ports
  // of a layout, as in bic_ram_1r1w.
  if (FALL_CAPTURE != RAM_CAPTURE_NONE) begin : g_capture
    logic                  en_r;
    logic                  we_r;
    logic [ADDR_WIDTH-1:0] addr_r;
    logic [     WIDTH-1:0] wdata_r;

    always_ff @(negedge i_clk) begin
      en_r    <= i_en;
      we_r    <= i_we;
      addr_r  <= i_addr;
      wdata_r <= i_wdata;
    end

    assign ram_en    = en_r;
    assign ram_we    = we_r;
    assign ram_addr  = addr_r;
    assign ram_wdata = wdata_r;
  end else begin : g_direct
    assign ram_en    = i_en;
    assign ram_we    = i_we;
    assign ram_addr  = i_addr;
    assign ram_wdata = i_wdata;
  end

  if (!USE_MACRO) begin : g_flop
    logic [WIDTH-1:0] memory_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (ram_en) begin
        if (ram_we) begin
          memory_r[ram_addr] <= ram_wdata;
        end else begin
          rdata_r <= memory_r[ram_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    localparam int KIND = ram_pick_macro(RAM_1P_FIRST, RAM_1P_KINDS, WIDTH, DEPTH);
    localparam int TILE_WIDTH = ram_macro_width(RAM_1P_FIRST + KIND);
    localparam int TILE_ADDR_WIDTH = ram_macro_depth_log2(RAM_1P_FIRST + KIND);
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROWS = (DEPTH + (1 << TILE_ADDR_WIDTH) - 1) / (1 << TILE_ADDR_WIDTH);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] rdata_row[ROWS];
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last macro column are never read
    logic [PAD_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // address split
    if (ADDR_WIDTH > TILE_ADDR_WIDTH) begin : g_rows
      assign tile_addr = ram_addr[TILE_ADDR_WIDTH-1:0];
      assign row = ROW_WIDTH'(ram_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH]);
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_WIDTH'(ram_addr);
      assign row = '0;
    end

    assign wdata_pad = PAD_WIDTH'(ram_wdata);

    // the row of the last read selects the output, so it holds like the macros do
    always_ff @(posedge i_clk) begin
      if (ram_en && !ram_we) begin
        read_row_r <= row;
      end
    end

    assign rdata_pad = rdata_row[read_row_r];
    assign o_rdata   = rdata_pad[WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;
      assign enable = ram_en && (row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          9: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          10: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          11: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          12: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          13: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  localparam logic [ADDR_WIDTH:0] ADDR_LIMIT = (ADDR_WIDTH + 1)'(DEPTH);

  // the first edge comes before the control logic around the RAM has seen reset
  logic checking_r;

  initial checking_r = 1'b0;

  always @(posedge i_clk) begin
    checking_r <= 1'b1;
  end

  assert property (@(posedge i_clk) checking_r && i_en |-> !$isunknown({i_we, i_addr}))
  else $error("bic_ram_1p: unknown control while enabled");

  assert property (@(posedge i_clk) checking_r && i_en |-> {1'b0, i_addr} < ADDR_LIMIT)
  else $error("bic_ram_1p: address beyond depth");

  // a captured input that changes after the falling edge would reach the RAM a cycle late
  if (FALL_CAPTURE != RAM_CAPTURE_NONE) begin : g_check_capture
    assert property (@(posedge i_clk) checking_r |-> ram_en == i_en &&
        (!i_en || (ram_we == i_we && ram_addr == i_addr && (!i_we || ram_wdata == i_wdata))))
    else $error("bic_ram_1p: input changed after the falling edge");
  end
`endif

endmodule

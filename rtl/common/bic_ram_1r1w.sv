module bic_ram_1r1w
  import bic_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int DEPTH = 128,
    parameter bit FORCE_MACRO = 1'b0,
    parameter ram_capture_e FALL_CAPTURE = RAM_CAPTURE_NONE
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask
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
  localparam bit USE_MACRO = MACRO_VIEW && (FORCE_MACRO || WIDTH * DEPTH > RAM_MACRO_MIN_BITS);

  // inputs as the RAM sees them
  logic                  ram_re;
  logic [ADDR_WIDTH-1:0] ram_raddr;
  logic                  ram_we;
  logic [ADDR_WIDTH-1:0] ram_waddr;
  logic [     WIDTH-1:0] ram_wdata;
  logic [     WIDTH-1:0] ram_wmask;

  // Inputs that come straight from the ports of a layout are registered on the falling edge,
  // so they hold for half a period past the rising edge at which the RAM takes them instead
  // of needing hold buffers at every macro pin. They are not reset, because like direct
  // inputs they can only write in the first cycle of reset, to contents that nothing reads
  // before writing.
  if (FALL_CAPTURE != RAM_CAPTURE_NONE) begin : g_write_capture
    logic                  we_r;
    logic [ADDR_WIDTH-1:0] waddr_r;
    logic [     WIDTH-1:0] wdata_r;
    logic [     WIDTH-1:0] wmask_r;

    always_ff @(negedge i_clk) begin
      we_r    <= i_we;
      waddr_r <= i_waddr;
      wdata_r <= i_wdata;
      wmask_r <= i_wmask;
    end

    assign ram_we    = we_r;
    assign ram_waddr = waddr_r;
    assign ram_wdata = wdata_r;
    assign ram_wmask = wmask_r;
  end else begin : g_write_direct
    assign ram_we    = i_we;
    assign ram_waddr = i_waddr;
    assign ram_wdata = i_wdata;
    assign ram_wmask = i_wmask;
  end

  if (FALL_CAPTURE == RAM_CAPTURE_ALL) begin : g_read_capture
    logic                  re_r;
    logic [ADDR_WIDTH-1:0] raddr_r;

    always_ff @(negedge i_clk) begin
      re_r    <= i_re;
      raddr_r <= i_raddr;
    end

    assign ram_re    = re_r;
    assign ram_raddr = raddr_r;
  end else begin : g_read_direct
    assign ram_re    = i_re;
    assign ram_raddr = i_raddr;
  end

  if (!USE_MACRO) begin : g_flop
    logic [WIDTH-1:0] memory_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (ram_we) begin
        memory_r[ram_waddr] <= (memory_r[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (ram_re) begin
        rdata_r <= memory_r[ram_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    localparam int KIND = ram_pick_macro(RAM_1R1W_FIRST, RAM_1R1W_KINDS, WIDTH, DEPTH);
    localparam int TILE_WIDTH = ram_macro_width(RAM_1R1W_FIRST + KIND);
    localparam int TILE_ADDR_WIDTH = ram_macro_depth_log2(RAM_1R1W_FIRST + KIND);
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROWS = (DEPTH + (1 << TILE_ADDR_WIDTH) - 1) / (1 << TILE_ADDR_WIDTH);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_WIDTH-1:0] tile_raddr;
    logic [TILE_ADDR_WIDTH-1:0] tile_waddr;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] wmask_pad;
    logic [PAD_WIDTH-1:0] rdata_row[ROWS];
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last macro column are never read
    logic [PAD_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // address split
    if (ADDR_WIDTH > TILE_ADDR_WIDTH) begin : g_rows
      assign tile_raddr = ram_raddr[TILE_ADDR_WIDTH-1:0];
      assign tile_waddr = ram_waddr[TILE_ADDR_WIDTH-1:0];
      assign read_row   = ROW_WIDTH'(ram_raddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH]);
      assign write_row  = ROW_WIDTH'(ram_waddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH]);
    end else begin : g_one_row
      assign tile_raddr = TILE_ADDR_WIDTH'(ram_raddr);
      assign tile_waddr = TILE_ADDR_WIDTH'(ram_waddr);
      assign read_row   = '0;
      assign write_row  = '0;
    end

    assign wdata_pad = PAD_WIDTH'(ram_wdata);
    assign wmask_pad = PAD_WIDTH'(ram_wmask);

    // the row of the last read selects the output, so it holds like the macros do
    always_ff @(posedge i_clk) begin
      if (ram_re) begin
        read_row_r <= read_row;
      end
    end

    assign rdata_pad = rdata_row[read_row_r];
    assign o_rdata   = rdata_pad[WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_enable;
      logic write_enable;
      assign read_enable  = ram_re && (read_row == ROW_WIDTH'(r));
      assign write_enable = ram_we && (write_row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_wmask;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_wmask = wmask_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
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

  assert property (@(posedge i_clk) checking_r && i_re |-> !$isunknown(i_raddr))
  else $error("bic_ram_1r1w: unknown read address");

  assert property (@(posedge i_clk) checking_r && i_re |-> {1'b0, i_raddr} < ADDR_LIMIT)
  else $error("bic_ram_1r1w: read address beyond depth");

  assert property (@(posedge i_clk) checking_r && i_we |-> !$isunknown(i_waddr))
  else $error("bic_ram_1r1w: unknown write address");

  assert property (@(posedge i_clk) checking_r && i_we |-> {1'b0, i_waddr} < ADDR_LIMIT)
  else $error("bic_ram_1r1w: write address beyond depth");

  // a captured input that changes after the falling edge would reach the RAM a cycle late
  if (FALL_CAPTURE != RAM_CAPTURE_NONE) begin : g_check_write_capture
    assert property (@(posedge i_clk) checking_r |-> ram_we == i_we &&
        (!i_we || (ram_waddr == i_waddr && ram_wdata == i_wdata && ram_wmask == i_wmask)))
    else $error("bic_ram_1r1w: write input changed after the falling edge");
  end

  if (FALL_CAPTURE == RAM_CAPTURE_ALL) begin : g_check_read_capture
    assert property (@(posedge i_clk) checking_r |-> ram_re == i_re && (!i_re || ram_raddr == i_raddr))
    else $error("bic_ram_1r1w: read input changed after the falling edge");
  end
`endif

endmodule

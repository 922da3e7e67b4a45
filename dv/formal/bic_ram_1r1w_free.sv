// stand-in for the RAM wrapper in the order proof; the read data is left undriven, so the
// formal flow makes it a free value in every cycle and the proof cannot depend on it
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
endmodule

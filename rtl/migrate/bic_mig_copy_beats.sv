module bic_mig_copy_beats
  import bic_pkg::*;
#(
    parameter int BEATS_W = LINE_W + 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // line source, read data a cycle after the read and held until the next one
    input  logic               i_more,
    output logic               o_read,
    input  logic [ DATA_W-1:0] i_rdata,
    // bursts granted to this source
    input  logic               i_grant,
    input  logic [BEATS_W-1:0] i_grant_beats,
    output logic               o_wd_valid,
    output logic [ DATA_W-1:0] o_wd_data,
    input  logic               i_wd_ready,
    output logic               o_idle
);

  logic               held_r;
  logic [BEATS_W-1:0] granted_r;
  logic               send;

  // the RAM output register is the only storage, so the next line is read in the cycle the
  // current one leaves
  assign o_wd_valid = held_r && (granted_r != '0);
  assign o_wd_data = i_rdata;
  assign send = o_wd_valid && i_wd_ready;
  assign o_read = i_more && (!held_r || send);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      granted_r <= '0;
    end else begin
      held_r <= o_read || (held_r && !send);
      granted_r <= granted_r + (i_grant ? i_grant_beats : '0) - BEATS_W'(send);
    end
  end

  assign o_idle = !held_r && (granted_r == '0);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wd_valid && !i_wd_ready |=> o_wd_valid && $stable(
      o_wd_data
  ))
  else $error("bic_mig_copy_beats: beat dropped or changed before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> {1'b0, granted_r} + {1'b0, i_grant_beats} <
      (BEATS_W + 1)'(1 << BEATS_W))
  else $error("bic_mig_copy_beats: granted beat count overflow");
`endif

endmodule

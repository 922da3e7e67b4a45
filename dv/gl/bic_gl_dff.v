// Two-state models of the flop cells in the netlist, for the traffic run. Every flop
// starts at a random value, as on silicon, because the library's three-valued model keeps
// some flops unknown through reset where synthesis folded the reset into logic that reads
// the flop itself (for example D = ~Q & Q, which is 0 but unknown while Q is unknown).
`timescale 1ns/10ps
module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg state;

  initial state = $urandom;

  always @(posedge CLK) state <= D;

  assign Q = state;
endmodule

// the falling-edge flop that takes the port-fed inputs of some RAM wrappers
module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg state;

  initial state = $urandom;

  always @(negedge CLK) state <= D;

  assign Q = state;
endmodule

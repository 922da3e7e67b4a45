module bic_migrate_port #(
    parameter int N = 8,
    parameter int WIDTH = 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [        N-1:0]            i_req,
    input  logic [        N-1:0][WIDTH-1:0] i_data,
    output logic [        N-1:0]            o_take,
    output logic [        N-1:0]            o_fire,
    output logic                            o_valid,
    output logic [    WIDTH-1:0]            o_data,
    output logic [$clog2(N)-1:0]            o_index,
    input  logic                            i_ready
);

  localparam int INDEX_W = $clog2(N);

  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               load;
  logic               fire;
  logic               valid_r;
  logic [  WIDTH-1:0] data_r;
  logic [INDEX_W-1:0] index_r;

  bic_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_req),
      .i_advance    (load),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  // the register is reloaded only once its request is taken, so data holds under stall
  assign fire = valid_r && i_ready;
  assign load = (!valid_r || i_ready) && (|i_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (load) begin
      valid_r <= 1'b1;
    end else if (fire) begin
      valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      data_r  <= i_data[grant_index];
      index_r <= grant_index;
    end
  end

  always_comb begin
    o_fire = '0;
    if (fire) begin
      o_fire[index_r] = 1'b1;
    end
  end

  assign o_take  = grant & {N{load}};
  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_index = index_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_take & ~i_req) == '0)
  else $error("bic_migrate_port: request taken that was not made");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_index
  ))
  else $error("bic_migrate_port: request dropped or changed under stall");
`endif

endmodule

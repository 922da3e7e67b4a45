module bic_mem_ids #(
    parameter int IDS = 64
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_take_one,
    input  logic                   i_take_two,
    input  logic [        IDS-1:0] i_release,
    output logic [$clog2(IDS)-1:0] o_id_a,
    output logic                   o_id_a_valid,
    output logic [$clog2(IDS)-1:0] o_id_b,
    output logic                   o_id_b_valid,
    output logic [        IDS-1:0] o_busy
);

  localparam int ID_W = $clog2(IDS);

  // two ids are held ready in registers so that a grant never waits on a search
  logic [ IDS-1:0] busy_r;
  logic [ IDS-1:0] busy_nxt;
  logic [ID_W-1:0] id_a_r;
  logic [ID_W-1:0] id_a_nxt;
  logic            id_a_valid_r;
  logic            id_a_valid_nxt;
  logic [ID_W-1:0] id_b_r;
  logic [ID_W-1:0] id_b_nxt;
  logic            id_b_valid_r;
  logic            id_b_valid_nxt;
  logic [ IDS-1:0] reserved;
  logic [ IDS-1:0] free;
  logic [ IDS-1:0] taken;
  logic [ID_W-1:0] low;
  logic [ID_W-1:0] high;
  logic            free_any;
  logic            free_two;
  logic            keep_a;
  logic            keep_b;

  assign o_id_a = id_a_r;
  assign o_id_a_valid = id_a_valid_r;
  assign o_id_b = id_b_r;
  assign o_id_b_valid = id_b_valid_r;
  assign o_busy = busy_r;

  // lowest and highest free id
  always_comb begin
    reserved = '0;
    if (id_a_valid_r) begin
      reserved[id_a_r] = 1'b1;
    end
    if (id_b_valid_r) begin
      reserved[id_b_r] = 1'b1;
    end
    free = ~busy_r & ~reserved;
    low  = '0;
    high = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (free[i]) begin
        low = ID_W'(i);
      end
    end
    for (int i = 0; i < IDS; i++) begin
      if (free[i]) begin
        high = ID_W'(i);
      end
    end
    free_any = |free;
    free_two = free_any && (low != high);
  end

  // refill of the two ready ids
  always_comb begin
    keep_a = id_a_valid_r && !i_take_one && !i_take_two;
    keep_b = id_b_valid_r && !i_take_two;
    id_a_nxt = id_a_r;
    id_a_valid_nxt = keep_a;
    id_b_nxt = id_b_r;
    id_b_valid_nxt = keep_b;
    if (!keep_a) begin
      if (free_any) begin
        id_a_nxt = low;
        id_a_valid_nxt = 1'b1;
        if (!keep_b && free_two) begin
          id_b_nxt = high;
          id_b_valid_nxt = 1'b1;
        end
      end else if (keep_b) begin
        id_a_nxt = id_b_r;
        id_a_valid_nxt = 1'b1;
        id_b_valid_nxt = 1'b0;
      end
    end else if (!keep_b && free_any) begin
      id_b_nxt = high;
      id_b_valid_nxt = 1'b1;
    end
  end

  always_comb begin
    taken = '0;
    if (i_take_one || i_take_two) begin
      taken[id_a_r] = 1'b1;
    end
    if (i_take_two) begin
      taken[id_b_r] = 1'b1;
    end
    busy_nxt = (busy_r | taken) & ~i_release;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      id_a_r       <= '0;
      id_a_valid_r <= 1'b0;
      id_b_r       <= '0;
      id_b_valid_r <= 1'b0;
    end else begin
      busy_r       <= busy_nxt;
      id_a_r       <= id_a_nxt;
      id_a_valid_r <= id_a_valid_nxt;
      id_b_r       <= id_b_nxt;
      id_b_valid_r <= id_b_valid_nxt;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_take_one && i_take_two))
  else $error("bic_mem_ids: one and two ids taken at once");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_take_one || i_take_two) |-> id_a_valid_r)
  else $error("bic_mem_ids: id taken while none ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_two |-> id_b_valid_r)
  else $error("bic_mem_ids: second id taken while none ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (taken & busy_r) == '0)
  else $error("bic_mem_ids: id reused while outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~busy_r) == '0)
  else $error("bic_mem_ids: release of an id that is not outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_a_valid_r && id_b_valid_r |-> id_a_r != id_b_r)
  else $error("bic_mem_ids: both ready ids equal");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (reserved & busy_r) == '0)
  else $error("bic_mem_ids: ready id is outstanding");
`endif

endmodule

module bic_host_axi_prio #(
    parameter int WIDTH   = 64,
    parameter bit HIGHEST = 1'b0
) (
    input  logic [        WIDTH-1:0] i_req,
    output logic                     o_valid,
    output logic [$clog2(WIDTH)-1:0] o_index
);

  localparam int LEVELS = $clog2(WIDTH);
  localparam int PAD = 1 << LEVELS;

  // binary tree, so the depth grows with the log of the width
  logic [   PAD-1:0] valid_tree[LEVELS+1];
  logic [LEVELS-1:0] index_tree[LEVELS+1][PAD];

  always_comb begin
    for (int level = 0; level <= LEVELS; level++) begin
      valid_tree[level] = '0;
      for (int node = 0; node < PAD; node++) begin
        index_tree[level][node] = '0;
      end
    end
    valid_tree[0] = PAD'(i_req);
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < (PAD >> level); node++) begin
        valid_tree[level][node] = valid_tree[level-1][2*node] | valid_tree[level-1][2*node+1];
        if (HIGHEST ? valid_tree[level-1][2*node+1] : !valid_tree[level-1][2*node]) begin
          index_tree[level][node] = index_tree[level-1][2*node+1] | LEVELS'(1 << (level - 1));
        end else begin
          index_tree[level][node] = index_tree[level-1][2*node];
        end
      end
    end
  end

  assign o_valid = valid_tree[LEVELS][0];
  assign o_index = index_tree[LEVELS][0];

endmodule

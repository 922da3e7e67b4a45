module bic_host_order_formal_tb;

  localparam int ID_W = 1;
  localparam int CYCLES = 20000;

  logic                   clk;
  logic                   rst_n;
  logic                   ar_want;
  logic        [ID_W-1:0] ar_id;
  logic        [     1:0] ar_key;
  logic        [     1:0] ar_line;
  logic                   ar_outside;
  logic                   ar_narrow;
  logic                   ar_fixed;
  logic                   r_ready;
  logic                   aw_want;
  logic        [ID_W-1:0] aw_id;
  logic        [     1:0] aw_key;
  logic        [     1:0] aw_len;
  logic        [     1:0] aw_line;
  logic                   aw_outside;
  logic                   aw_narrow;
  logic                   w_want;
  logic                   b_ready;
  logic                   iq_ready;
  logic                   cpl_want;
  logic                   cpl_write;
  logic        [     1:0] cpl_pick;
  logic        [     1:0] cpl_resp;
  logic                   rd_want;
  logic        [     1:0] rd_pick;
  logic                   grant_want;
  logic        [     1:0] grant_pick;
  logic                   next_want;
  logic        [     1:0] next_pick;
  logic                   wd_ready;
  logic                   wrsp_want;
  logic        [     1:0] wrsp_pick;
  logic                   wrsp_err;
  int unsigned            seed;
  int                     reads;
  int                     writes;
  int                     read_overtakes;
  int                     write_overtakes;

  bic_host_order_formal #(
      .ID_W(ID_W)
  ) u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ar_want   (ar_want),
      .i_ar_id     (ar_id),
      .i_ar_key    (ar_key),
      .i_ar_line   (ar_line),
      .i_ar_outside(ar_outside),
      .i_ar_narrow (ar_narrow),
      .i_ar_fixed  (ar_fixed),
      .i_r_ready   (r_ready),
      .i_aw_want   (aw_want),
      .i_aw_id     (aw_id),
      .i_aw_key    (aw_key),
      .i_aw_len    (aw_len),
      .i_aw_line   (aw_line),
      .i_aw_outside(aw_outside),
      .i_aw_narrow (aw_narrow),
      .i_w_want    (w_want),
      .i_b_ready   (b_ready),
      .i_iq_ready  (iq_ready),
      .i_cpl_want  (cpl_want),
      .i_cpl_write (cpl_write),
      .i_cpl_pick  (cpl_pick),
      .i_cpl_resp  (cpl_resp),
      .i_rd_want   (rd_want),
      .i_rd_pick   (rd_pick),
      .i_grant_want(grant_want),
      .i_grant_pick(grant_pick),
      .i_next_want (next_want),
      .i_next_pick (next_pick),
      .i_wd_ready  (wd_ready),
      .i_wrsp_want (wrsp_want),
      .i_wrsp_pick (wrsp_pick),
      .i_wrsp_err  (wrsp_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic chance(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // rates change every few hundred cycles, errors stay rare
  initial begin
    int host_rate;
    int ready_rate;
    int env_rate;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    reads = 0;
    writes = 0;
    read_overtakes = 0;
    write_overtakes = 0;
    rst_n = 1'b0;
    host_rate = 50;
    ready_rate = 50;
    env_rate = 50;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 300 == 0) begin
        host_rate  = 10 + int'($urandom_range(80));
        ready_rate = 10 + int'($urandom_range(90));
        env_rate   = 10 + int'($urandom_range(80));
      end
      rst_n      <= !(cycle % 7000 == 6999);
      ar_want    <= chance(host_rate);
      ar_id      <= ID_W'($urandom);
      ar_key     <= 2'($urandom);
      ar_line    <= 2'($urandom);
      ar_outside <= chance(5);
      ar_narrow  <= chance(5);
      ar_fixed   <= chance(5);
      r_ready    <= chance(ready_rate);
      aw_want    <= chance(host_rate);
      aw_id      <= ID_W'($urandom);
      aw_key     <= 2'($urandom);
      aw_len     <= 2'($urandom);
      aw_line    <= 2'($urandom);
      aw_outside <= chance(5);
      aw_narrow  <= chance(5);
      w_want     <= chance(ready_rate);
      b_ready    <= chance(ready_rate);
      iq_ready   <= chance(env_rate);
      cpl_want   <= chance(env_rate / 3);
      cpl_write  <= chance(50);
      cpl_pick   <= 2'($urandom);
      cpl_resp   <= chance(50) ? 2'd0 : (chance(50) ? 2'd2 : 2'd3);
      rd_want    <= chance(env_rate);
      rd_pick    <= 2'($urandom);
      grant_want <= chance(env_rate);
      grant_pick <= 2'($urandom);
      next_want  <= chance(env_rate);
      next_pick  <= 2'($urandom);
      wd_ready   <= chance(ready_rate);
      wrsp_want  <= chance(env_rate);
      wrsp_pick  <= 2'($urandom);
      wrsp_err   <= chance(5);
      @(posedge clk);
      if (rst_n) begin
        reads += int'(u_harness.r_take && u_harness.rlast);
        writes += int'(u_harness.b_take);
        read_overtakes  += int'(u_harness.r_take && u_harness.rlast && u_harness.r_depth == 2 &&
                                u_harness.r_younger_first_r);
        write_overtakes += int'(u_harness.b_take && u_harness.b_depth == 2 &&
                                u_harness.b_younger_first_r);
      end
    end
    $display("reads %0d writes %0d read overtakes %0d write overtakes %0d", reads, writes,
             read_overtakes, write_overtakes);
    if (reads < 1000 || writes < 1000 || read_overtakes < 10 || write_overtakes < 10) begin
      $error("bic_host_order_formal_tb: stimulus too weak");
      $fatal(1);
    end
    $display("PASS bic_host_order_formal_tb seed %0d cycles %0d", seed, CYCLES);
    $finish;
  end

endmodule

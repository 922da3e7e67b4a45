module bic_tb_top;
  import bic_tb_pkg::*;

  logic clk = 0;
  always #5 clk = ~clk;

  bic_host_if #(.ID_W(ID_W)) host_if (.clk(clk));
  bic_mem_if mem_if (.clk(clk));
  bic_apb_if apb_if (.clk(clk));

  assign mem_if.rst_n = host_if.rst_n;

  bic_top #(
    .ID_W(ID_W)
  ) dut (
    .i_clk          (clk),
    .i_rst_n        (host_if.rst_n),
    .i_host_awvalid (host_if.awvalid),
    .o_host_awready (host_if.awready),
    .i_host_awid    (host_if.awid),
    .i_host_awaddr  (host_if.awaddr),
    .i_host_awlen   (host_if.awlen),
    .i_host_awsize  (host_if.awsize),
    .i_host_awburst (host_if.awburst),
    .i_host_wvalid  (host_if.wvalid),
    .o_host_wready  (host_if.wready),
    .i_host_wdata   (host_if.wdata),
    .i_host_wstrb   (host_if.wstrb),
    .i_host_wlast   (host_if.wlast),
    .o_host_bvalid  (host_if.bvalid),
    .i_host_bready  (host_if.bready),
    .o_host_bid     (host_if.bid),
    .o_host_bresp   (host_if.bresp),
    .i_host_arvalid (host_if.arvalid),
    .o_host_arready (host_if.arready),
    .i_host_arid    (host_if.arid),
    .i_host_araddr  (host_if.araddr),
    .i_host_arlen   (host_if.arlen),
    .i_host_arsize  (host_if.arsize),
    .i_host_arburst (host_if.arburst),
    .o_host_rvalid  (host_if.rvalid),
    .i_host_rready  (host_if.rready),
    .o_host_rid     (host_if.rid),
    .o_host_rdata   (host_if.rdata),
    .o_host_rresp   (host_if.rresp),
    .o_host_rlast   (host_if.rlast),
    .o_mem_awvalid  (mem_if.awvalid),
    .i_mem_awready  (mem_if.awready),
    .o_mem_awid     (mem_if.awid),
    .o_mem_awaddr   (mem_if.awaddr),
    .o_mem_awlen    (mem_if.awlen),
    .o_mem_awsize   (mem_if.awsize),
    .o_mem_awburst  (mem_if.awburst),
    .o_mem_wvalid   (mem_if.wvalid),
    .i_mem_wready   (mem_if.wready),
    .o_mem_wdata    (mem_if.wdata),
    .o_mem_wstrb    (mem_if.wstrb),
    .o_mem_wlast    (mem_if.wlast),
    .i_mem_bvalid   (mem_if.bvalid),
    .o_mem_bready   (mem_if.bready),
    .i_mem_bid      (mem_if.bid),
    .i_mem_bresp    (mem_if.bresp),
    .o_mem_arvalid  (mem_if.arvalid),
    .i_mem_arready  (mem_if.arready),
    .o_mem_arid     (mem_if.arid),
    .o_mem_araddr   (mem_if.araddr),
    .o_mem_arlen    (mem_if.arlen),
    .o_mem_arsize   (mem_if.arsize),
    .o_mem_arburst  (mem_if.arburst),
    .i_mem_rvalid   (mem_if.rvalid),
    .o_mem_rready   (mem_if.rready),
    .i_mem_rid      (mem_if.rid),
    .i_mem_rdata    (mem_if.rdata),
    .i_mem_rresp    (mem_if.rresp),
    .i_mem_rlast    (mem_if.rlast),
    .i_apb_psel     (apb_if.psel),
    .i_apb_penable  (apb_if.penable),
    .i_apb_pwrite   (apb_if.pwrite),
    .i_apb_paddr    (apb_if.paddr),
    .i_apb_pwdata   (apb_if.pwdata),
    .i_apb_pstrb    (apb_if.pstrb),
    .i_apb_pprot    (apb_if.pprot),
    .o_apb_prdata   (apb_if.prdata),
    .o_apb_pready   (apb_if.pready),
    .o_apb_pslverr  (apb_if.pslverr),
    .o_irq          (apb_if.irq)
  );

  bic_env env;
  bic_cover cover_points;
  bic_test test;

  // handshakes are sampled at the rising edge and the next cycle is driven at the falling edge
  always @(posedge clk)
    if (env != null) begin
      cover_points.before_monitor();
      env.sample();
      cover_points.after_monitor();
    end
  always @(negedge clk) if (env != null) env.drive();

  // statistics counter preset and carry watch of stat_hi_carry
  initial bic_test::stat_width = $bits(dut.u_csr.u_log.stat_r[0]);
  always @(posedge clk) bic_test::stat_phase(apb_if.psel, apb_if.penable, apb_if.pwrite, apb_if.paddr);
  always @(negedge clk) begin
    bic_test::stat_sample(dut.u_csr.u_log.stat_r[bic_test::stat_preset_index]);
    if (bic_test::stat_preset_pending) begin
      dut.u_csr.u_log.stat_r[bic_test::stat_preset_index] = bic_test::stat_preset_value;
      bic_test::stat_preset_pending = 0;
    end
  end

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("error_limit=%d", error_limit)) error_limit = 30;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    dram_reset(longint'(seed));
    host_if.rst_n = 0;
    env = new(host_if, mem_if, apb_if);
    cover_points = new(env);
    env.reset();
    env.apb.reset();
    test = new(env);
    repeat (8) @(negedge clk);
    host_if.rst_n = 1;
    $display("running %s seed %0d", name, seed);
    fork
      test.run(name);
    join_none
    while (!test.finished && !stop_requested) @(posedge clk);
    if (env.host.limit_excess > 1) $display("tag or buffer limit exceeded in %0d acceptances", env.host.limit_excess);
    $display("%s seed %0d: %0d cycles, %0d reads and %0d writes completed, %0d errors", name, seed, cycle,
             env.host.completed_reads, env.host.completed_writes, error_count);
    if (error_count == 0 && test.finished) $display("RESULT PASS %s %0d", name, seed);
    else $display("RESULT FAIL %s %0d", name, seed);
    $finish;
  end
endmodule

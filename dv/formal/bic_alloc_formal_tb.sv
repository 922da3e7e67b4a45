module bic_alloc_formal_tb;
  import bic_pkg::*;

  localparam int ITEMS = 5;
  localparam int CYCLES = 20000;

  logic                            clk;
  logic                            rst_n;
  logic                            alloc_want;
  logic        [              1:0] alloc_kind;
  logic                            free_want;
  logic        [$clog2(ITEMS)-1:0] free_item;
  logic                            init_want;
  logic                            flush_want;
  logic                            rd_ready;
  logic                            rd_go;
  logic                            wr_ready;
  logic                            wd_ready;
  logic                            wr_go;
  int unsigned                     seed;
  int                              refills;
  int                              spills;
  int                              reuses;
  int                              refusals;
  int                              longest_wait;

  bic_alloc_formal #(
      .ITEMS(ITEMS)
  ) u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_alloc_want(alloc_want),
      .i_alloc_kind(alloc_kind),
      .i_free_want (free_want),
      .i_free_item (free_item),
      .i_init_want (init_want),
      .i_flush_want(flush_want),
      .i_rd_ready  (rd_ready),
      .i_rd_go     (rd_go),
      .i_wr_ready  (wr_ready),
      .i_wd_ready  (wd_ready),
      .i_wr_go     (wr_go)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // phases of a few hundred cycles with different request rates, and a reset now and then
  initial begin
    int phase_alloc;
    int phase_free;
    int phase_mem;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    refills = 0;
    spills = 0;
    reuses = 0;
    refusals = 0;
    longest_wait = 0;
    rst_n = 1'b0;
    {alloc_want, alloc_kind, free_want, free_item, init_want, flush_want} = '0;
    {rd_ready, rd_go, wr_ready, wd_ready, wr_go} = '0;
    phase_alloc = 50;
    phase_free = 50;
    phase_mem = 50;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 400 == 0) begin
        phase_alloc = 10 + int'($urandom_range(80));
        phase_free  = 10 + int'($urandom_range(80));
        phase_mem   = 20 + int'($urandom_range(80));
      end
      rst_n      <= !(cycle % 5000 == 4999 || (cycle % 5000 == 0 && cycle != 0));
      alloc_want <= int'($urandom_range(99)) < phase_alloc;
      alloc_kind <= 2'($urandom_range(3));
      free_want  <= int'($urandom_range(99)) < phase_free;
      free_item  <= $clog2(ITEMS)'($urandom_range(ITEMS - 1));
      init_want  <= (cycle % 5000 < 20) || ($urandom_range(999) == 0);
      flush_want <= $urandom_range(49) == 0;
      rd_ready   <= int'($urandom_range(99)) < phase_mem;
      rd_go      <= int'($urandom_range(99)) < phase_mem;
      wr_ready   <= int'($urandom_range(99)) < phase_mem;
      wd_ready   <= int'($urandom_range(99)) < phase_mem;
      wr_go      <= int'($urandom_range(99)) < phase_mem;
      @(posedge clk);
      if (rst_n) begin
        refills += int'(u_harness.rd_valid);
        spills += int'(u_harness.wr_rsp_valid);
        longest_wait = (int'(u_harness.wait_r) > longest_wait) ? int'(u_harness.wait_r) : longest_wait;
        refusals += int'(u_harness.rsp_valid && !u_harness.rsp_ok && u_harness.inited_r);
        reuses   += int'(u_harness.rsp_valid && u_harness.rsp_ok && u_harness.rsp_item &&
                         u_harness.used_r[u_harness.rsp_index]);
      end
    end
    $display("refills %0d spills %0d refusals %0d reuses %0d longest wait %0d", refills, spills,
             refusals, reuses, longest_wait);
    if (refills < 10 || spills < 10 || refusals < 10 || reuses < 100) begin
      $error("bic_alloc_formal_tb: stimulus too weak");
      $fatal(1);
    end
    $display("PASS bic_alloc_formal_tb seed %0d cycles %0d", seed, CYCLES);
    $finish;
  end

endmodule

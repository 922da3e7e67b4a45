`timescale 1ns / 1ps

module bic_gl_tb;

  localparam int ID_W = 8;
  localparam int HOST_ADDR_W = 38;
  localparam int MEM_ID_W = 6;
  localparam int MEM_ADDR_W = 36;
  localparam int LEN_W = 8;
  localparam int SIZE_W = 3;
  localparam int BURST_W = 2;
  localparam int RESP_W = 2;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 64;
  localparam int APB_TIMEOUT = 8;
  localparam int ERROR_LIMIT = 20;
  localparam logic [APB_ADDR_W-1:0] ID_ADDR = 12'h000;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4249_4301;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5625 clk = ~clk;

  // host port, idle with every response taken
  logic                  host_awready;
  logic                  host_wready;
  logic                  host_bvalid;
  logic [      ID_W-1:0] host_bid;
  logic [    RESP_W-1:0] host_bresp;
  logic                  host_arready;
  logic                  host_rvalid;
  logic [      ID_W-1:0] host_rid;
  logic [    DATA_W-1:0] host_rdata;
  logic [    RESP_W-1:0] host_rresp;
  logic                  host_rlast;

  // memory port, idle with every request taken
  logic                  mem_awvalid;
  logic [  MEM_ID_W-1:0] mem_awid;
  logic [MEM_ADDR_W-1:0] mem_awaddr;
  logic [     LEN_W-1:0] mem_awlen;
  logic [    SIZE_W-1:0] mem_awsize;
  logic [   BURST_W-1:0] mem_awburst;
  logic                  mem_wvalid;
  logic [    DATA_W-1:0] mem_wdata;
  logic [    STRB_W-1:0] mem_wstrb;
  logic                  mem_wlast;
  logic                  mem_bready;
  logic                  mem_arvalid;
  logic [  MEM_ID_W-1:0] mem_arid;
  logic [MEM_ADDR_W-1:0] mem_araddr;
  logic [     LEN_W-1:0] mem_arlen;
  logic [    SIZE_W-1:0] mem_arsize;
  logic [   BURST_W-1:0] mem_arburst;
  logic                  mem_rready;

  // register port
  logic                  apb_psel = 1'b0;
  logic                  apb_penable = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  irq;

  bic_top u_top (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_host_awvalid(1'b0),
      .o_host_awready(host_awready),
      .i_host_awid   ({ID_W{1'b0}}),
      .i_host_awaddr ({HOST_ADDR_W{1'b0}}),
      .i_host_awlen  ({LEN_W{1'b0}}),
      .i_host_awsize ({SIZE_W{1'b0}}),
      .i_host_awburst({BURST_W{1'b0}}),
      .i_host_wvalid (1'b0),
      .o_host_wready (host_wready),
      .i_host_wdata  ({DATA_W{1'b0}}),
      .i_host_wstrb  ({STRB_W{1'b0}}),
      .i_host_wlast  (1'b0),
      .o_host_bvalid (host_bvalid),
      .i_host_bready (1'b1),
      .o_host_bid    (host_bid),
      .o_host_bresp  (host_bresp),
      .i_host_arvalid(1'b0),
      .o_host_arready(host_arready),
      .i_host_arid   ({ID_W{1'b0}}),
      .i_host_araddr ({HOST_ADDR_W{1'b0}}),
      .i_host_arlen  ({LEN_W{1'b0}}),
      .i_host_arsize ({SIZE_W{1'b0}}),
      .i_host_arburst({BURST_W{1'b0}}),
      .o_host_rvalid (host_rvalid),
      .i_host_rready (1'b1),
      .o_host_rid    (host_rid),
      .o_host_rdata  (host_rdata),
      .o_host_rresp  (host_rresp),
      .o_host_rlast  (host_rlast),
      .o_mem_awvalid (mem_awvalid),
      .i_mem_awready (1'b1),
      .o_mem_awid    (mem_awid),
      .o_mem_awaddr  (mem_awaddr),
      .o_mem_awlen   (mem_awlen),
      .o_mem_awsize  (mem_awsize),
      .o_mem_awburst (mem_awburst),
      .o_mem_wvalid  (mem_wvalid),
      .i_mem_wready  (1'b1),
      .o_mem_wdata   (mem_wdata),
      .o_mem_wstrb   (mem_wstrb),
      .o_mem_wlast   (mem_wlast),
      .i_mem_bvalid  (1'b0),
      .o_mem_bready  (mem_bready),
      .i_mem_bid     ({MEM_ID_W{1'b0}}),
      .i_mem_bresp   ({RESP_W{1'b0}}),
      .o_mem_arvalid (mem_arvalid),
      .i_mem_arready (1'b1),
      .o_mem_arid    (mem_arid),
      .o_mem_araddr  (mem_araddr),
      .o_mem_arlen   (mem_arlen),
      .o_mem_arsize  (mem_arsize),
      .o_mem_arburst (mem_arburst),
      .i_mem_rvalid  (1'b0),
      .o_mem_rready  (mem_rready),
      .i_mem_rid     ({MEM_ID_W{1'b0}}),
      .i_mem_rdata   ({DATA_W{1'b0}}),
      .i_mem_rresp   ({RESP_W{1'b0}}),
      .i_mem_rlast   (1'b0),
      .i_apb_psel    (apb_psel),
      .i_apb_penable (apb_penable),
      .i_apb_pwrite  (1'b0),
      .i_apb_paddr   (apb_paddr),
      .i_apb_pwdata  ({APB_DATA_W{1'b0}}),
      .i_apb_pstrb   (4'h0),
      .i_apb_pprot   (3'h0),
      .o_apb_prdata  (apb_prdata),
      .o_apb_pready  (apb_pready),
      .o_apb_pslverr (apb_pslverr),
      .o_irq         (irq)
  );

  int errors = 0;
  int cycle = 0;
  bit in_reset = 1'b1;
  bit checking = 1'b0;

  task automatic fail(input string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // $isunknown is avoided on single bits because Icarus 13 misreads it on some selects
  task automatic check(input string name, input logic value, input bit low_in_reset);
    if (value !== 1'b0 && value !== 1'b1) begin
      fail($sformatf("%s is %b %s", name, value, in_reset ? "in reset" : "after reset"));
    end else if (in_reset && low_in_reset && value) begin
      fail($sformatf("%s is high in reset", name));
    end
  endtask

  // control outputs, sampled half a cycle after each edge
  always @(negedge clk) begin
    if (checking) begin
      check("o_host_awready", host_awready, 1'b1);
      check("o_host_wready", host_wready, 1'b1);
      check("o_host_bvalid", host_bvalid, 1'b1);
      check("o_host_arready", host_arready, 1'b1);
      check("o_host_rvalid", host_rvalid, 1'b1);
      check("o_host_rlast", host_rlast, 1'b0);
      check("o_mem_awvalid", mem_awvalid, 1'b1);
      check("o_mem_wvalid", mem_wvalid, 1'b1);
      check("o_mem_wlast", mem_wlast, 1'b0);
      check("o_mem_bready", mem_bready, 1'b1);
      check("o_mem_arvalid", mem_arvalid, 1'b1);
      check("o_mem_rready", mem_rready, 1'b1);
      check("o_apb_pready", apb_pready, 1'b1);
      check("o_apb_pslverr", apb_pslverr, 1'b0);
      check("o_irq", irq, 1'b1);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // one register read in the first cycle after reset
  task automatic read_id();
    int waited;

    apb_psel  <= 1'b1;
    apb_paddr <= ID_ADDR;
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    @(negedge clk);
    while (apb_pready !== 1'b1 && waited < APB_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end

    if (apb_pready !== 1'b1) begin
      fail($sformatf("no pready within %0d cycles", APB_TIMEOUT));
    end else if (apb_prdata !== ID_VALUE || apb_pslverr !== 1'b0) begin
      fail($sformatf("ID read %h with pslverr %b, expected %h", apb_prdata, apb_pslverr, ID_VALUE));
    end else begin
      $display("ID read %h with %0d wait states", apb_prdata, waited);
    end

    @(posedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  initial begin
    @(posedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) @(posedge clk);

    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
    read_id();
    repeat (RUN_CYCLES) @(posedge clk);

    if (errors == 0) begin
      $display("GL PASS: %0d cycles in reset and %0d after it with every control output known",
               RESET_CYCLES, cycle - RESET_CYCLES);
    end else begin
      $display("GL FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule

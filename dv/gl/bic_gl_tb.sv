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
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4249_4310;

  // traffic files written by bic_gl_gen from the reference model and liblz4
  localparam int DRAM_LINES = 16384;
  localparam int DRAM_LATENCY = 26;
  localparam int SCRIPT_DEPTH = 256;
  localparam int OP_DEPTH = 256;
  localparam int BEAT_DEPTH = 4096;
  localparam int QUEUE_DEPTH = 256;
  localparam int POLL_LIMIT = 4000;
  localparam int OP_TIMEOUT = 4000;
  localparam int APB_END = 0;
  localparam int APB_WRITE = 1;
  localparam int APB_POLL = 2;
  localparam int APB_LOAD_META = 3;
  localparam int OP_END = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5625 clk = ~clk;

  // host port, driven by the traffic phase
  logic                  host_awvalid = 1'b0;
  logic [      ID_W-1:0] host_awid = '0;
  logic [HOST_ADDR_W-1:0] host_awaddr = '0;
  logic [     LEN_W-1:0] host_awlen = '0;
  logic                  host_wvalid = 1'b0;
  logic [    DATA_W-1:0] host_wdata = '0;
  logic [    STRB_W-1:0] host_wstrb = '0;
  logic                  host_wlast = 1'b0;
  logic                  host_arvalid = 1'b0;
  logic [      ID_W-1:0] host_arid = '0;
  logic [HOST_ADDR_W-1:0] host_araddr = '0;
  logic [     LEN_W-1:0] host_arlen = '0;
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

  // memory port, every request taken at once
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
  logic                  mem_bvalid = 1'b0;
  logic [  MEM_ID_W-1:0] mem_bid = '0;
  logic                  mem_arvalid;
  logic [  MEM_ID_W-1:0] mem_arid;
  logic [MEM_ADDR_W-1:0] mem_araddr;
  logic [     LEN_W-1:0] mem_arlen;
  logic [    SIZE_W-1:0] mem_arsize;
  logic [   BURST_W-1:0] mem_arburst;
  logic                  mem_rready;
  logic                  mem_rvalid = 1'b0;
  logic [  MEM_ID_W-1:0] mem_rid = '0;
  logic [    DATA_W-1:0] mem_rdata = '0;
  logic                  mem_rlast = 1'b0;

  // register port
  logic                  apb_psel = 1'b0;
  logic                  apb_penable = 1'b0;
  logic                  apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [           3:0] apb_pstrb = '0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  irq;

  bic_top u_top (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_host_awvalid(host_awvalid),
      .o_host_awready(host_awready),
      .i_host_awid   (host_awid),
      .i_host_awaddr (host_awaddr),
      .i_host_awlen  (host_awlen),
      .i_host_awsize (3'd6),
      .i_host_awburst(2'd1),
      .i_host_wvalid (host_wvalid),
      .o_host_wready (host_wready),
      .i_host_wdata  (host_wdata),
      .i_host_wstrb  (host_wstrb),
      .i_host_wlast  (host_wlast),
      .o_host_bvalid (host_bvalid),
      .i_host_bready (1'b1),
      .o_host_bid    (host_bid),
      .o_host_bresp  (host_bresp),
      .i_host_arvalid(host_arvalid),
      .o_host_arready(host_arready),
      .i_host_arid   (host_arid),
      .i_host_araddr (host_araddr),
      .i_host_arlen  (host_arlen),
      .i_host_arsize (3'd6),
      .i_host_arburst(2'd1),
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
      .i_mem_bvalid  (mem_bvalid),
      .o_mem_bready  (mem_bready),
      .i_mem_bid     (mem_bid),
      .i_mem_bresp   ({RESP_W{1'b0}}),
      .o_mem_arvalid (mem_arvalid),
      .i_mem_arready (1'b1),
      .o_mem_arid    (mem_arid),
      .o_mem_araddr  (mem_araddr),
      .o_mem_arlen   (mem_arlen),
      .o_mem_arsize  (mem_arsize),
      .o_mem_arburst (mem_arburst),
      .i_mem_rvalid  (mem_rvalid),
      .o_mem_rready  (mem_rready),
      .i_mem_rid     (mem_rid),
      .i_mem_rdata   (mem_rdata),
      .i_mem_rresp   ({RESP_W{1'b0}}),
      .i_mem_rlast   (mem_rlast),
      .i_apb_psel    (apb_psel),
      .i_apb_penable (apb_penable),
      .i_apb_pwrite  (apb_pwrite),
      .i_apb_paddr   (apb_paddr),
      .i_apb_pwdata  (apb_pwdata),
      .i_apb_pstrb   (apb_pstrb),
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

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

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

  // waveform of one scope over a window of cycles, for tracing an X back to its source
`ifndef GL_DUMP_SCOPE
`define GL_DUMP_SCOPE u_top
`endif
  initial begin
    string dump_file;
    int dump_from;
    int dump_to;

    if ($value$plusargs("gl_dump=%s", dump_file)) begin
      if (!$value$plusargs("gl_dump_from=%d", dump_from)) dump_from = 0;
      if (!$value$plusargs("gl_dump_to=%d", dump_to)) dump_to = 0;
      wait (cycle >= dump_from);
      $dumpfile(dump_file);
      $dumpvars(0, `GL_DUMP_SCOPE);
      $display("dump from cycle %0d to %s", cycle, dump_file);
      if (dump_to > dump_from) begin
        wait (cycle >= dump_to);
        $dumpflush;
        $display("GL STOP: dump window ended at cycle %0d", cycle);
        $finish;
      end
    end
  end

  // DRAM model: reads answered in order after a fixed latency, writes applied as their beats arrive
  logic [DATA_W-1:0] dram[DRAM_LINES];
  logic [MEM_ID_W-1:0] ar_id[QUEUE_DEPTH];
  logic [MEM_ADDR_W-1:0] ar_addr[QUEUE_DEPTH];
  logic [LEN_W-1:0] ar_len[QUEUE_DEPTH];
  int ar_due[QUEUE_DEPTH];
  int ar_head = 0;
  int ar_tail = 0;
  int r_beat = 0;
  logic [MEM_ID_W-1:0] aw_id[QUEUE_DEPTH];
  logic [MEM_ADDR_W-1:0] aw_addr[QUEUE_DEPTH];
  logic [LEN_W-1:0] aw_len[QUEUE_DEPTH];
  int aw_head = 0;
  int aw_tail = 0;
  int w_beat = 0;
  logic [MEM_ID_W-1:0] b_id[QUEUE_DEPTH];
  int b_head = 0;
  int b_tail = 0;
  int w_index;
  bit r_fire;
  bit b_fire;

  function automatic int line_index(input logic [MEM_ADDR_W-1:0] addr, input int beat);
    longint index = longint'(addr >> 6) + beat;
    if (index >= DRAM_LINES) begin
      fail($sformatf("memory access at %h beyond the DRAM model", addr));
      return 0;
    end
    return int'(index);
  endfunction

  always @(negedge clk) begin
    r_fire = mem_rvalid && mem_rready === 1'b1;
    b_fire = mem_bvalid && mem_bready === 1'b1;
    if (rst_n && !in_reset) begin
      if (mem_arvalid === 1'b1) begin
        if (mem_arsize !== 3'd6 || mem_arburst !== 2'd1) fail($sformatf("memory AR size %0d burst %0d", mem_arsize,
                                                                         mem_arburst));
        if (^{mem_arid, mem_araddr, mem_arlen} === 1'bx) fail("memory AR with unknown ID, address or length");
        ar_id[ar_tail%QUEUE_DEPTH] = mem_arid;
        ar_addr[ar_tail%QUEUE_DEPTH] = mem_araddr;
        ar_len[ar_tail%QUEUE_DEPTH] = mem_arlen;
        ar_due[ar_tail%QUEUE_DEPTH] = cycle + DRAM_LATENCY;
        ar_tail++;
      end
      if (mem_awvalid === 1'b1) begin
        if (mem_awsize !== 3'd6 || mem_awburst !== 2'd1) fail($sformatf("memory AW size %0d burst %0d", mem_awsize,
                                                                         mem_awburst));
        if (^{mem_awid, mem_awaddr, mem_awlen} === 1'bx) fail("memory AW with unknown ID, address or length");
        aw_id[aw_tail%QUEUE_DEPTH] = mem_awid;
        aw_addr[aw_tail%QUEUE_DEPTH] = mem_awaddr;
        aw_len[aw_tail%QUEUE_DEPTH] = mem_awlen;
        aw_tail++;
      end

      // W beats follow the order of their bursts, and a beat never comes before its AW here
      if (mem_wvalid === 1'b1) begin
        if (aw_head == aw_tail) begin
          fail("memory W beat before its AW");
        end else begin
          if (^mem_wstrb === 1'bx) fail("memory W beat with unknown strobe");
          w_index = line_index(aw_addr[aw_head%QUEUE_DEPTH], w_beat);
          for (int i = 0; i < STRB_W; i++) begin
            if (mem_wstrb[i]) dram[w_index][8*i+:8] = mem_wdata[8*i+:8];
          end
          if (mem_wlast !== (w_beat == aw_len[aw_head%QUEUE_DEPTH])) fail("memory WLAST out of place");
          if (w_beat == aw_len[aw_head%QUEUE_DEPTH]) begin
            b_id[b_tail%QUEUE_DEPTH] = aw_id[aw_head%QUEUE_DEPTH];
            b_tail++;
            aw_head++;
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!mem_rvalid || r_fire) begin
      if (ar_head != ar_tail && ar_due[ar_head%QUEUE_DEPTH] <= cycle) begin
        mem_rvalid <= 1'b1;
        mem_rid <= ar_id[ar_head%QUEUE_DEPTH];
        mem_rdata <= dram[line_index(ar_addr[ar_head%QUEUE_DEPTH], r_beat)];
        mem_rlast <= r_beat == ar_len[ar_head%QUEUE_DEPTH];
        if (r_beat == ar_len[ar_head%QUEUE_DEPTH]) begin
          ar_head <= ar_head + 1;
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end else begin
        mem_rvalid <= 1'b0;
      end
    end
    if (!mem_bvalid || b_fire) begin
      mem_bvalid <= b_head != b_tail;
      if (b_head != b_tail) begin
        mem_bid  <= b_id[b_head%QUEUE_DEPTH];
        b_head <= b_head + 1;
      end
    end
  end

  // register port
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata);
    int waited = 0;

    @(posedge clk);
    apb_psel <= 1'b1;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? 4'hf : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(negedge clk);
    while (apb_pready !== 1'b1 && waited < APB_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    rdata = apb_prdata;
    if (apb_pready !== 1'b1) fail($sformatf("APB access to %h: no pready within %0d cycles", addr, APB_TIMEOUT));
    else if (apb_pslverr !== 1'b0) fail($sformatf("APB access to %h: pslverr", addr));

    @(posedge clk);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
  endtask

  // one register read in the first cycle after reset
  task automatic read_id();
    logic [APB_DATA_W-1:0] value;

    apb_access(1'b0, ID_ADDR, '0, value);
    if (value !== ID_VALUE) fail($sformatf("ID read %h, expected %h", value, ID_VALUE));
    else $display("ID read %h", value);
  endtask

  // traffic files
  string dir;
  logic [79:0] script[SCRIPT_DEPTH];
  logic [63:0] ops[OP_DEPTH];
  logic [STRB_W+DATA_W-1:0] beats[BEAT_DEPTH];
  int next_beat = 0;

  // a missing file would leave its memory at X, or at zero in a two-state simulator
  function automatic bit readable(input string name);
    int file = $fopen({dir, "/", name}, "r");
    if (file == 0) begin
      fail($sformatf("%s/%s cannot be read", dir, name));
      return 1'b0;
    end
    $fclose(file);
    return 1'b1;
  endfunction

  task automatic run_script();
    logic [APB_DATA_W-1:0] value;
    logic [3:0] kind;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] data;
    int polls;

    for (int i = 0; i < SCRIPT_DEPTH; i++) begin
      {kind, addr, mask, data} = script[i];
      if (kind === 4'(APB_END)) return;
      if (kind === 4'(APB_WRITE)) begin
        apb_access(1'b1, addr, data, value);
      end else if (kind === 4'(APB_POLL)) begin
        polls = 0;
        do begin
          apb_access(1'b0, addr, '0, value);
          polls++;
        end while ((value & mask) !== data && polls < POLL_LIMIT);
        if ((value & mask) !== data) fail($sformatf("register %h reads %h, expected %h under mask %h", addr, value,
                                                    data, mask));
      end else if (kind === 4'(APB_LOAD_META)) begin
        if (readable("meta.hex")) $readmemh({dir, "/meta.hex"}, dram);
      end else begin
        fail($sformatf("script entry %0d unreadable", i));
        return;
      end
    end
    fail("register script has no end");
  endtask

  function automatic void check_beat(input int op, input int beat, input logic [DATA_W-1:0] data);
    logic [STRB_W-1:0] mask;
    logic [DATA_W-1:0] expected;
    {mask, expected} = beats[next_beat];
    next_beat++;
    for (int i = 0; i < STRB_W; i++) begin
      if (mask[i] && data[8*i+:8] !== expected[8*i+:8]) begin
        fail($sformatf("op %0d beat %0d byte %0d is %h, expected %h", op, beat, i, data[8*i+:8],
                       expected[8*i+:8]));
        return;
      end
    end
  endfunction

  task automatic host_write(input int op, input logic [HOST_ADDR_W-1:0] addr, input logic [LEN_W-1:0] len,
                            input logic [RESP_W-1:0] resp);
    int beat = 0;
    int waited = 0;
    bit aw_done = 1'b0;
    bit aw_fire;
    bit w_fire;

    @(posedge clk);
    host_awvalid <= 1'b1;
    host_awid <= ID_W'(op);
    host_awaddr <= addr;
    host_awlen <= len;
    host_wvalid <= 1'b1;
    {host_wstrb, host_wdata} <= beats[next_beat];
    host_wlast <= len == 0;
    while ((!aw_done || beat <= len) && waited < OP_TIMEOUT) begin
      @(negedge clk);
      aw_fire = host_awvalid && host_awready === 1'b1;
      w_fire = host_wvalid && host_wready === 1'b1;
      @(posedge clk);
      waited++;
      if (aw_fire) begin
        aw_done = 1'b1;
        host_awvalid <= 1'b0;
      end
      if (w_fire) begin
        beat++;
        next_beat++;
        if (beat <= len) begin
          {host_wstrb, host_wdata} <= beats[next_beat];
          host_wlast <= beat == len;
        end else begin
          host_wvalid <= 1'b0;
          host_wlast  <= 1'b0;
        end
      end
    end

    do begin
      @(negedge clk);
      waited++;
    end while (host_bvalid !== 1'b1 && waited < OP_TIMEOUT);
    if (host_bvalid !== 1'b1) begin
      fail($sformatf("op %0d: write to %h not answered within %0d cycles", op, addr, OP_TIMEOUT));
      host_awvalid <= 1'b0;
      host_wvalid  <= 1'b0;
    end else if (host_bid !== ID_W'(op) || host_bresp !== resp) begin
      fail($sformatf("op %0d: B id %h resp %0d, expected id %h resp %0d", op, host_bid, host_bresp, ID_W'(op), resp));
    end
  endtask

  task automatic host_read(input int op, input logic [HOST_ADDR_W-1:0] addr, input logic [LEN_W-1:0] len,
                           input logic [RESP_W-1:0] resp);
    int beat = 0;
    int waited = 0;
    bit ar_fire = 1'b0;

    @(posedge clk);
    host_arvalid <= 1'b1;
    host_arid <= ID_W'(op);
    host_araddr <= addr;
    host_arlen <= len;
    while (!ar_fire && waited < OP_TIMEOUT) begin
      @(negedge clk);
      ar_fire = host_arready === 1'b1;
      @(posedge clk);
      waited++;
    end
    host_arvalid <= 1'b0;

    while (beat <= len && waited < OP_TIMEOUT) begin
      @(negedge clk);
      waited++;
      if (host_rvalid === 1'b1) begin
        if (host_rid !== ID_W'(op) || host_rresp !== resp || host_rlast !== (beat == len)) begin
          fail($sformatf("op %0d beat %0d: R id %h resp %0d last %b, expected id %h resp %0d", op, beat, host_rid,
                         host_rresp, host_rlast, ID_W'(op), resp));
        end
        check_beat(op, beat, host_rdata);
        beat++;
      end
    end
    if (beat <= len) begin
      fail($sformatf("op %0d: read of %h got %0d of %0d beats within %0d cycles", op, addr, beat, len + 1,
                     OP_TIMEOUT));
    end
    next_beat += len + 1 - beat;
  endtask

  task automatic run_ops();
    logic [3:0] kind;
    logic [3:0] resp;
    logic [7:0] len;
    logic [47:0] addr;
    int start;
    int op_errors;

    for (int op = 0; op < OP_DEPTH; op++) begin
      {kind, resp, len, addr} = ops[op];
      start = cycle;
      op_errors = errors;
      if (kind === 4'(OP_END)) return;
      if (kind === 4'(OP_WRITE)) host_write(op, addr[HOST_ADDR_W-1:0], len, resp[RESP_W-1:0]);
      else if (kind === 4'(OP_READ)) host_read(op, addr[HOST_ADDR_W-1:0], len, resp[RESP_W-1:0]);
      else begin
        fail($sformatf("operation %0d unreadable", op));
        return;
      end
      $display("op %0d %s: %s of %0d beats at %h, resp %0d, %0d cycles", op, errors == op_errors ? "PASS" : "FAIL",
               kind === 4'(OP_WRITE) ? "write" : "read", len + 1, addr, resp, cycle - start);
    end
    fail("operation list has no end");
  endtask

  initial begin
    bit reset_only;
    bit traffic;
    int start;

    reset_only = $test$plusargs("gl_reset_only");
    traffic = !reset_only && $value$plusargs("gl_dir=%s", dir);
    if (traffic) begin
      if (readable("dram.hex")) $readmemh({dir, "/dram.hex"}, dram);
      if (readable("apb.hex")) $readmemh({dir, "/apb.hex"}, script);
      if (readable("ops.hex")) $readmemh({dir, "/ops.hex"}, ops);
      if (readable("beats.hex")) $readmemh({dir, "/beats.hex"}, beats);
    end

    @(posedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) @(posedge clk);

    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
    read_id();
    repeat (RUN_CYCLES) @(posedge clk);
    if (errors == 0) begin
      $display("reset: %0d cycles in reset and %0d after it with every control output known", RESET_CYCLES,
               cycle - RESET_CYCLES);
    end

    // configuration, INIT and host traffic against the reference model's data
    if (traffic && errors == 0) begin
      start = cycle;
      run_script();
      $display("configuration and INIT in %0d cycles", cycle - start);
      start = cycle;
      if (errors == 0) run_ops();
      $display("traffic in %0d cycles, %0d beats checked", cycle - start, next_beat);
      if (next_beat == 0) fail("no host operation ran");
    end else if (!traffic && !reset_only) begin
      fail("no traffic files given (+gl_dir)");
    end

    if (errors != 0) $display("GL FAIL: %0d errors", errors);
    else if (reset_only) $display("GL PASS: reset from unknown state, %0d cycles", cycle);
    else $display("GL PASS: reset and traffic, %0d cycles", cycle);
    $finish;
  end

endmodule

interface bic_host_if #(
  parameter int ID_W = 8
) (
  input logic clk
);
  logic              rst_n;
  logic              awvalid;
  logic              awready;
  logic [ID_W-1:0]   awid;
  logic [37:0]       awaddr;
  logic [7:0]        awlen;
  logic [2:0]        awsize;
  logic [1:0]        awburst;
  logic              wvalid;
  logic              wready;
  logic [511:0]      wdata;
  logic [63:0]       wstrb;
  logic              wlast;
  logic              bvalid;
  logic              bready;
  logic [ID_W-1:0]   bid;
  logic [1:0]        bresp;
  logic              arvalid;
  logic              arready;
  logic [ID_W-1:0]   arid;
  logic [37:0]       araddr;
  logic [7:0]        arlen;
  logic [2:0]        arsize;
  logic [1:0]        arburst;
  logic              rvalid;
  logic              rready;
  logic [ID_W-1:0]   rid;
  logic [511:0]      rdata;
  logic [1:0]        rresp;
  logic              rlast;
endinterface

interface bic_mem_if (
  input logic clk
);
  logic              rst_n;
  logic              awvalid;
  logic              awready;
  logic [5:0]        awid;
  logic [35:0]       awaddr;
  logic [7:0]        awlen;
  logic [2:0]        awsize;
  logic [1:0]        awburst;
  logic              wvalid;
  logic              wready;
  logic [511:0]      wdata;
  logic [63:0]       wstrb;
  logic              wlast;
  logic              bvalid;
  logic              bready;
  logic [5:0]        bid;
  logic [1:0]        bresp;
  logic              arvalid;
  logic              arready;
  logic [5:0]        arid;
  logic [35:0]       araddr;
  logic [7:0]        arlen;
  logic [2:0]        arsize;
  logic [1:0]        arburst;
  logic              rvalid;
  logic              rready;
  logic [5:0]        rid;
  logic [511:0]      rdata;
  logic [1:0]        rresp;
  logic              rlast;
endinterface

interface bic_apb_if (
  input logic clk
);
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [11:0]       paddr;
  logic [31:0]       pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic [31:0]       prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;
endinterface

class apb_agent;
  virtual bic_apb_if vif;
  longint last_cycle;
  bit last_slverr;

  function new(virtual bic_apb_if vif);
    this.vif = vif;
  endfunction

  function automatic void reset();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // setup on one negedge, access on the next, completion at the posedge where PREADY is seen
  task automatic transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit slverr,
                          input bit setup_now = 0, input bit [3:0] strobe = 4'hf);
    int unsigned waits = 0;
    if (!setup_now) @(negedge vif.clk);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'd0;
    @(negedge vif.clk);
    vif.penable = 1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
      if (++waits == 1) tb_error($sformatf("APB access to %h took a wait state", addr));
      if (waits > 1000) begin
        tb_error($sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    last_cycle = cycle;
    last_slverr = slverr;
    last_progress = cycle;
    @(negedge vif.clk);
    vif.psel = 0;
    vif.penable = 0;
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, input bit expect_error = 0);
    bit [31:0] unused;
    bit slverr;
    transfer(1, addr, data, unused, slverr);
    if (slverr != expect_error) tb_error($sformatf("APB write %h: PSLVERR %0d", addr, slverr));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit slverr;
    transfer(0, addr, 0, data, slverr);
    if (slverr != expect_error) tb_error($sformatf("APB read %h: PSLVERR %0d", addr, slverr));
  endtask
endclass

class lam_apb_bfm;

  virtual lam_apb_if vif;
  int unsigned wait_limit = 4 * WATCHDOG_CYCLES;
  bit busy;
  bit abort;

  function new(virtual lam_apb_if vif);
    this.vif = vif;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  task automatic transfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                          output logic [APB_DATA_W-1:0] rdata, output bit slverr);
    int unsigned waits = 0;

    while (busy) @(posedge vif.clk);
    busy = 1'b1;
    abort = 1'b0;

    // setup phase
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : '0;
    vif.pstrb = write ? 4'hF : 4'h0;
    vif.pprot = 3'b000;

    // access phase, held until PREADY
    @(negedge vif.clk);
    vif.penable = 1'b1;
    do begin
      @(posedge vif.clk);
      if (abort) begin
        busy = 1'b0;
        slverr = 1'b0;
        rdata = '0;
        return;
      end
      if (++waits > wait_limit) $fatal(1, "APB %s of 0x%0h: no PREADY after %0d cycles", write ? "write" : "read",
                                        addr, wait_limit);
    end while (!vif.pready);
    rdata = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    transfer(1'b1, addr, data, unused, slverr);
    if (slverr != expect_error) $error("APB write of 0x%0h: PSLVERR %b, expected %b", addr, slverr, expect_error);
  endtask

  task automatic read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, input bit expect_error = 1'b0);
    bit slverr;
    transfer(1'b0, addr, '0, data, slverr);
    if (slverr != expect_error) $error("APB read of 0x%0h: PSLVERR %b, expected %b", addr, slverr, expect_error);
  endtask

  // The port is left idle and the transfer in progress is dropped.
  function void reset();
    abort = busy;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
  endfunction

endclass

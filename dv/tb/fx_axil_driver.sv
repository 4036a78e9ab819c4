// Register accesses on the AXI4-Lite port, one at a time

class fx_axil_driver;
  virtual fx_axil_if vif;
  semaphore lock;
  int unsigned timeout = 2000;
  int unsigned gap_pct = 0;

  function new(virtual fx_axil_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task init();
    vif.awvalid <= 0;
    vif.wvalid <= 0;
    vif.bready <= 0;
    vif.arvalid <= 0;
    vif.rready <= 0;
    vif.awaddr <= 0;
    vif.wdata <= 0;
    vif.wstrb <= 0;
    vif.araddr <= 0;
  endtask

  local task random_gap();
    while (gap_pct != 0 && $urandom_range(99) < gap_pct) @(posedge vif.clk);
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    bit aw_done = 0, w_done = 0;
    int unsigned waited = 0;
    lock.get();
    random_gap();
    vif.awvalid <= 1;
    vif.awaddr <= addr;
    vif.wvalid <= 1;
    vif.wdata <= data;
    vif.wstrb <= strb;
    vif.bready <= 1;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 0;
      end
      if (++waited > timeout) $fatal(1, "register write 0x%03h: no address or data handshake", addr);
      if (vif.bvalid === 1'b1)
        fx_report::error($sformatf("register write 0x%03h: bvalid before both handshakes", addr));
    end
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "register write 0x%03h: no response", addr);
    end while (!(vif.bvalid === 1'b1));
    if (vif.bresp != 2'b00) fx_report::error($sformatf("register write 0x%03h: bresp %0d", addr, vif.bresp));
    vif.bready <= 0;
    lock.put();
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    int unsigned waited = 0;
    lock.get();
    random_gap();
    vif.arvalid <= 1;
    vif.araddr <= addr;
    vif.rready <= 1;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "register read 0x%03h: no address handshake", addr);
    end while (!(vif.arready === 1'b1));
    if (vif.rvalid === 1'b1) fx_report::error($sformatf("register read 0x%03h: rvalid with the address handshake", addr));
    vif.arvalid <= 0;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "register read 0x%03h: no data", addr);
    end while (!(vif.rvalid === 1'b1));
    data = vif.rdata;
    if (vif.rresp != 2'b00) fx_report::error($sformatf("register read 0x%03h: rresp %0d", addr, vif.rresp));
    if ($isunknown(vif.rdata)) fx_report::error($sformatf("register read 0x%03h: data has X", addr));
    vif.rready <= 0;
    lock.put();
  endtask
endclass

// Register accesses on the AXI4-Lite port, one at a time

class fx_hj_axil_driver;
  virtual fx_hj_axil_if vif;
  semaphore lock;
  int unsigned timeout = 2000;

  function new(virtual fx_hj_axil_if vif);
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

  task write(bit [7:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hf);
    bit address_done = 0;
    bit data_done = 0;
    int unsigned waited = 0;
    lock.get();
    vif.awvalid <= 1;
    vif.awaddr <= addr;
    vif.wvalid <= 1;
    vif.wdata <= data;
    vif.wstrb <= strobe;
    vif.bready <= 1;
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready === 1'b1) begin
        address_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready === 1'b1) begin
        data_done = 1;
        vif.wvalid <= 0;
      end
      if (++waited > timeout) $fatal(1, "register write 0x%02h: no address or data handshake", addr);
    end
    sample_write(addr, data);
    while (vif.bvalid !== 1'b1) begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "register write 0x%02h: no response", addr);
    end
    if (vif.bresp !== 2'b00) fx_hj_report::error($sformatf("register write 0x%02h: bresp %0d", addr, vif.bresp));
    vif.bready <= 0;
    lock.put();
  endtask

  task read(bit [7:0] addr, output bit [31:0] data);
    int unsigned waited = 0;
    lock.get();
    vif.arvalid <= 1;
    vif.araddr <= addr;
    vif.rready <= 1;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "register read 0x%02h: no address handshake", addr);
    end while (vif.arready !== 1'b1);
    vif.arvalid <= 0;
    while (vif.rvalid !== 1'b1) begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "register read 0x%02h: no data", addr);
    end
    data = vif.rdata;
    if (addr == fx_hj_regs::Status && (data & fx_hj_regs::EnableRefused) != 0) fx_hj_cover::hit(CoverEnableRefused);
    if (vif.rresp !== 2'b00) fx_hj_report::error($sformatf("register read 0x%02h: rresp %0d", addr, vif.rresp));
    if ($isunknown(vif.rdata)) fx_hj_report::error($sformatf("register read 0x%02h: data has X", addr));
    vif.rready <= 0;
    lock.put();
  endtask

  // Cover points of a register write as the port takes it
  function void sample_write(bit [7:0] addr, bit [31:0] data);
    if (addr == fx_hj_regs::SqTail && fx_hj_cover::running()) fx_hj_cover::hit(CoverDoorbellDuringJob);
    if (addr == fx_hj_regs::Ctrl && !data[0] && fx_hj_cover::shared().fetches != 0)
      fx_hj_cover::hit(CoverDisableDuringFetch);
    if ((addr == fx_hj_regs::SqSize || addr == fx_hj_regs::CqSize) && (data[3:0] == 0 || data[3:0] > 12))
      fx_hj_cover::hit(CoverSizeClamped);
  endfunction

  task expect_reg(bit [7:0] addr, bit [31:0] want, bit [31:0] mask = '1, string what = "");
    bit [31:0] got;
    read(addr, got);
    if ((got & mask) !== (want & mask))
      fx_hj_report::error($sformatf("register 0x%02h%s: read 0x%08h, expected 0x%08h under mask 0x%08h", addr,
                                    what == "" ? "" : {" (", what, ")"}, got, want, mask));
  endtask
endclass

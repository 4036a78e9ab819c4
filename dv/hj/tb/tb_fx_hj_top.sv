// Top-level testbench of the hash-join engine

module tb_fx_hj_top;
  import fx_hj_tb_pkg::*;

  logic clk = 0;
  always #1 clk = ~clk;

  fx_hj_axi_if axi (clk);
  fx_hj_axil_if lite (clk);

  assign lite.in_reset = axi.in_reset;
  assign lite.cycle = axi.cycle;

  fx_hj_top dut (
    .clk            (clk),
    .rst_n          (axi.rst_n),
    .s_axil_awvalid (lite.awvalid),
    .s_axil_awready (lite.awready),
    .s_axil_awaddr  (lite.awaddr),
    .s_axil_awprot  (3'b010),
    .s_axil_wvalid  (lite.wvalid),
    .s_axil_wready  (lite.wready),
    .s_axil_wdata   (lite.wdata),
    .s_axil_wstrb   (lite.wstrb),
    .s_axil_bvalid  (lite.bvalid),
    .s_axil_bready  (lite.bready),
    .s_axil_bresp   (lite.bresp),
    .s_axil_arvalid (lite.arvalid),
    .s_axil_arready (lite.arready),
    .s_axil_araddr  (lite.araddr),
    .s_axil_arprot  (3'b101),
    .s_axil_rvalid  (lite.rvalid),
    .s_axil_rready  (lite.rready),
    .s_axil_rdata   (lite.rdata),
    .s_axil_rresp   (lite.rresp),
    .m_axi_awvalid  (axi.awvalid),
    .m_axi_awready  (axi.awready),
    .m_axi_awid     (axi.awid),
    .m_axi_awaddr   (axi.awaddr),
    .m_axi_awlen    (axi.awlen),
    .m_axi_awsize   (axi.awsize),
    .m_axi_awburst  (axi.awburst),
    .m_axi_awcache  (axi.awcache),
    .m_axi_awprot   (axi.awprot),
    .m_axi_wvalid   (axi.wvalid),
    .m_axi_wready   (axi.wready),
    .m_axi_wdata    (axi.wdata),
    .m_axi_wstrb    (axi.wstrb),
    .m_axi_wlast    (axi.wlast),
    .m_axi_bvalid   (axi.bvalid),
    .m_axi_bready   (axi.bready),
    .m_axi_bid      (axi.bid),
    .m_axi_bresp    (axi.bresp),
    .m_axi_arvalid  (axi.arvalid),
    .m_axi_arready  (axi.arready),
    .m_axi_arid     (axi.arid),
    .m_axi_araddr   (axi.araddr),
    .m_axi_arlen    (axi.arlen),
    .m_axi_arsize   (axi.arsize),
    .m_axi_arburst  (axi.arburst),
    .m_axi_arcache  (axi.arcache),
    .m_axi_arprot   (axi.arprot),
    .m_axi_rvalid   (axi.rvalid),
    .m_axi_rready   (axi.rready),
    .m_axi_rid      (axi.rid),
    .m_axi_rdata    (axi.rdata),
    .m_axi_rresp    (axi.rresp),
    .m_axi_rlast    (axi.rlast),
    .irq            (axi.irq)
  );

  fx_hj_cover_points u_cover_points (.clk(clk));

  // A write-1-to-clear of INT_STATUS.COMPLETION in the cycle the engine sets
  // it is seen only inside the register block
  always @(posedge clk)
    if (axi.rst_n === 1'b1 && dut.u_frontend.u_csr.int_clear[0] === 1'b1 &&
        dut.u_frontend.u_csr.int_set[0] === 1'b1)
      fx_hj_cover::hit(CoverClearMeetsSet);

  fx_hj_env env;

  // Watchdog, in cycles, which fails the run and names the jobs still open
  initial begin
    static longint unsigned limit = 3_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", limit));
    wait (axi.cycle >= limit);
    if (env != null) env.report_open();
    $display("FAILED: watchdog after %0d cycles", limit);
    $fatal(1, "watchdog: %0d cycles without the test finishing", limit);
  end

  initial begin
    static string name = "smoke";
    void'($value$plusargs("TEST=%s", name));
    env = new(axi, lite);
    fx_hj_tests::run(env, name);
  end
endmodule

// Reset from an unknown state: every control output is known once reset is released

module tb_fx_reset_x;
  import fx_pkg::*;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 200;

  logic clk = 0;
  always #1 clk = ~clk;

  // The reset falls at time zero, before the first clock edge
  logic rst_n = 1'b1;

  // Idle inputs
  logic                     s_axil_awready;
  logic                     s_axil_wready;
  logic                     s_axil_bvalid;
  logic [1:0]               s_axil_bresp;
  logic                     s_axil_arready;
  logic                     s_axil_rvalid;
  logic [LiteDataWidth-1:0] s_axil_rdata;
  logic [1:0]               s_axil_rresp;
  logic                     m_axi_awvalid;
  logic [AxiIdWidth-1:0]    m_axi_awid;
  logic [AxiAddrWidth-1:0]  m_axi_awaddr;
  logic [AxiLenWidth-1:0]   m_axi_awlen;
  logic [2:0]               m_axi_awsize;
  logic [1:0]               m_axi_awburst;
  logic [3:0]               m_axi_awcache;
  logic [2:0]               m_axi_awprot;
  logic                     m_axi_wvalid;
  logic [AxiDataWidth-1:0]  m_axi_wdata;
  logic [AxiStrbWidth-1:0]  m_axi_wstrb;
  logic                     m_axi_wlast;
  logic                     m_axi_bready;
  logic                     m_axi_arvalid;
  logic [AxiIdWidth-1:0]    m_axi_arid;
  logic [AxiAddrWidth-1:0]  m_axi_araddr;
  logic [AxiLenWidth-1:0]   m_axi_arlen;
  logic [2:0]               m_axi_arsize;
  logic [1:0]               m_axi_arburst;
  logic [3:0]               m_axi_arcache;
  logic [2:0]               m_axi_arprot;
  logic                     m_axi_rready;
  logic                     irq;

  fx_top dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (1'b0),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  ('0),
    .s_axil_awprot  (3'b000),
    .s_axil_wvalid  (1'b0),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   ('0),
    .s_axil_wstrb   ('0),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (1'b1),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (1'b0),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  ('0),
    .s_axil_arprot  (3'b000),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (1'b1),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (1'b0),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (1'b0),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (1'b0),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      ('0),
    .m_axi_bresp    (2'b00),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (1'b0),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (1'b0),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      ('0),
    .m_axi_rdata    ('0),
    .m_axi_rresp    (2'b00),
    .m_axi_rlast    (1'b0),
    .irq            (irq)
  );

  // Control outputs
  typedef struct {
    string name;
    logic  value;
  } control_t;

  int unknown_count = 0;

  function automatic void check_controls(int cycle);
    control_t controls[11];
    controls = '{
      '{"s_axil_awready", s_axil_awready},
      '{"s_axil_wready", s_axil_wready},
      '{"s_axil_bvalid", s_axil_bvalid},
      '{"s_axil_arready", s_axil_arready},
      '{"s_axil_rvalid", s_axil_rvalid},
      '{"m_axi_awvalid", m_axi_awvalid},
      '{"m_axi_wvalid", m_axi_wvalid},
      '{"m_axi_bready", m_axi_bready},
      '{"m_axi_arvalid", m_axi_arvalid},
      '{"m_axi_rready", m_axi_rready},
      '{"irq", irq}
    };
    foreach (controls[i]) begin
      if ($isunknown(controls[i].value)) begin
        $error("%s is unknown %0d cycles after reset release", controls[i].name, cycle);
        unknown_count++;
      end
    end
  endfunction

  initial begin
    #0 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_controls(cycle);
    end
    if (unknown_count == 0) begin
      $display("PASSED");
    end
    $finish;
  end
endmodule

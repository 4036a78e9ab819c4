// Port bundles of the Forssa-IDX top for the testbench
interface fx_axi_if (input logic clk);
  import fx_pkg::*;

  logic                    rst_n;
  longint unsigned         cycle;

  logic                    awvalid;
  logic                    awready;
  logic [AxiIdWidth-1:0]   awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [AxiLenWidth-1:0]  awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic [3:0]              awcache;
  logic [2:0]              awprot;
  logic                    wvalid;
  logic                    wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [AxiIdWidth-1:0]   bid;
  logic [1:0]              bresp;
  logic                    arvalid;
  logic                    arready;
  logic [AxiIdWidth-1:0]   arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [AxiLenWidth-1:0]  arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic [3:0]              arcache;
  logic [2:0]              arprot;
  logic                    rvalid;
  logic                    rready;
  logic [AxiIdWidth-1:0]   rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0]              rresp;
  logic                    rlast;

  logic                    irq;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Manager outputs stay low through reset. The first edge is skipped because
  // a reset held from time zero has no falling edge to act on.
  property p_quiet_in_reset;
    @(posedge clk) (cycle != 0 && !rst_n) |-> !(awvalid || wvalid || arvalid || rready || bready);
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset)
    else $error("m_axi valid or ready high during reset (aw %0b w %0b ar %0b r %0b b %0b)",
                awvalid, wvalid, arvalid, rready, bready);
endinterface

interface fx_axil_if (input logic clk);
  import fx_pkg::*;

  logic                     awvalid;
  logic                     awready;
  logic [LiteAddrWidth-1:0] awaddr;
  logic                     wvalid;
  logic                     wready;
  logic [LiteDataWidth-1:0] wdata;
  logic [3:0]               wstrb;
  logic                     bvalid;
  logic                     bready;
  logic [1:0]               bresp;
  logic                     arvalid;
  logic                     arready;
  logic [LiteAddrWidth-1:0] araddr;
  logic                     rvalid;
  logic                     rready;
  logic [LiteDataWidth-1:0] rdata;
  logic [1:0]               rresp;
endinterface

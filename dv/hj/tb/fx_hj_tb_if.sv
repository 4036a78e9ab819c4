// Port bundles of the hash-join engine for the testbench, with the port rules

interface fx_hj_axi_if (input logic clk);
  import fx_hj_pkg::*;

  logic                   rst_n;
  longint unsigned        cycle;

  logic                   awvalid;
  logic                   awready;
  logic [HjIdWidth-1:0]   awid;
  logic [HjAddrWidth-1:0] awaddr;
  logic [HjLenWidth-1:0]  awlen;
  logic [2:0]             awsize;
  logic [1:0]             awburst;
  logic [3:0]             awcache;
  logic [2:0]             awprot;
  logic                   wvalid;
  logic                   wready;
  logic [HjDataWidth-1:0] wdata;
  logic [HjStrbWidth-1:0] wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [HjIdWidth-1:0]   bid;
  logic [1:0]             bresp;
  logic                   arvalid;
  logic                   arready;
  logic [HjIdWidth-1:0]   arid;
  logic [HjAddrWidth-1:0] araddr;
  logic [HjLenWidth-1:0]  arlen;
  logic [2:0]             arsize;
  logic [1:0]             arburst;
  logic [3:0]             arcache;
  logic [2:0]             arprot;
  logic                   rvalid;
  logic                   rready;
  logic [HjIdWidth-1:0]   rid;
  logic [HjDataWidth-1:0] rdata;
  logic [1:0]             rresp;
  logic                   rlast;

  logic                   irq;

  int unsigned            failures;

  // The block leaves reset two edges after rst_n rises, so count those edges
  // as reset too.
  logic [1:0] release_count;
  logic       in_reset;

  initial begin
    cycle = 0;
    failures = 0;
  end
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) release_count <= 0;
    else if (release_count != 2'd2) release_count <= release_count + 1;

  assign in_reset = !rst_n || release_count != 2'd2;

  // Quiet in reset
  a_quiet_in_reset: assert property (@(posedge clk) (cycle > 1 && in_reset) |-> !(awvalid || wvalid || arvalid))
    else begin failures++; $error("m_axi valid high while the block is in reset (aw %0b w %0b ar %0b)", awvalid, wvalid, arvalid); end

  a_rready_high: assert property (@(posedge clk) !in_reset && !$past(in_reset) |-> rready && bready)
    else begin failures++; $error("m_axi_rready low out of reset"); end

  a_no_x: assert property (@(posedge clk) !in_reset |-> !$isunknown({awvalid, wvalid, arvalid, bready, rready}))
    else begin failures++; $error("m_axi valid or ready is X out of reset"); end

  // Valid held with a stable payload
  a_ar_hold: assert property (@(posedge clk)
      !in_reset && arvalid && !arready |=> in_reset || arvalid && $stable({arid, araddr, arlen, arsize, arburst, arcache, arprot}))
    else begin failures++; $error("AR dropped or changed while stalled"); end

  a_aw_hold: assert property (@(posedge clk)
      !in_reset && awvalid && !awready |=> in_reset || awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
    else begin failures++; $error("AW dropped or changed while stalled"); end

  a_w_hold: assert property (@(posedge clk)
      !in_reset && wvalid && !wready |=> in_reset || wvalid && $stable({wdata, wstrb, wlast}))
    else begin failures++; $error("W dropped or changed while stalled"); end

  // Burst attributes
  a_ar_attr: assert property (@(posedge clk)
      !in_reset && arvalid |-> arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'd0)
    else begin failures++; $error("AR size %0d burst %0d cache %b prot %0d", arsize, arburst, arcache, arprot); end

  a_aw_attr: assert property (@(posedge clk)
      !in_reset && awvalid |-> awsize == 3'd5 && awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'd0)
    else begin failures++; $error("AW size %0d burst %0d cache %b prot %0d", awsize, awburst, awcache, awprot); end

  a_ar_4k: assert property (@(posedge clk)
      !in_reset && arvalid |-> araddr[4:0] == 0 && {1'b0, araddr[11:0]} + 13'((arlen + 1) * 32) <= 13'd4096)
    else begin failures++; $error("AR 0x%012h len %0d is not beat aligned or crosses 4 KiB", araddr, arlen); end

  a_aw_4k: assert property (@(posedge clk)
      !in_reset && awvalid |-> awaddr[4:0] == 0 && {1'b0, awaddr[11:0]} + 13'((awlen + 1) * 32) <= 13'd4096)
    else begin failures++; $error("AW 0x%012h len %0d is not beat aligned or crosses 4 KiB", awaddr, awlen); end

  a_ids: assert property (@(posedge clk)
      !in_reset |-> (!arvalid || arid <= 1) && (!awvalid || awid <= 1))
    else begin failures++; $error("ID outside the ID table (ar %0d aw %0d)", arid, awid); end
endinterface

interface fx_hj_axil_if (input logic clk);
  import fx_hj_pkg::*;

  logic                       awvalid;
  logic                       awready;
  logic [HjLiteAddrWidth-1:0] awaddr;
  logic                       wvalid;
  logic                       wready;
  logic [HjLiteDataWidth-1:0] wdata;
  logic [3:0]                 wstrb;
  logic                       bvalid;
  logic                       bready;
  logic [1:0]                 bresp;
  logic                       arvalid;
  logic                       arready;
  logic [HjLiteAddrWidth-1:0] araddr;
  logic                       rvalid;
  logic                       rready;
  logic [HjLiteDataWidth-1:0] rdata;
  logic [1:0]                 rresp;

  // Set by the top from the memory bundle
  logic                       in_reset;
  longint unsigned            cycle;
  int unsigned                failures;

  initial failures = 0;

  a_lite_quiet: assert property (@(posedge clk) in_reset && cycle > 1 |-> !(awready || wready || arready))
    else begin failures++; $error("s_axil ready high while the block is in reset (aw %0b w %0b ar %0b)", awready, wready, arready); end

  a_bvalid_hold: assert property (@(posedge clk) !in_reset && bvalid && !bready |=> in_reset || bvalid && $stable(bresp))
    else begin failures++; $error("s_axil_bvalid dropped before bready"); end

  a_rvalid_hold: assert property (@(posedge clk) !in_reset && rvalid && !rready |=> in_reset || rvalid && $stable({rdata, rresp}))
    else begin failures++; $error("s_axil_rvalid dropped or data changed before rready"); end
endinterface

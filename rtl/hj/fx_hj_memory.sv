// AXI4 manager of the hash-join engine. Reads of the stream unit (ID 0) and
// the descriptor fetch (ID 1) share AR by round robin, and read data goes
// back by RID. Writes of the output unit (ID 0) and the completions (ID 1)
// share AW the same way, and a small order queue makes the W beats of each
// burst follow its AW in grant order. Every port output leaves a flop.
module fx_hj_memory
  import fx_hj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Front end
    input  logic           fe_mem_fetch_valid,
    input  hj_read_addr_t  fe_mem_fetch,
    output logic           mem_fe_fetch_ready,
    output logic           mem_fe_fetch_beat_valid,
    output hj_read_beat_t  mem_fe_fetch_beat,
    input  logic           fe_mem_cpl_aw_valid,
    input  hj_write_addr_t fe_mem_cpl_aw,
    output logic           mem_fe_cpl_aw_ready,
    input  logic           fe_mem_cpl_w_valid,
    input  hj_write_beat_t fe_mem_cpl_w,
    output logic           mem_fe_cpl_w_ready,
    output logic           mem_fe_cpl_b_valid,
    output logic           mem_fe_cpl_b_error,

    // Stream unit
    input  logic          stream_mem_ar_valid,
    input  hj_read_addr_t stream_mem_ar,
    output logic          mem_stream_ar_ready,
    output logic          mem_stream_beat_valid,
    output hj_read_beat_t mem_stream_beat,

    // Output unit
    input  logic           out_mem_aw_valid,
    input  hj_write_addr_t out_mem_aw,
    output logic           mem_out_aw_ready,
    input  logic           out_mem_w_valid,
    input  hj_write_beat_t out_mem_w,
    output logic           mem_out_w_ready,
    output logic           mem_out_b_valid,
    output logic           mem_out_b_error,

    // AXI4 manager
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [  HjIdWidth-1:0] m_axi_awid,
    output logic [HjAddrWidth-1:0] m_axi_awaddr,
    output logic [ HjLenWidth-1:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output logic [HjDataWidth-1:0] m_axi_wdata,
    output logic [HjStrbWidth-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [  HjIdWidth-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    output logic [  HjIdWidth-1:0] m_axi_arid,
    output logic [HjAddrWidth-1:0] m_axi_araddr,
    output logic [ HjLenWidth-1:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    input  logic [  HjIdWidth-1:0] m_axi_rid,
    input  logic [HjDataWidth-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast
);

  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderIdxWidth = $clog2(OrderDepth);

  typedef struct packed {
    logic [HjIdWidth-1:0]   id;
    logic [HjAddrWidth-1:0] addr;
    logic [HjLenWidth-1:0]  len;
  } request_t;

  typedef struct packed {
    logic [HjDataWidth-1:0] data;
    logic [HjStrbWidth-1:0] strobe;
    logic                   last;
  } beat_t;

  // Fixed fields
  assign m_axi_arsize  = HjBeatSize;
  assign m_axi_arburst = HjBurstIncr;
  assign m_axi_arcache = CacheModifiable;
  assign m_axi_arprot  = 3'd0;
  assign m_axi_awsize  = HjBeatSize;
  assign m_axi_awburst = HjBurstIncr;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot  = 3'd0;

  // Response readies
  logic response_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_ready_q <= 1'b0;
    end else if (!response_ready_q) begin
      response_ready_q <= 1'b1;
    end
  end

  assign m_axi_rready = response_ready_q;
  assign m_axi_bready = response_ready_q;

  // Read requests
  logic     ar_prefer_fetch_q;
  logic     ar_grant_fetch;
  logic     ar_in_valid;
  logic     ar_in_ready;
  request_t ar_in;
  request_t ar_out;

  assign ar_grant_fetch = fe_mem_fetch_valid && (ar_prefer_fetch_q || !stream_mem_ar_valid);
  assign ar_in_valid = fe_mem_fetch_valid || stream_mem_ar_valid;
  assign ar_in.id = ar_grant_fetch ? HjIdFetch : HjIdStream;
  assign ar_in.addr = ar_grant_fetch ? fe_mem_fetch.addr : stream_mem_ar.addr;
  assign ar_in.len = ar_grant_fetch ? fe_mem_fetch.len : stream_mem_ar.len;
  assign mem_fe_fetch_ready = ar_in_ready && ar_grant_fetch;
  assign mem_stream_ar_ready = ar_in_ready && !ar_grant_fetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_prefer_fetch_q <= 1'b0;
    end else if (ar_in_valid && ar_in_ready) begin
      ar_prefer_fetch_q <= !ar_grant_fetch;
    end
  end

  fx_hj_memory_skid #(
      .Width($bits(request_t))
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_valid),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arid   = ar_out.id;
  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen  = ar_out.len;

  // Read data, registered and routed by RID
  logic                   r_valid_q;
  logic [  HjIdWidth-1:0] r_id_q;
  logic [HjDataWidth-1:0] r_data_q;
  logic                   r_last_q;
  logic                   r_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_id_q <= '0;
      r_data_q <= '0;
      r_last_q <= 1'b0;
      r_error_q <= 1'b0;
    end else if (m_axi_rvalid && m_axi_rready) begin
      r_id_q <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_last_q <= m_axi_rlast;
      r_error_q <= m_axi_rresp[1];
    end
  end

  assign mem_stream_beat_valid = r_valid_q && (r_id_q == HjIdStream);
  assign mem_fe_fetch_beat_valid = r_valid_q && (r_id_q == HjIdFetch);
  assign mem_stream_beat.data = r_data_q;
  assign mem_stream_beat.last = r_last_q;
  assign mem_stream_beat.error = r_error_q;
  assign mem_fe_fetch_beat = mem_stream_beat;

  // Write requests. A grant also needs room in the order queue.
  logic                         aw_prefer_cpl_q;
  logic                         aw_grant_cpl;
  logic                         aw_in_valid;
  logic                         aw_in_ready;
  logic                         aw_take;
  request_t                     aw_in;
  request_t                     aw_out;

  logic     [   OrderDepth-1:0] order_cpl_q;
  logic     [OrderIdxWidth-1:0] order_write_q;
  logic     [OrderIdxWidth-1:0] order_read_q;
  logic     [  OrderIdxWidth:0] order_count_q;
  logic                         order_full;
  logic                         order_head_valid;
  logic                         order_head_cpl;
  logic                         order_pop;

  assign aw_grant_cpl = fe_mem_cpl_aw_valid && (aw_prefer_cpl_q || !out_mem_aw_valid);
  assign aw_in_valid = (fe_mem_cpl_aw_valid || out_mem_aw_valid) && !order_full;
  assign aw_in.id = aw_grant_cpl ? HjIdCompletion : HjIdOutput;
  assign aw_in.addr = aw_grant_cpl ? fe_mem_cpl_aw.addr : out_mem_aw.addr;
  assign aw_in.len = aw_grant_cpl ? fe_mem_cpl_aw.len : out_mem_aw.len;
  assign aw_take = aw_in_valid && aw_in_ready;
  assign mem_fe_cpl_aw_ready = aw_in_ready && !order_full && aw_grant_cpl;
  assign mem_out_aw_ready = aw_in_ready && !order_full && !aw_grant_cpl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_prefer_cpl_q <= 1'b0;
    end else if (aw_take) begin
      aw_prefer_cpl_q <= !aw_grant_cpl;
    end
  end

  fx_hj_memory_skid #(
      .Width($bits(request_t))
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_in_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;

  // Order queue of granted bursts, one bit each: completion or output
  assign order_full = (order_count_q == (OrderIdxWidth + 1)'(OrderDepth));
  assign order_head_valid = (order_count_q != '0);
  assign order_head_cpl = order_cpl_q[order_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_cpl_q <= '0;
    end else if (aw_take) begin
      order_cpl_q[order_write_q] <= aw_grant_cpl;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_q <= '0;
    end else if (aw_take) begin
      order_write_q <= order_write_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_read_q <= '0;
    end else if (order_pop) begin
      order_read_q <= order_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else if (aw_take != order_pop) begin
      order_count_q <= aw_take ? order_count_q + 1'b1 : order_count_q - 1'b1;
    end
  end

  // Write beats of the burst at the head of the queue
  logic  w_in_valid;
  logic  w_in_ready;
  beat_t w_in;
  beat_t w_out;

  assign w_in_valid = order_head_valid && (order_head_cpl ? fe_mem_cpl_w_valid : out_mem_w_valid);
  assign w_in.data = order_head_cpl ? fe_mem_cpl_w.data : out_mem_w.data;
  assign w_in.strobe = order_head_cpl ? fe_mem_cpl_w.strobe : out_mem_w.strobe;
  assign w_in.last = order_head_cpl ? fe_mem_cpl_w.last : out_mem_w.last;
  assign order_pop = w_in_valid && w_in_ready && w_in.last;
  assign mem_fe_cpl_w_ready = w_in_ready && order_head_valid && order_head_cpl;
  assign mem_out_w_ready = w_in_ready && order_head_valid && !order_head_cpl;

  fx_hj_memory_skid #(
      .Width($bits(beat_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strobe;
  assign m_axi_wlast = w_out.last;

  // Write responses, registered and routed by BID
  logic                 b_valid_q;
  logic [HjIdWidth-1:0] b_id_q;
  logic                 b_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_id_q <= '0;
      b_error_q <= 1'b0;
    end else if (m_axi_bvalid && m_axi_bready) begin
      b_id_q <= m_axi_bid;
      b_error_q <= m_axi_bresp[1];
    end
  end

  assign mem_out_b_valid = b_valid_q && (b_id_q == HjIdOutput);
  assign mem_out_b_error = b_error_q;
  assign mem_fe_cpl_b_valid = b_valid_q && (b_id_q == HjIdCompletion);
  assign mem_fe_cpl_b_error = b_error_q;

  // SLVERR and DECERR both have bit 1 set, and EXOKAY never comes back
  logic unused_resp;
  assign unused_resp = ^{m_axi_rresp[0], m_axi_bresp[0]};

endmodule

// Protocol and ordering checks of the hash-join memory unit
module fx_hj_memory_checker
  import fx_hj_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             fe_mem_fetch_valid,
    input logic                             mem_fe_fetch_ready,
    input logic                             mem_fe_fetch_beat_valid,
    input logic                             fe_mem_cpl_aw_valid,
    input logic                             mem_fe_cpl_aw_ready,
    input logic                             fe_mem_cpl_w_valid,
    input hj_write_beat_t                   fe_mem_cpl_w,
    input logic                             mem_fe_cpl_w_ready,
    input logic                             mem_fe_cpl_b_valid,
    input logic                             stream_mem_ar_valid,
    input logic                             mem_stream_ar_ready,
    input logic                             mem_stream_beat_valid,
    input logic                             out_mem_aw_valid,
    input logic                             mem_out_aw_ready,
    input logic                             out_mem_w_valid,
    input hj_write_beat_t                   out_mem_w,
    input logic                             mem_out_w_ready,
    input logic                             mem_out_b_valid,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic           [  HjIdWidth-1:0] m_axi_awid,
    input logic           [HjAddrWidth-1:0] m_axi_awaddr,
    input logic           [ HjLenWidth-1:0] m_axi_awlen,
    input logic           [            2:0] m_axi_awsize,
    input logic           [            1:0] m_axi_awburst,
    input logic           [            3:0] m_axi_awcache,
    input logic           [            2:0] m_axi_awprot,
    input logic                             m_axi_wvalid,
    input logic                             m_axi_wready,
    input logic           [HjDataWidth-1:0] m_axi_wdata,
    input logic           [HjStrbWidth-1:0] m_axi_wstrb,
    input logic                             m_axi_wlast,
    input logic                             m_axi_bvalid,
    input logic                             m_axi_bready,
    input logic           [  HjIdWidth-1:0] m_axi_bid,
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic           [  HjIdWidth-1:0] m_axi_arid,
    input logic           [HjAddrWidth-1:0] m_axi_araddr,
    input logic           [ HjLenWidth-1:0] m_axi_arlen,
    input logic           [            2:0] m_axi_arsize,
    input logic           [            1:0] m_axi_arburst,
    input logic           [            3:0] m_axi_arcache,
    input logic           [            2:0] m_axi_arprot,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready,
    input logic           [  HjIdWidth-1:0] m_axi_rid
);

  localparam int unsigned QueueDepth = 64;

  logic clocked_q = 1'b0;

  always_ff @(posedge clk) begin
    clocked_q <= 1'b1;
  end

  // Reset and fixed fields
  a_reset_quiet :
  assert property (@(posedge clk) clocked_q === 1'b1 && !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);
  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready && m_axi_bready);
  a_ready_low_in_reset :
  assert property (@(posedge clk) clocked_q === 1'b1 && !rst_n |-> !m_axi_rready && !m_axi_bready);
  a_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_arvalid |-> m_axi_arsize == HjBeatSize && m_axi_arburst == HjBurstIncr &&
          m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0) and
      (m_axi_awvalid |-> m_axi_awsize == HjBeatSize && m_axi_awburst == HjBurstIncr &&
          m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0));
  a_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_arvalid |-> m_axi_arid inside {HjIdStream, HjIdFetch}) and
      (m_axi_awvalid |-> m_axi_awid inside {HjIdOutput, HjIdCompletion}));

  // Valid held with a stable payload
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Responses of known IDs only, each to one receiver
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rid inside {HjIdStream, HjIdFetch});
  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> m_axi_bid inside {HjIdOutput, HjIdCompletion});
  a_beat_one_receiver :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mem_stream_beat_valid && mem_fe_fetch_beat_valid));
  a_response_one_receiver :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_out_b_valid && mem_fe_cpl_b_valid));

  // Unit grants: one requester a cycle, and a waiting one is served next
  logic ar_stream_grants_q;
  logic aw_out_grants_q;

  a_ar_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mem_fe_fetch_ready && mem_stream_ar_ready));
  a_aw_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_fe_cpl_aw_ready && mem_out_aw_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stream_grants_q <= 1'b0;
      aw_out_grants_q <= 1'b0;
    end else begin
      if ((fe_mem_fetch_valid && mem_fe_fetch_ready) || !fe_mem_fetch_valid) begin
        ar_stream_grants_q <= 1'b0;
      end else if (stream_mem_ar_valid && mem_stream_ar_ready) begin
        ar_stream_grants_q <= 1'b1;
      end
      if ((fe_mem_cpl_aw_valid && mem_fe_cpl_aw_ready) || !fe_mem_cpl_aw_valid) begin
        aw_out_grants_q <= 1'b0;
      end else if (out_mem_aw_valid && mem_out_aw_ready) begin
        aw_out_grants_q <= 1'b1;
      end
    end
  end

  a_fetch_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_stream_grants_q && fe_mem_fetch_valid |-> !mem_stream_ar_ready);
  a_cpl_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_out_grants_q && fe_mem_cpl_aw_valid |-> !mem_out_aw_ready);

  // W beats follow the AW grants. A queue of the granted bursts' sources is
  // matched against the unit beats, and the port's AW lengths against WLAST.
  logic                         grant_cpl_q   [QueueDepth];
  int unsigned                  grant_write_q;
  int unsigned                  grant_read_q;
  logic        [HjLenWidth-1:0] port_len_q    [QueueDepth];
  int unsigned                  port_write_q;
  int unsigned                  port_read_q;
  int unsigned                  port_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_write_q <= 0;
      grant_read_q  <= 0;
      port_write_q  <= 0;
      port_read_q   <= 0;
      port_beat_q   <= 0;
    end else begin
      if (fe_mem_cpl_aw_valid && mem_fe_cpl_aw_ready) begin
        grant_cpl_q[grant_write_q%QueueDepth] <= 1'b1;
        grant_write_q <= grant_write_q + 1;
      end else if (out_mem_aw_valid && mem_out_aw_ready) begin
        grant_cpl_q[grant_write_q%QueueDepth] <= 1'b0;
        grant_write_q <= grant_write_q + 1;
      end
      if ((fe_mem_cpl_w_valid && mem_fe_cpl_w_ready && fe_mem_cpl_w.last) ||
          (out_mem_w_valid && mem_out_w_ready && out_mem_w.last)) begin
        grant_read_q <= grant_read_q + 1;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        port_len_q[port_write_q%QueueDepth] <= m_axi_awlen;
        port_write_q <= port_write_q + 1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          port_beat_q <= 0;
          port_read_q <= port_read_q + 1;
        end else begin
          port_beat_q <= port_beat_q + 1;
        end
      end
    end
  end

  a_cpl_w_after_its_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_cpl_w_valid && mem_fe_cpl_w_ready |->
      grant_read_q < grant_write_q && grant_cpl_q[grant_read_q%QueueDepth]);
  a_out_w_after_its_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mem_w_valid && mem_out_w_ready |->
      grant_read_q < grant_write_q && !grant_cpl_q[grant_read_q%QueueDepth]);
  a_grants_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) grant_write_q - grant_read_q <= QueueDepth);
  a_port_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && port_read_q < port_write_q |->
      m_axi_wlast == (port_beat_q == int'(port_len_q[port_read_q%QueueDepth])));

endmodule

bind fx_hj_memory fx_hj_memory_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fe_mem_fetch_valid     (fe_mem_fetch_valid),
    .mem_fe_fetch_ready     (mem_fe_fetch_ready),
    .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
    .fe_mem_cpl_aw_valid    (fe_mem_cpl_aw_valid),
    .mem_fe_cpl_aw_ready    (mem_fe_cpl_aw_ready),
    .fe_mem_cpl_w_valid     (fe_mem_cpl_w_valid),
    .fe_mem_cpl_w           (fe_mem_cpl_w),
    .mem_fe_cpl_w_ready     (mem_fe_cpl_w_ready),
    .mem_fe_cpl_b_valid     (mem_fe_cpl_b_valid),
    .stream_mem_ar_valid    (stream_mem_ar_valid),
    .mem_stream_ar_ready    (mem_stream_ar_ready),
    .mem_stream_beat_valid  (mem_stream_beat_valid),
    .out_mem_aw_valid       (out_mem_aw_valid),
    .mem_out_aw_ready       (mem_out_aw_ready),
    .out_mem_w_valid        (out_mem_w_valid),
    .out_mem_w              (out_mem_w),
    .mem_out_w_ready        (mem_out_w_ready),
    .mem_out_b_valid        (mem_out_b_valid),
    .m_axi_awvalid          (m_axi_awvalid),
    .m_axi_awready          (m_axi_awready),
    .m_axi_awid             (m_axi_awid),
    .m_axi_awaddr           (m_axi_awaddr),
    .m_axi_awlen            (m_axi_awlen),
    .m_axi_awsize           (m_axi_awsize),
    .m_axi_awburst          (m_axi_awburst),
    .m_axi_awcache          (m_axi_awcache),
    .m_axi_awprot           (m_axi_awprot),
    .m_axi_wvalid           (m_axi_wvalid),
    .m_axi_wready           (m_axi_wready),
    .m_axi_wdata            (m_axi_wdata),
    .m_axi_wstrb            (m_axi_wstrb),
    .m_axi_wlast            (m_axi_wlast),
    .m_axi_bvalid           (m_axi_bvalid),
    .m_axi_bready           (m_axi_bready),
    .m_axi_bid              (m_axi_bid),
    .m_axi_arvalid          (m_axi_arvalid),
    .m_axi_arready          (m_axi_arready),
    .m_axi_arid             (m_axi_arid),
    .m_axi_araddr           (m_axi_araddr),
    .m_axi_arlen            (m_axi_arlen),
    .m_axi_arsize           (m_axi_arsize),
    .m_axi_arburst          (m_axi_arburst),
    .m_axi_arcache          (m_axi_arcache),
    .m_axi_arprot           (m_axi_arprot),
    .m_axi_rvalid           (m_axi_rvalid),
    .m_axi_rready           (m_axi_rready),
    .m_axi_rid              (m_axi_rid)
);

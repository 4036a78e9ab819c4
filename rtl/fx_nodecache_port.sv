// Node request ports of the cache. A latched read of the update engine, whose
// slot holds a tree latch, takes a free slot ahead of the other ports, unless
// one of them has waited out its limit. Among equals the slot goes to the
// update, scan and search ports in round robin. Each port counts the cycles
// its request has waited, and once one of them reaches the wait limit the slot
// choice also serves node requests ahead of the cache's own held operations.
// A port tag follows every accepted request for the four cycles to its
// response.
module fx_nodecache_port
  import fx_pkg::*;
#(
    parameter  int unsigned WaitLimit = 32,
    localparam int unsigned WaitWidth = $clog2(WaitLimit + 1)
) (
    input logic clk,
    input logic rst_n,

    // Only the kind of the update request is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         upd_cache_req_valid,
    input  fx_node_req_t upd_cache_req,
    output logic         cache_upd_req_ready,
    output logic         cache_upd_rsp_valid,
    output fx_node_rsp_t cache_upd_rsp,
    input  logic         scan_cache_req_valid,
    input  fx_node_req_t scan_cache_req,
    output logic         cache_scan_req_ready,
    output logic         cache_scan_rsp_valid,
    output fx_node_rsp_t cache_scan_rsp,
    input  logic         search_cache_req_valid,
    input  fx_node_req_t search_cache_req,
    output logic         cache_search_req_ready,
    output logic         cache_search_rsp_valid,
    output fx_node_rsp_t cache_search_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pipeline side
    input  logic                              slot_free_s0,
    output logic                              read_accept_s0,
    output logic         [   NodeIdWidth-1:0] read_id_s0,
    output logic         [RequesterWidth-1:0] read_requester_s0,
    output logic                              port_urgent,
    input  logic                              rsp_valid_s4,
    input  fx_node_rsp_t                      rsp_s4,
    input  fx_node_t                          rsp_node_upd_s4,
    input  fx_node_t                          rsp_node_scan_s4
);

  localparam int unsigned RspStages = 4;
  localparam int unsigned NumPorts = 3;

  typedef enum logic [1:0] {
    PortSearch = 2'd0,
    PortUpdate = 2'd1,
    PortScan   = 2'd2
  } port_e;

  logic [NumPorts-1:0] port_valid;
  logic [NumPorts-1:0] port_ready;
  logic [NumPorts-1:0] port_accept;
  logic [NumPorts-1:0] port_ahead;
  logic [1:0] port_class[NumPorts];
  logic [NumPorts-1:0][NumPorts-1:0] before_q;
  logic [NumPorts-1:0] port_win;
  port_e port_s0;
  logic [WaitWidth-1:0] wait_q[NumPorts];
  logic [NumPorts-1:0] port_waited_out;
  logic [RspStages-2:0] tag_valid_q;
  port_e tag_port_q[RspStages];

  assign port_valid[PortSearch] = search_cache_req_valid;
  assign port_valid[PortUpdate] = upd_cache_req_valid;
  assign port_valid[PortScan]   = scan_cache_req_valid;

  // Each port has a class: 2 once it has waited out its limit, 1 for a latched
  // read of the update engine, 0 otherwise. The highest class among the valid
  // ports wins, and within a class the port served least recently. A served
  // port goes behind every other, whatever its class, so a port passed over
  // for another is served before that one again within their class. A port's
  // class and order come from registers and its own payload, so no ready
  // depends on its own valid.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      port_class[port] = port_waited_out[port] ? 2'd2 : 2'd0;
    end
    if (!port_waited_out[PortUpdate] && (upd_cache_req.kind == AccessLatchedRead)) begin
      port_class[PortUpdate] = 2'd1;
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      port_ahead[port] = 1'b0;
      for (int other = 0; other < NumPorts; other++) begin
        if (other != port && port_valid[other] &&
            ((port_class[other] > port_class[port]) ||
             ((port_class[other] == port_class[port]) && before_q[other][port]))) begin
          port_ahead[port] = 1'b1;
        end
      end
    end
  end

  // The request that wins a free slot is picked without the slot's state, so
  // the miss-slot CAM can compare its id early
  assign port_win = port_valid & ~port_ahead;
  assign port_ready = slot_free_s0 ? ~port_ahead : '0;
  assign port_accept = slot_free_s0 ? port_win : '0;
  assign read_accept_s0 = |port_accept;

  assign cache_upd_req_ready = port_ready[PortUpdate];
  assign cache_scan_req_ready = port_ready[PortScan];
  assign cache_search_req_ready = port_ready[PortSearch];

  // One-hot select of the winning request
  always_comb begin
    port_s0 = PortSearch;
    if (port_win[PortUpdate]) begin
      port_s0 = PortUpdate;
    end
    if (port_win[PortScan]) begin
      port_s0 = PortScan;
    end
    read_id_s0 = (port_win[PortUpdate] ? upd_cache_req.id : '0) |
        (port_win[PortScan] ? scan_cache_req.id : '0) |
        (port_win[PortSearch] ? search_cache_req.id : '0);
    read_requester_s0 = (port_win[PortUpdate] ? upd_cache_req.requester : '0) |
        (port_win[PortScan] ? scan_cache_req.requester : '0) |
        (port_win[PortSearch] ? search_cache_req.requester : '0);
  end

  // Service order, update then scan then search after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_q <= '0;
      before_q[PortUpdate][PortScan] <= 1'b1;
      before_q[PortUpdate][PortSearch] <= 1'b1;
      before_q[PortScan][PortSearch] <= 1'b1;
    end else if (read_accept_s0) begin
      for (int other = 0; other < NumPorts; other++) begin
        if (other != int'(port_s0)) begin
          before_q[port_s0][other] <= 1'b0;
          before_q[other][port_s0] <= 1'b1;
        end
      end
    end
  end

  // Wait counters, cleared by a grant or a dropped request
  for (genvar port = 0; port < NumPorts; port++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[port] <= '0;
      end else if (!port_valid[port] || port_accept[port]) begin
        wait_q[port] <= '0;
      end else if (wait_q[port] != WaitWidth'(WaitLimit)) begin
        wait_q[port] <= wait_q[port] + 1'b1;
      end
    end

    assign port_waited_out[port] = (wait_q[port] == WaitWidth'(WaitLimit));
  end

  assign port_urgent = |port_waited_out;

  // Port tags of the requests in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q   <= '0;
      tag_port_q[0] <= PortSearch;
    end else begin
      tag_valid_q <= {tag_valid_q[RspStages-3:0], read_accept_s0};
      if (read_accept_s0) begin
        tag_port_q[0] <= port_s0;
      end
    end
  end

  for (genvar stage = 1; stage < RspStages; stage++) begin : g_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_port_q[stage] <= PortSearch;
      end else if (tag_valid_q[stage-1]) begin
        tag_port_q[stage] <= tag_port_q[stage-1];
      end
    end
  end

  // Responses
  assign cache_upd_rsp_valid = rsp_valid_s4 && (tag_port_q[RspStages-1] == PortUpdate);
  assign cache_scan_rsp_valid = rsp_valid_s4 && (tag_port_q[RspStages-1] == PortScan);
  assign cache_search_rsp_valid = rsp_valid_s4 && (tag_port_q[RspStages-1] == PortSearch);
  always_comb begin
    cache_upd_rsp = rsp_s4;
    cache_upd_rsp.node = rsp_node_upd_s4;
    cache_scan_rsp = rsp_s4;
    cache_scan_rsp.node = rsp_node_scan_s4;
  end

  assign cache_search_rsp = rsp_s4;

endmodule

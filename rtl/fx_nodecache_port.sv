// Node request ports of the cache. A latched read of the update engine, whose
// slot holds a tree latch, takes a free slot first. Otherwise the slot goes to
// the update, scan and search ports in round robin, starting after the port
// served last, and the round robin also decides once another port has waited
// out its limit. Each port counts the cycles its request has waited, and once
// one of them reaches the wait limit the slot choice serves node requests
// ahead of the cache's own held operations. A port tag follows every accepted
// request for the four cycles to its response.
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
    input  fx_node_rsp_t                      rsp_s4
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
  logic [NumPorts-1:0] turn_ahead;
  logic update_first;
  logic [NumPorts-1:0] port_win;
  port_e last_q;
  port_e port_s0;
  logic [WaitWidth-1:0] wait_q[NumPorts];
  logic [NumPorts-1:0] port_waited_out;
  logic [RspStages-2:0] tag_valid_q;
  port_e tag_port_q[RspStages];

  assign port_valid[PortSearch] = search_cache_req_valid;
  assign port_valid[PortUpdate] = upd_cache_req_valid;
  assign port_valid[PortScan]   = scan_cache_req_valid;

  // Round robin in the order update, scan, search, starting after the port
  // served last. A port is ready when the slot is free and no valid port
  // comes before it, so no ready depends on its own valid.
  always_comb begin
    unique case (last_q)
      PortUpdate: begin
        turn_ahead[PortScan]   = 1'b0;
        turn_ahead[PortSearch] = port_valid[PortScan];
        turn_ahead[PortUpdate] = port_valid[PortScan] || port_valid[PortSearch];
      end
      PortScan: begin
        turn_ahead[PortSearch] = 1'b0;
        turn_ahead[PortUpdate] = port_valid[PortSearch];
        turn_ahead[PortScan]   = port_valid[PortSearch] || port_valid[PortUpdate];
      end
      default: begin
        turn_ahead[PortUpdate] = 1'b0;
        turn_ahead[PortScan]   = port_valid[PortUpdate];
        turn_ahead[PortSearch] = port_valid[PortUpdate] || port_valid[PortScan];
      end
    endcase
  end

  // Latched reads first, unless another port has waited out its limit. The
  // update port's own valid stays out of its ready.
  assign update_first = (upd_cache_req.kind == AccessLatchedRead) &&
      !(port_valid[PortSearch] && port_waited_out[PortSearch]) &&
      !(port_valid[PortScan] && port_waited_out[PortScan]);

  always_comb begin
    port_ahead = turn_ahead;
    if (update_first) begin
      port_ahead[PortUpdate] = 1'b0;
      port_ahead[PortSearch] = turn_ahead[PortSearch] || port_valid[PortUpdate];
      port_ahead[PortScan]   = turn_ahead[PortScan] || port_valid[PortUpdate];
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= PortSearch;
    end else if (read_accept_s0) begin
      last_q <= port_s0;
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
  assign cache_upd_rsp = rsp_s4;
  assign cache_scan_rsp = rsp_s4;
  assign cache_search_rsp = rsp_s4;

endmodule

// Node request ports of the cache. A slot left free by the internal operations
// goes to the update port, else to the scan port, else to the search port, so
// the update engine, which holds latches while it reads, is never starved. A
// port tag follows every accepted request for the four cycles to its response.
module fx_nodecache_port
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The access kind is not used here, because latched reads are served like reads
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
    input  logic                              rsp_valid_s4,
    input  fx_node_rsp_t                      rsp_s4
);

  localparam int unsigned RspStages = 4;

  typedef enum logic [1:0] {
    PortSearch = 2'd0,
    PortUpdate = 2'd1,
    PortScan   = 2'd2
  } port_e;

  logic upd_accept_s0;
  logic scan_accept_s0;
  logic search_accept_s0;
  port_e port_s0;
  logic [RspStages-2:0] tag_valid_q;
  port_e tag_port_q[RspStages];

  // Fixed priority over the free slot
  assign cache_upd_req_ready = slot_free_s0;
  assign cache_scan_req_ready = slot_free_s0 && !upd_cache_req_valid;
  assign cache_search_req_ready = slot_free_s0 && !upd_cache_req_valid && !scan_cache_req_valid;

  assign upd_accept_s0 = upd_cache_req_valid && cache_upd_req_ready;
  assign scan_accept_s0 = scan_cache_req_valid && cache_scan_req_ready;
  assign search_accept_s0 = search_cache_req_valid && cache_search_req_ready;
  assign read_accept_s0 = upd_accept_s0 || scan_accept_s0 || search_accept_s0;

  always_comb begin
    if (upd_cache_req_valid) begin
      port_s0 = PortUpdate;
      read_id_s0 = upd_cache_req.id;
      read_requester_s0 = upd_cache_req.requester;
    end else if (scan_cache_req_valid) begin
      port_s0 = PortScan;
      read_id_s0 = scan_cache_req.id;
      read_requester_s0 = scan_cache_req.requester;
    end else begin
      port_s0 = PortSearch;
      read_id_s0 = search_cache_req.id;
      read_requester_s0 = search_cache_req.requester;
    end
  end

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

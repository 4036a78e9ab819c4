// Command timelines and node port waits from the wires between the units

module fx_perf_monitor
  import fx_pkg::*;
  import fx_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic       fe_disp_op_valid,
  input fx_op_t     fe_disp_op,
  input logic       disp_fe_op_ready,
  input logic       disp_fe_retire_valid,
  input fx_retire_t disp_fe_retire,
  input logic       fe_disp_retire_ready,

  input logic          disp_search_start_valid,
  input fx_start_t     disp_search_start,
  input logic          search_disp_start_ready,
  input logic          search_disp_result_valid,
  input fx_result_t    search_disp_result,
  input logic          disp_search_result_ready,
  input logic          disp_upd_start_valid,
  input fx_upd_start_t disp_upd_start,
  input logic          upd_disp_start_ready,
  input logic          upd_disp_result_valid,
  input fx_result_t    upd_disp_result,
  input logic          disp_upd_result_ready,
  input logic          disp_scan_start_valid,
  input fx_start_t     disp_scan_start,
  input logic          scan_disp_start_ready,
  input logic          scan_disp_result_valid,
  input fx_result_t    scan_disp_result,
  input logic          disp_scan_result_ready,

  input logic [NumContexts-1:0] upd_mem_pass_active,

  // Tree latch requests of the update slots, from inside the update engine
  input logic [NumUpdateSlots-1:0]                 upd_tlatch_request,
  input logic [NumUpdateSlots-1:0]                 upd_tlatch_exclusive,
  input logic [NumUpdateSlots-1:0][CtxIdWidth-1:0] upd_slot_ctx,

  input logic         search_cache_req_valid,
  input fx_node_req_t search_cache_req,
  input logic         cache_search_req_ready,
  input logic         cache_search_rsp_valid,
  input fx_node_rsp_t cache_search_rsp,
  input logic         upd_cache_req_valid,
  input logic         cache_upd_req_ready,
  input logic         scan_cache_req_valid,
  input logic         cache_scan_req_ready,

  input logic          fe_mem_cpl_valid,
  input fx_cpl_write_t fe_mem_cpl,
  input logic          mem_fe_cpl_ready,

  input logic                  m_axi_awvalid,
  input logic                  m_axi_awready,
  input logic [AxiIdWidth-1:0] m_axi_awid
);

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  fx_perf_rec live[NumContexts];
  bit used[NumContexts];
  int unsigned ring_ctx[NumRings][$];
  fx_perf_rec cpl_wait[NumRings][$];
  int unsigned cpl_handed[NumRings];
  bit offer_seen;
  longint unsigned offered_at;
  bit aw_stalled;
  bit [NumContexts-1:0] pass_prev;
  bit port_pending[3];
  longint unsigned port_since[3];
  longint unsigned parked_at[NumContexts];

  initial fx_perf_log::present = 1;

  function automatic int unsigned busy_count();
    int unsigned n = 0;
    foreach (used[c]) n += used[c];
    return n;
  endfunction

  function automatic void forget();
    foreach (used[c]) used[c] = 0;
    foreach (ring_ctx[r]) begin
      ring_ctx[r].delete();
      cpl_wait[r].delete();
      cpl_handed[r] = 0;
    end
    offer_seen = 0;
    aw_stalled = 0;
    pass_prev = '0;
    foreach (port_pending[p]) port_pending[p] = 0;
    foreach (parked_at[c]) parked_at[c] = 0;
  endfunction

  // A start must name the context that the lowest-free rule gave its command
  function automatic void check_start(string port, fx_start_t start);
    fx_perf_rec r = live[start.ctx];
    if (!used[start.ctx] || r.started != 0 || r.opcode != start.opcode || r.tree != start.tree_a ||
        r.key != start.key)
      fx_perf_log::error($sformatf("%s start of context %0d (op 0x%02h tree %0d key 0x%016h) does not match the command placed there (op 0x%02h tree %0d key 0x%016h, %s)",
                                   port, start.ctx, start.opcode, start.tree_a, start.key, r.opcode, r.tree,
                                   r.key, !used[start.ctx] ? "free" : r.started != 0 ? "started" : "waiting"));
    live[start.ctx].started = cycle;
  endfunction

  function automatic void port_wait(int unsigned port, bit valid, bit ready);
    if (!valid) begin
      port_pending[port] = 0;
      return;
    end
    if (!port_pending[port]) begin
      port_pending[port] = 1;
      port_since[port] = cycle;
    end
    if (ready) begin
      longint unsigned waited = cycle - port_since[port];
      fx_perf_log::port_requests[port]++;
      if (waited > fx_perf_log::port_worst[port]) begin
        fx_perf_log::port_worst[port] = waited;
        fx_perf_log::port_worst_at[port] = cycle;
      end
      if (waited > fx_perf_log::wait_bound) fx_perf_log::port_over[port]++;
      port_pending[port] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !fx_perf_log::active) begin
      forget();
    end else begin
      automatic int unsigned busy = busy_count();
      automatic int unsigned freed = NumContexts;
      automatic int unsigned accepted = fe_disp_op_valid && disp_fe_op_ready;

      // Retirement frees the context of the oldest command of the ring
      if (disp_fe_retire_valid && fe_disp_retire_ready) begin
        automatic int unsigned r = disp_fe_retire.ring;
        if (ring_ctx[r].size() == 0) begin
          fx_perf_log::error($sformatf("ring %0d retired with no command in flight", r));
        end else begin
          automatic int unsigned c = ring_ctx[r].pop_front();
          if (live[c].opcode != disp_fe_retire.opcode)
            fx_perf_log::error($sformatf("ring %0d retired op 0x%02h, oldest in flight is op 0x%02h in context %0d",
                                         r, disp_fe_retire.opcode, live[c].opcode, c));
          live[c].retired = cycle;
          cpl_wait[r].push_back(live[c]);
          freed = c;
        end
      end

      // Decode, into the lowest free context
      if (fe_disp_op_valid && !offer_seen) begin
        offer_seen = 1;
        offered_at = cycle;
      end
      if (fe_disp_op_valid && disp_fe_op_ready) begin
        automatic fx_perf_rec r;
        automatic int c = -1;
        for (int i = NumContexts - 1; i >= 0; i--) if (!used[i]) c = i;
        if (c < 0 && freed != NumContexts) c = freed;
        if (c < 0) begin
          fx_perf_log::error("decode handshake with every context in use");
        end else begin
          r = '{default: 0};
          r.ring = fe_disp_op.ring;
          r.seq = fx_perf_log::ring_seq[fe_disp_op.ring]++;
          r.opcode = fe_disp_op.opcode;
          r.tree = fe_disp_op.tree_a;
          r.key = fe_disp_op.key;
          r.ctx = c;
          r.busy = busy + 1;
          r.offered = offered_at;
          r.decoded = cycle;
          live[c] = r;
          used[c] = 1;
          ring_ctx[fe_disp_op.ring].push_back(c);
        end
        offer_seen = 0;
      end
      if (freed != NumContexts && !(fe_disp_op_valid && disp_fe_op_ready && live[freed].decoded == cycle))
        used[freed] = 0;

      // Starts and results
      if (disp_search_start_valid && search_disp_start_ready) check_start("search", disp_search_start);
      if (disp_scan_start_valid && scan_disp_start_ready) check_start("scan", disp_scan_start);
      if (search_disp_result_valid && disp_search_result_ready) begin
        live[search_disp_result.ctx].looked_up = cycle;
        live[search_disp_result.ctx].finished = cycle;
      end
      if (disp_upd_start_valid && upd_disp_start_ready) begin
        automatic int unsigned c = disp_upd_start.op.ctx;
        if (!used[c] || live[c].looked_up == 0 || live[c].update_started != 0)
          fx_perf_log::error($sformatf("update start of context %0d without a lookup result", c));
        live[c].update_started = cycle;
      end
      if (upd_disp_result_valid && disp_upd_result_ready) live[upd_disp_result.ctx].finished = cycle;
      if (scan_disp_result_valid && disp_scan_result_ready) live[scan_disp_result.ctx].finished = cycle;

      // Pass two from the update engine's pass mask
      for (int c = 0; c < NumContexts; c++) begin
        if (upd_mem_pass_active[c] && !pass_prev[c] && live[c].update_started != 0) begin
          if (live[c].pass_on == 0) live[c].pass_on = cycle;
          else live[c].pass_restarts++;
        end
        if (!upd_mem_pass_active[c] && pass_prev[c]) live[c].pass_off = cycle;
      end
      pass_prev = upd_mem_pass_active;

      // Tree latch waits of the update slots, per context and mode
      for (int s = 0; s < NumUpdateSlots; s++) begin
        if (upd_tlatch_request[s] && used[upd_slot_ctx[s]]) begin
          if (upd_tlatch_exclusive[s]) live[upd_slot_ctx[s]].exclusive_wait++;
          else live[upd_slot_ctx[s]].shared_wait++;
        end
      end

      // Node reads of the search pipeline, per context, and the time parked on a fill
      if (search_cache_req_valid && cache_search_req_ready && search_cache_req.requester < NumContexts) begin
        automatic int unsigned c = search_cache_req.requester;
        live[c].node_requests++;
        if (parked_at[c] != 0) live[c].parked += cycle - parked_at[c];
        parked_at[c] = 0;
      end
      if (cache_search_rsp_valid && cache_search_rsp.requester < NumContexts) begin
        if (cache_search_rsp.outcome == RspHit) live[cache_search_rsp.requester].node_hits++;
        if (cache_search_rsp.outcome == RspParked) parked_at[cache_search_rsp.requester] = cycle;
      end

      // Completion writes in ring order
      if (fe_mem_cpl_valid && mem_fe_cpl_ready) begin
        automatic int unsigned r = fe_mem_cpl.ring;
        if (cpl_handed[r] >= cpl_wait[r].size())
          fx_perf_log::error($sformatf("completion of ring %0d handed to memory before its retirement", r));
        else
          cpl_wait[r][cpl_handed[r]++].cpl_handed = cycle;
      end
      if (m_axi_awvalid && !aw_stalled && m_axi_awid >= AxiIdCplBase && m_axi_awid < AxiIdCplBase + NumRings) begin
        automatic int unsigned r = m_axi_awid - AxiIdCplBase;
        if (cpl_wait[r].size() == 0) begin
          fx_perf_log::error($sformatf("completion write of ring %0d with no retired command", r));
        end else begin
          automatic fx_perf_rec done = cpl_wait[r].pop_front();
          done.cpl_issued = cycle;
          fx_perf_log::done.push_back(done);
          if (cpl_handed[r] != 0) cpl_handed[r]--;
        end
      end
      aw_stalled = m_axi_awvalid && !m_axi_awready;

      // Node port waits
      port_wait(0, search_cache_req_valid, cache_search_req_ready);
      port_wait(1, upd_cache_req_valid, cache_upd_req_ready);
      port_wait(2, scan_cache_req_valid, cache_scan_req_ready);

      // A context counts from the cycle of its decode to the cycle of its retirement
      if (fx_perf_log::tracing)
        fx_perf_log::busy_trace.push_back((busy + accepted > NumContexts) ? NumContexts : busy + accepted);
    end
  end
endmodule

bind fx_top fx_perf_monitor u_perf_monitor (
    .*,
    .upd_tlatch_request  (u_update.tlatch_request),
    .upd_tlatch_exclusive(u_update.tlatch_exclusive),
    .upd_slot_ctx        (u_update.ctx)
);

// Node reader of the scan and set engine. Each of the two streams descends
// its tree from the root to the first leaf it needs and then follows the
// right links, keeping one leaf fetched ahead of the one being consumed. The
// streams share one request register to the cache and use requester ids 48
// and 49, so a response or wake finds its stream from the requester alone.
// Every node is checked against the tree rules in the cycle after it arrives,
// and a failed check ends the stream as a read error of that node would.
module fx_scanset_fetch
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                   start_valid,
    input logic [NumStreams-1:0]                  start_enable,
    input logic [NumStreams-1:0][NodeIdWidth-1:0] start_root,
    input logic [NumStreams-1:0][HeightWidth-1:0] start_height,
    input logic [NumStreams-1:0][TreeIdWidth-1:0] start_tree,
    input logic                                   start_key_mode,
    input logic [  KeyWidth-1:0]                  start_key,
    input logic                                   stop,

    output logic         scan_cache_req_valid,
    output fx_node_req_t scan_cache_req,
    input  logic         cache_scan_req_ready,
    input  logic         cache_scan_rsp_valid,
    input  fx_node_rsp_t cache_scan_rsp,
    input  logic         cache_wake_valid,
    input  fx_wake_t     cache_wake,

    input  logic             [NumStreams-1:0] stream_room,
    output logic             [NumStreams-1:0] leaf_data_valid,
    output fx_scanset_leaf_t                  leaf,
    output logic             [NumStreams-1:0] leaf_valid,
    output logic             [ FillWidth-1:0] leaf_fill,
    output logic                              leaf_skip,
    output logic             [NumStreams-1:0] fetch_done,
    output logic             [NumStreams-1:0] fetch_error,
    output logic             [NumStreams-1:0] fetch_fault,
    output logic                              fetch_quiet
);

  // Stream state
  fx_scanset_fetch_e                   state_q      [NumStreams];
  fx_scanset_fetch_e                   state_d      [NumStreams];
  logic              [NodeIdWidth-1:0] id_q         [NumStreams];
  logic              [NodeIdWidth-1:0] id_d         [NumStreams];
  logic              [ LevelWidth-1:0] level_q      [NumStreams];
  logic              [ LevelWidth-1:0] level_d      [NumStreams];
  logic              [NodeIdWidth-1:0] chain_q      [NumStreams];
  logic              [NodeIdWidth-1:0] chain_d      [NumStreams];
  logic              [ NumStreams-1:0] first_q;
  logic              [ NumStreams-1:0] first_d;
  logic              [ NumStreams-1:0] error_q;
  logic              [ NumStreams-1:0] error_d;
  logic              [ NumStreams-1:0] fault_q;
  logic              [ NumStreams-1:0] fault_d;
  logic              [TreeIdWidth-1:0] tree_q       [NumStreams];
  logic              [   KeyWidth-1:0] fence_q      [NumStreams];
  logic              [ NumStreams-1:0] stop_q;
  logic              [ NumStreams-1:0] stop_d;
  logic                                key_mode_q;
  logic              [   KeyWidth-1:0] key_q;

  // Request register
  logic                                req_valid_q;
  logic              [StreamWidth-1:0] req_stream_q;
  logic              [NodeIdWidth-1:0] req_id_q;
  logic                                req_load;
  logic              [StreamWidth-1:0] req_pick;
  logic              [ NumStreams-1:0] want;
  logic                                last_grant_q;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      want[s] = (state_q[s] == FetchWant) && !stop_q[s];
    end
  end

  // Alternate between the streams when both want the port
  always_comb begin
    if (want[0] && want[1]) begin
      req_pick = !last_grant_q;
    end else begin
      req_pick = want[1];
    end
  end

  assign req_load = (!req_valid_q || cache_scan_req_ready) && (|want);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      last_grant_q <= 1'b0;
    end else begin
      if (!req_valid_q || cache_scan_req_ready) begin
        req_valid_q <= |want;
      end
      if (req_load) begin
        last_grant_q <= req_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_stream_q <= req_pick;
      req_id_q     <= id_q[req_pick];
    end
  end

  assign scan_cache_req_valid = req_valid_q;
  assign scan_cache_req.requester = RequesterWidth'(RequesterScansetBase) +
      RequesterWidth'(req_stream_q);
  assign scan_cache_req.kind = AccessRead;
  assign scan_cache_req.id = req_id_q;

  // Response decode
  logic                              rsp_hit;
  logic                              rsp_parked;
  logic                              rsp_retry;
  logic            [StreamWidth-1:0] rsp_stream;
  logic                              rsp_internal;
  logic            [NodeEntries-1:0] rsp_take;
  // The count and the padding bytes are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  fx_node_header_t                   rsp_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              rsp_leaf;

  assign rsp_stream = cache_scan_rsp.requester[StreamWidth-1:0];
  assign rsp_hit = cache_scan_rsp_valid && (cache_scan_rsp.outcome == RspHit);
  assign rsp_parked = cache_scan_rsp_valid && (cache_scan_rsp.outcome == RspParked);
  assign rsp_retry = cache_scan_rsp_valid && (cache_scan_rsp.outcome == RspRetry);
  assign rsp_header = cache_scan_rsp.node.header;
  assign rsp_internal = level_q[rsp_stream] != '0;

  // Child compare, entry 0 of an internal node always qualifies
  always_comb begin
    for (int i = 0; i < NodeEntries; i++) begin
      rsp_take[i] = (FillWidth'(i) < rsp_header.fill) &&
          ((i == 0) || (key_mode_q && !fx_scanset_key_below(key_q, cache_scan_rsp.node.entries[i].key)));
    end
  end

  // Child select stage
  logic                   select_valid_q;
  logic [StreamWidth-1:0] select_stream_q;
  logic [NodeEntries-1:0] select_take_q;
  logic [NodeIdWidth-1:0] select_child_q  [NodeEntries];
  logic [NodeIdWidth-1:0] select_child;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= rsp_hit && rsp_internal;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_hit && rsp_internal) begin
      select_stream_q <= rsp_stream;
      select_take_q   <= rsp_take;
      for (int i = 0; i < NodeEntries; i++) begin
        select_child_q[i] <= cache_scan_rsp.node.entries[i].value[NodeIdWidth-1:0];
      end
    end
  end

  // Keys increase within a node, so the taken entries run from entry 0
  always_comb begin
    logic [NodeEntries:0] run;
    run = {1'b0, select_take_q};
    select_child = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      if (run[i] && !run[i+1]) begin
        select_child = select_child | select_child_q[i];
      end
    end
  end

  // Node checks on the response, with the key compares as trees, because a
  // carry chain per compare left the response's border budget too short
  logic                   header_ok;
  logic                   fence_ok;
  logic [NodeEntries-1:0] entry_bad;

  always_comb begin
    logic low_ok;
    logic high_ok;
    logic start_ok;
    logic chain_ok;

    low_ok = rsp_header.flags.low_inf || !fx_scanset_key_below(key_q, rsp_header.low_fence);
    high_ok = rsp_header.flags.high_inf || fx_scanset_key_below(key_q, rsp_header.high_fence);
    start_ok = key_mode_q ? (low_ok && high_ok) : rsp_header.flags.low_inf;
    chain_ok = !rsp_header.flags.low_inf && (rsp_header.low_fence == fence_q[rsp_stream]);
    fence_ok = rsp_header.flags.low_inf || rsp_header.flags.high_inf ||
        fx_scanset_key_below(rsp_header.low_fence, rsp_header.high_fence);
    header_ok = (rsp_header.tree == tree_q[rsp_stream]) &&
        (rsp_header.level == level_q[rsp_stream]) && !rsp_header.flags.dead &&
        (rsp_header.fill != '0) && (rsp_header.fill <= FillWidth'(NodeEntries)) &&
        (first_q[rsp_stream] ? start_ok : chain_ok);

    // An entry below the low fence past entry 0 also breaks the order
    for (int i = 0; i < NodeEntries; i++) begin
      entry_bad[i] = !rsp_header.flags.high_inf &&
          !fx_scanset_key_below(cache_scan_rsp.node.entries[i].key, rsp_header.high_fence);
      if (i == 0) begin
        entry_bad[i] = entry_bad[i] || (!rsp_header.flags.low_inf &&
            fx_scanset_key_below(cache_scan_rsp.node.entries[i].key, rsp_header.low_fence));
      end else begin
        entry_bad[i] = entry_bad[i] ||
            !fx_scanset_key_below(cache_scan_rsp.node.entries[i-1].key, cache_scan_rsp.node.entries[i].key);
      end
    end
  end

  // Check results, one cycle after the response
  logic                   check_ok_q;
  logic [NodeEntries-1:0] check_bad_q;
  logic [  FillWidth-1:0] check_fill_q;
  logic                   check_last_q;
  logic [StreamWidth-1:0] check_stream_q;
  logic [  FillWidth-1:0] check_good;
  logic                   check_broken;

  always_ff @(posedge clk) begin
    if (rsp_hit) begin
      check_ok_q     <= header_ok && fence_ok;
      check_bad_q    <= entry_bad;
      check_fill_q   <= rsp_header.fill;
      check_last_q   <= rsp_header.flags.high_inf;
      check_stream_q <= rsp_stream;
    end
  end

  // Entries before the first bad one, none after a failed header
  always_comb begin
    logic found;
    found = 1'b0;
    check_good = check_fill_q;
    for (int i = 0; i < NodeEntries; i++) begin
      if (!found && check_bad_q[i] && (FillWidth'(i) < check_fill_q)) begin
        found = 1'b1;
        check_good = FillWidth'(i);
      end
    end
    if (!check_ok_q) begin
      check_good = '0;
    end
    check_broken = !check_ok_q || found;
  end

  // Leaf entries go to the stream on the response and its fill follows with
  // the check result a cycle later
  assign rsp_leaf = rsp_hit && !rsp_internal;

  always_comb begin
    leaf.fill = '0;
    leaf.entries = cache_scan_rsp.node.entries;
    leaf_fill = check_good;
    leaf_skip = key_mode_q && first_q[check_stream_q];
    for (int s = 0; s < NumStreams; s++) begin
      leaf_data_valid[s] = rsp_leaf && (rsp_stream == StreamWidth'(s)) &&
          (state_q[s] == FetchIssued) && !stop_q[s];
      leaf_valid[s] = (state_q[s] == FetchCheck) && !stop_q[s];
    end
  end

  // Stream transitions
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      state_d[s] = state_q[s];
      id_d[s]    = id_q[s];
      level_d[s] = level_q[s];
      chain_d[s] = chain_q[s];
      first_d[s] = first_q[s];
      error_d[s] = error_q[s];
      fault_d[s] = fault_q[s];
      stop_d[s]  = stop_q[s] || stop;

      if (start_valid) begin
        stop_d[s]  = 1'b0;
        error_d[s] = 1'b0;
        fault_d[s] = 1'b0;
        first_d[s] = 1'b1;
        id_d[s]    = start_root[s];
        level_d[s] = LevelWidth'(start_height[s] - HeightWidth'(1));
        chain_d[s] = NodeNone;
        if (!start_enable[s]) begin
          state_d[s] = FetchIdle;
        end else if (start_height[s] == '0) begin
          state_d[s] = FetchDone;
        end else begin
          state_d[s] = FetchWant;
        end
      end else begin
        unique case (state_q[s])
          FetchWant: begin
            if (stop_q[s]) begin
              state_d[s] = FetchIdle;
            end else if (req_load && (req_pick == StreamWidth'(s))) begin
              state_d[s] = FetchIssued;
            end
          end
          FetchIssued: begin
            if (cache_scan_rsp_valid && (rsp_stream == StreamWidth'(s))) begin
              if (rsp_parked) begin
                state_d[s] = FetchParked;
              end else if (rsp_retry) begin
                state_d[s] = stop_q[s] ? FetchIdle : FetchWant;
              end else if (stop_q[s]) begin
                state_d[s] = FetchIdle;
              end else if (rsp_internal) begin
                state_d[s] = FetchSelect;
              end else begin
                state_d[s] = FetchCheck;
                chain_d[s] = rsp_header.right;
              end
            end
          end
          FetchSelect: begin
            if (stop_q[s]) begin
              state_d[s] = FetchIdle;
            end else if (select_valid_q && (select_stream_q == StreamWidth'(s))) begin
              if (!check_ok_q) begin
                state_d[s] = FetchDone;
                error_d[s] = 1'b1;
                fault_d[s] = 1'b1;
              end else begin
                state_d[s] = FetchWant;
                id_d[s]    = select_child;
                level_d[s] = level_q[s] - LevelWidth'(1);
              end
            end
          end
          // A leaf without the plus-infinity flag must have a right link
          FetchCheck: begin
            first_d[s] = 1'b0;
            if (stop_q[s]) begin
              state_d[s] = FetchIdle;
            end else if (check_broken || (!check_last_q && (chain_q[s] == NodeNone))) begin
              state_d[s] = FetchDone;
              error_d[s] = 1'b1;
              fault_d[s] = 1'b1;
            end else if (check_last_q) begin
              state_d[s] = FetchDone;
            end else begin
              state_d[s] = FetchChain;
            end
          end
          FetchChain: begin
            if (stop_q[s]) begin
              state_d[s] = FetchIdle;
            end else if (stream_room[s]) begin
              state_d[s] = FetchWant;
              id_d[s]    = chain_q[s];
            end
          end
          default: begin
          end
        endcase

        // A wake can follow its parked response in the same cycle
        if ((state_d[s] == FetchParked) && cache_wake_valid &&
            cache_wake.mask[RequesterScansetBase+s]) begin
          if (stop_q[s]) begin
            state_d[s] = FetchIdle;
          end else if (cache_wake.error) begin
            state_d[s] = FetchDone;
            error_d[s] = 1'b1;
          end else begin
            state_d[s] = FetchWant;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        state_q[s] <= FetchIdle;
      end
      first_q    <= '0;
      error_q    <= '0;
      fault_q    <= '0;
      stop_q     <= '0;
      key_mode_q <= 1'b0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        state_q[s] <= state_d[s];
      end
      first_q <= first_d;
      error_q <= error_d;
      fault_q <= fault_d;
      stop_q  <= stop_d;
      if (start_valid) begin
        key_mode_q <= start_key_mode;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumStreams; s++) begin
      id_q[s]    <= id_d[s];
      level_q[s] <= level_d[s];
      chain_q[s] <= chain_d[s];
    end
    if (start_valid) begin
      key_q <= start_key;
    end
  end

  // High fence of the last leaf, for the low fence of the next one
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (start_valid) begin
        tree_q[s] <= start_tree[s];
      end
      if (leaf_data_valid[s]) begin
        fence_q[s] <= rsp_header.high_fence;
      end
    end
  end

  // Status
  always_comb begin
    fetch_quiet = !req_valid_q;
    for (int s = 0; s < NumStreams; s++) begin
      fetch_done[s]  = (state_q[s] == FetchDone) && !error_q[s];
      fetch_error[s] = error_q[s];
      fetch_fault[s] = fault_q[s];
      if ((state_q[s] != FetchIdle) && (state_q[s] != FetchDone)) begin
        fetch_quiet = 1'b0;
      end
    end
  end

endmodule

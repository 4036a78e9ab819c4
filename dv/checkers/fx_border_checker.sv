// Border rules of the node cache, checked on the wires of fx_top
module fx_border_checker
  import fx_pkg::*;
#(
    parameter int unsigned RspDelay  = 4,
    parameter int unsigned WaitLimit = 32,
    parameter int unsigned WaitBound = 36,
    parameter int unsigned InvalGap  = 4,
    parameter int unsigned WbHoldMin = 9,
    // Set-engine ids awaiting their invalidation, above the memory unit's four
    parameter int unsigned QueuedIds = 8
) (
    input logic clk,
    input logic rst_n,

    // Node request ports
    input logic         search_cache_req_valid,
    input fx_node_req_t search_cache_req,
    input logic         cache_search_req_ready,
    input logic         cache_search_rsp_valid,
    input fx_node_rsp_t cache_search_rsp,
    input logic         upd_cache_req_valid,
    input fx_node_req_t upd_cache_req,
    input logic         cache_upd_req_ready,
    input logic         cache_upd_rsp_valid,
    input fx_node_rsp_t cache_upd_rsp,
    input logic         scan_cache_req_valid,
    input fx_node_req_t scan_cache_req,
    input logic         cache_scan_req_ready,
    input logic         cache_scan_rsp_valid,
    input fx_node_rsp_t cache_scan_rsp,
    input logic         cache_wake_valid,
    input fx_wake_t     cache_wake,

    // Count-add and node write
    input logic           upd_cache_count_add_valid,
    input fx_count_add_t  upd_cache_count_add,
    input logic           cache_upd_count_add_ready,
    input logic           cache_upd_count_add_done,
    input logic           upd_cache_write_valid,
    input fx_node_write_t upd_cache_write,
    input logic           cache_upd_write_ready,

    // Tree table and path cache
    input logic                   disp_search_start_valid,
    input fx_start_t              disp_search_start,
    input logic                   search_disp_start_ready,
    input logic                   search_cache_tree_read_valid,
    input logic [TreeIdWidth-1:0] search_cache_tree_read_tree,
    input fx_tree_read_t          cache_search_tree_read,
    input logic                   search_cache_path_write_valid,
    input fx_path_write_t         search_cache_path_write,
    input logic                   upd_cache_tree_read_valid,
    input logic [TreeIdWidth-1:0] upd_cache_tree_read_tree,
    input fx_tree_read_t          cache_upd_tree_read,
    input logic                   scan_cache_tree_read_valid,
    input logic [TreeIdWidth-1:0] scan_cache_tree_read_tree,
    input fx_tree_read_t          cache_scan_tree_read,
    input logic                   upd_cache_tree_update_valid,
    input fx_tree_update_t        upd_cache_tree_update,
    input logic                   scan_cache_tree_update_valid,
    input fx_tree_update_t        scan_cache_tree_update,
    input logic                   fe_cache_tree_write_valid,
    input logic [TreeIdWidth-1:0] fe_cache_tree_sel,
    input fx_tree_write_t         fe_cache_tree_write,
    input fx_tree_entry_t         cache_fe_tree_read,

    // Memory unit
    input logic                   cache_mem_miss_valid,
    input fx_miss_t               cache_mem_miss,
    input logic                   mem_cache_miss_ready,
    input logic                   mem_cache_fill_valid,
    input fx_fill_t               mem_cache_fill,
    input logic                   cache_mem_fill_ready,
    input logic                   cache_mem_wb_valid,
    input fx_writeback_t          cache_mem_wb,
    input logic                   mem_cache_wb_ready,
    input logic                   mem_cache_inval_valid,
    input logic [NodeIdWidth-1:0] mem_cache_inval_id,
    input logic                   cache_mem_inval_ready,
    input logic                   scan_mem_node_valid,
    input fx_writeback_t          scan_mem_node,
    input logic                   mem_scan_node_ready
);

  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortSearch = 0;
  localparam int unsigned PortUpdate = 1;
  localparam int unsigned PortScan = 2;
  localparam int unsigned WaitWidth = 8;

  // Node request ports side by side
  logic         [NumPorts-1:0] req_valid;
  logic         [NumPorts-1:0] req_ready;
  logic         [NumPorts-1:0] req_accept;
  logic         [NumPorts-1:0] rsp_valid;
  fx_node_req_t [NumPorts-1:0] req;
  fx_node_rsp_t [NumPorts-1:0] rsp;

  assign req_valid = {scan_cache_req_valid, upd_cache_req_valid, search_cache_req_valid};
  assign req_ready = {cache_scan_req_ready, cache_upd_req_ready, cache_search_req_ready};
  assign req_accept = req_valid & req_ready;
  assign rsp_valid = {cache_scan_rsp_valid, cache_upd_rsp_valid, cache_search_rsp_valid};
  assign req[PortSearch] = search_cache_req;
  assign req[PortUpdate] = upd_cache_req;
  assign req[PortScan] = scan_cache_req;
  assign rsp[PortSearch] = cache_search_rsp;
  assign rsp[PortUpdate] = cache_upd_rsp;
  assign rsp[PortScan] = cache_scan_rsp;

  // Response of every accepted request
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    // Forssa-IDX microarchitecture, Unit ports; Node cache, Access pipeline
    a_rsp_after_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_accept[port] |-> ##RspDelay rsp_valid[port] &&
                           (rsp[port].requester == $past(req[port].requester, RspDelay)));

    // Forssa-IDX microarchitecture, Unit ports; Node cache, Node requests
    a_rsp_only_after_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[port] |-> $past(req_accept[port], RspDelay));

    // Forssa-IDX microarchitecture, Unit ports; Node cache, Misses and wakes
    a_rsp_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[port] |-> rsp[port].outcome inside {RspHit, RspParked, RspRetry});
  end

  // Forssa-IDX microarchitecture, Ports of the update and scan engines
  a_search_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
    search_cache_req_valid |-> search_cache_req.requester < RequesterWidth'(NumContexts));

  // Forssa-IDX microarchitecture, Ports of the update and scan engines; Update engine, Node reads
  a_upd_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_req_valid |-> upd_cache_req.kind == AccessLatchedRead &&
                            upd_cache_req.requester >= RequesterWidth'(RequesterUpdateBase) &&
                            upd_cache_req.requester <= RequesterWidth'(RequesterModify));

  // Scan and set engine, Ports
  a_scan_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_cache_req_valid |-> scan_cache_req.kind == AccessRead &&
                             scan_cache_req.requester inside {
      RequesterWidth'(RequesterScansetBase), RequesterWidth'(RequesterScansetBase + 1)
    });

  // Forssa-IDX microarchitecture, Handshakes; Node cache, Verification
  a_upd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_req_valid && !cache_upd_req_ready |=> upd_cache_req_valid && $stable(upd_cache_req));

  // Forssa-IDX microarchitecture, Handshakes; Node cache, Verification
  a_scan_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_cache_req_valid && !cache_scan_req_ready |=> scan_cache_req_valid &&
                                                      $stable(scan_cache_req));

  // Node cache, Access pipeline
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_accept));

  // Node cache, Node requests
  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid));

  // Port classes and service order
  logic [WaitWidth-1:0] wait_q[NumPorts];
  logic [NumPorts-1:0] served_after_q[NumPorts];
  logic [NumPorts-1:0] order_known_q[NumPorts];
  logic [1:0] port_class[NumPorts];
  logic [NumPorts-1:0] ahead[NumPorts];
  logic [NumPorts-1:0] behind[NumPorts];
  logic [NumPorts-1:0] blocked;
  logic [NumPorts-1:0] clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        wait_q[port] <= '0;
        served_after_q[port] <= '0;
        order_known_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (req_valid[port] && !req_accept[port]) begin
          wait_q[port] <= wait_q[port] + 1'b1;
        end else begin
          wait_q[port] <= '0;
        end
        for (int other = 0; other < NumPorts; other++) begin
          if (other != port && req_accept[port]) begin
            served_after_q[port][other] <= 1'b1;
            served_after_q[other][port] <= 1'b0;
            order_known_q[port][other] <= 1'b1;
            order_known_q[other][port] <= 1'b1;
          end
        end
      end
    end
  end

  // The order of two ports is known once either has been served since reset
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      if (wait_q[port] >= WaitWidth'(WaitLimit)) begin
        port_class[port] = 2'd2;
      end else if (port == PortUpdate && upd_cache_req.kind == AccessLatchedRead) begin
        port_class[port] = 2'd1;
      end else begin
        port_class[port] = 2'd0;
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      blocked[port] = 1'b0;
      clear[port] = 1'b1;
      for (int other = 0; other < NumPorts; other++) begin
        ahead[port][other] = 1'b0;
        behind[port][other] = 1'b0;
        if (other != port) begin
          ahead[port][other] = (port_class[other] > port_class[port]) ||
              ((port_class[other] == port_class[port]) && order_known_q[port][other] &&
               served_after_q[port][other]);
          behind[port][other] = (port_class[other] < port_class[port]) ||
              ((port_class[other] == port_class[port]) && order_known_q[port][other] &&
               !served_after_q[port][other]);
          if (req_valid[other] && ahead[port][other]) begin
            blocked[port] = 1'b1;
          end
          if (req_valid[other] && !behind[port][other]) begin
            clear[port] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_order
    // Node cache, Node requests
    a_ready_not_passed :
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[port] |-> !blocked[port]);

    // Node cache, Node requests
    a_ready_own_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|req_ready) && clear[port] |-> req_ready[port]);

    // Node cache, Node requests
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[port] <= WaitWidth'(WaitBound));
  end

  // Node cache, Node requests
  a_free_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (|req_ready) && (|req_valid) |-> |req_accept);

  // Wakes
  logic [NumRequesters-1:0] parked_now;
  logic [NumRequesters-1:0] woken_now;
  logic [NumRequesters-1:0] issued_now;
  logic [NumRequesters-1:0] owed_q;

  always_comb begin
    parked_now = '0;
    issued_now = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (rsp_valid[port] && rsp[port].outcome == RspParked) begin
        parked_now[rsp[port].requester] = 1'b1;
      end
      if (req_accept[port]) begin
        issued_now[req[port].requester] = 1'b1;
      end
    end
  end
  assign woken_now = cache_wake_valid ? cache_wake.mask : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q | parked_now) & ~woken_now;
    end
  end

  // Forssa-IDX microarchitecture, Unit ports; Search pipeline, Special cases
  a_wake_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (woken_now & ~(owed_q | parked_now)) == '0);

  // Search pipeline, Special cases; Update engine, Node reads; Scan and set engine, Streams
  a_parked_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (issued_now & owed_q) == '0);

  // Count-adds
  logic count_take;
  logic count_owed_q;

  assign count_take = upd_cache_count_add_valid && cache_upd_count_add_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_owed_q <= 1'b0;
    end else if (count_take) begin
      count_owed_q <= 1'b1;
    end else if (cache_upd_count_add_done) begin
      count_owed_q <= 1'b0;
    end
  end

  // Forssa-IDX microarchitecture, Handshakes
  a_count_add_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_count_add_valid && !cache_upd_count_add_ready |=> upd_cache_count_add_valid &&
                                                                $stable(upd_cache_count_add));

  // Forssa-IDX microarchitecture, Unit ports; Node cache, Count-add and node write
  a_count_add_one_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_take |-> !count_owed_q || cache_upd_count_add_done);

  // Node cache, Count-add and node write
  a_count_add_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) cache_upd_count_add_done |-> count_owed_q);

  // Forssa-IDX microarchitecture, Unit ports; Forssa-IDX interface specification, Node
  a_count_add_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_count_add_valid |-> upd_cache_count_add.entry < EntryIdxWidth'(NodeEntries));

  // Forssa-IDX microarchitecture, Handshakes
  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_write_valid && !cache_upd_write_ready |=> upd_cache_write_valid &&
                                                        $stable(upd_cache_write));

  // Tree table model
  fx_tree_entry_t tree_q[NumTrees];
  logic [NumTrees-1:0] tree_known_q;
  fx_path_entry_t path_q[NumTrees];
  logic [NumTrees-1:0] path_valid_q;
  logic [NumTrees-1:0] path_known_q;
  logic [NumTrees-1:0] fe_hit;
  logic [NumTrees-1:0] upd_hit;
  logic [NumTrees-1:0] scan_hit;
  logic [NumTrees-1:0] store_hit;
  logic [NumTrees-1:0] path_event;
  fx_tree_update_t record[NumTrees];
  logic path_store;

  // A path write meeting a search tree read is dropped
  assign path_store = search_cache_path_write_valid && !search_cache_tree_read_valid;

  always_comb begin
    for (int tree = 0; tree < NumTrees; tree++) begin
      fe_hit[tree] = fe_cache_tree_write_valid && fe_cache_tree_sel == TreeIdWidth'(tree);
      upd_hit[tree] = upd_cache_tree_update_valid &&
          upd_cache_tree_update.tree == TreeIdWidth'(tree);
      scan_hit[tree] = scan_cache_tree_update_valid &&
          scan_cache_tree_update.tree == TreeIdWidth'(tree);
      store_hit[tree] = path_store && search_cache_path_write.tree == TreeIdWidth'(tree);
      record[tree] = upd_hit[tree] ? upd_cache_tree_update : scan_cache_tree_update;
      path_event[tree] = fe_hit[tree] || upd_hit[tree] || scan_hit[tree] || store_hit[tree];
    end
  end

  // The reset state of the path valid bits is not given, so no path is known until cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tree = 0; tree < NumTrees; tree++) begin
        tree_q[tree] <= '{root: NodeNone, height: '0, version: '0, busy: '0, pin: 1'b1};
        path_q[tree] <= '0;
      end
      tree_known_q <= '1;
      path_valid_q <= '0;
      path_known_q <= '0;
    end else begin
      for (int tree = 0; tree < NumTrees; tree++) begin
        // Two writers of one entry in a cycle have no documented order
        if (32'(fe_hit[tree]) + 32'(upd_hit[tree]) + 32'(scan_hit[tree]) > 1) begin
          tree_known_q[tree] <= 1'b0;
          path_known_q[tree] <= 1'b0;
        end else if (fe_hit[tree]) begin
          tree_q[tree].root <= fe_cache_tree_write.root;
          tree_q[tree].height <= fe_cache_tree_write.height;
          tree_q[tree].pin <= fe_cache_tree_write.pin;
          tree_q[tree].version <= tree_q[tree].version + 1'b1;
          path_valid_q[tree] <= 1'b0;
          path_known_q[tree] <= 1'b1;
        end else if (upd_hit[tree] || scan_hit[tree]) begin
          if (record[tree].set_root) begin
            tree_q[tree].root <= record[tree].root;
            tree_q[tree].height <= record[tree].height;
          end
          tree_q[tree].version <= tree_q[tree].version + VersionWidth'(record[tree].begin_change);
          tree_q[tree].busy <= tree_q[tree].busy + BusyWidth'(record[tree].begin_change) -
              BusyWidth'(record[tree].end_change);
          if (record[tree].begin_change) begin
            path_valid_q[tree] <= 1'b0;
            path_known_q[tree] <= 1'b1;
          end else if (store_hit[tree]) begin
            // Whether the store sees the busy count before or after this record is not given
            path_known_q[tree] <= 1'b0;
          end
        end else if (store_hit[tree]) begin
          if (!tree_known_q[tree]) begin
            path_known_q[tree] <= 1'b0;
          end else if (tree_q[tree].version == search_cache_path_write.start_version &&
                       !search_cache_path_write.start_busy && tree_q[tree].busy == '0) begin
            path_q[tree] <= '{
                version: search_cache_path_write.start_version,
                levels: search_cache_path_write.levels
            };
            path_valid_q[tree] <= 1'b1;
            path_known_q[tree] <= 1'b1;
          end
        end
      end
    end
  end

  // Tree reads on the three ports, two cycles each
  localparam int unsigned ReadSearch = 0;
  localparam int unsigned ReadUpdate = 1;
  localparam int unsigned ReadScan = 2;

  logic [NumPorts-1:0] read_valid;
  logic [TreeIdWidth-1:0] read_tree[NumPorts];
  fx_tree_read_t read_result[NumPorts];
  logic [NumPorts-1:0] read_zero_path;

  assign read_valid = {scan_cache_tree_read_valid, upd_cache_tree_read_valid,
                       search_cache_tree_read_valid};
  assign read_tree[ReadSearch] = search_cache_tree_read_tree;
  assign read_tree[ReadUpdate] = upd_cache_tree_read_tree;
  assign read_tree[ReadScan] = scan_cache_tree_read_tree;
  assign read_result[ReadSearch] = cache_search_tree_read;
  assign read_result[ReadUpdate] = cache_upd_tree_read;
  assign read_result[ReadScan] = cache_scan_tree_read;
  assign read_zero_path[ReadSearch] = 1'b0;
  assign read_zero_path[ReadUpdate] = search_cache_tree_read_valid ||
      search_cache_path_write_valid;
  assign read_zero_path[ReadScan] = read_zero_path[ReadUpdate] || upd_cache_tree_read_valid;

  for (genvar port = 0; port < NumPorts; port++) begin : g_tree_read
    logic read_valid_q1;
    logic read_valid_q2;
    logic [TreeIdWidth-1:0] read_tree_q1;
    logic zero_path_q1;
    logic zero_path_q2;
    logic path_event_q1;
    logic path_sure_q2;
    logic entry_known_q2;
    fx_tree_entry_t entry_q2;
    fx_path_entry_t path_q2;

    // The path is compared only when nothing changed it in the cycle of the read or the next
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_q1 <= 1'b0;
        read_valid_q2 <= 1'b0;
        read_tree_q1 <= '0;
        zero_path_q1 <= 1'b0;
        zero_path_q2 <= 1'b0;
        path_event_q1 <= 1'b0;
        path_sure_q2 <= 1'b0;
        entry_known_q2 <= 1'b0;
        entry_q2 <= '0;
        path_q2 <= '0;
      end else begin
        read_valid_q1 <= read_valid[port];
        read_tree_q1 <= read_tree[port];
        zero_path_q1 <= read_zero_path[port];
        path_event_q1 <= path_event[read_tree[port]];
        read_valid_q2 <= read_valid_q1;
        zero_path_q2 <= zero_path_q1;
        entry_known_q2 <= tree_known_q[read_tree_q1];
        entry_q2 <= tree_q[read_tree_q1];
        path_sure_q2 <= path_known_q[read_tree_q1] && !path_event_q1 &&
            !path_event[read_tree_q1];
        path_q2 <= path_valid_q[read_tree_q1] ? path_q[read_tree_q1] : '0;
      end
    end

    // Node cache, Tree table and path cache
    a_tree_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q2 && entry_known_q2 |-> read_result[port].tree == entry_q2);

    // Node cache, Tree table and path cache
    a_tree_path :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q2 && (zero_path_q2 || path_sure_q2) |->
        read_result[port].path == (zero_path_q2 ? '0 : path_q2));
  end

  // Register read of the front end
  logic fe_sel_valid_q;
  logic [TreeIdWidth-1:0] fe_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_sel_valid_q <= 1'b0;
      fe_sel_q <= '0;
    end else begin
      fe_sel_valid_q <= 1'b1;
      fe_sel_q <= fe_cache_tree_sel;
    end
  end

  // Forssa-IDX microarchitecture, Unit ports; Node cache, Tree table and path cache
  a_fe_tree_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_sel_valid_q && tree_known_q[fe_sel_q] |-> cache_fe_tree_read == tree_q[fe_sel_q]);

  // Forssa-IDX microarchitecture, Unit ports; Search pipeline, Starts and latency
  a_start_tree_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_search_start_valid && search_disp_start_ready |=> search_cache_tree_read_valid &&
      search_cache_tree_read_tree == $past(disp_search_start.tree_a));

  // Node cache, Tree table and path cache
  a_tree_update_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_tree_update_valid && scan_cache_tree_update_valid |->
      upd_cache_tree_update.tree != scan_cache_tree_update.tree);

  // Scan and set engine, Ports
  a_publish_set_root :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_cache_tree_update_valid |-> scan_cache_tree_update.set_root &&
                                     !scan_cache_tree_update.begin_change &&
                                     !scan_cache_tree_update.end_change);

  // Miss slots between the miss handshake and the last fill word
  logic miss_take;
  logic fill_take;
  logic wb_take;
  logic inval_take;
  logic [NumMshrs-1:0] miss_open_q;
  logic [NodeIdWidth-1:0] miss_id_q[NumMshrs];
  logic [BankIdxWidth-1:0] fill_bank_q[NumMshrs];
  logic [NumMshrs-1:0] fill_error_q;
  logic miss_id_open;
  logic wb_id_open;
  logic inval_id_open;

  assign miss_take = cache_mem_miss_valid && mem_cache_miss_ready;
  assign fill_take = mem_cache_fill_valid && cache_mem_fill_ready;
  assign wb_take = cache_mem_wb_valid && mem_cache_wb_ready;
  assign inval_take = mem_cache_inval_valid && cache_mem_inval_ready;

  always_comb begin
    miss_id_open = 1'b0;
    wb_id_open = 1'b0;
    inval_id_open = cache_mem_miss_valid && cache_mem_miss.id == mem_cache_inval_id;
    for (int slot = 0; slot < NumMshrs; slot++) begin
      if (miss_open_q[slot] && miss_id_q[slot] == cache_mem_miss.id) begin
        miss_id_open = 1'b1;
      end
      if (miss_open_q[slot] && miss_id_q[slot] == cache_mem_wb.id) begin
        wb_id_open = 1'b1;
      end
      if (miss_open_q[slot] && miss_id_q[slot] == mem_cache_inval_id) begin
        inval_id_open = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_open_q <= '0;
      fill_error_q <= '0;
      for (int slot = 0; slot < NumMshrs; slot++) begin
        miss_id_q[slot] <= '0;
        fill_bank_q[slot] <= '0;
      end
    end else begin
      if (fill_take) begin
        fill_bank_q[mem_cache_fill.mshr] <= mem_cache_fill.bank + 1'b1;
        fill_error_q[mem_cache_fill.mshr] <= fill_error_q[mem_cache_fill.mshr] ||
            mem_cache_fill.error;
        if (mem_cache_fill.last) begin
          miss_open_q[mem_cache_fill.mshr] <= 1'b0;
        end
      end
      if (miss_take) begin
        miss_open_q[cache_mem_miss.mshr] <= 1'b1;
        miss_id_q[cache_mem_miss.mshr] <= cache_mem_miss.id;
        fill_bank_q[cache_mem_miss.mshr] <= '0;
        fill_error_q[cache_mem_miss.mshr] <= 1'b0;
      end
    end
  end

  // Forssa-IDX microarchitecture, Handshakes
  a_miss_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_mem_miss_valid && !mem_cache_miss_ready |=> cache_mem_miss_valid &&
                                                      $stable(cache_mem_miss));

  // Forssa-IDX microarchitecture, Handshakes
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_cache_fill_valid && !cache_mem_fill_ready |=> mem_cache_fill_valid &&
                                                      $stable(mem_cache_fill));

  // Forssa-IDX microarchitecture, Handshakes
  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_mem_wb_valid && !mem_cache_wb_ready |=> cache_mem_wb_valid && $stable(cache_mem_wb));

  // Node cache, Fill words
  a_miss_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_take |-> !miss_open_q[cache_mem_miss.mshr]);

  // Node cache, Misses and wakes
  a_miss_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) miss_take |-> !miss_id_open);

  // Forssa-IDX microarchitecture, Unit ports
  a_fill_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> miss_open_q[mem_cache_fill.mshr]);

  // Forssa-IDX microarchitecture, Unit ports
  a_fill_bank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> mem_cache_fill.bank == fill_bank_q[mem_cache_fill.mshr]);

  // Forssa-IDX microarchitecture, Unit ports
  a_fill_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> mem_cache_fill.last == (mem_cache_fill.bank == BankIdxWidth'(NumBanks - 1)));

  // Memory unit, Reads
  a_fill_error_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take && fill_error_q[mem_cache_fill.mshr] |-> mem_cache_fill.error);

  // A miss shown before the victim is held up by the handshake, and it
  // names another node, since the victim's line is resident
  // Node cache, Misses and wakes; Forssa-IDX microarchitecture, Handshakes
  a_miss_behind_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_mem_wb_valid && cache_mem_miss_valid |->
      $past(cache_mem_miss_valid && !mem_cache_miss_ready) && cache_mem_miss.id != cache_mem_wb.id);

  // Node cache, Misses and wakes
  a_no_victim_of_open_miss :
  assert property (@(posedge clk) disable iff (!rst_n) cache_mem_wb_valid |-> !wb_id_open);

  // Set-engine ids from their node handshake to their invalidation handshake
  logic [QueuedIds-1:0] queued_valid_q;
  logic [NodeIdWidth-1:0] queued_id_q[QueuedIds];
  logic wb_id_queued;
  logic wb_seen_queued_q;
  logic [WaitWidth-1:0] wb_hold_q;
  logic [WaitWidth-1:0] wb_hold;
  int unsigned queued_free;

  always_comb begin
    wb_id_queued = scan_mem_node_valid && mem_scan_node_ready &&
        scan_mem_node.id == cache_mem_wb.id;
    for (int entry = 0; entry < QueuedIds; entry++) begin
      if (queued_valid_q[entry] && queued_id_q[entry] == cache_mem_wb.id) begin
        wb_id_queued = 1'b1;
      end
    end
  end
  // Saturates, a hold has no upper bound (Memory unit, Forwarding and the write-back buffer)
  assign wb_hold = wb_hold_q == WaitWidth'(WbHoldMin) ? wb_hold_q : wb_hold_q + 1'b1;

  always_comb begin
    queued_free = QueuedIds;
    for (int entry = QueuedIds - 1; entry >= 0; entry--) begin
      if (!queued_valid_q[entry]) begin
        queued_free = entry;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_valid_q <= '0;
      for (int entry = 0; entry < QueuedIds; entry++) begin
        queued_id_q[entry] <= '0;
      end
      wb_hold_q <= '0;
      wb_seen_queued_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < QueuedIds; entry++) begin
        if (inval_take && queued_valid_q[entry] && queued_id_q[entry] == mem_cache_inval_id) begin
          queued_valid_q[entry] <= 1'b0;
        end
      end
      if (scan_mem_node_valid && mem_scan_node_ready && queued_free != QueuedIds) begin
        queued_valid_q[queued_free] <= 1'b1;
        queued_id_q[queued_free] <= scan_mem_node.id;
      end
      if (!cache_mem_wb_valid || wb_take) begin
        wb_hold_q <= '0;
        wb_seen_queued_q <= 1'b0;
      end else begin
        wb_hold_q <= wb_hold;
        wb_seen_queued_q <= wb_seen_queued_q || wb_id_queued;
      end
    end
  end

  // Memory unit, Forwarding and the write-back buffer; Memory unit, Invalidation of set-engine nodes
  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_take |-> wb_hold >= WaitWidth'(WbHoldMin) || wb_seen_queued_q || wb_id_queued);

  // Node cache, Invalidation
  a_inval_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_cache_inval_valid && !cache_mem_inval_ready |=> mem_cache_inval_valid &&
                                                        $stable(mem_cache_inval_id));

  // Node cache, Invalidation
  a_inval_ready_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_mem_inval_ready |-> mem_cache_inval_valid);

  // Node cache, Invalidation
  a_inval_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    inval_take |-> ##1 !inval_take [* InvalGap - 1]);

  // Node cache, Invalidation
  a_inval_no_open_miss :
  assert property (@(posedge clk) disable iff (!rst_n) inval_take |-> !inval_id_open);

  // Node cache, Invalidation
  a_inval_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    inval_take |-> !$past(cache_mem_wb_valid));

  // What is owed at the end of a run
  final begin
    // Forssa-IDX microarchitecture, Unit ports
    a_wakes_delivered : assert (owed_q == '0 || !rst_n);
    // Node cache, Count-add and node write
    a_count_adds_applied : assert (!count_owed_q || !rst_n);
    // Forssa-IDX microarchitecture, Unit ports
    a_fills_delivered : assert (miss_open_q == '0 || !rst_n);
  end

endmodule

bind fx_top fx_border_checker u_border_checker (
    .*,
    .rst_n(rst_sync_n)
);

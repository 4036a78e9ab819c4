// Scan and set engine. It runs one SCAN, UNION, INTERSECT or DIFFERENCE at a
// time: two streams read the input leaf chains through the node cache, the
// merge combines their heads one entry per cycle, and the entries go to the
// scan output packer or, for a set operation, first to a counting pass and
// then to the right-edge builder. The control sequence below reads the tree
// table, checks the operands, reserves the output's nodes, publishes the
// root and returns one result per start.
module fx_scanset
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       disp_scan_start_valid,
    // The value field of a start is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fx_start_t  disp_scan_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       scan_disp_start_ready,
    output logic       scan_disp_result_valid,
    output fx_result_t scan_disp_result,
    input  logic       disp_scan_result_ready,

    output logic                              scan_cache_tree_read_valid,
    output logic            [TreeIdWidth-1:0] scan_cache_tree_read_tree,
    // Versions, busy counts, pins and paths matter to the lookups only
    /* verilator lint_off UNUSEDSIGNAL */
    input  fx_tree_read_t                     cache_scan_tree_read,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              scan_cache_tree_update_valid,
    output fx_tree_update_t                   scan_cache_tree_update,

    output logic         scan_cache_req_valid,
    output fx_node_req_t scan_cache_req,
    input  logic         cache_scan_req_ready,
    input  logic         cache_scan_rsp_valid,
    input  fx_node_rsp_t cache_scan_rsp,
    input  logic         cache_wake_valid,
    input  fx_wake_t     cache_wake,

    output logic           scan_mem_out_valid,
    output fx_scan_write_t scan_mem_out,
    input  logic           mem_scan_out_ready,
    input  logic           mem_scan_out_done_valid,
    input  logic           mem_scan_out_done_error,

    output logic          scan_mem_node_valid,
    output fx_writeback_t scan_mem_node,
    input  logic          mem_scan_node_ready,
    input  logic          mem_scan_node_idle,

    output logic                   scan_mem_reserve_valid,
    output logic [NodeIdWidth-1:0] scan_mem_reserve_count,
    input  logic                   mem_scan_reserve_ok,
    output logic                   scan_mem_unreserve_valid,
    output logic [NodeIdWidth-1:0] scan_mem_unreserve_count,
    output logic                   scan_mem_alloc_valid,
    input  logic                   mem_scan_alloc_ready,
    input  logic [NodeIdWidth-1:0] mem_scan_alloc_id,

    output fx_fatal_t scan_fe_fatal,
    output logic      scan_fe_tree_fault
);

  localparam int unsigned TreeReadDelay = 2;
  localparam int unsigned TreeReads = 3;
  localparam int unsigned ReadIdxWidth = 2;
  localparam int unsigned NodeIdleDelay = 2;

  // Control state
  fx_scanset_ctl_e state_q;
  fx_scanset_ctl_e state_d;
  // The value field of a start is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  fx_start_t       op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            set_op_q;
  fx_result_t      result_q;
  fx_result_t      result_d;
  logic            result_load;

  logic            start_fire;
  logic            result_fire;

  assign scan_disp_start_ready = state_q == CtlIdle;
  assign start_fire = disp_scan_start_valid && scan_disp_start_ready;
  assign scan_disp_result_valid = state_q == CtlResult;
  assign scan_disp_result = result_q;
  assign result_fire = scan_disp_result_valid && disp_scan_result_ready;

  // Tree table reads, one per cycle, answered two cycles later
  logic [ ReadIdxWidth-1:0]                   read_issue_q;
  logic [TreeReadDelay-1:0]                   read_valid_q;
  logic [TreeReadDelay-1:0][ReadIdxWidth-1:0] read_index_q;
  logic [ ReadIdxWidth-1:0]                   read_last;
  logic [ ReadIdxWidth-1:0]                   read_seen_q;
  logic [   NumStreams-1:0][ NodeIdWidth-1:0] root_q;
  logic [    TreeReads-1:0][ HeightWidth-1:0] height_q;
  logic                                       read_issue;
  logic                                       read_back;
  logic [ ReadIdxWidth-1:0]                   read_back_index;

  assign read_last = set_op_q ? ReadIdxWidth'(TreeReads - 1) : '0;
  assign read_issue = state_q == CtlTreeRead;
  assign read_back = read_valid_q[TreeReadDelay-1];
  assign read_back_index = read_index_q[TreeReadDelay-1];

  always_comb begin
    unique case (read_issue_q)
      2'd0: scan_cache_tree_read_tree = op_q.tree_a;
      2'd1: scan_cache_tree_read_tree = op_q.tree_b;
      default: scan_cache_tree_read_tree = op_q.tree_out;
    endcase
  end

  assign scan_cache_tree_read_valid = read_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_issue_q <= '0;
      read_seen_q  <= '0;
    end else begin
      read_valid_q <= {read_valid_q[TreeReadDelay-2:0], read_issue};
      if (start_fire) begin
        read_issue_q <= '0;
        read_seen_q  <= '0;
      end else begin
        if (read_issue) begin
          read_issue_q <= read_issue_q + ReadIdxWidth'(1);
        end
        if (read_back) begin
          read_seen_q <= read_seen_q + ReadIdxWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read_index_q <= {read_index_q[TreeReadDelay-2:0], read_issue_q};
    if (read_back) begin
      if (read_back_index < ReadIdxWidth'(NumStreams)) begin
        root_q[read_back_index[StreamWidth-1:0]] <= cache_scan_tree_read.tree.root;
      end
      height_q[read_back_index] <= cache_scan_tree_read.tree.height;
    end
  end

  // Streams, merge and their consumers
  logic                                                stream_start;
  logic                                                fetch_stop;
  logic              [NumStreams-1:0]                  stream_room;
  logic              [NumStreams-1:0]                  leaf_data_valid;
  logic              [NumStreams-1:0]                  leaf_valid;
  logic              [ FillWidth-1:0]                  leaf_fill;
  fx_scanset_leaf_t                                    leaf;
  logic                                                leaf_skip;
  logic              [NumStreams-1:0]                  fetch_done;
  logic              [NumStreams-1:0]                  fetch_error;
  logic              [NumStreams-1:0]                  fetch_fault;
  logic                                                fetch_quiet;
  logic              [NumStreams-1:0]                  head_valid;
  fx_entry_t         [NumStreams-1:0]                  head;
  logic              [NumStreams-1:0]                  stream_ended;
  logic              [NumStreams-1:0]                  stream_failed;
  logic              [NumStreams-1:0]                  pop;
  logic                                                merge_out_valid_q;
  fx_entry_t                                           merge_out_q;
  logic                                                merge_out_ready;
  logic                                                merge_done;
  logic                                                merge_error_q;
  logic                                                merge_fault_q;
  fx_scanset_merge_e                                   merge_mode;
  logic              [NumStreams-1:0]                  stream_enable;
  logic              [NumStreams-1:0][NodeIdWidth-1:0] stream_root;
  logic              [NumStreams-1:0][HeightWidth-1:0] stream_height;
  logic              [NumStreams-1:0][TreeIdWidth-1:0] stream_tree;

  always_comb begin
    unique case (op_q.opcode)
      OpUnion: merge_mode = MergeUnion;
      OpIntersect: merge_mode = MergeIntersect;
      OpDifference: merge_mode = MergeDifference;
      default: merge_mode = MergeScan;
    endcase
    stream_enable = {set_op_q, 1'b1};
    stream_root   = {root_q[1], root_q[0]};
    stream_height = {height_q[1], height_q[0]};
    stream_tree   = {op_q.tree_b, op_q.tree_a};
  end

  fx_scanset_fetch u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid         (stream_start),
      .start_enable        (stream_enable),
      .start_root          (stream_root),
      .start_height        (stream_height),
      .start_tree          (stream_tree),
      .start_key_mode      (!set_op_q),
      .start_key           (op_q.key),
      .stop                (fetch_stop),
      .scan_cache_req_valid(scan_cache_req_valid),
      .scan_cache_req      (scan_cache_req),
      .cache_scan_req_ready(cache_scan_req_ready),
      .cache_scan_rsp_valid(cache_scan_rsp_valid),
      .cache_scan_rsp      (cache_scan_rsp),
      .cache_wake_valid    (cache_wake_valid),
      .cache_wake          (cache_wake),
      .stream_room         (stream_room),
      .leaf_data_valid     (leaf_data_valid),
      .leaf                (leaf),
      .leaf_valid          (leaf_valid),
      .leaf_fill           (leaf_fill),
      .leaf_skip           (leaf_skip),
      .fetch_done          (fetch_done),
      .fetch_error         (fetch_error),
      .fetch_fault         (fetch_fault),
      .fetch_quiet         (fetch_quiet)
  );

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    fx_scanset_stream u_stream (
        .clk            (clk),
        .rst_n          (rst_n),
        .start_valid    (stream_start),
        .start_key      (op_q.key),
        .leaf_data_valid(leaf_data_valid[s]),
        .leaf           (leaf),
        .leaf_valid     (leaf_valid[s]),
        .leaf_fill      (leaf_fill),
        .leaf_skip      (leaf_skip),
        .fetch_done     (fetch_done[s]),
        .fetch_error    (fetch_error[s]),
        .pop            (pop[s]),
        .head_valid     (head_valid[s]),
        .head_q         (head[s]),
        .ended          (stream_ended[s]),
        .failed         (stream_failed[s]),
        .room           (stream_room[s])
    );
  end

  fx_scanset_merge u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (stream_start),
      .start_mode     (merge_mode),
      .start_upper    (op_q.upper_key),
      .start_max_count(op_q.max_count),
      .head_valid     (head_valid),
      .head           (head),
      .ended          (stream_ended),
      .failed         (stream_failed),
      .fault          (fetch_fault),
      .pop            (pop),
      .out_valid_q    (merge_out_valid_q),
      .out_q          (merge_out_q),
      .out_ready      (merge_out_ready),
      .merge_done     (merge_done),
      .merge_error_q  (merge_error_q),
      .merge_fault_q  (merge_fault_q)
  );

  // Scan output
  logic                pack_start;
  logic                pack_ready;
  logic                pack_idle;
  logic                pack_error_q;
  logic [        31:0] pack_count_q;
  logic [KeyWidth-1:0] pack_last_key_q;

  fx_scanset_pack u_pack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start_valid            (pack_start),
      .start_addr             (op_q.out_addr),
      .pair_valid             (merge_out_valid_q && !set_op_q),
      .pair                   (merge_out_q),
      .pair_ready             (pack_ready),
      .flush                  (merge_done && !set_op_q),
      .scan_mem_out_valid     (scan_mem_out_valid),
      .scan_mem_out           (scan_mem_out),
      .mem_scan_out_ready     (mem_scan_out_ready),
      .mem_scan_out_done_valid(mem_scan_out_done_valid),
      .mem_scan_out_done_error(mem_scan_out_done_error),
      .pack_idle              (pack_idle),
      .pack_error_q           (pack_error_q),
      .pack_count_q           (pack_count_q),
      .pack_last_key_q        (pack_last_key_q)
  );

  // Output shape from the counting pass
  logic                                   plan_clear;
  logic                                   plan_count;
  logic                                   plan_compute;
  logic                                   plan_done_q;
  logic [ PlanLevels-1:0][CountWidth-1:0] plan_items_q;
  logic [HeightWidth-1:0]                 plan_height_q;
  logic [NodeIdWidth-1:0]                 plan_total_q;

  fx_scanset_plan u_plan (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (plan_clear),
      .count_valid  (plan_count),
      .compute_valid(plan_compute),
      .plan_done_q  (plan_done_q),
      .plan_items_q (plan_items_q),
      .plan_height_q(plan_height_q),
      .plan_total_q (plan_total_q)
  );

  // Output tree
  logic                   build_start;
  logic                   build_finish;
  logic                   build_abort;
  logic                   build_ready;
  logic                   build_done;
  logic                   build_quiet;
  logic [NodeIdWidth-1:0] build_root_q;
  logic [NodeIdWidth-1:0] build_alloc_count_q;

  fx_scanset_build u_build (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid         (build_start),
      .start_tree          (op_q.tree_out),
      .start_height        (plan_height_q),
      .start_items         (plan_items_q),
      .finish              (build_finish),
      .abort               (build_abort),
      .in_valid            (merge_out_valid_q && (state_q == CtlBuild)),
      .in_entry            (merge_out_q),
      .in_ready            (build_ready),
      .scan_mem_node_valid (scan_mem_node_valid),
      .scan_mem_node       (scan_mem_node),
      .mem_scan_node_ready (mem_scan_node_ready),
      .scan_mem_alloc_valid(scan_mem_alloc_valid),
      .mem_scan_alloc_ready(mem_scan_alloc_ready),
      .mem_scan_alloc_id   (mem_scan_alloc_id),
      .build_done          (build_done),
      .build_quiet         (build_quiet),
      .build_root_q        (build_root_q),
      .build_alloc_count_q (build_alloc_count_q)
  );

  // Where merged entries go in each state
  always_comb begin
    unique case (state_q)
      CtlScan, CtlScanDrain: merge_out_ready = pack_ready;
      CtlCount, CtlCountDrain, CtlAbort: merge_out_ready = 1'b1;
      CtlBuild: merge_out_ready = build_ready;
      default: merge_out_ready = 1'b0;
    endcase
  end

  assign plan_count = merge_out_valid_q && ((state_q == CtlCount) || (state_q == CtlCountDrain));

  // The node port must look idle for two cycles after the last node write,
  // because the memory unit's idle level may lag that handshake by a cycle.
  logic [NodeIdleDelay-1:0] node_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_idle_q <= '0;
    end else if (scan_mem_node_valid || !mem_scan_node_idle) begin
      node_idle_q <= '0;
    end else begin
      node_idle_q <= {node_idle_q[NodeIdleDelay-2:0], 1'b1};
    end
  end

  // Control sequence
  logic set_invalid;
  logic scan_nothing;
  logic count_zero;
  logic unreserve_needed;
  logic fatal_d;
  logic fatal_q;
  logic fault_d;
  logic fault_q;
  logic reserve_valid_q;

  assign set_invalid = (disp_scan_start.tree_out == disp_scan_start.tree_a) ||
      (disp_scan_start.tree_out == disp_scan_start.tree_b);
  assign scan_nothing = (disp_scan_start.key > disp_scan_start.upper_key) ||
      (disp_scan_start.max_count == '0);
  assign count_zero = plan_items_q[0] == '0;
  assign unreserve_needed = plan_total_q != build_alloc_count_q;

  always_comb begin
    state_d                      = state_q;
    result_load                  = 1'b0;
    result_d                     = '0;
    result_d.ctx                 = op_q.ctx;
    stream_start                 = 1'b0;
    fetch_stop                   = 1'b0;
    pack_start                   = 1'b0;
    plan_clear                   = 1'b0;
    plan_compute                 = 1'b0;
    build_start                  = 1'b0;
    build_finish                 = 1'b0;
    build_abort                  = 1'b0;
    scan_mem_unreserve_valid     = 1'b0;
    scan_cache_tree_update_valid = 1'b0;
    fatal_d                      = 1'b0;
    fault_d                      = 1'b0;

    unique case (state_q)
      CtlIdle: begin
        if (start_fire) begin
          result_load = 1'b1;
          result_d.ctx = disp_scan_start.ctx;
          result_d.status = StatusOk;
          if (disp_scan_start.opcode == OpScan) begin
            state_d = scan_nothing ? CtlResult : CtlTreeRead;
          end else if (fx_is_set_op(disp_scan_start.opcode)) begin
            if (set_invalid) begin
              result_d.status = StatusInvalid;
              state_d = CtlResult;
            end else begin
              state_d = CtlTreeRead;
            end
          end else begin
            result_d.status = StatusInvalid;
            state_d = CtlResult;
          end
        end
      end
      CtlTreeRead: begin
        if (read_issue_q == read_last) begin
          state_d = CtlTreeWait;
        end
      end
      CtlTreeWait: begin
        if (read_back && (read_seen_q == read_last)) begin
          state_d = CtlCheck;
        end
      end
      default: begin
      end
    endcase

    // Operand checks once every tree read is back
    if (state_q == CtlCheck) begin
      plan_clear = 1'b1;
      state_d = CtlScan;
      if (!set_op_q) begin
        if (height_q[0] == '0) begin
          state_d = CtlResult;
        end else begin
          stream_start = 1'b1;
          pack_start   = 1'b1;
        end
      end else if (height_q[ReadIdxWidth'(TreeReads-1)] != '0) begin
        result_load = 1'b1;
        result_d.status = StatusOutputNotEmpty;
        state_d = CtlResult;
      end else begin
        stream_start = 1'b1;
        state_d = CtlCount;
      end
    end

    unique case (state_q)
      CtlScan: begin
        if (merge_done) begin
          fetch_stop = 1'b1;
          state_d = CtlScanDrain;
        end
      end
      CtlScanDrain: begin
        if (fetch_quiet && pack_idle && merge_done) begin
          result_load = 1'b1;
          if (merge_error_q || pack_error_q) begin
            result_d.status = StatusMemError;
            fault_d = merge_fault_q;
          end else begin
            result_d.status = StatusOk;
            result_d.key = (pack_count_q == '0) ? '0 : pack_last_key_q;
            result_d.value = ValueWidth'(pack_count_q);
          end
          state_d = CtlResult;
        end
      end
      CtlCount: begin
        if (merge_done) begin
          fetch_stop = 1'b1;
          state_d = CtlCountDrain;
        end
      end
      CtlCountDrain: begin
        if (fetch_quiet && merge_done) begin
          if (merge_error_q) begin
            result_load = 1'b1;
            result_d.status = StatusMemError;
            fault_d = merge_fault_q;
            state_d = CtlResult;
          end else if (count_zero) begin
            result_load = 1'b1;
            result_d.status = StatusOk;
            state_d = CtlResult;
          end else begin
            plan_compute = 1'b1;
            state_d = CtlPlan;
          end
        end
      end
      CtlPlan: begin
        if (plan_done_q) begin
          state_d = CtlReserve;
        end
      end
      // Request in the first cycle, answer in the second
      CtlReserve: begin
        if (!reserve_valid_q && mem_scan_reserve_ok) begin
          stream_start = 1'b1;
          build_start = 1'b1;
          state_d = CtlBuild;
        end else if (!reserve_valid_q) begin
          result_load = 1'b1;
          result_d.status = StatusNoSpace;
          state_d = CtlResult;
        end
      end
      CtlBuild: begin
        if (merge_done) begin
          fetch_stop = 1'b1;
          state_d = merge_error_q ? CtlAbort : CtlFinish;
        end
      end
      CtlFinish: begin
        build_finish = 1'b1;
        if (build_done && fetch_quiet) begin
          state_d = CtlNodeIdle;
        end
      end
      CtlNodeIdle: begin
        if (node_idle_q[NodeIdleDelay-1]) begin
          state_d = CtlPublish;
        end
      end
      CtlPublish: begin
        scan_cache_tree_update_valid = 1'b1;
        result_load = 1'b1;
        result_d.status = StatusOk;
        result_d.changed = 1'b1;
        result_d.value = ValueWidth'(plan_items_q[0]);
        state_d = CtlResult;
      end
      CtlAbort: begin
        if (fetch_quiet && merge_done && build_quiet && node_idle_q[NodeIdleDelay-1]) begin
          build_abort = 1'b1;
          scan_mem_unreserve_valid = unreserve_needed;
          fatal_d = build_alloc_count_q != '0;
          fault_d = merge_fault_q;
          result_load = 1'b1;
          result_d.status = StatusMemError;
          state_d = CtlResult;
        end
      end
      CtlResult: begin
        if (result_fire) begin
          state_d = CtlIdle;
        end
      end
      default: begin
      end
    endcase
  end

  // Nodes already allocated by the building pass cannot be given back, because
  // only a walk of the written nodes would find their ids, so the engine halts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      fatal_q <= fatal_d;
      fault_q <= fault_d;
    end
  end

  assign scan_fe_tree_fault = fault_q;

  always_comb begin
    scan_fe_fatal = '0;
    scan_fe_fatal.modify_read_error = fatal_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= 1'b0;
    end else begin
      reserve_valid_q <= (state_q == CtlPlan) && plan_done_q;
    end
  end

  assign scan_mem_reserve_valid   = reserve_valid_q;
  assign scan_mem_reserve_count   = plan_total_q;
  assign scan_mem_unreserve_count = plan_total_q - build_alloc_count_q;

  always_comb begin
    scan_cache_tree_update = '0;
    scan_cache_tree_update.tree = op_q.tree_out;
    scan_cache_tree_update.set_root = 1'b1;
    scan_cache_tree_update.root = build_root_q;
    scan_cache_tree_update.height = plan_height_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CtlIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      op_q     <= disp_scan_start;
      set_op_q <= fx_is_set_op(disp_scan_start.opcode);
    end
    if (result_load) begin
      result_q <= result_d;
    end
  end

endmodule

// Search pipeline. Up to 32 contexts walk their trees one node access per
// cycle: a start reads the tree table and path cache, arbitration issues the
// oldest ready context's access to the node cache, and four cycles later the
// node is compared and selected in three stages, which hands the next node id
// straight back to arbitration. A level costs eight cycles. The descent state
// of every context is in registers, and its command and visited path are in
// register files, read by context where the pipeline needs them.
module fx_search
  import fx_pkg::*;
  import fx_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       disp_search_start_valid,
    // Set-operation and scan fields of a start are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fx_start_t  disp_search_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       search_disp_start_ready,
    output logic       search_disp_result_valid,
    output fx_result_t search_disp_result,
    input  logic       disp_search_result_ready,

    output logic                             search_cache_tree_read_valid,
    output logic           [TreeIdWidth-1:0] search_cache_tree_read_tree,
    input  fx_tree_read_t                    cache_search_tree_read,
    output logic                             search_cache_path_write_valid,
    output fx_path_write_t                   search_cache_path_write,
    output logic                             search_cache_req_valid,
    output fx_node_req_t                     search_cache_req,
    input  logic                             cache_search_req_ready,
    input  logic                             cache_search_rsp_valid,
    input  fx_node_rsp_t                     cache_search_rsp,
    input  logic                             cache_wake_valid,
    input  fx_wake_t                         cache_wake,
    // Node reclaim
    output logic           [NumContexts-1:0] search_mem_pass_active,
    output logic           [NumContexts-1:0][TreeIdWidth-1:0] search_mem_pass_tree,

    // First pass levels of updates
    output logic           [NumContexts-1:0] search_upd_pass_valid,
    input  logic                             upd_search_pass_read_valid,
    input  logic           [ CtxIdWidth-1:0] upd_search_pass_read_ctx,
    input  logic           [ LevelWidth-1:0] upd_search_pass_read_level,
    output fx_pass_level_t                   search_upd_pass_level,

    // Front end
    output logic search_fe_tree_fault
);

  localparam int unsigned CommandBits = $bits(fx_search_command_t);

  // Context registers
  fx_search_ctx_state_e                   ctx_state_q [NumContexts];
  fx_search_ctx_state_e                   ctx_state_d [NumContexts];
  fx_search_context_t                     ctx_data_q  [NumContexts];
  fx_search_context_t                     ctx_data_d  [NumContexts];
  logic                 [NumContexts-1:0] ctx_data_we;
  logic                 [NumContexts-1:0] ctx_ready;
  logic                 [NumContexts-1:0] ctx_done;
  logic                 [NumContexts-1:0] ctx_restart;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_ready[c]   = ctx_state_q[c] == CtxReady;
      ctx_done[c]    = ctx_state_q[c] == CtxDone;
      ctx_restart[c] = ctx_state_q[c] == CtxRestart;
    end
  end

  // A context may hold node ids from its tree read until it has finished
  // with nodes, which keeps freed nodes in limbo until then.
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      search_mem_pass_active[c] = (ctx_state_q[c] != CtxFree) && (ctx_state_q[c] != CtxDone);
      search_mem_pass_tree[c] = ctx_data_q[c].tree;
    end
  end

  // Tree table port
  logic                   publish_read_valid;
  logic [TreeIdWidth-1:0] publish_read_tree;
  logic                   start_fire;
  logic [ CtxIdWidth-1:0] start_ctx;
  logic                   restart_fire;
  logic [ CtxIdWidth-1:0] restart_ctx;
  logic                   command_read_valid;
  logic [ CtxIdWidth-1:0] command_read_ctx;
  logic                   tree_valid;
  logic [ CtxIdWidth-1:0] tree_ctx;

  assign start_ctx = disp_search_start.ctx;

  fx_search_tree_read u_tree_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .publish_read_valid     (publish_read_valid),
      .publish_read_tree      (publish_read_tree),
      .disp_search_start_valid(disp_search_start_valid),
      .start_ctx              (start_ctx),
      .start_tree             (disp_search_start.tree_a),
      .start_ready            (search_disp_start_ready),
      .start_fire             (start_fire),
      .restart_request        (ctx_restart),
      .ctx_tree               (search_mem_pass_tree),
      .restart_fire           (restart_fire),
      .restart_ctx            (restart_ctx),
      .read_valid             (search_cache_tree_read_valid),
      .read_tree              (search_cache_tree_read_tree),
      .command_read_valid     (command_read_valid),
      .command_read_ctx       (command_read_ctx),
      .tree_valid             (tree_valid),
      .tree_ctx               (tree_ctx)
  );

  // Command register file, read for the first node of a pass
  fx_search_command_t start_command;
  fx_search_command_t tree_command;

  assign start_command.opcode    = disp_search_start.opcode;
  assign start_command.op_key    = disp_search_start.key;
  assign start_command.upper_key = disp_search_start.upper_key;

  fx_ram_1r1w #(
      .Depth(NumContexts),
      .Width(CommandBits)
  ) u_tree_command_ram (
      .clk  (clk),
      .re   (command_read_valid),
      .raddr(command_read_ctx),
      .rdata(tree_command),
      .we   (start_fire),
      .waddr(start_ctx),
      .wdata(start_command)
  );

  // Descent start from the tree table and path cache
  fx_search_context_t   tree_data;
  fx_search_ctx_state_e tree_state;

  fx_search_start u_start (
      .command  (tree_command),
      .tree_read(cache_search_tree_read),
      .ctx_q    (ctx_data_q[tree_ctx]),
      .ctx_d    (tree_data),
      .state_d  (tree_state)
  );

  // Arbitration
  logic [NumContexts-1:0] issue_grant;
  logic [NumContexts-1:0] result_grant;

  fx_search_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_fire    (start_fire),
      .start_ctx     (start_ctx),
      .issue_request (ctx_ready),
      .issue_grant   (issue_grant),
      .result_request(ctx_done),
      .result_grant  (result_grant)
  );

  // Request register
  logic              req_valid_q;
  fx_search_access_t req_access_q;
  fx_search_access_t issue_pick;
  logic              issue_load;
  logic              req_fire;

  always_comb begin
    issue_pick = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (issue_grant[c]) begin
        issue_pick.ctx = CtxIdWidth'(c);
        issue_pick.mode = ctx_data_q[c].mode;
        issue_pick.tree = ctx_data_q[c].tree;
        issue_pick.level = ctx_data_q[c].level;
        issue_pick.id = ctx_data_q[c].id;
        issue_pick.lower = ctx_data_q[c].lower;
        issue_pick.checks = ctx_data_q[c].checks;
        issue_pick.alt_valid = ctx_data_q[c].alt_valid;
        issue_pick.alt_id = ctx_data_q[c].alt_id;
        issue_pick.alt_level = ctx_data_q[c].alt_level;
      end
    end
  end

  assign req_fire   = req_valid_q && cache_search_req_ready;
  assign issue_load = (!req_valid_q || cache_search_req_ready) && (|ctx_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (!req_valid_q || cache_search_req_ready) begin
      req_valid_q <= |ctx_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      req_access_q <= issue_pick;
    end
  end

  assign search_cache_req_valid     = req_valid_q;
  assign search_cache_req.requester = RequesterWidth'(req_access_q.ctx);
  assign search_cache_req.kind      = AccessRead;
  assign search_cache_req.id        = req_access_q.id;

  // Command of an accepted access, read while the cache looks up the node
  fx_search_command_t issue_command;

  fx_ram_1r1w #(
      .Depth(NumContexts),
      .Width(CommandBits)
  ) u_issue_command_ram (
      .clk  (clk),
      .re   (req_fire),
      .raddr(req_access_q.ctx),
      .rdata(issue_command),
      .we   (start_fire),
      .waddr(start_ctx),
      .wdata(start_command)
  );

  // Access fields kept beside the cache pipeline
  logic              [CachePipeDepth-1:0] shadow_valid_q;
  fx_search_access_t                      shadow_access_q;
  fx_search_issue_t                       shadow_issue_d;
  fx_search_issue_t                       shadow_issue_q  [1:CachePipeDepth-1];
  fx_search_issue_t                       rsp_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[CachePipeDepth-2:0], req_fire};
    end
  end

  // Descent key of the pass: PRED and the second COUNT descent look below
  // their key, and the first COUNT descent looks for the upper key
  always_comb begin
    shadow_issue_d.ctx = shadow_access_q.ctx;
    shadow_issue_d.opcode = issue_command.opcode;
    shadow_issue_d.mode = shadow_access_q.mode;
    shadow_issue_d.tree = shadow_access_q.tree;
    shadow_issue_d.level = shadow_access_q.level;
    shadow_issue_d.id = shadow_access_q.id;
    shadow_issue_d.op_key = issue_command.op_key;
    shadow_issue_d.checks = shadow_access_q.checks;
    shadow_issue_d.alt_valid = shadow_access_q.alt_valid;
    shadow_issue_d.alt_id = shadow_access_q.alt_id;
    shadow_issue_d.alt_level = shadow_access_q.alt_level;
    if ((issue_command.opcode == OpPred) ||
        ((issue_command.opcode == OpCount) && shadow_access_q.lower)) begin
      shadow_issue_d.key = fx_key_decrement(issue_command.op_key);
    end else if (issue_command.opcode == OpCount) begin
      shadow_issue_d.key = issue_command.upper_key;
    end else begin
      shadow_issue_d.key = issue_command.op_key;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      shadow_access_q <= req_access_q;
    end
    if (shadow_valid_q[0]) begin
      shadow_issue_q[1] <= shadow_issue_d;
    end
    for (int s = 2; s < CachePipeDepth; s++) begin
      if (shadow_valid_q[s-1]) begin
        shadow_issue_q[s] <= shadow_issue_q[s-1];
      end
    end
  end

  assign rsp_issue = shadow_issue_q[CachePipeDepth-1];

  // Compare and select
  logic                compare_valid_q;
  fx_search_compared_t compare_q;
  logic                update_valid;
  fx_search_update_t   update;

  fx_search_compare u_compare (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp_valid      (cache_search_rsp_valid),
      .rsp            (cache_search_rsp),
      .rsp_issue      (rsp_issue),
      .compare_valid_q(compare_valid_q),
      .compare_q      (compare_q)
  );

  fx_search_select u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .compare_valid_q(compare_valid_q),
      .compare_q      (compare_q),
      .update_valid   (update_valid),
      .update         (update)
  );

  // Count accumulation after the select stages
  logic                  tally_valid_q;
  logic [CtxIdWidth-1:0] tally_ctx_q;
  logic                  tally_finish_q;
  logic [CountWidth-1:0] tally_amount_q;
  logic                  tally_load;
  logic [CountWidth-1:0] tally_sum;

  assign tally_load = update_valid && update.tally;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally_valid_q <= 1'b0;
    end else begin
      tally_valid_q <= tally_load;
    end
  end

  always_ff @(posedge clk) begin
    if (tally_load) begin
      tally_ctx_q    <= update.ctx;
      tally_finish_q <= update.action == ActCount;
      tally_amount_q <= update.amount;
    end
  end

  // The second descent subtracts, as the complement of the complement's sum,
  // so that one prefix adder serves both
  logic [CountWidth-1:0] tally_flip;

  assign tally_flip = {CountWidth{ctx_data_q[tally_ctx_q].lower}};
  assign tally_sum = fx_count_add(
      ctx_data_q[tally_ctx_q].total ^ tally_flip, tally_amount_q
  ) ^ tally_flip;

  // Result register
  logic                        result_valid_q;
  fx_result_t                  result_q;
  logic                        result_free;
  logic                        result_from_ctx;
  logic                        result_bypass;
  logic       [CtxIdWidth-1:0] result_ctx;
  fx_result_t                  result_d;

  assign result_free = !result_valid_q || disp_search_result_ready;
  assign result_from_ctx = result_free && (|ctx_done);
  assign result_bypass   = result_free && !(|ctx_done) && update_valid &&
      (update.action == ActResult);

  always_comb begin
    result_ctx = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (result_grant[c]) begin
        result_ctx = CtxIdWidth'(c);
      end
    end
    result_d.changed  = 1'b0;
    result_d.replaced = 1'b0;
    if (result_from_ctx) begin
      result_d.ctx    = result_ctx;
      result_d.status = ctx_data_q[result_ctx].status;
      result_d.key    = ctx_data_q[result_ctx].result_key;
      result_d.value  = ctx_data_q[result_ctx].result_value;
    end else begin
      result_d.ctx    = update.ctx;
      result_d.status = update.status;
      result_d.key    = update.key;
      result_d.value  = update.value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (result_free) begin
      result_valid_q <= result_from_ctx || result_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (result_from_ctx || result_bypass) begin
      result_q <= result_d;
    end
  end

  assign search_disp_result_valid = result_valid_q;
  assign search_disp_result       = result_q;

  // Path write-back
  logic [PathLevels-1:0] publish_visited;

  assign publish_visited = ctx_data_q[update.ctx].visited;

  fx_search_publish u_publish (
      .clk                  (clk),
      .rst_n                (rst_n),
      .update_valid         (update_valid),
      .update               (update),
      .publish_tree         (ctx_data_q[update.ctx].tree),
      .publish_start_version(ctx_data_q[update.ctx].start_version),
      .publish_start_busy   (ctx_data_q[update.ctx].start_busy),
      .publish_visited      (publish_visited),
      .publish_read_valid   (publish_read_valid),
      .publish_read_tree    (publish_read_tree),
      .tree_read            (cache_search_tree_read),
      .path_write_valid     (search_cache_path_write_valid),
      .path_write           (search_cache_path_write)
  );

  // First pass levels of updates
  fx_search_pass u_pass (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .start_fire                (start_fire),
      .start_ctx                 (start_ctx),
      .update_valid              (update_valid),
      .update                    (update),
      .pass_start_version        (ctx_data_q[update.ctx].start_version),
      .pass_start_busy           (ctx_data_q[update.ctx].start_busy),
      .pass_rooted               (ctx_data_q[update.ctx].rooted),
      .pass_top                  (ctx_data_q[update.ctx].top),
      .search_upd_pass_valid     (search_upd_pass_valid),
      .upd_search_pass_read_valid(upd_search_pass_read_valid),
      .upd_search_pass_read_ctx  (upd_search_pass_read_ctx),
      .upd_search_pass_read_level(upd_search_pass_read_level),
      .search_upd_pass_level     (search_upd_pass_level)
  );

  // Pulse for each command that gives up its descent
  logic tree_fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_fault_q <= 1'b0;
    end else begin
      tree_fault_q <= update_valid && update.fault;
    end
  end

  assign search_fe_tree_fault = tree_fault_q;

  // Context updates, at most one event per context and cycle
  logic                  rsp_requeue;
  logic                  rsp_park;
  logic [CtxIdWidth-1:0] rsp_ctx;

  assign rsp_ctx     = rsp_issue.ctx;
  assign rsp_park    = cache_search_rsp_valid && (cache_search_rsp.outcome == RspParked);
  assign rsp_requeue = cache_search_rsp_valid && (cache_search_rsp.outcome == RspRetry);

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_state_d[c] = ctx_state_q[c];
      ctx_data_d[c]  = ctx_data_q[c];
      ctx_data_we[c] = 1'b0;
    end

    // New command
    if (start_fire) begin
      ctx_state_d[start_ctx]       = CtxTreeRead;
      ctx_data_d[start_ctx].tree   = disp_search_start.tree_a;
      ctx_data_d[start_ctx].lower  = 1'b0;
      ctx_data_d[start_ctx].checks = '0;
      ctx_data_we[start_ctx]       = 1'b1;
    end

    if (restart_fire) begin
      ctx_state_d[restart_ctx] = CtxTreeRead;
    end

    // Tree table entry arrives
    if (tree_valid) begin
      ctx_state_d[tree_ctx] = tree_state;
      ctx_data_d[tree_ctx]  = tree_data;
      ctx_data_we[tree_ctx] = 1'b1;
    end

    // Access issued
    for (int c = 0; c < NumContexts; c++) begin
      if (issue_load && issue_grant[c]) begin
        ctx_state_d[c] = CtxIssued;
      end
    end

    // Miss and retry
    if (rsp_park) begin
      ctx_state_d[rsp_ctx] = CtxParked;
    end
    if (rsp_requeue) begin
      ctx_state_d[rsp_ctx] = CtxReady;
    end

    // Wake of parked contexts, also of one parked in this cycle. Nothing else
    // touches a parked context, so the test reads the state register and the
    // response rather than the chain of events above, which is too slow
    // behind the tree table and node ports.
    for (int c = 0; c < NumContexts; c++) begin
      if (cache_wake_valid && cache_wake.mask[c] &&
          ((ctx_state_q[c] == CtxParked) || (rsp_park && (rsp_ctx == CtxIdWidth'(c))))) begin
        if (cache_wake.error) begin
          ctx_state_d[c]             = CtxDone;
          ctx_data_d[c].status       = StatusMemError;
          ctx_data_d[c].result_key   = '0;
          ctx_data_d[c].result_value = '0;
          ctx_data_we[c]             = 1'b1;
        end else begin
          ctx_state_d[c] = CtxReady;
        end
      end
    end

    // Node selected
    if (update_valid) begin
      ctx_data_we[update.ctx] = 1'b1;
      ctx_data_d[update.ctx].id = update.id;
      ctx_data_d[update.ctx].level = update.level;
      ctx_data_d[update.ctx].mode = update.mode;
      if (update.path_write) begin
        ctx_data_d[update.ctx].visited[update.path_level] = 1'b1;
      end
      if (update.alt_write) begin
        ctx_data_d[update.ctx].alt_valid = 1'b1;
        ctx_data_d[update.ctx].alt_id = update.alt_id;
        ctx_data_d[update.ctx].alt_level = update.alt_level;
      end
      unique case (update.action)
        ActDescend: ctx_state_d[update.ctx] = CtxReady;
        ActRight: begin
          // A path with a right step names no parent entry for its node
          ctx_state_d[update.ctx] = CtxReady;
          ctx_data_d[update.ctx].rooted = 1'b0;
        end
        ActRestart: begin
          // A restart runs the whole command again
          ctx_state_d[update.ctx] = CtxRestart;
          ctx_data_d[update.ctx].checks = update.checks_next;
          ctx_data_d[update.ctx].lower = 1'b0;
        end
        ActCount: ctx_state_d[update.ctx] = CtxAccumulate;
        default: begin
          ctx_state_d[update.ctx] = result_bypass ? CtxFree : CtxDone;
          ctx_data_d[update.ctx].status = update.status;
          ctx_data_d[update.ctx].result_key = update.key;
          ctx_data_d[update.ctx].result_value = update.value;
        end
      endcase
    end

    // Count totals, and the lower bound's descent after the upper one
    if (tally_valid_q) begin
      ctx_data_we[tally_ctx_q] = 1'b1;
      ctx_data_d[tally_ctx_q].total = tally_sum;
      if (tally_finish_q) begin
        // The second descent reads the root from the tree table again
        if (!ctx_data_q[tally_ctx_q].lower && ctx_data_q[tally_ctx_q].lower_pending) begin
          ctx_state_d[tally_ctx_q] = CtxRestart;
          ctx_data_d[tally_ctx_q].lower = 1'b1;
        end else begin
          ctx_state_d[tally_ctx_q] = CtxDone;
          ctx_data_d[tally_ctx_q].status = StatusOk;
          ctx_data_d[tally_ctx_q].result_key = '0;
          ctx_data_d[tally_ctx_q].result_value = ValueWidth'(tally_sum);
        end
      end
    end

    // Result handed to the dispatcher
    if (result_from_ctx) begin
      ctx_state_d[result_ctx] = CtxFree;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumContexts; c++) begin
        ctx_state_q[c] <= CtxFree;
      end
    end else begin
      ctx_state_q <= ctx_state_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_data_we[c]) begin
        ctx_data_q[c] <= ctx_data_d[c];
      end
    end
  end

endmodule

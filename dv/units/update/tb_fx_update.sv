// Unit testbench of the update engine
module tb_fx_update;
  import fx_pkg::*;

  localparam int unsigned LimboEntries = 64;
  localparam int unsigned Watchdog = 40000;
  localparam int unsigned MinOps = 4000;
  localparam int unsigned MaxInFlight = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  logic                   disp_upd_start_valid;
  fx_upd_start_t          disp_upd_start;
  logic                   upd_disp_start_ready;
  logic                   upd_disp_result_valid;
  fx_result_t             upd_disp_result;
  logic                   disp_upd_result_ready;
  logic                   upd_cache_tree_read_valid;
  logic [TreeIdWidth-1:0] upd_cache_tree_read_tree;
  fx_tree_read_t          cache_upd_tree_read;
  logic                   upd_cache_tree_update_valid;
  fx_tree_update_t        upd_cache_tree_update;
  logic                   upd_cache_req_valid;
  fx_node_req_t           upd_cache_req;
  logic                   cache_upd_req_ready;
  logic                   cache_upd_rsp_valid;
  fx_node_rsp_t           cache_upd_rsp;
  logic                   cache_wake_valid;
  fx_wake_t               cache_wake;
  logic                   upd_cache_count_add_valid;
  fx_count_add_t          upd_cache_count_add;
  logic                   cache_upd_count_add_ready;
  logic                   cache_upd_count_add_done;
  logic                   upd_cache_write_valid;
  fx_node_write_t         upd_cache_write;
  logic                   cache_upd_write_ready;
  logic                   upd_mem_reserve_valid;
  logic [NodeIdWidth-1:0] upd_mem_reserve_count;
  logic                   mem_upd_reserve_ok = 1'b0;
  logic                   upd_mem_unreserve_valid;
  logic [NodeIdWidth-1:0] upd_mem_unreserve_count;
  logic                   upd_mem_alloc_valid;
  logic                   mem_upd_alloc_ready;
  logic [NodeIdWidth-1:0] mem_upd_alloc_id;
  logic                   mem_upd_pool_quiet;
  logic                   upd_mem_free_valid;
  logic [NodeIdWidth-1:0] upd_mem_free_id;
  logic                   mem_upd_free_ready;
  logic                   upd_mem_limbo_reserve_valid;
  logic [            6:0] upd_mem_limbo_reserve_count;
  logic                   mem_upd_limbo_reserve_ok = 1'b0;
  logic                   upd_mem_limbo_unreserve_valid;
  logic [            6:0] upd_mem_limbo_unreserve_count;
  logic [NumContexts-1:0] upd_mem_pass_active;
  logic [NumContexts-1:0][TreeIdWidth-1:0] upd_mem_pass_tree;
  logic [TreeIdWidth-1:0] upd_mem_free_tree;
  fx_fatal_t              upd_fe_fatal;
  logic                   upd_fe_tree_fault;

  // The bench offers no first-pass paths, so every slot descends under its latch
  logic [NumContexts-1:0] search_upd_pass_valid;
  logic                   upd_search_pass_read_valid;
  logic [ CtxIdWidth-1:0] upd_search_pass_read_ctx;
  logic [ LevelWidth-1:0] upd_search_pass_read_level;
  fx_pass_level_t         search_upd_pass_level;

  assign search_upd_pass_valid = '0;
  assign search_upd_pass_level = '0;

  fx_update dut (.*);

  // Bookkeeping
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned ops_done = 0;
  int unsigned no_space_count = 0;
  int unsigned max_latency = 0;
  int unsigned last_progress = 0;

  // Node store and pool
  typedef enum int {
    NodeFree,
    NodeUsed,
    NodeLimbo,
    NodeStolen
  } node_state_e;

  fx_node_t             store         [int unsigned];
  node_state_e          node_state    [int unsigned];
  int unsigned          free_list     [$];
  int unsigned          reserved = 0;
  int unsigned          limbo_reserved = 0;
  int unsigned          limbo_id      [$];
  logic [NumContexts-1:0] limbo_mask  [$];
  int unsigned          limbo_age     [$];
  int unsigned          last_quiet_fail = 0;
  logic                 reserve_fits;
  logic                 limbo_reserve_fits;

  // Tree table
  fx_tree_entry_t       table_q       [NumTrees];

  // Reference map and dispatcher
  typedef struct {
    int          tree;
    logic [63:0] key;
    logic [7:0]  opcode;
    logic [63:0] value;
  } op_t;

  typedef struct {
    int          tree;
    logic [63:0] key;
    logic [7:0]  opcode;
    logic [63:0] value;
    logic        found;
    logic [63:0] old_value;
    int unsigned issued;
    bit          fault;
  } flight_t;

  logic [63:0]          ref_map       [NumTrees][logic [63:0]];
  op_t                  op_queue      [$];
  flight_t              flight        [NumContexts];
  logic [NumContexts-1:0] ctx_busy = '0;
  int unsigned          key_busy      [string];

  // Knobs of the cache and memory models
  int unsigned          park_pct = 10;
  int unsigned          retry_pct = 5;
  int unsigned          ready_pct = 80;
  fx_count_add_t        count_held;
  bit                   count_holding;
  bit                   count_applied;
  int unsigned          count_wait;
  int unsigned          limbo_delay = 8;
  bit                   inject_error = 1'b0;
  bit                   error_injected = 1'b0;
  bit                   inject_mod_error = 1'b0;
  bit                   mod_error_injected = 1'b0;
  bit                   inject_pair_error = 1'b0;
  int unsigned          fatal_seen = 0;
  bit                   halt_watch = 1'b0;
  int unsigned          halt_activity = 0;

  // Nodes that break the hand-in rules, and what the engine did about them
  bit                   fault_node    [int unsigned];
  int unsigned          fault_hits = 0;
  int unsigned          fault_pulses = 0;
  int unsigned          fault_results = 0;
  int unsigned          fault_overlap = 0;

  // Coverage
  int unsigned          cov_step      [8];
  int unsigned          cov_split_level = 0;
  int unsigned          cov_edit_shared = 0;
  int unsigned          cov_edit_exclusive = 0;
  int unsigned          cov_to_structural = 0;
  int unsigned          cov_path_reuse = 0;
  int unsigned          cov_resume_leaf = 0;
  int unsigned          cov_resume_above = 0;
  int unsigned          cov_rest_skip = 0;
  int unsigned          cov_quiet_wait = 0;
  int unsigned          cov_root_split = 0;
  int unsigned          cov_collapse = 0;
  int unsigned          cov_empty = 0;
  int unsigned          cov_parks = 0;

  function automatic string key_name(int tree, logic [63:0] key);
    return $sformatf("%0d:%0h", tree, key);
  endfunction

  // Pool setup
  task automatic pool_init(int unsigned size);
    for (int unsigned i = 0; i < size; i++) begin
      free_list.push_back(i + 100);
      node_state[i+100] = NodeFree;
    end
  endtask

  task automatic pool_steal(int unsigned keep);
    while (free_list.size() > keep + reserved) begin
      node_state[free_list[$]] = NodeStolen;
      void'(free_list.pop_back());
    end
  endtask

  task automatic pool_return();
    foreach (node_state[id]) begin
      if (node_state[id] == NodeStolen) begin
        node_state[id] = NodeFree;
        free_list.push_back(id);
      end
    end
  endtask

  // Allocator decisions. The answers leave registers in the next cycle.
  always_comb begin
    reserve_fits = upd_mem_reserve_count <= NodeIdWidth'(free_list.size() - reserved);
    limbo_reserve_fits = int'(upd_mem_limbo_reserve_count) <=
        int'(LimboEntries) - limbo_id.size() - int'(limbo_reserved);
    mem_upd_pool_quiet = (reserved == 0) && (limbo_id.size() == 0);
    mem_upd_alloc_id = (free_list.size() != 0) ? free_list[0] : '1;
  end

  // Cache, tree table and allocator models
  typedef struct {
    logic         valid;
    fx_node_rsp_t rsp;
  } rsp_stage_t;

  rsp_stage_t  rsp_pipe[4];
  int unsigned wake_due[int unsigned];
  logic        wake_error_due[int unsigned];
  logic [1:0]  tree_pipe_valid;
  logic [1:0][TreeIdWidth-1:0] tree_pipe_tree;

  assign cache_upd_rsp_valid = rsp_pipe[3].valid;
  assign cache_upd_rsp = rsp_pipe[3].rsp;

  always @(posedge clk) begin
    fx_node_rsp_t rsp;
    logic [NumRequesters-1:0] mask;
    logic werr;
    int unsigned pick;
    int unsigned slot;
    if (rst_n) begin
      cycle <= cycle + 1;

      // Count-adds and writes first, so a read in the same cycle sees them. The cache
      // holds one count-add at a time and applies it after a random delay.
      count_applied = 1'b0;
      if (upd_cache_count_add_valid && cache_upd_count_add_ready) begin
        count_held = upd_cache_count_add;
        count_holding = 1'b1;
        count_wait = $urandom_range(3);
      end else if (count_holding && count_wait != 0) begin
        count_wait--;
      end else if (count_holding) begin
        int unsigned id;
        id = count_held.id;
        if (!store.exists(id) || node_state[id] != NodeUsed) begin
          $error("count-add to node %0d that is not in use", id);
          errors++;
        end else begin
          store[id].header.count += count_held.delta;
          store[id].entries[count_held.entry].value[63:32] += count_held.delta;
        end
        count_holding = 1'b0;
        count_applied = 1'b1;
      end
      cache_upd_count_add_done <= count_applied;
      if (upd_cache_write_valid && cache_upd_write_ready) begin
        int unsigned id;
        id = upd_cache_write.id;
        if (!node_state.exists(id) || node_state[id] != NodeUsed) begin
          $error("write to node %0d that is not in use", id);
          errors++;
        end
        store[id] = upd_cache_write.node;
      end

      // Node requests, answered four cycles later
      rsp_pipe[3] <= rsp_pipe[2];
      rsp_pipe[2] <= rsp_pipe[1];
      rsp_pipe[1] <= rsp_pipe[0];
      rsp_pipe[0].valid <= 1'b0;
      if (upd_cache_req_valid && cache_upd_req_ready) begin
        rsp = '0;
        rsp.requester = upd_cache_req.requester;
        if (upd_cache_req.kind != AccessLatchedRead) begin
          $error("update request of kind %0d", upd_cache_req.kind);
          errors++;
        end
        pick = $urandom_range(99);
        slot = upd_cache_req.requester;
        if (inject_error && !error_injected) begin
          rsp.outcome = RspParked;
          error_injected = 1'b1;
          wake_due[slot] = cycle + 5 + $urandom_range(6);
          wake_error_due[slot] = 1'b1;
        end else if (inject_mod_error && !mod_error_injected && dut.mod_busy &&
                     (inject_pair_error ? (slot == RequesterModify) :
                      (slot == RequesterUpdateBase + int'(dut.token_slot)))) begin
          // A read of the structural engine, which uses the requester of the slot it serves
          rsp.outcome = RspParked;
          mod_error_injected = 1'b1;
          wake_due[slot] = cycle + 5 + $urandom_range(6);
          wake_error_due[slot] = 1'b1;
        end else if (pick < park_pct) begin
          rsp.outcome = RspParked;
          cov_parks++;
          wake_due[slot] = cycle + 5 + $urandom_range(20);
          wake_error_due[slot] = 1'b0;
        end else if (pick < park_pct + retry_pct) begin
          rsp.outcome = RspRetry;
        end else begin
          rsp.outcome = RspHit;
          if (!store.exists(upd_cache_req.id)) begin
            $error("read of node %0d that was never written", upd_cache_req.id);
            errors++;
          end else begin
            rsp.node = store[upd_cache_req.id];
            if (fault_node.exists(upd_cache_req.id)) fault_hits++;
          end
        end
        rsp_pipe[0].valid <= 1'b1;
        rsp_pipe[0].rsp <= rsp;
      end

      // Wakes of parked requesters
      mask = '0;
      werr = 1'b0;
      foreach (wake_due[r]) begin
        if (wake_due[r] <= cycle) begin
          mask[r] = 1'b1;
          werr |= wake_error_due[r];
        end
      end
      foreach (mask[r]) begin
        if (mask[r]) begin
          wake_due.delete(r);
          wake_error_due.delete(r);
        end
      end
      cache_wake_valid <= mask != '0;
      cache_wake.mask <= mask;
      cache_wake.error <= werr;

      // Tree table: a read sees the entry as it stands in the next cycle
      tree_pipe_valid <= {tree_pipe_valid[0], upd_cache_tree_read_valid};
      tree_pipe_tree <= {tree_pipe_tree[0], upd_cache_tree_read_tree};
      if (tree_pipe_valid[0]) begin
        cache_upd_tree_read <= '0;
        cache_upd_tree_read.tree <= table_q[tree_pipe_tree[0]];
      end
      if (upd_cache_tree_update_valid) begin
        automatic int t = upd_cache_tree_update.tree;
        if (upd_cache_tree_update.begin_change) begin
          table_q[t].version <= table_q[t].version + 1'b1;
          table_q[t].busy <= table_q[t].busy + 1'b1;
        end
        if (upd_cache_tree_update.end_change) begin
          if (table_q[t].busy == '0) begin
            $error("end_change of tree %0d without a change open", t);
            errors++;
          end
          table_q[t].busy <= table_q[t].busy - 1'b1;
        end
        if (upd_cache_tree_update.set_root) begin
          if (table_q[t].busy == '0) begin
            $error("root of tree %0d set outside a structure change", t);
            errors++;
          end
          if (upd_cache_tree_update.height > table_q[t].height) cov_root_split++;
          else if (upd_cache_tree_update.height == '0) cov_empty++;
          else if (upd_cache_tree_update.height < table_q[t].height) cov_collapse++;
          table_q[t].root <= upd_cache_tree_update.root;
          table_q[t].height <= upd_cache_tree_update.height;
        end
      end

      // Allocator. A refusal goes with the pool state of the decision's cycle.
      if (upd_mem_reserve_valid && !reserve_fits) begin
        if (mem_upd_pool_quiet) last_quiet_fail = cycle;
        else cov_quiet_wait++;
      end
      mem_upd_reserve_ok <= upd_mem_reserve_valid && reserve_fits;
      mem_upd_limbo_reserve_ok <= upd_mem_limbo_reserve_valid && limbo_reserve_fits;
      if (upd_mem_reserve_valid && reserve_fits) reserved += upd_mem_reserve_count;
      if (upd_mem_unreserve_valid) begin
        if (upd_mem_unreserve_count > reserved) begin
          $error("unreserve of %0d with %0d reserved", upd_mem_unreserve_count, reserved);
          errors++;
          reserved = 0;
        end else begin
          reserved -= upd_mem_unreserve_count;
        end
      end
      if (upd_mem_alloc_valid && mem_upd_alloc_ready) begin
        node_state[free_list[0]] = NodeUsed;
        void'(free_list.pop_front());
        reserved--;
      end
      if (upd_mem_limbo_reserve_valid && limbo_reserve_fits) begin
        limbo_reserved += upd_mem_limbo_reserve_count;
      end
      if (upd_mem_limbo_unreserve_valid) begin
        if (upd_mem_limbo_unreserve_count > limbo_reserved) begin
          $error("limbo unreserve of %0d with %0d reserved", upd_mem_limbo_unreserve_count,
                 limbo_reserved);
          errors++;
          limbo_reserved = 0;
        end else begin
          limbo_reserved -= upd_mem_limbo_unreserve_count;
        end
      end

      // Limbo drains once the mask of passes at the free has cleared
      for (int i = limbo_id.size() - 1; i >= 0; i--) begin
        limbo_mask[i] &= upd_mem_pass_active;
        if (limbo_mask[i] == '0) begin
          if (limbo_age[i] == 0) begin
            node_state[limbo_id[i]] = NodeFree;
            free_list.push_back(limbo_id[i]);
            limbo_id.delete(i);
            limbo_mask.delete(i);
            limbo_age.delete(i);
          end else begin
            limbo_age[i]--;
          end
        end
      end
      if (upd_mem_free_valid && mem_upd_free_ready) begin
        if (node_state[upd_mem_free_id] != NodeUsed || !store[upd_mem_free_id].header.flags.dead) begin
          $error("free of node %0d that is not a dead node in use", upd_mem_free_id);
          errors++;
        end
        node_state[upd_mem_free_id] = NodeLimbo;
        limbo_id.push_back(upd_mem_free_id);
        begin
          logic [NumContexts-1:0] readers;
          for (int c = 0; c < NumContexts; c++) begin
            readers[c] = upd_mem_pass_active[c] && (upd_mem_pass_tree[c] == upd_mem_free_tree);
          end
          limbo_mask.push_back(readers);
        end
        limbo_age.push_back($urandom_range(limbo_delay));
        limbo_reserved--;
      end

      // Ready signals of the next cycle
      cache_upd_req_ready <= $urandom_range(99) < ready_pct;
      cache_upd_count_add_ready <= ($urandom_range(99) < ready_pct) && !count_holding &&
          !count_applied;
      cache_upd_write_ready <= $urandom_range(99) < ready_pct;
      mem_upd_alloc_ready <= ($urandom_range(99) < ready_pct) && (reserved > 0) &&
          (free_list.size() > 0);
      mem_upd_free_ready <= ($urandom_range(99) < ready_pct) && (limbo_reserved > 0);
      disp_upd_result_ready <= $urandom_range(99) < 90;

      if (upd_fe_fatal.modify_read_error) fatal_seen++;
      if (upd_fe_tree_fault) fault_pulses++;

      // Anything the engine does for an op while a halt is watched
      if (halt_watch && (upd_cache_write_valid || upd_cache_tree_update_valid ||
          upd_cache_count_add_valid || upd_mem_alloc_valid || upd_mem_free_valid ||
          upd_disp_result_valid)) begin
        halt_activity++;
      end
    end
  end

  // Coverage of datapath steps and leaf edits
  always @(posedge clk) begin
    if (rst_n && dut.u_modify.dp_cmd_valid && dut.u_modify.dp_cmd_ready) begin
      cov_step[dut.u_modify.dp_cmd.op.step]++;
      if (dut.u_modify.dp_cmd.op.step == fx_update_pkg::StepSplit &&
          int'(dut.u_modify.level_q) + 1 > cov_split_level) begin
        cov_split_level = int'(dut.u_modify.level_q) + 1;
      end
    end

    // Leaf edits under either latch mode, leaves found unsafe under the shared
    // latch, and exclusive attempts that skip the descent
    if (rst_n && dut.edit_accepted) begin
      if (dut.tlatch_held_exclusive[dut.visit_slot_s1]) cov_edit_exclusive++;
      else cov_edit_shared++;
    end
  end

  // Dispatcher: issue in queue order, one op per key at a time
  always @(posedge clk) begin
    if (rst_n) begin
      if (disp_upd_start_valid && upd_disp_start_ready) begin
        disp_upd_start_valid <= 1'b0;
      end
      if (!(disp_upd_start_valid && !upd_disp_start_ready) && op_queue.size() != 0) begin
        op_t op;
        int ctx;
        op = op_queue[0];
        ctx = -1;
        for (int c = 0; c < NumContexts; c++) begin
          if (!ctx_busy[c] && ctx < 0) ctx = c;
        end
        if ($countones(ctx_busy) >= MaxInFlight) ctx = -1;
        if (ctx >= 0 && !key_busy.exists(key_name(op.tree, op.key))) begin
          automatic logic found = ref_map[op.tree].exists(op.key);
          void'(op_queue.pop_front());
          if (op.opcode == OpDelete && !found) begin
            // The dispatcher completes it after pass one
            ops_done++;
          end else begin
            fx_upd_start_t start;
            start = '0;
            start.op.ctx = CtxIdWidth'(ctx);
            start.op.opcode = op.opcode;
            start.op.tree_a = TreeIdWidth'(op.tree);
            start.op.key = op.key;
            start.op.value = op.value;
            start.found = found;
            start.old_value = found ? ref_map[op.tree][op.key] : '0;
            flight[ctx] = '{op.tree, op.key, op.opcode, op.value, found, start.old_value, cycle,
                            fault_node.num() != 0 && (descent_fails(op.tree, op.key) ||
                            (op.opcode == OpDelete && cascade_fails(op.tree, op.key)))};
            ctx_busy[ctx] = 1'b1;
            key_busy[key_name(op.tree, op.key)] = 1;
            disp_upd_start <= start;
            disp_upd_start_valid <= 1'b1;
          end
        end
      end
    end
  end

  // Results against the reference
  always @(posedge clk) begin
    if (rst_n && upd_disp_result_valid && disp_upd_result_ready) begin
      automatic int ctx = upd_disp_result.ctx;
      automatic flight_t f = flight[ctx];
      automatic int unsigned latency = cycle - f.issued;
      last_progress = cycle;
      if (!ctx_busy[ctx]) begin
        $error("result for idle context %0d", ctx);
        errors++;
      end else begin
        if (latency > max_latency) max_latency = latency;
        if (!f.fault) begin
          foreach (flight[c]) if (ctx_busy[c] && flight[c].fault) fault_overlap++;
        end
        if (f.fault) begin
          fault_results++;
          if (upd_disp_result.status != StatusMemError || upd_disp_result.key != '0 ||
              upd_disp_result.value != '0 || upd_disp_result.changed ||
              upd_disp_result.replaced) begin
            $error("%0d:%0h on a broken path: status %0d key %0h value %0h changed %0b replaced %0b, expected MEM_ERROR",
                   f.tree, f.key, upd_disp_result.status, upd_disp_result.key,
                   upd_disp_result.value, upd_disp_result.changed, upd_disp_result.replaced);
            errors++;
          end
        end else if (f.opcode == OpInsert && upd_disp_result.status == StatusNoSpace) begin
          no_space_count++;
          if (f.found || upd_disp_result.key != '0 || upd_disp_result.value != '0 ||
              upd_disp_result.changed || upd_disp_result.replaced) begin
            $error("bad NO_SPACE result for key %0h", f.key);
            errors++;
          end
          if (last_quiet_fail < f.issued) begin
            $error("NO_SPACE for key %0h without a failed reservation in a quiet pool", f.key);
            errors++;
          end
        end else if (f.opcode == OpInsert) begin
          if (upd_disp_result.status != StatusOk || upd_disp_result.key != f.key ||
              upd_disp_result.replaced != f.found || !upd_disp_result.changed ||
              upd_disp_result.value != (f.found ? f.old_value : 64'd0)) begin
            $error("INSERT %0d:%0h result status %0d replaced %0b value %0h, expected found %0b old %0h",
                   f.tree, f.key, upd_disp_result.status, upd_disp_result.replaced,
                   upd_disp_result.value, f.found, f.old_value);
            errors++;
          end
          ref_map[f.tree][f.key] = f.value;
        end else begin
          if (upd_disp_result.status != StatusOk || upd_disp_result.key != f.key ||
              upd_disp_result.replaced || !upd_disp_result.changed ||
              upd_disp_result.value != f.old_value) begin
            $error("DELETE %0d:%0h result status %0d value %0h, expected %0h", f.tree, f.key,
                   upd_disp_result.status, upd_disp_result.value, f.old_value);
            errors++;
          end
          ref_map[f.tree].delete(f.key);
        end
      end
      ctx_busy[ctx] = 1'b0;
      key_busy.delete(key_name(f.tree, f.key));
      ops_done++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && ctx_busy != '0 && cycle - last_progress > Watchdog) begin
      $fatal(1, "no result for %0d cycles with contexts %h in flight", Watchdog, ctx_busy);
    end
  end

  for (genvar s = 0; s < NumUpdateSlots; s++) begin : g_cov
    always @(posedge clk) begin
      if (rst_n && dut.tlatch_grant[s] && dut.tlatch_exclusive[s] &&
          dut.g_slot[s].u_slot.path_valid_q) begin
        cov_to_structural++;
      end
      if (rst_n && dut.g_slot[s].u_slot.state_q == fx_update_pkg::SlotTreeWait &&
          dut.g_slot[s].u_slot.exclusive_q && dut.g_slot[s].u_slot.ports_slot_tree_data &&
          dut.g_slot[s].u_slot.path_reuse) begin
        if (dut.g_slot[s].u_slot.path_moved_q == '0) cov_path_reuse++;
        else if (dut.g_slot[s].u_slot.resume_level == '0) cov_resume_leaf++;
        else cov_resume_above++;
      end
      if (rst_n && dut.g_slot[s].u_slot.rest_skip) cov_rest_skip++;
    end
  end

  // Node checks of a latched descent, from the node format rules: 1 when the
  // path of the key meets a node of another tree, of the wrong level, dead, or
  // whose fences do not hold the key
  function automatic bit descent_fails(int tree, logic [63:0] key);
    int unsigned id;
    if (table_q[tree].height == 0) return 1'b0;
    id = table_q[tree].root;
    for (int level = int'(table_q[tree].height) - 1; level >= 0; level--) begin
      fx_node_t n;
      int pick;
      n = store[id];
      if (n.header.tree != TreeIdWidth'(tree) || int'(n.header.level) != level ||
          n.header.flags.dead || (!n.header.flags.low_inf && key < n.header.low_fence) ||
          (!n.header.flags.high_inf && key >= n.header.high_fence)) begin
        return 1'b1;
      end
      pick = 0;
      for (int i = 1; i < int'(n.header.fill); i++) if (n.entries[i].key <= key) pick = i;
      id = n.entries[pick].value[NodeIdWidth-1:0];
    end
    return 1'b0;
  endfunction

  // Sibling checks of a delete's merge cascade, from the node format rules and the engine's
  // choice of sibling (the left neighbour, or the right one for entry 0): 1 when a sibling
  // that the cascade reaches fails them. A sibling above 15 entries lends one and ends the
  // cascade, and so does a parent that is the root or keeps 15 after the merge.
  function automatic bit cascade_fails(int tree, logic [63:0] key);
    int unsigned path_id[8];
    int          path_index[8];
    int unsigned id;
    int          top;
    if (table_q[tree].height < 2) return 1'b0;
    top = int'(table_q[tree].height) - 1;
    id = table_q[tree].root;
    for (int level = top; level >= 0; level--) begin
      fx_node_t n;
      int pick;
      n = store[id];
      pick = 0;
      for (int i = 1; i < int'(n.header.fill); i++) if (n.entries[i].key <= key) pick = i;
      path_id[level] = id;
      path_index[level] = pick;
      id = n.entries[pick].value[NodeIdWidth-1:0];
    end
    if (int'(store[path_id[0]].header.fill) > int'(MinFill)) return 1'b0;
    for (int level = 0; level < top; level++) begin
      fx_node_t parent;
      fx_node_t sibling;
      int index;
      bit left;
      logic [63:0] fence;
      parent = store[path_id[level+1]];
      index = path_index[level+1];
      left = (index != 0);
      id = parent.entries[left ? index - 1 : index + 1].value[NodeIdWidth-1:0];
      fence = parent.entries[left ? index : index + 1].key;
      if (!store.exists(id)) return 1'b1;
      sibling = store[id];
      if (sibling.header.tree != TreeIdWidth'(tree) || int'(sibling.header.level) != level ||
          sibling.header.flags.dead || sibling.header.fill == 0 ||
          sibling.header.fill > NodeEntries ||
          (left && (sibling.header.flags.high_inf || sibling.header.high_fence != fence)) ||
          (!left && (sibling.header.flags.low_inf || sibling.header.low_fence != fence))) begin
        return 1'b1;
      end
      if (sibling.header.fill > MinFill || level + 1 == top ||
          parent.header.fill != MinFill) begin
        return 1'b0;
      end
    end
    return 1'b0;
  endfunction

  // Tree walk
  int unsigned reach_count [int unsigned];

  function automatic int unsigned walk(int tree, int unsigned id, int level, bit is_root,
                                       logic [63:0] low, bit low_inf, logic [63:0] high,
                                       bit high_inf, ref logic [63:0] keys[$],
                                       ref logic [63:0] values[$], ref int unsigned levels[8][$]);
    fx_node_t n;
    int unsigned total;
    if (!store.exists(id)) begin
      $error("tree %0d reaches node %0d with no image", tree, id);
      errors++;
      return 0;
    end
    n = store[id];
    levels[level].push_back(id);
    if (reach_count.exists(id)) reach_count[id]++;
    else reach_count[id] = 1;
    if (node_state[id] != NodeUsed) begin
      $error("tree %0d reaches node %0d in state %s", tree, id, node_state[id].name());
      errors++;
    end
    if (n.header.tree != TreeIdWidth'(tree) || int'(n.header.level) != level ||
        n.header.flags.dead || n.header.flags.low_inf != low_inf ||
        n.header.flags.high_inf != high_inf || (!low_inf && n.header.low_fence != low) ||
        (!high_inf && n.header.high_fence != high)) begin
      $error("tree %0d node %0d header: tree %0d level %0d/%0d dead %0b fences %0h/%0b %0h/%0b expected %0h/%0b %0h/%0b",
             tree, id, n.header.tree, n.header.level, level, n.header.flags.dead,
             n.header.low_fence, n.header.flags.low_inf, n.header.high_fence,
             n.header.flags.high_inf, low, low_inf, high, high_inf);
      errors++;
      return 0;
    end
    if (n.header.fill > NodeEntries || (!is_root && n.header.fill < MinFill) || n.header.fill == 0 ||
        (is_root && level > 0 && n.header.fill < 2)) begin
      $error("tree %0d node %0d level %0d fill %0d", tree, id, level, n.header.fill);
      errors++;
    end
    for (int i = 0; i < n.header.fill; i++) begin
      if ((i > 0 && n.entries[i].key <= n.entries[i-1].key) ||
          (!low_inf && n.entries[i].key < low) || (!high_inf && n.entries[i].key >= high)) begin
        $error("tree %0d node %0d entry %0d key %0h out of order or fences", tree, id, i,
               n.entries[i].key);
        errors++;
      end
    end
    total = 0;
    if (level == 0) begin
      for (int i = 0; i < n.header.fill; i++) begin
        keys.push_back(n.entries[i].key);
        values.push_back(n.entries[i].value);
      end
      total = n.header.fill;
    end else begin
      for (int i = 0; i < n.header.fill; i++) begin
        automatic logic [63:0] child_low = (i == 0) ? low : n.entries[i].key;
        automatic bit child_low_inf = (i == 0) ? low_inf : 1'b0;
        automatic bit last = (i + 1 == n.header.fill);
        automatic logic [63:0] child_high = last ? high : n.entries[i+1].key;
        automatic bit child_high_inf = last ? high_inf : 1'b0;
        automatic int unsigned sub;
        if (i == 0 && !low_inf && n.entries[0].key != low) begin
          $error("tree %0d node %0d entry 0 key %0h differs from low fence", tree, id,
                 n.entries[0].key);
          errors++;
        end
        sub = walk(tree, n.entries[i].value[31:0], level - 1, 1'b0, child_low, child_low_inf,
                   child_high, child_high_inf, keys, values, levels);
        if (sub != n.entries[i].value[63:32]) begin
          $error("tree %0d node %0d entry %0d child count %0d, subtree holds %0d", tree, id, i,
                 n.entries[i].value[63:32], sub);
          errors++;
        end
        total += sub;
      end
    end
    if (n.header.count != total) begin
      $error("tree %0d node %0d count %0d, subtree holds %0d", tree, id, n.header.count, total);
      errors++;
    end
    return total;
  endfunction

  task automatic check_trees();
    reach_count.delete();
    for (int t = 0; t < NumTrees; t++) begin
      logic [63:0] keys[$];
      logic [63:0] values[$];
      int unsigned levels[8][$];
      int index;
      logic [63:0] k;
      if (table_q[t].busy != 0) begin
        $error("tree %0d busy count %0d at idle", t, table_q[t].busy);
        errors++;
      end
      if (table_q[t].height == 0) begin
        if (table_q[t].root != NodeNone || ref_map[t].num() != 0) begin
          $error("tree %0d empty with root %0h and %0d reference keys", t, table_q[t].root,
                 ref_map[t].num());
          errors++;
        end
        continue;
      end
      void'(walk(t, table_q[t].root, table_q[t].height - 1, 1'b1, '0, 1'b1, '0, 1'b1, keys,
                 values, levels));
      for (int l = 0; l < 8; l++) begin
        for (int i = 0; i < levels[l].size(); i++) begin
          automatic int unsigned expected = (i + 1 < levels[l].size()) ? levels[l][i+1] : NodeNone;
          if (store[levels[l][i]].header.right != expected) begin
            $error("tree %0d node %0d right link %0h, expected %0h", t, levels[l][i],
                   store[levels[l][i]].header.right, expected);
            errors++;
          end
        end
      end
      if (keys.size() != ref_map[t].num()) begin
        $error("tree %0d holds %0d keys, reference %0d", t, keys.size(), ref_map[t].num());
        errors++;
      end
      index = 0;
      if (ref_map[t].first(k)) begin
        do begin
          if (index < keys.size() && (keys[index] != k || values[index] != ref_map[t][k])) begin
            $error("tree %0d entry %0d is %0h=%0h, reference %0h=%0h", t, index, keys[index],
                   values[index], k, ref_map[t][k]);
            errors++;
            break;
          end
          index++;
        end while (ref_map[t].next(k));
      end
    end
    foreach (node_state[id]) begin
      if (node_state[id] == NodeUsed && !reach_count.exists(id)) begin
        $error("node %0d allocated but not reachable", id);
        errors++;
      end
      if (reach_count.exists(id) && reach_count[id] != 1) begin
        $error("node %0d reached %0d times", id, reach_count[id]);
        errors++;
      end
    end
    if (reserved != 0 || limbo_reserved != 0 || limbo_id.size() != 0) begin
      $error("pool not settled: %0d reserved, %0d limbo reserved, %0d in limbo", reserved,
             limbo_reserved, limbo_id.size());
      errors++;
    end
  endtask

  // Test steps
  task automatic drain();
    int unsigned start;
    start = cycle;
    while (op_queue.size() != 0 || ctx_busy != '0 || disp_upd_start_valid) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  task automatic push(int tree, logic [63:0] key, logic [7:0] opcode, logic [63:0] value = '0);
    op_t op;
    op.tree = tree;
    op.key = key;
    op.opcode = opcode;
    op.value = value;
    op_queue.push_back(op);
  endtask

  // Bytes of a fence whose infinity flag is set, which no reader may use
  function automatic logic [63:0] flagged_fence();
    case ($urandom_range(4))
      0: return '0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7fff_ffff_ffff_ffff;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // Software may hand in anything under an infinity flag, and any key below
  // entry 1 in entry 0 of a leftmost internal node, so we scribble over them
  // after every check
  task automatic scribble_flagged();
    foreach (store[id]) begin
      if (store[id].header.flags.low_inf) begin
        store[id].header.low_fence = flagged_fence();
        if (store[id].header.level != 0 && store[id].header.fill > 1 &&
            store[id].entries[1].key != 0) begin
          store[id].entries[0].key = flagged_fence() % store[id].entries[1].key;
        end
      end
      if (store[id].header.flags.high_inf) store[id].header.high_fence = flagged_fence();
    end
  endtask

  task automatic batch_check(string name);
    drain();
    check_trees();
    scribble_flagged();
    $display("[%0d] %s: %0d ops done, %0d errors, max latency %0d", cycle, name, ops_done, errors,
             max_latency);
  endtask

  function automatic int height_of(int tree);
    return table_q[tree].height;
  endfunction

  task automatic test_root_split();
    for (int i = 1; i <= 31; i++) push(0, 64'(i * 10), OpInsert, 64'(i));
    batch_check("root split");
    if (height_of(0) != 2) begin
      $error("tree 0 height %0d after 31 inserts", height_of(0));
      errors++;
    end
  endtask

  task automatic test_cascade(int unsigned count);
    max_latency = 0;
    for (int unsigned i = 0; i < count; i++) begin
      push(1, 64'(i * 4 + 1000), OpInsert, 64'(i));
      if (i % 1000 == 999) batch_check($sformatf("cascade %0d", i + 1));
    end
    batch_check("cascade");
    $display("tree 1 height %0d after %0d ascending inserts", height_of(1), count);
  endtask

  task automatic test_delete_all(int tree);
    logic [63:0] keys[$];
    logic [63:0] k;
    if (ref_map[tree].first(k)) begin
      do keys.push_back(k); while (ref_map[tree].next(k));
    end
    keys.shuffle();
    foreach (keys[i]) begin
      push(tree, keys[i], OpDelete);
      if (i % 200 == 199) batch_check("delete batch");
    end
    batch_check($sformatf("delete all of tree %0d", tree));
    if (height_of(tree) != 0) begin
      $error("tree %0d height %0d after deleting every key", tree, height_of(tree));
      errors++;
    end
  endtask

  task automatic test_overwrite(int tree);
    logic [63:0] keys[$];
    logic [63:0] k;
    if (ref_map[tree].first(k)) begin
      do keys.push_back(k); while (ref_map[tree].next(k));
    end
    keys.shuffle();
    for (int i = 0; i < keys.size() && i < 200; i++) push(tree, keys[i], OpInsert, $urandom());
    batch_check("overwrite");
  endtask

  // Two leaves of 15 and 16 keys. The smallest key of the right leaf is
  // overwritten while one delete in each leaf leads to a borrow and then a
  // merge with root collapse, or to a leaf edit and then the merge.
  task automatic build_two_leaves(int tree, int unsigned base);
    for (int i = 1; i <= 31; i++) push(tree, 64'(base + i * 10), OpInsert, 64'(i));
    drain();
    push(tree, 64'(base + 10), OpDelete);
    push(tree, 64'(base + 315), OpInsert, 64'h20);
    drain();
  endtask

  task automatic overwrite_race_trial(int tree);
    int unsigned base;
    logic [63:0] k1, k2, k3;
    base = 1000 * tree;
    build_two_leaves(tree, base);
    k1 = 64'(base + 10 * $urandom_range(16, 2));
    k2 = 64'(base + 170);
    k3 = 64'(base + 10 * $urandom_range(31, 18));
    push(tree, k1, OpDelete);
    push(tree, k3, OpDelete);
    repeat ($urandom_range(30)) @(posedge clk);
    push(tree, k2, OpInsert, 64'h1);
    batch_check($sformatf("overwrite race on tree %0d", tree));
    if (height_of(tree) != 1 || !ref_map[tree].exists(k2) || ref_map[tree][k2] != 64'h1) begin
      $error("tree %0d: height %0d after the merge race", tree, height_of(tree));
      errors++;
    end
  endtask

  task automatic test_overwrite_race(int unsigned trials);
    int unsigned collapses;
    collapses = cov_collapse;
    for (int unsigned i = 0; i < trials; i++) overwrite_race_trial(20 + i);
    if (cov_collapse < collapses + trials) begin
      $error("%0d root collapses in %0d merge races", cov_collapse - collapses, trials);
      errors++;
    end
  endtask

  // A merge frees two nodes, a root split of another tree takes nodes from
  // the pool, and the race runs on a tree built after both
  task automatic test_race_after_reuse();
    build_two_leaves(40, 40000);
    push(40, 64'(40000 + 20), OpDelete);
    push(40, 64'(40000 + 200), OpDelete);
    batch_check("merge before reuse");
    for (int i = 1; i <= 31; i++) push(41, 64'(41000 + i * 10), OpInsert, 64'(i));
    batch_check("root split after the merge");
    overwrite_race_trial(42);
  endtask

  task automatic test_random(int unsigned count, int unsigned key_range, int insert_pct);
    max_latency = 0;
    for (int unsigned i = 0; i < count; i++) begin
      automatic int tree = 2 + $urandom_range(3);
      automatic logic [63:0] key = 64'($urandom_range(key_range));
      if ($urandom_range(99) < insert_pct) push(tree, key, OpInsert, {$urandom(), $urandom()});
      else push(tree, key, OpDelete);
      if (i % 400 == 399) batch_check($sformatf("random %0d", i + 1));
    end
    batch_check("random");
  endtask

  // NO_SPACE for an insert that needs a split, while an insert into a non-full leaf succeeds
  task automatic test_no_space();
    int unsigned prior;
    logic [63:0] full_key;
    logic [63:0] fit_key;
    int unsigned i;
    pool_steal(6);
    prior = no_space_count;
    i = 0;
    while (no_space_count == prior && i < 2000) begin
      push(6, 64'(i * 10 + 10), OpInsert, 64'(i));
      drain();
      i++;
    end
    check_trees();
    if (no_space_count == prior) begin
      $error("no NO_SPACE after %0d inserts into a small pool", i);
      errors++;
    end
    full_key = 64'(i * 10 + 10);
    fit_key = 64'(15);
    prior = no_space_count;
    push(6, full_key, OpInsert, 64'hf);
    push(6, fit_key, OpInsert, 64'h1);
    batch_check("no space");
    if (no_space_count != prior + 1 || !ref_map[6].exists(fit_key) || ref_map[6].exists(full_key)) begin
      $error("expected NO_SPACE for %0h and success for %0h", full_key, fit_key);
      errors++;
    end
    // Deletes and inserts of two trees on a short pool, with a slow limbo, exercise the wait
    // for a quiet pool
    limbo_delay = 60;
    for (int unsigned j = 0; j < 800; j++) begin
      automatic logic [63:0] key = 64'($urandom_range(i * 10 + 40));
      automatic int tree = $urandom_range(1) ? 6 : 8;
      if ($urandom_range(99) < 60) push(tree, key, OpInsert, 64'(j));
      else push(tree, key, OpDelete);
    end
    batch_check("short pool");

    // An insert that finds the pool short while freed nodes wait in limbo must wait, not fail
    limbo_delay = 3000;
    begin
      logic [63:0] k;
      int unsigned n;
      n = 0;
      if (ref_map[6].first(k)) begin
        do begin
          push(6, k, OpDelete);
          n++;
        end while (ref_map[6].next(k) && n < 60);
      end
    end
    while (op_queue.size() != 0 || ctx_busy != '0 || disp_upd_start_valid) @(posedge clk);
    // Keep deleting until a merge or an emptied root has put a node in limbo
    while (limbo_id.size() == 0 && ref_map[6].size() != 0) begin
      logic [63:0] k;
      int unsigned n;
      n = 0;
      void'(ref_map[6].first(k));
      do begin
        push(6, k, OpDelete);
        n++;
      end while (ref_map[6].next(k) && n < 30);
      while (op_queue.size() != 0 || ctx_busy != '0 || disp_upd_start_valid) @(posedge clk);
    end
    pool_steal(0);
    prior = cov_quiet_wait;
    if (limbo_id.size() == 0) begin
      $error("no node in limbo after merging deletes");
      errors++;
    end
    push(9, 64'h1, OpInsert, 64'hf);
    batch_check("insert waits for limbo");
    if (!ref_map[9].exists(64'h1)) begin
      $error("insert into an empty tree failed while nodes waited in limbo");
      errors++;
    end
    if (cov_quiet_wait == prior) begin
      $error("insert on a short pool with nodes in limbo did not wait");
      errors++;
    end
    limbo_delay = 8;
    pool_return();
  endtask

  // Two trees that break the hand-in rules: on tree 50 the right leaf has the
  // wrong level, on tree 51 the root's two children are swapped. Ops whose path
  // meets a broken node must give up after RestartLimit failed checks with
  // MEM_ERROR and one tree fault pulse each, while ops on healthy trees go on.
  task automatic test_tree_fault();
    fx_node_t    broken     [int unsigned];
    fx_node_t    saved      [int unsigned];
    fx_node_t    root;
    int unsigned leaf;
    int unsigned expected;
    int unsigned healthy_inserts;
    logic [63:0] child;
    logic [63:0] key;

    for (int i = 1; i <= 31; i++) begin
      push(50, 64'(50000 + i * 10), OpInsert, 64'(i));
      push(51, 64'(51000 + i * 10), OpInsert, 64'(i));
    end
    batch_check("trees to break");
    if (height_of(50) != 2 || height_of(51) != 2) begin
      $error("trees 50 and 51 of height %0d and %0d, expected 2", height_of(50), height_of(51));
      errors++;
    end

    // Break both trees
    root = store[table_q[50].root];
    leaf = root.entries[1].value[NodeIdWidth-1:0];
    saved[leaf] = store[leaf];
    store[leaf].header.level = 1;
    fault_node[leaf] = 1;
    root = store[table_q[51].root];
    saved[table_q[51].root] = root;
    child = root.entries[0].value;
    root.entries[0].value = root.entries[1].value;
    root.entries[1].value = child;
    store[table_q[51].root] = root;
    fault_node[root.entries[0].value[NodeIdWidth-1:0]] = 1;
    fault_node[root.entries[1].value[NodeIdWidth-1:0]] = 1;
    foreach (saved[id]) broken[id] = store[id];
    foreach (fault_node[id]) broken[id] = store[id];

    // Overwrites, inserts and deletes on both trees among random ops on healthy trees.
    // Tree 50 takes no delete and at most four new keys on its healthy leaf, so that
    // leaf never needs its broken sibling.
    fault_hits = 0;
    fault_pulses = 0;
    fault_results = 0;
    fault_overlap = 0;
    expected = 0;
    healthy_inserts = 0;
    for (int i = 1; i <= 31; i += 3) begin
      key = 64'(50000 + i * 10);
      if (descent_fails(50, key)) begin
        push(50, key, OpDelete);
        expected += 2;
      end
      push(50, key, OpInsert, 64'(i + 100));
      key = key + 64'd5;
      if (descent_fails(50, key)) begin
        push(50, key, OpInsert, 64'(i + 200));
        expected++;
      end else if (healthy_inserts < 4) begin
        push(50, key, OpInsert, 64'(i + 200));
        healthy_inserts++;
      end
      key = 64'(51000 + i * 10) + ((i % 2 == 1) ? 64'd0 : 64'd5);
      if (i % 2 == 1) push(51, key, OpDelete);
      else push(51, key, OpInsert, 64'(i));
      expected += descent_fails(51, key) ? 1 : 0;
      for (int j = 0; j < 40; j++) begin
        automatic int tree = 2 + $urandom_range(3);
        key = 64'($urandom_range(1500));
        if ($urandom_range(99) < 50) push(tree, key, OpInsert, {$urandom(), $urandom()});
        else push(tree, key, OpDelete);
      end
    end
    drain();

    foreach (broken[id]) begin
      if (store[id] !== broken[id]) begin
        $error("node %0d of a broken tree was changed", id);
        errors++;
      end
    end
    if (fault_results == 0 || fault_results != expected) begin
      $error("%0d ops gave up, expected %0d", fault_results, expected);
      errors++;
    end
    if (fault_pulses != fault_results) begin
      $error("%0d tree fault pulses for %0d ops that gave up", fault_pulses, fault_results);
      errors++;
    end
    if (fault_hits != fault_results * RestartLimit) begin
      $error("%0d reads of broken nodes, expected %0d for %0d ops", fault_hits,
             fault_results * RestartLimit, fault_results);
      errors++;
    end
    if (fault_overlap == 0) begin
      $error("no op on a healthy tree finished while an op on a broken tree was in flight");
      errors++;
    end
    if (dut.held != '0) begin
      $error("latches held after the broken trees: %h", dut.held);
      errors++;
    end

    // The trees are mended for the walk, which also checks that every reservation came back
    foreach (saved[id]) store[id] = saved[id];
    fault_node.delete();
    check_trees();
    $display("[%0d] broken trees: %0d ops gave up, %0d pulses, %0d broken reads, %0d healthy results meanwhile, %0d errors",
             cycle, fault_results, fault_pulses, fault_hits, fault_overlap, errors);
  endtask

  // A tree handed in at the minimum fill, written straight into the store: every node but
  // the root holds 15 entries, the root holds root_fill, and leaf wide_leaf (counted from
  // the left) holds 16. Keys are base, base + 10, and so on. The ids of each level are
  // returned left to right.
  int unsigned hand_in_id = 20000;

  task automatic hand_in_tree(int tree, int height, int root_fill, logic [63:0] base,
                              int wide_leaf, ref int unsigned ids[8][$]);
    logic [63:0] low[8][$];
    logic [63:0] counts[8][$];
    logic [63:0] key;
    int leaves;
    key = base;
    leaves = root_fill;
    for (int l = 1; l < height - 1; l++) leaves *= int'(MinFill);
    if (height == 1) leaves = 1;
    for (int l = 0; l < 8; l++) ids[l].delete();

    for (int j = 0; j < leaves; j++) begin
      fx_node_t n;
      int fill;
      fill = (j == wide_leaf) ? int'(MinFill) + 1 : int'(MinFill);
      n = '0;
      n.header.tree = TreeIdWidth'(tree);
      n.header.level = '0;
      n.header.fill = FillWidth'(fill);
      n.header.count = CountWidth'(fill);
      for (int i = 0; i < fill; i++) begin
        n.entries[i].key = key;
        n.entries[i].value = key ^ 64'h5a5a;
        ref_map[tree][key] = key ^ 64'h5a5a;
        key += 10;
      end
      low[0].push_back(n.entries[0].key);
      counts[0].push_back(fill);
      ids[0].push_back(hand_in_id);
      store[hand_in_id] = n;
      node_state[hand_in_id] = NodeUsed;
      hand_in_id++;
    end

    for (int l = 1; l < height; l++) begin
      int width;
      width = (l == height - 1) ? ids[l-1].size() : int'(MinFill);
      for (int first = 0; first < ids[l-1].size(); first += width) begin
        fx_node_t n;
        logic [63:0] total;
        n = '0;
        n.header.tree = TreeIdWidth'(tree);
        n.header.level = LevelWidth'(l);
        n.header.fill = FillWidth'(width);
        total = 0;
        for (int i = 0; i < width; i++) begin
          n.entries[i].key = low[l-1][first+i];
          n.entries[i].value = {counts[l-1][first+i][31:0], 32'(ids[l-1][first+i])};
          total += counts[l-1][first+i];
        end
        n.header.count = CountWidth'(total);
        low[l].push_back(low[l-1][first]);
        counts[l].push_back(total);
        ids[l].push_back(hand_in_id);
        store[hand_in_id] = n;
        node_state[hand_in_id] = NodeUsed;
        hand_in_id++;
      end
    end

    // Fences and right links along each level
    for (int l = 0; l < height; l++) begin
      for (int i = 0; i < ids[l].size(); i++) begin
        automatic int unsigned id = ids[l][i];
        store[id].header.flags.low_inf = (i == 0);
        store[id].header.low_fence = (i == 0) ? 64'd0 : low[l][i];
        store[id].header.flags.high_inf = (i + 1 == ids[l].size());
        store[id].header.high_fence = (i + 1 == ids[l].size()) ? 64'd0 : low[l][i+1];
        store[id].header.right = (i + 1 == ids[l].size()) ? NodeNone : ids[l][i+1];
      end
    end
    table_q[tree] = '{root: ids[height-1][0], height: HeightWidth'(height), default: '0};
  endtask

  // Merge cascades whose sibling fails its checks at a level above the leaves. Each delete
  // must give up after RestartLimit failed checks with MEM_ERROR and one tree fault pulse,
  // and leave every node and the tree table entry of its tree as they were, while ops on
  // healthy trees go on. A sibling that the cascade does not reach must not matter, and a
  // healthy cascade through every level must collapse the root.
  task automatic test_sibling_fault();
    int unsigned ids52[8][$];
    int unsigned ids53[8][$];
    int unsigned ids54[8][$];
    int unsigned ids55[8][$];
    fx_node_t    image_before [int unsigned];
    fx_tree_entry_t table_before[NumTrees];
    logic [63:0] key52;
    logic [63:0] key53;
    logic [63:0] key54;
    logic [63:0] key55;
    int unsigned expected;

    // Height 3, three level-1 nodes: both neighbours of the middle one have another tree id,
    // and the delete lands in its third leaf, whose left neighbour holds 15 keys
    hand_in_tree(52, 3, 3, 64'd520000, -1, ids52);
    key52 = store[ids52[0][17]].entries[4].key;
    // Height 4, two level-2 nodes: the left one has another tree id, and the delete lands in
    // the third leaf of the third level-1 node of the right one
    hand_in_tree(53, 4, 2, 64'd5300000, -1, ids53);
    key53 = store[ids53[0][15*15+2*15+2]].entries[7].key;
    // The same shape, healthy: the delete merges at every level and collapses the root
    hand_in_tree(54, 4, 2, 64'd5400000, -1, ids54);
    key54 = store[ids54[0][15*15+2*15+2]].entries[7].key;
    // Height 3 with broken level-1 neighbours again, but the deleted key's left leaf holds 16,
    // so the leaf borrows and the cascade never reaches level 1
    hand_in_tree(55, 3, 3, 64'd550000, 16, ids55);
    key55 = store[ids55[0][17]].entries[4].key;

    store[ids52[1][0]].header.tree = TreeIdWidth'(7);
    store[ids52[1][2]].header.tree = TreeIdWidth'(7);
    store[ids53[2][0]].header.tree = TreeIdWidth'(7);
    store[ids55[1][0]].header.tree = TreeIdWidth'(7);
    store[ids55[1][2]].header.tree = TreeIdWidth'(7);
    fault_node[ids52[1][0]] = 1;
    fault_node[ids52[1][2]] = 1;
    fault_node[ids53[2][0]] = 1;
    foreach (store[id]) if (id >= 20000) image_before[id] = store[id];
    table_before = table_q;

    if (!cascade_fails(52, key52) || !cascade_fails(53, key53) || cascade_fails(54, key54) ||
        cascade_fails(55, key55)) begin
      $error("hand-in trees do not have the intended shape");
      errors++;
    end
    expected = 2;

    fault_hits = 0;
    fault_pulses = 0;
    fault_results = 0;
    fault_overlap = 0;
    push(52, key52, OpDelete);
    push(53, key53, OpDelete);
    for (int j = 0; j < 300; j++) begin
      automatic int tree = 2 + $urandom_range(3);
      automatic logic [63:0] key = 64'($urandom_range(1500));
      if ($urandom_range(99) < 50) push(tree, key, OpInsert, {$urandom(), $urandom()});
      else push(tree, key, OpDelete);
    end
    drain();

    foreach (image_before[id]) begin
      if ((store[id].header.tree == TreeIdWidth'(52) || store[id].header.tree == TreeIdWidth'(53) ||
           fault_node.exists(id)) && store[id] !== image_before[id]) begin
        $error("node %0d of a tree whose cascade met a broken sibling was changed", id);
        errors++;
      end
    end
    if (table_q[52] != table_before[52] || table_q[53] != table_before[53]) begin
      $error("tree table entry of a tree whose cascade met a broken sibling was changed");
      errors++;
    end
    if (fault_results != expected || fault_pulses != expected) begin
      $error("%0d ops gave up with %0d tree fault pulses, expected %0d", fault_results,
             fault_pulses, expected);
      errors++;
    end
    if (fault_hits != expected * RestartLimit) begin
      $error("%0d reads of broken siblings, expected %0d", fault_hits, expected * RestartLimit);
      errors++;
    end
    if (fault_overlap == 0) begin
      $error("no op on a healthy tree finished while a cascade on a broken tree was in flight");
      errors++;
    end
    if (dut.held != '0) begin
      $error("latches held after the broken cascades: %h", dut.held);
      errors++;
    end
    if (fatal_seen != 0) begin
      $error("%0d fatal pulses from broken siblings", fatal_seen);
      errors++;
    end

    // The healthy cascade and the borrow beside broken level-1 nodes complete
    fault_hits = 0;
    push(54, key54, OpDelete);
    push(55, key55, OpDelete);
    drain();
    if (fault_results != expected || fault_hits != 0) begin
      $error("healthy deletes gave up (%0d in all) or read a broken node (%0d reads)",
             fault_results, fault_hits);
      errors++;
    end
    if (height_of(54) != 3) begin
      $error("tree 54 height %0d after a cascade through every level, expected 3",
             height_of(54));
      errors++;
    end
    foreach (ids55[1][i]) begin
      if (i != 1 && store[ids55[1][i]] != image_before[ids55[1][i]]) begin
        $error("level-1 node %0d of tree 55 changed by a borrow between leaves", ids55[1][i]);
        errors++;
      end
    end

    // The trees are mended for the walk
    store[ids52[1][0]].header.tree = TreeIdWidth'(52);
    store[ids52[1][2]].header.tree = TreeIdWidth'(52);
    store[ids53[2][0]].header.tree = TreeIdWidth'(53);
    store[ids55[1][0]].header.tree = TreeIdWidth'(55);
    store[ids55[1][2]].header.tree = TreeIdWidth'(55);
    fault_node.delete();
    check_trees();
    $display("[%0d] broken siblings: %0d ops gave up, %0d pulses, %0d fatal, %0d healthy results meanwhile, %0d errors",
             cycle, fault_results, fault_pulses, fatal_seen, fault_overlap, errors);
  endtask

  // A read error stops the op where it stands. The fatal cause must pulse once, and the halted
  // op, the only one in flight, must not write a node, change the tree table, apply a
  // count-add, allocate, free or report afterwards.
  task automatic expect_halt(string name, int unsigned pulses);
    int unsigned start;
    start = cycle;
    while (fatal_seen < pulses && cycle - start < 2000) @(posedge clk);
    repeat (4) @(posedge clk);
    if (fatal_seen != pulses) begin
      $error("%s gave %0d fatal pulses in all, expected %0d", name, fatal_seen, pulses);
      errors++;
    end
    halt_activity = 0;
    halt_watch = 1'b1;
    repeat (2000) @(posedge clk);
    halt_watch = 1'b0;
    if (halt_activity != 0) begin
      $error("%s: the engine was active in %0d cycles after the halt", name, halt_activity);
      errors++;
    end
    $display("[%0d] %s: %0d fatal pulses, %0d active cycles after the halt", cycle, name,
             fatal_seen, halt_activity);
  endtask

  // A root leaf of 30 keys, so that one more insert needs the structural engine
  task automatic build_full_root(int tree);
    for (int i = 1; i <= NodeEntries; i++) push(tree, 64'(i * 16), OpInsert, 64'(i));
    batch_check("full root leaf");
    if (height_of(tree) != 1) begin
      $error("tree %0d height %0d after %0d inserts", tree, height_of(tree), NodeEntries);
      errors++;
    end
  endtask

  task automatic test_read_error();
    inject_error = 1'b1;
    push(0, 64'h55, OpInsert, 64'h1);
    expect_halt("read error in pass two", 1);
  endtask

  task automatic test_modify_read_error(int tree);
    int unsigned start;
    inject_mod_error = 1'b1;
    push(tree, 64'h1000, OpInsert, 64'h2);
    start = cycle;
    while (!mod_error_injected && cycle - start < 4000) @(posedge clk);
    if (!mod_error_injected) begin
      $error("no read of the structural engine for the insert into the full root of tree %0d",
             tree);
      errors++;
    end
    expect_halt("read error in a modification", 2);
  endtask

  // A split whose parent has room, with a wake with error for the node read
  // that the structural engine sends beside the parent read
  // Fill of the leaf that holds key, from the node store
  function automatic int leaf_fill(int tree, logic [63:0] key);
    int unsigned id;
    id = table_q[tree].root;
    for (int level = int'(table_q[tree].height) - 1; level > 0; level--) begin
      fx_node_t n;
      int pick;
      n = store[id];
      pick = 0;
      for (int i = 1; i < int'(n.header.fill); i++) if (n.entries[i].key <= key) pick = i;
      id = n.entries[pick].value[NodeIdWidth-1:0];
    end
    return int'(store[id].header.fill);
  endfunction

  task automatic build_full_right_leaf(int tree);
    int unsigned added = 0;
    build_full_root(tree);
    push(tree, 64'h1000, OpInsert, 64'h2);
    batch_check("root split before the paired read");
    while (leaf_fill(tree, 64'h2000) < NodeEntries && added < NodeEntries) begin
      added++;
      push(tree, 64'h1000 + 64'(added), OpInsert, 64'(added));
      batch_check("full right leaf under a root with room");
    end
    if (height_of(tree) != 2) begin
      $error("tree %0d height %0d before the paired read", tree, height_of(tree));
      errors++;
    end
  endtask

  task automatic test_pair_read_error(int tree);
    int unsigned start;
    inject_pair_error = 1'b1;
    inject_mod_error = 1'b1;
    push(tree, 64'h2000, OpInsert, 64'h3);
    start = cycle;
    while (!mod_error_injected && cycle - start < 4000) @(posedge clk);
    if (!mod_error_injected) begin
      $error("no paired node read for the split under the root of tree %0d", tree);
      errors++;
    end
    expect_halt("read error in a paired node read", 2);
  endtask

  initial begin
    int unsigned cascade_count;
    bit pair_variant;
    if (!$value$plusargs("CASCADE=%d", cascade_count)) cascade_count = 8000;
    disp_upd_start_valid = 1'b0;
    disp_upd_start = '0;
    disp_upd_result_ready = 1'b0;
    cache_upd_req_ready = 1'b0;
    cache_upd_count_add_ready = 1'b0;
    cache_upd_count_add_done = 1'b0;
    cache_upd_write_ready = 1'b0;
    mem_upd_alloc_ready = 1'b0;
    mem_upd_free_ready = 1'b0;
    cache_wake_valid = 1'b0;
    cache_wake = '0;
    cache_upd_tree_read = '0;
    tree_pipe_valid = '0;
    tree_pipe_tree = '0;
    foreach (rsp_pipe[i]) rsp_pipe[i] = '{1'b0, '0};
    foreach (cov_step[i]) cov_step[i] = 0;
    for (int t = 0; t < NumTrees; t++) table_q[t] = '{root: NodeNone, default: '0};
    pool_init(1200);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    test_root_split();
    test_overwrite(0);
    test_delete_all(0);
    for (int i = 1; i <= 40; i++) push(0, 64'(i * 7), OpInsert, 64'(i));
    batch_check("insert after empty");
    test_cascade(cascade_count);
    test_random(3000, 1500, 60);
    test_delete_all(1);
    test_random(1500, 600, 35);
    test_no_space();
    test_overwrite_race(16);
    test_race_after_reuse();
    test_tree_fault();
    test_sibling_fault();
    // The halted engine keeps its token, so a run halts it once, on either
    // of its two kinds of read
    pair_variant = $urandom_range(1);
    build_full_root(60);
    if (pair_variant) build_full_right_leaf(61);
    test_read_error();
    if (pair_variant) test_pair_read_error(61);
    else test_modify_read_error(60);

    $display("steps: none %0d split %0d borrow left %0d right %0d merge left %0d right %0d new leaf %0d",
             cov_step[0], cov_step[1], cov_step[2], cov_step[3], cov_step[4], cov_step[5],
             cov_step[6]);
    $display("deepest split level %0d, root splits %0d, collapses %0d, emptied %0d, quiet waits %0d, parks %0d, no space %0d",
             cov_split_level, cov_root_split, cov_collapse, cov_empty, cov_quiet_wait, cov_parks,
             no_space_count);
    $display("leaf edits under a shared latch %0d, under an exclusive latch %0d", cov_edit_shared,
             cov_edit_exclusive);
    $display("exclusive requests after an unsafe leaf %0d, reads skipped by path reuse %0d",
             cov_to_structural, cov_path_reuse);
    $display("exclusive descents resumed at the leaf %0d, above it %0d, of these ended early %0d",
             cov_resume_leaf, cov_resume_above, cov_rest_skip);
    $display("max latency %0d cycles, %0d ops", max_latency, ops_done);
    if (cov_edit_shared == 0 || cov_edit_exclusive == 0 || cov_to_structural == 0 ||
        cov_path_reuse == 0 || cov_resume_leaf == 0 || cov_resume_above == 0 ||
        cov_rest_skip == 0) begin
      $error("a leaf edit path was not reached");
      errors++;
    end
    if (cov_step[1] == 0 || cov_step[2] == 0 || cov_step[3] == 0 || cov_step[4] == 0 ||
        cov_step[5] == 0 || cov_step[6] == 0 || cov_root_split == 0 || cov_collapse == 0 ||
        cov_empty == 0) begin
      $error("a structure change was not reached");
      errors++;
    end
    if (cov_split_level < 3) begin
      $error("no split cascade through three levels (deepest %0d)", cov_split_level);
      errors++;
    end
    if (errors == 0 && ops_done >= MinOps) $display("PASSED %0d ops", ops_done);
    else $display("FAILED %0d errors, %0d ops", errors, ops_done);
    $finish;
  end

endmodule

// Unit testbench of the dispatcher
module tb_fx_dispatch;
  import fx_pkg::*;
  import tb_fx_dispatch_pkg::*;

  localparam int unsigned WatchdogCycles = 3000;
  localparam int unsigned MinRandomOps = 3000;

  logic clk;
  logic rst_n;
  logic fe_disp_op_valid;
  fx_op_t fe_disp_op;
  logic disp_fe_op_ready;
  logic disp_fe_retire_valid;
  fx_retire_t disp_fe_retire;
  logic fe_disp_retire_ready;
  logic fe_disp_halt;
  logic disp_fe_idle;
  logic [TreeIdWidth-1:0] fe_disp_csn_tree;
  logic [CsnWidth-1:0] disp_fe_csn;
  logic disp_search_start_valid;
  fx_start_t disp_search_start;
  logic search_disp_start_ready;
  logic search_disp_result_valid;
  fx_result_t search_disp_result;
  logic disp_search_result_ready;
  logic disp_upd_start_valid;
  fx_upd_start_t disp_upd_start;
  logic upd_disp_start_ready;
  logic upd_disp_result_valid;
  fx_result_t upd_disp_result;
  logic disp_upd_result_ready;
  logic disp_scan_start_valid;
  fx_start_t disp_scan_start;
  logic scan_disp_start_ready;
  logic scan_disp_result_valid;
  fx_result_t scan_disp_result;
  logic disp_scan_result_ready;
  logic [PoolFreeWidth-1:0] mem_disp_pool_free;
  logic mem_disp_pool_quiet;

  fx_dispatch u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .fe_disp_op_valid        (fe_disp_op_valid),
      .fe_disp_op              (fe_disp_op),
      .disp_fe_op_ready        (disp_fe_op_ready),
      .disp_fe_retire_valid    (disp_fe_retire_valid),
      .disp_fe_retire          (disp_fe_retire),
      .fe_disp_retire_ready    (fe_disp_retire_ready),
      .fe_disp_halt            (fe_disp_halt),
      .disp_fe_idle            (disp_fe_idle),
      .fe_disp_csn_tree        (fe_disp_csn_tree),
      .disp_fe_csn             (disp_fe_csn),
      .disp_search_start_valid (disp_search_start_valid),
      .disp_search_start       (disp_search_start),
      .search_disp_start_ready (search_disp_start_ready),
      .search_disp_result_valid(search_disp_result_valid),
      .search_disp_result      (search_disp_result),
      .disp_search_result_ready(disp_search_result_ready),
      .disp_upd_start_valid    (disp_upd_start_valid),
      .disp_upd_start          (disp_upd_start),
      .upd_disp_start_ready    (upd_disp_start_ready),
      .upd_disp_result_valid   (upd_disp_result_valid),
      .upd_disp_result         (upd_disp_result),
      .disp_upd_result_ready   (disp_upd_result_ready),
      .disp_scan_start_valid   (disp_scan_start_valid),
      .disp_scan_start         (disp_scan_start),
      .scan_disp_start_ready   (scan_disp_start_ready),
      .scan_disp_result_valid  (scan_disp_result_valid),
      .scan_disp_result        (scan_disp_result),
      .disp_scan_result_ready  (disp_scan_result_ready),
      .mem_disp_pool_free      (mem_disp_pool_free),
      .mem_disp_pool_quiet     (mem_disp_pool_quiet)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dispatch_scoreboard scoreboard;
  op_source source;

  // Knobs of the stimulus
  bit random_ops;
  int unsigned op_percent;
  int unsigned num_rings;
  int unsigned start_ready_percent;
  int unsigned latency_max;
  int unsigned retire_percent;
  int retire_force;
  int halt_force;
  int unsigned halt_percent;
  int pass_one_force;
  int search_ready_force;
  int scan_ready_force;
  int upd_ready_force;
  int free_force;
  int unsigned free_change_percent;
  bit upd_result_hold;
  int quiet_force;
  int unsigned quiet_flip_percent;
  bit [15:0] scan_ready_pattern;
  int unsigned scan_pattern_period;
  fx_op_t directed_q[$];
  int unsigned reset_errors;
  bit main_passed;

  longint unsigned cycle;
  longint unsigned last_retire_cycle;
  longint unsigned last_accept_cycle;
  int unsigned last_accept_seq;
  longint unsigned last_start_cycle;
  longint unsigned last_result_cycle;
  longint unsigned last_retire_valid_rise;
  longint unsigned last_upd_start_cycle;
  longint unsigned last_upd_result_cycle;
  longint unsigned last_scan_start_cycle;
  longint unsigned last_scan_result_cycle;
  int unsigned scan_wait_cycles;
  int unsigned scan_refill_cycles;
  longint unsigned start_cycle_of[int unsigned];
  longint unsigned upd_start_of[int unsigned];
  longint unsigned retire_cycle_of[int unsigned];
  longint unsigned accept_cycle_of[int unsigned];
  longint unsigned quiet_high_cycle[3];
  int unsigned set_quiet_waits;

  // Engine answers. The search model gives a lookup result for pass one of an
  // INSERT or DELETE, and the update and scan models answer as their engines'
  // result rules allow. The dispatcher passes every field through unchanged.
  engine_model search_engine;
  engine_model upd_engine;
  engine_model scan_engine;

  function automatic fx_result_t search_answer(fx_start_t start);
    fx_result_t  result;
    int unsigned pick;
    result = '0;
    result.ctx = start.ctx;
    if (start.opcode inside {OpInsert, OpDelete}) begin
      pick = (pass_one_force >= 0) ? 10 + 50 * pass_one_force : $urandom_range(99);
      result.key = start.key;
      if (pick < 5) begin
        result.status = StatusMemError;
        result.key = '0;
      end else if (pick < 50) begin
        result.status = StatusNotFound;
      end else begin
        result.status = StatusOk;
        result.value  = {$urandom, $urandom};
      end
    end else begin
      result.status = ($urandom_range(3) == 0) ? StatusNotFound : StatusOk;
      result.key = {$urandom, $urandom};
      result.value = {$urandom, $urandom};
    end
    return result;
  endfunction

  function automatic fx_result_t upd_answer(fx_upd_start_t start);
    fx_result_t result;
    result = '0;
    result.ctx = start.op.ctx;
    if (start.op.opcode == OpInsert && $urandom_range(9) == 0) begin
      result.status = StatusNoSpace;
    end else begin
      result.status = StatusOk;
      result.changed = 1'b1;
      result.replaced = (start.op.opcode == OpInsert) && start.found;
      result.key = start.op.key;
      result.value = start.found ? start.old_value : '0;
    end
    return result;
  endfunction

  function automatic fx_result_t scan_answer(fx_start_t start);
    fx_result_t  result;
    int unsigned pick;
    result = '0;
    result.ctx = start.ctx;
    pick = $urandom_range(9);
    if (start.opcode == OpScan) begin
      result.status = (pick == 0) ? StatusMemError : StatusOk;
      if (pick != 0) begin
        result.key   = {$urandom, $urandom};
        result.value = 64'($urandom_range(start.max_count));
      end
    end else if (pick < 2) begin
      result.status = (pick == 0) ? StatusOutputNotEmpty : StatusNoSpace;
    end else begin
      result.status  = StatusOk;
      result.value   = 64'($urandom_range(100));
      result.changed = result.value != '0;
    end
    return result;
  endfunction

  // Cycle count. It moves like a flop, so that every process woken by an
  // edge reads the same number whatever order the simulator runs them in.
  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Events at each clock edge, sampled before the design updates
  logic [CsnWidth-1:0] csn_expected;
  bit csn_check;
  logic retire_valid_before;

  always @(posedge clk) begin
    retire_valid_before <= disp_fe_retire_valid;
    if (rst_n) begin
      if (disp_fe_retire_valid && !retire_valid_before) last_retire_valid_rise = cycle;
      if (csn_check && disp_fe_csn != csn_expected) begin
        scoreboard.fail($sformatf("CSN read %0d, expected %0d", disp_fe_csn, csn_expected));
      end
      csn_expected = scoreboard.csn[fe_disp_csn_tree];
      csn_check = 1;

      // Pool gate, ahead of this cycle's events
      begin
        bit gate_now[NumContexts];
        bit mark_now[NumContexts];
        bit alone_now[NumContexts];
        foreach (gate_now[c]) begin
          gate_now[c]  = u_dut.ctx_gate_q[c];
          mark_now[c]  = u_dut.ctx_mark_q[c];
          alone_now[c] = u_dut.ctx_alone_q[c];
        end
        scoreboard.check_let_go(gate_now);
        scoreboard.check_gate_flags(gate_now, mark_now, alone_now);
        scoreboard.keep_decision(mem_disp_pool_free);
      end

      scoreboard.on_compare();
      if (disp_fe_idle != (scoreboard.in_flight() == 0)) begin
        scoreboard.fail("idle does not match the ops in flight");
      end
      if (scoreboard.in_flight() >= NumContexts && disp_fe_op_ready) begin
        scoreboard.fail("op ready with every context in use");
      end
      if (fe_disp_halt && disp_fe_op_ready) scoreboard.fail("op ready during halt");

      // A set operation's offer is chosen at least two cycles before its
      // start, and only in a cycle with the pool quiet
      quiet_high_cycle[2] = quiet_high_cycle[1];
      quiet_high_cycle[1] = quiet_high_cycle[0];
      if (mem_disp_pool_quiet) quiet_high_cycle[0] = cycle;
      if (disp_scan_start_valid && scan_disp_start_ready &&
          disp_scan_start.opcode inside {OpUnion, OpIntersect, OpDifference}) begin
        if (!accept_cycle_of.exists(disp_scan_start.max_count) ||
            quiet_high_cycle[2] <= accept_cycle_of[disp_scan_start.max_count]) begin
          scoreboard.fail($sformatf("set operation %0d started with the pool not quiet since its accept",
                                    disp_scan_start.max_count));
        end
      end
      if (fe_disp_op_valid && disp_fe_op_ready) begin
        accept_cycle_of[fe_disp_op.max_count] = cycle;
        scoreboard.on_accept(fe_disp_op, u_dut.alloc_ctx_s0);
        last_accept_cycle = cycle;
        last_accept_seq   = fe_disp_op.max_count;
      end
      if (disp_search_start_valid && search_disp_start_ready) begin
        scoreboard.on_start(disp_search_start, 0);
        last_start_cycle = cycle;
        start_cycle_of[disp_search_start.max_count] = cycle;
      end
      if (disp_scan_start_valid && scan_disp_start_ready) begin
        scoreboard.on_start(disp_scan_start, 1);
        last_scan_start_cycle = cycle;
        start_cycle_of[disp_scan_start.max_count] = cycle;
      end
      if (u_dut.scan_offer_valid && u_dut.scan_out_valid_q) begin
        if (scan_disp_start_ready) scan_refill_cycles++;
        else scan_wait_cycles++;
      end
      if (search_disp_result_valid && disp_search_result_ready) begin
        scoreboard.on_search_result(search_disp_result);
        last_result_cycle = cycle;
      end
      if (disp_upd_start_valid && upd_disp_start_ready) begin
        scoreboard.on_upd_start(disp_upd_start);
        upd_start_of[disp_upd_start.op.max_count] = cycle;
        last_upd_start_cycle = cycle;
      end
      if (upd_disp_result_valid && disp_upd_result_ready) begin
        scoreboard.on_final_result(upd_disp_result, 0);
        last_upd_result_cycle = cycle;
      end
      if (scan_disp_result_valid && disp_scan_result_ready) begin
        scoreboard.on_final_result(scan_disp_result, 1);
        last_scan_result_cycle = cycle;
      end
      if (disp_fe_retire_valid && fe_disp_retire_ready) begin
        scoreboard.on_retire(disp_fe_retire);
        last_retire_cycle = cycle;
        retire_cycle_of[disp_fe_retire.tag] = cycle;
      end
      if (scoreboard.in_flight() == 0) last_retire_cycle = cycle;
      if (cycle - last_retire_cycle > WatchdogCycles) begin
        $fatal(1, "watchdog: no retirement for %0d cycles with %0d ops in flight", WatchdogCycles,
               scoreboard.in_flight());
      end
    end
  end

  // Front end model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_disp_op_valid <= 1'b0;
      fe_disp_op <= '0;
      fe_disp_halt <= 1'b0;
      fe_disp_csn_tree <= '0;
    end else begin
      if (!fe_disp_op_valid || disp_fe_op_ready) begin
        if (directed_q.size() != 0) begin
          fe_disp_op_valid <= 1'b1;
          fe_disp_op <= directed_q.pop_front();
        end else if (random_ops && $urandom_range(99) < op_percent) begin
          fe_disp_op_valid <= 1'b1;
          fe_disp_op <= source.make($urandom_range(num_rings - 1));
        end else begin
          fe_disp_op_valid <= 1'b0;
        end
      end
      if (halt_force >= 0) begin
        fe_disp_halt <= halt_force[0];
      end else if (fe_disp_halt) begin
        fe_disp_halt <= ($urandom_range(9) != 0);
      end else begin
        fe_disp_halt <= ($urandom_range(999) < halt_percent);
      end
      fe_disp_csn_tree <= TreeIdWidth'($urandom_range(source.num_trees));
    end
  end

  function automatic logic port_ready(int force_value);
    if (force_value >= 0) return force_value[0];
    return $urandom_range(99) < start_ready_percent;
  endfunction

  // Engine models with random latency and random order of results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_disp_start_ready <= 1'b0;
      search_disp_result_valid <= 1'b0;
      search_disp_result <= '0;
      upd_disp_start_ready <= 1'b0;
      upd_disp_result_valid <= 1'b0;
      upd_disp_result <= '0;
      scan_disp_start_ready <= 1'b0;
      scan_disp_result_valid <= 1'b0;
      scan_disp_result <= '0;
      search_engine.jobs.delete();
      upd_engine.jobs.delete();
      scan_engine.jobs.delete();
    end else begin
      fx_result_t answer;
      if (disp_search_start_valid && search_disp_start_ready) begin
        search_engine.push(search_answer(disp_search_start), cycle + 1 + $urandom_range(latency_max
                           ));
      end
      if (disp_upd_start_valid && upd_disp_start_ready) begin
        upd_engine.push(upd_answer(disp_upd_start), cycle + 1 + $urandom_range(latency_max));
      end
      if (disp_scan_start_valid && scan_disp_start_ready) begin
        scan_engine.push(scan_answer(disp_scan_start), cycle + 1 + $urandom_range(latency_max));
      end
      search_disp_start_ready <= port_ready(search_ready_force);
      upd_disp_start_ready <= port_ready(upd_ready_force);
      if (scan_pattern_period != 0) begin
        scan_disp_start_ready <= scan_ready_pattern[cycle%scan_pattern_period];
      end else begin
        scan_disp_start_ready <= port_ready(scan_ready_force);
      end
      if (!search_disp_result_valid || disp_search_result_ready) begin
        search_disp_result_valid <= search_engine.pop_due(cycle, answer);
        search_disp_result <= answer;
      end
      if (upd_result_hold) begin
        upd_disp_result_valid <= 1'b0;
      end else if (!upd_disp_result_valid || disp_upd_result_ready) begin
        upd_disp_result_valid <= upd_engine.pop_due(cycle, answer);
        upd_disp_result <= answer;
      end
      if (!scan_disp_result_valid || disp_scan_result_ready) begin
        scan_disp_result_valid <= scan_engine.pop_due(cycle, answer);
        scan_disp_result <= answer;
      end
    end
  end

  // Free count of the memory unit. Unforced, it moves now and then, mostly
  // to the edges of the need of one and two more earmarks, or to saturation,
  // a handful of nodes or anywhere.
  function automatic int unsigned free_pick();
    int unsigned pick;
    int unsigned need;
    pick = $urandom_range(99);
    need = EarmarkNodes * (scoreboard.marks + 1);
    if (pick < 30) return need - 1 + $urandom_range(2);
    if (pick < 45) return need + EarmarkNodes - 1 + $urandom_range(2);
    if (pick < 70) return $urandom_range(EarmarkNodes - 1);
    if (pick < 80) return (1 << PoolFreeWidth) - 1;
    return $urandom_range((1 << PoolFreeWidth) - 1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_disp_pool_free <= '0;
    end else if (free_force >= 0) begin
      mem_disp_pool_free <= PoolFreeWidth'(free_force);
    end else if ($urandom_range(99) < free_change_percent) begin
      mem_disp_pool_free <= PoolFreeWidth'(free_pick());
    end
  end

  // Pool quiet bit of the memory unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_disp_pool_quiet <= 1'b0;
    end else if (quiet_force >= 0) begin
      mem_disp_pool_quiet <= quiet_force[0];
    end else if ($urandom_range(99) < quiet_flip_percent) begin
      mem_disp_pool_quiet <= !mem_disp_pool_quiet;
    end
  end

  // Retire port backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_disp_retire_ready <= 1'b0;
    end else if (retire_force >= 0) begin
      fe_disp_retire_ready <= retire_force[0];
    end else begin
      fe_disp_retire_ready <= ($urandom_range(99) < retire_percent);
    end
  end

  task automatic quiet_knobs();
    random_ops = 0;
    op_percent = 0;
    num_rings = NumRings;
    start_ready_percent = 100;
    latency_max = 0;
    retire_percent = 100;
    retire_force = -1;
    halt_force = 0;
    halt_percent = 0;
    pass_one_force = -1;
    search_ready_force = -1;
    scan_ready_force = -1;
    upd_ready_force = -1;
    scan_pattern_period = 0;
    free_force = (1 << PoolFreeWidth) - 1;
    free_change_percent = 0;
    upd_result_hold = 0;
    quiet_force = 1;
    quiet_flip_percent = 0;
  endtask

  task automatic drain(string phase);
    int unsigned waited;
    random_ops = 0;
    waited = 0;
    while (directed_q.size() != 0 || fe_disp_op_valid || scoreboard.in_flight() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20 * WatchdogCycles) $fatal(1, "%s: drain did not finish", phase);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic send_alone(fx_op_t op);
    directed_q.push_back(op);
    while (last_accept_seq != op.max_count) @(posedge clk);
    while (scoreboard.in_flight() != 0) @(posedge clk);
  endtask

  function automatic void check_cycles(string path, longint unsigned measured,
                                       longint unsigned expected);
    if (measured != expected) begin
      scoreboard.fail($sformatf("idle %s latency %0d cycles, expected %0d", path, measured, expected
                      ));
    end
  endfunction

  // Idle latency of the start and retirement of every port
  task automatic test_latency();
    fx_op_t op;
    quiet_knobs();
    op = source.make(0, 8'(OpSearch), 64'd5);
    op.invalid = 1'b0;
    send_alone(op);
    check_cycles("search start", last_start_cycle - last_accept_cycle, 2);
    check_cycles("search retire", last_retire_valid_rise - last_result_cycle, 3);
    $display("latency: search start %0d, retire %0d cycles", last_start_cycle - last_accept_cycle,
             last_retire_valid_rise - last_result_cycle);

    pass_one_force = 1;
    op = source.make(1, 8'(OpInsert), 64'd6);
    op.invalid = 1'b0;
    send_alone(op);
    check_cycles("insert lookup start", last_start_cycle - last_accept_cycle, 2);
    check_cycles("update start", last_upd_start_cycle - last_result_cycle, 1);
    check_cycles("update retire", last_retire_valid_rise - last_upd_result_cycle, 3);
    $display("latency: insert lookup start %0d, update start %0d, retire %0d cycles",
             last_start_cycle - last_accept_cycle, last_upd_start_cycle - last_result_cycle,
             last_retire_valid_rise - last_upd_result_cycle);

    pass_one_force = 0;
    op = source.make(2, 8'(OpDelete), 64'd7);
    op.invalid = 1'b0;
    send_alone(op);
    check_cycles("absent delete retire", last_retire_valid_rise - last_result_cycle, 3);

    op = source.make(3, 8'(OpScan), 64'd8);
    op.invalid = 1'b0;
    send_alone(op);
    check_cycles("scan start", last_scan_start_cycle - last_accept_cycle, 3);
    check_cycles("scan retire", last_retire_valid_rise - last_scan_result_cycle, 3);

    op = source.make(4, 8'(OpUnion), 64'd9);
    op.invalid = 1'b0;
    op.tree_a = 6'd0;
    op.tree_b = 6'd1;
    op.tree_out = 6'd2;
    send_alone(op);
    check_cycles("set operation start", last_scan_start_cycle - last_accept_cycle, 3);
    check_cycles("set operation retire", last_retire_valid_rise - last_scan_result_cycle, 3);
    $display("latency: scan start %0d, retire %0d cycles",
             last_scan_start_cycle - last_accept_cycle,
             last_retire_valid_rise - last_scan_result_cycle);
    drain("latency");
  endtask

  // Pass one of INSERT and DELETE with the key present and absent. Only a
  // DELETE of an absent key finishes without an update start.
  task automatic test_pass_one();
    logic [7:0] opcodes[2] = '{8'(OpInsert), 8'(OpDelete)};
    quiet_knobs();
    foreach (opcodes[o]) begin
      for (int present = 0; present < 2; present++) begin
        for (int i = 0; i < 4; i++) begin
          fx_op_t op;
          int unsigned upd_before;
          int unsigned found_before;
          logic [CsnWidth-1:0] csn_before;
          pass_one_force = present;
          op = source.make(i, opcodes[o], 64'(100 + i));
          op.invalid = 1'b0;
          upd_before = scoreboard.upd_starts;
          found_before = scoreboard.upd_found;
          csn_before = scoreboard.csn[op.tree_a];
          directed_q.push_back(op);
          while (!(disp_fe_retire_valid && fe_disp_retire_ready &&
                   disp_fe_retire.tag == op.tag)) begin
            @(posedge clk);
          end
          if (opcodes[o] == OpDelete && present == 0) begin
            if (scoreboard.upd_starts != upd_before || disp_fe_retire.status != StatusNotFound ||
                disp_fe_retire.key != op.key || disp_fe_retire.value != '0 ||
                disp_fe_retire.csn_a != csn_before) begin
              scoreboard.fail("absent DELETE did not finish NOT_FOUND with its lookup");
            end
          end else if (scoreboard.upd_starts != upd_before + 1 ||
                       scoreboard.upd_found != found_before + present) begin
            scoreboard.fail($sformatf(
                            "opcode %0h with key present %0d: %0d update starts, found %0d",
                            opcodes[o],
                            present,
                            scoreboard.upd_starts - upd_before,
                            scoreboard.upd_found - found_before
                            ));
          end
          drain("pass one");
        end
      end
    end
    $display("pass one: INSERT and DELETE, key present and absent");
  endtask

  // Younger ops are placed in lower contexts than older ones waiting on the
  // same port, so that a start by context number instead of age is seen.
  task automatic test_port_order();
    fx_op_t scans[2];
    fx_op_t older[2];
    fx_op_t younger[2];
    longint unsigned started_at[int unsigned];
    longint unsigned upd_started_at[int unsigned];
    quiet_knobs();
    pass_one_force = 1;
    search_ready_force = 0;
    scan_ready_force = 0;
    upd_ready_force = 0;
    foreach (scans[i]) begin
      scans[i] = source.make(i, 8'(OpScan), 64'd0);
      scans[i].invalid = 1'b0;
      scans[i].tree_a = TreeIdWidth'(20 + i);
      directed_q.push_back(scans[i]);
    end
    wait_cycles(4);
    foreach (older[i]) begin
      older[i] = source.make(2 + i, (i == 0) ? 8'(OpSearch) : 8'(OpInsert), 64'd1);
      older[i].invalid = 1'b0;
      older[i].tree_a = TreeIdWidth'(30 + i);
      directed_q.push_back(older[i]);
    end
    wait_cycles(4);
    scan_ready_force = 1;
    while (scoreboard.in_flight() != 2) @(posedge clk);
    foreach (younger[i]) begin
      younger[i] = source.make(4 + i, (i == 0) ? 8'(OpSearch) : 8'(OpInsert), 64'd2);
      younger[i].invalid = 1'b0;
      younger[i].tree_a = TreeIdWidth'(40 + i);
      directed_q.push_back(younger[i]);
    end
    wait_cycles(6);
    search_ready_force = 1;
    for (int waited = 0; waited < 100 && started_at.num() < 4; waited++) begin
      @(posedge clk);
      if (disp_search_start_valid && search_disp_start_ready) begin
        started_at[disp_search_start.max_count] = cycle;
      end
    end
    wait_cycles(10);
    upd_ready_force = 1;
    for (int waited = 0; waited < 100 && upd_started_at.num() < 2; waited++) begin
      @(posedge clk);
      if (disp_upd_start_valid && upd_disp_start_ready) begin
        upd_started_at[disp_upd_start.op.max_count] = cycle;
      end
    end
    foreach (older[i]) begin
      foreach (younger[j]) begin
        if (!started_at.exists(
                older[i].max_count
            ) || !started_at.exists(
                younger[j].max_count
            ) || started_at[older[i].max_count] >= started_at[younger[j].max_count]) begin
          scoreboard.fail($sformatf(
                          "search port did not start op %0d before younger op %0d",
                          older[i].max_count,
                          younger[j].max_count
                          ));
        end
      end
    end
    if (!upd_started_at.exists(
            older[1].max_count
        ) || !upd_started_at.exists(
            younger[1].max_count
        ) || upd_started_at[older[1].max_count] >= upd_started_at[younger[1].max_count]) begin
      scoreboard.fail("update port did not start the older INSERT first");
    end
    drain("port order");
    $display("port order: oldest first on the search and update ports");
  endtask

  // A writer sits at the retire port while same-key ops of other rings are
  // taken, and its release is swept across every cycle of their pipeline.
  task automatic test_release_offsets();
    logic [7:0] followers[4] = '{8'(OpSearch), 8'(OpInsert), 8'(OpPred), 8'(OpUnion)};
    int unsigned cases;
    cases = 0;
    for (int offset = 0; offset < 8; offset++) begin
      foreach (followers[f]) begin
        for (int pair = 0; pair < 2; pair++) begin
          fx_op_t writer;
          fx_op_t follower;
          fx_op_t second;
          quiet_knobs();
          retire_force = 0;
          writer = source.make(0, 8'(OpInsert), 64'd7);
          writer.invalid = 1'b0;
          writer.tree_a = '0;
          directed_q.push_back(writer);
          while (!disp_fe_retire_valid) @(posedge clk);
          @(posedge clk);
          follower = source.make(1, followers[f], 64'd7);
          follower.invalid = 1'b0;
          follower.tree_a = '0;
          follower.tree_b = '0;
          follower.tree_out = 6'd1;
          directed_q.push_back(follower);
          if (pair != 0) begin
            second = source.make(2, 8'(OpInsert), 64'd7);
            second.invalid = 1'b0;
            second.tree_a = '0;
            directed_q.push_back(second);
          end
          wait_cycles(offset);
          retire_force = 1;
          drain("release offsets");
          cases++;
        end
      end
    end
    $display("release offsets: %0d cases", cases);
  endtask

  // Scan and set operations on distinct trees, queued back to back while
  // the scan engine's ready follows every pattern of period four and then
  // runs of stalls, so that offers meet the output register full and
  // refused, and full and leaving
  function automatic void push_scans(int unsigned count, int unsigned first_tree);
    for (int i = 0; i < count; i++) begin
      fx_op_t op;
      op = source.make(i % NumRings, (i % 3 == 2) ? 8'(OpUnion) : 8'(OpScan), 64'(i));
      op.invalid = 1'b0;
      op.tree_a = TreeIdWidth'(first_tree + 3 * i);
      op.tree_b = TreeIdWidth'(first_tree + 3 * i + 1);
      op.tree_out = TreeIdWidth'(first_tree + 3 * i + 2);
      directed_q.push_back(op);
    end
  endfunction

  task automatic test_scan_backpressure();
    int unsigned starts_before;
    int unsigned wait_before;
    int unsigned refill_before;
    quiet_knobs();
    latency_max   = 3;
    starts_before = scoreboard.scan_starts;
    wait_before   = scan_wait_cycles;
    refill_before = scan_refill_cycles;
    for (int pattern = 0; pattern < 16; pattern++) begin
      scan_ready_pattern  = 16'(pattern);
      scan_pattern_period = 4;
      push_scans(8, 1);
      wait_cycles(60);
      scan_pattern_period = 0;
      drain("scan backpressure");
    end
    for (int stall = 1; stall <= 8; stall++) begin
      scan_ready_pattern  = 16'hffff << stall;
      scan_pattern_period = stall + 1 + (stall % 3);
      push_scans(8, 1);
      wait_cycles(120);
      scan_pattern_period = 0;
      drain("scan stalls");
    end
    if (scoreboard.scan_starts - starts_before != 24 * 8) begin
      scoreboard.fail($sformatf(
                      "scan backpressure: %0d scan starts, %0d sent",
                      scoreboard.scan_starts - starts_before,
                      24 * 8
                      ));
    end
    if (scan_wait_cycles - wait_before < 16) scoreboard.fail("scan offer seldom refused");
    if (scan_refill_cycles - refill_before < 16) scoreboard.fail("scan register seldom refilled");
    $display("scan backpressure: %0d starts, offer refused %0d and taken behind a start %0d cycles",
             scoreboard.scan_starts - starts_before, scan_wait_cycles - wait_before,
             scan_refill_cycles - refill_before);
  endtask

  // Reset while the scan output register holds a start and the next offer
  // waits behind it. Nothing is offered after it, and scans run normally
  // again.
  task automatic test_reset_scan();
    int unsigned waited;
    quiet_knobs();
    scan_ready_force = 0;
    push_scans(4, 4);
    waited = 0;
    while (!(u_dut.scan_out_valid_q && u_dut.scan_offer_valid) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!(u_dut.scan_out_valid_q && u_dut.scan_offer_valid)) begin
      scoreboard.fail("reset: scan output register never filled");
    end
    @(negedge clk);
    rst_n = 1'b0;
    csn_check = 0;
    directed_q.delete();
    wait_cycles(3);
    if (disp_scan_start_valid) scoreboard.fail("reset: scan start offered in reset");
    reset_errors = scoreboard.errors;
    scoreboard   = new();
    #1 rst_n = 1'b1;
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (disp_scan_start_valid) scoreboard.fail("reset: scan start offered after reset");
    end
    if (!disp_fe_idle) scoreboard.fail("reset: contexts in use after reset");
    scan_ready_force = -1;
    start_ready_percent = 50;
    latency_max = 5;
    push_scans(8, 4);
    drain("after reset");
    if (scoreboard.scan_starts != 8 || scoreboard.retired != 8) begin
      scoreboard.fail($sformatf(
                      "after reset: %0d scan starts, %0d retired of 8",
                      scoreboard.scan_starts,
                      scoreboard.retired
                      ));
    end
    $display("reset: scan output register cleared with a start held");
  endtask

  // Every context in use, then the engine and the retire port let go
  task automatic test_full();
    int unsigned held_cycles;
    quiet_knobs();
    start_ready_percent = 0;
    retire_force = 0;
    for (int i = 0; i < NumContexts + 8; i++) begin
      directed_q.push_back(source.make(i % NumRings, 8'(OpSearch), 64'(i)));
    end
    held_cycles = 0;
    while (scoreboard.in_flight() < NumContexts) begin
      @(posedge clk);
      held_cycles++;
      if (held_cycles > 200) $fatal(1, "full: contexts did not fill");
    end
    wait_cycles(20);
    if (scoreboard.in_flight() != NumContexts || disp_fe_op_ready) begin
      scoreboard.fail($sformatf(
                      "full: %0d in flight, ready %0b", scoreboard.in_flight(), disp_fe_op_ready));
    end
    start_ready_percent = 100;
    latency_max = 5;
    wait_cycles(40);
    retire_force   = -1;
    retire_percent = 100;
    drain("full");
    $display("full: %0d contexts held", NumContexts);
  endtask

  // Halt stops intake without losing ops
  task automatic test_halt();
    int unsigned accepted_at_halt;
    quiet_knobs();
    halt_force = 1;
    wait_cycles(2);
    accepted_at_halt = scoreboard.accepted;
    for (int i = 0; i < 6; i++) directed_q.push_back(source.make(i, 8'(OpInsert), 64'd1));
    wait_cycles(50);
    if (scoreboard.accepted != accepted_at_halt) scoreboard.fail("op taken during halt");
    halt_force = 0;
    drain("halt");
    $display("halt: intake held for 50 cycles");
  endtask

  // Pool order. Each case holds the retire port, and in the gate cases the
  // update results too, sends ops on distinct trees and keys of distinct
  // rings with the free count given for each, waits and looks at which of
  // them started their lookup and their second pass. It then lets the ports
  // go and checks that each op that had to wait started only after the op it
  // waited for retired.
  function automatic fx_op_t pool_op(int unsigned ring, logic [7:0] opcode, int unsigned tree);
    fx_op_t op;
    op = source.make(ring, opcode, 64'(500 + tree));
    op.invalid = 1'b0;
    op.tree_a = TreeIdWidth'(tree);
    op.tree_b = TreeIdWidth'(tree + 1);
    op.tree_out = TreeIdWidth'(tree + 2);
    return op;
  endfunction

  typedef struct {
    int free;
    bit start;
    int upd_start;
    int waits_for;
    int upd_waits_for;
  } pool_expect_t;

  // An update start of -1 is not looked at, for ops without a second pass
  function automatic pool_expect_t pool_want(int free, bit start, int upd_start = -1,
                                          int waits_for = -1, int upd_waits_for = -1);
    return '{free, start, upd_start, waits_for, upd_waits_for};
  endfunction

  task automatic pool_case(string name, fx_op_t ops[$], pool_expect_t want[$], bit hold_results);
    quiet_knobs();
    pass_one_force = 1;
    latency_max = 2;
    retire_force = 0;
    upd_result_hold = hold_results;
    foreach (ops[i]) begin
      free_force = want[i].free;
      directed_q.push_back(ops[i]);
      while (last_accept_seq != ops[i].max_count) @(posedge clk);
      wait_cycles(3);
    end
    wait_cycles(60);
    foreach (ops[i]) begin
      if (start_cycle_of.exists(ops[i].max_count) != want[i].start) begin
        scoreboard.fail($sformatf("pool order %s: op %0d (opcode %0h) started %0b with the retire port held, expected %0b",
                                  name, i, ops[i].opcode, start_cycle_of.exists(ops[i].max_count),
                                  want[i].start));
      end
      if (want[i].upd_start >= 0 && upd_start_of.exists(ops[i].max_count) != want[i].upd_start) begin
        scoreboard.fail($sformatf("pool order %s: op %0d (opcode %0h) second pass started %0b with the retire port held, expected %0b",
                                  name, i, ops[i].opcode, upd_start_of.exists(ops[i].max_count),
                                  want[i].upd_start));
      end
    end
    upd_result_hold = 0;
    retire_force = 1;
    drain("pool order");
    foreach (ops[i]) begin
      if (want[i].waits_for >= 0) begin
        fx_op_t first = ops[want[i].waits_for];
        if (!start_cycle_of.exists(ops[i].max_count) || !retire_cycle_of.exists(first.tag) ||
            start_cycle_of[ops[i].max_count] <= retire_cycle_of[first.tag]) begin
          scoreboard.fail($sformatf("pool order %s: op %0d did not wait for op %0d to retire", name, i,
                                    want[i].waits_for));
        end
      end
      if (want[i].upd_waits_for >= 0) begin
        fx_op_t first = ops[want[i].upd_waits_for];
        if (!upd_start_of.exists(ops[i].max_count) || !retire_cycle_of.exists(first.tag) ||
            upd_start_of[ops[i].max_count] <= retire_cycle_of[first.tag]) begin
          scoreboard.fail($sformatf("pool order %s: second pass of op %0d did not wait for op %0d to retire",
                                    name, i, want[i].upd_waits_for));
        end
      end
    end
    $display("pool order: %s", name);
  endtask

  // Each op is pushed on its own, because a simulator may evaluate the
  // elements of an array literal in any order and each make takes the next
  // sequence number, which the scoreboard reads as age.
  task automatic test_pool_order();
    localparam int Full = (1 << PoolFreeWidth) - 1;
    fx_op_t ops[$];
    pool_expect_t want[$];
    // A full pool: every second pass is let go with an earmark
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(Full, 1, 1));
    ops.push_back(pool_op(1, OpInsert, 3));
    want.push_back(pool_want(Full, 1, 1));
    ops.push_back(pool_op(2, OpDelete, 6));
    want.push_back(pool_want(Full, 1, 1));
    ops.push_back(pool_op(3, OpInsert, 9));
    want.push_back(pool_want(Full, 1, 1));
    pool_case("INSERTs and a DELETE on a full pool", ops, want, 1);
    // 18 free nodes cover two earmarks, and the third INSERT and the DELETE behind it wait
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(18, 1, 1));
    ops.push_back(pool_op(1, OpInsert, 3));
    want.push_back(pool_want(18, 1, 1));
    ops.push_back(pool_op(2, OpInsert, 6));
    want.push_back(pool_want(18, 1, 0));
    ops.push_back(pool_op(3, OpDelete, 9));
    want.push_back(pool_want(18, 1, 0));
    pool_case("a third INSERT and a DELETE behind two earmarks of 18 nodes", ops, want, 1);
    // 26 is one short of three earmarks
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(26, 1, 1));
    ops.push_back(pool_op(1, OpInsert, 3));
    want.push_back(pool_want(26, 1, 1));
    ops.push_back(pool_op(2, OpInsert, 6));
    want.push_back(pool_want(26, 1, 0));
    pool_case("a third INSERT with 26 free nodes", ops, want, 1);
    // A DELETE ahead of a waiting INSERT is let go
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(9, 1, 1));
    ops.push_back(pool_op(1, OpDelete, 3));
    want.push_back(pool_want(9, 1, 1));
    ops.push_back(pool_op(2, OpInsert, 6));
    want.push_back(pool_want(9, 1, 0));
    pool_case("a DELETE between INSERTs with 9 free nodes", ops, want, 1);
    // Short of nine nodes: the first INSERT runs alone and the pool users behind it wait for it
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(8, 1, 1));
    ops.push_back(pool_op(1, OpInsert, 3));
    want.push_back(pool_want(8, 1, 0, -1, 0));
    ops.push_back(pool_op(2, OpDelete, 6));
    want.push_back(pool_want(8, 1, 0, -1, 1));
    pool_case("INSERTs and a DELETE with 8 free nodes", ops, want, 1);
    // An INSERT that does not fit beside an earmark waits for the older INSERT to retire
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(Full, 1, 1));
    ops.push_back(pool_op(1, OpInsert, 3));
    want.push_back(pool_want(5, 1, 0, -1, 0));
    ops.push_back(pool_op(2, OpDelete, 6));
    want.push_back(pool_want(5, 1, 0, -1, 1));
    pool_case("an INSERT that runs alone behind an earmarked one", ops, want, 1);
    // A set operation is scarce on a full pool, and an INSERT behind it is scarce too
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(Full, 1));
    ops.push_back(pool_op(1, OpUnion, 3));
    want.push_back(pool_want(Full, 0, -1, 0));
    ops.push_back(pool_op(2, OpInsert, 6));
    want.push_back(pool_want(Full, 0, -1, 1));
    ops.push_back(pool_op(3, OpInsert, 9));
    want.push_back(pool_want(Full, 0, -1, 2));
    pool_case("a set operation on a full pool", ops, want, 0);
    // A DELETE behind a set operation waits for it
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpDifference, 0));
    want.push_back(pool_want(Full, 1));
    ops.push_back(pool_op(1, OpDelete, 3));
    want.push_back(pool_want(Full, 0, -1, 0));
    pool_case("a DELETE behind a set operation", ops, want, 0);
    // Lookups, scans, tree readers and the lookup of a gated INSERT pass an INSERT that runs alone
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpInsert, 0));
    want.push_back(pool_want(0, 1, 1));
    ops.push_back(pool_op(1, OpSearch, 3));
    want.push_back(pool_want(0, 1));
    ops.push_back(pool_op(2, OpScan, 6));
    want.push_back(pool_want(0, 1));
    ops.push_back(pool_op(3, OpPred, 9));
    want.push_back(pool_want(0, 1));
    ops.push_back(pool_op(4, OpCount, 12));
    want.push_back(pool_want(0, 1));
    ops.push_back(pool_op(5, OpInsert, 15));
    want.push_back(pool_want(0, 1, 0, -1, 0));
    pool_case("other ops beside an INSERT that runs alone", ops, want, 1);
    // A set operation waits for a quiet pool, and the INSERT behind it waits with it
    quiet_knobs();
    quiet_force = 0;
    retire_force = 1;
    ops.delete();
    ops.push_back(pool_op(0, OpIntersect, 0));
    ops.push_back(pool_op(1, OpInsert, 3));
    ops.push_back(pool_op(2, OpScan, 6));
    foreach (ops[i]) directed_q.push_back(ops[i]);
    wait_cycles(80);
    if (start_cycle_of.exists(ops[0].max_count) || start_cycle_of.exists(ops[1].max_count) ||
        !start_cycle_of.exists(ops[2].max_count)) begin
      scoreboard.fail("pool order: a set operation started with the pool not quiet, or a SCAN waited");
    end
    quiet_force = 1;
    drain("quiet");
    $display("pool order: a set operation held until the pool is quiet");
    // Invalid ops are no pool users
    ops.delete();
    want.delete();
    ops.push_back(pool_op(0, OpUnion, 0));
    want.push_back(pool_want(0, 0));
    ops.push_back(pool_op(1, OpInsert, 3));
    want.push_back(pool_want(0, 1, 1));
    ops[0].invalid = 1'b1;
    pool_case("an invalid set operation", ops, want, 0);
  endtask

  task automatic test_random(int unsigned ops, int unsigned rings, int unsigned keys,
                             int unsigned trees);
    int unsigned target;
    quiet_knobs();
    source.num_keys = keys;
    source.num_trees = trees;
    num_rings = rings;
    random_ops = 1;
    op_percent = 40 + $urandom_range(60);
    start_ready_percent = 50 + $urandom_range(50);
    latency_max = 1 + $urandom_range(40);
    retire_percent = 30 + $urandom_range(70);
    halt_force = -1;
    halt_percent = 5;
    target = scoreboard.accepted + ops;
    while (scoreboard.accepted < target) @(posedge clk);
    drain("random");
    $display(
        "random: %0d ops, %0d rings, %0d keys, %0d trees, start %0d%%, latency %0d, retire %0d%%",
        ops, rings, keys, trees, start_ready_percent, latency_max, retire_percent);
  endtask

  // Random ops with the free count held full, held at zero and moving, many
  // INSERTs and DELETEs on many keys so that the pool rule decides most waits
  task automatic test_random_pool(int unsigned ops);
    int modes[3] = '{(1 << PoolFreeWidth) - 1, 0, -1};
    foreach (modes[m]) begin
      int unsigned overlaps_before;
      int unsigned marked_before;
      int unsigned alone_before;
      int unsigned waits_before;
      int unsigned fits_before;
      int unsigned short_before;
      int unsigned target;
      string mode_name;
      quiet_knobs();
      source.num_keys = 64;
      source.num_trees = 8;
      num_rings = NumRings;
      random_ops = 1;
      op_percent = 60;
      start_ready_percent = 80;
      latency_max = 20;
      retire_percent = 70;
      free_force = modes[m];
      free_change_percent = 2;
      quiet_force = (modes[m] < 0) ? -1 : 1;
      quiet_flip_percent = 5;
      source.set_op_percent = 2;
      overlaps_before = scoreboard.upd_overlaps;
      marked_before = scoreboard.let_go_marked;
      alone_before = scoreboard.let_go_alone;
      waits_before = scoreboard.gate_waits;
      fits_before = scoreboard.fits_at_edge;
      short_before = scoreboard.short_at_edge;
      target = scoreboard.accepted + ops;
      while (scoreboard.accepted < target) @(posedge clk);
      drain("random pool");
      mode_name = (modes[m] < 0) ? "moving" : ((modes[m] == 0) ? "zero" : "full");
      $display("random pool, free count %s: %0d ops, %0d earmarked and %0d alone INSERTs, %0d cycles waiting, %0d overlapping INSERT second passes",
               mode_name, ops, scoreboard.let_go_marked - marked_before,
               scoreboard.let_go_alone - alone_before, scoreboard.gate_waits - waits_before,
               scoreboard.upd_overlaps - overlaps_before);
      $display("random pool, free count %s: %0d earmarks given with the count exactly at the need, %0d waits one node short",
               mode_name, scoreboard.fits_at_edge - fits_before,
               scoreboard.short_at_edge - short_before);
      if (modes[m] > 0 && (scoreboard.upd_overlaps == overlaps_before ||
                           scoreboard.let_go_alone != alone_before)) begin
        scoreboard.fail("random pool: second passes did not overlap, or an INSERT ran alone, on a full pool");
      end
      if (modes[m] == 0 && (scoreboard.let_go_marked != marked_before ||
                            scoreboard.let_go_alone == alone_before)) begin
        scoreboard.fail("random pool: an earmark was given, or no INSERT ran alone, with no free node");
      end
      if (modes[m] < 0 && (scoreboard.let_go_marked == marked_before ||
                           scoreboard.let_go_alone == alone_before ||
                           scoreboard.gate_waits == waits_before ||
                           scoreboard.fits_at_edge == fits_before ||
                           scoreboard.short_at_edge == short_before)) begin
        scoreboard.fail("random pool: the moving count did not give earmarks, alone INSERTs, waits and both sides of the need");
      end
    end
    source.set_op_percent = 8;
  endtask

  int unsigned random_ops_total;
  int unsigned random_before;

  initial begin
    int unsigned ops;
    if (!$value$plusargs("OPS=%d", ops)) ops = 4000;
    scoreboard = new();
    source = new();
    search_engine = new();
    upd_engine = new();
    scan_engine = new();
    quiet_knobs();
    csn_check = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    test_latency();
    test_pass_one();
    test_port_order();
    test_release_offsets();
    test_scan_backpressure();
    test_full();
    test_halt();
    random_before = scoreboard.retired;
    test_random(ops / 2, NumRings, 4, 3);
    test_random(ops / 4, 2, 2, 1);
    test_random(ops / 4, NumRings, 16, 4);
    random_ops_total = scoreboard.retired - random_before;
    test_pool_order();
    test_random_pool(ops / 4);

    if (!disp_fe_idle) scoreboard.fail("not idle at the end");
    $display("accepted %0d, started %0d, retired %0d, random %0d, errors %0d", scoreboard.accepted,
             scoreboard.started, scoreboard.retired, random_ops_total, scoreboard.errors);
    $display("starts: search %0d, scan %0d, update %0d (found %0d); finished by lookup %0d",
             scoreboard.search_starts, scoreboard.scan_starts, scoreboard.upd_starts,
             scoreboard.upd_found, scoreboard.pass_one_finished);
    $display("changed ops retired %0d", scoreboard.changed_retired);
    main_passed = scoreboard.errors == 0 && scoreboard.accepted == scoreboard.retired &&
        random_ops_total >= MinRandomOps && scoreboard.scan_starts != 0 &&
        scoreboard.upd_starts != 0 && scoreboard.pass_one_finished != 0;
    test_reset_scan();
    $display("reset test errors %0d", reset_errors + scoreboard.errors);
    if (main_passed && reset_errors == 0 && scoreboard.errors == 0) begin
      $display("PASSED");
    end else begin
      $error("FAILED");
    end
    $finish;
  end

endmodule

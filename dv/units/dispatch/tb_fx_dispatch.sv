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
      .disp_search_result_ready(disp_search_result_ready)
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
  fx_op_t directed_q[$];

  longint unsigned cycle;
  longint unsigned last_retire_cycle;
  longint unsigned last_accept_cycle;
  int unsigned last_accept_seq;
  longint unsigned last_start_cycle;
  longint unsigned last_result_cycle;
  longint unsigned last_retire_valid_rise;
  int unsigned start_blocked_cycles;

  // Engine model
  typedef struct {
    fx_start_t start;
    longint unsigned due;
  } engine_job_t;
  engine_job_t engine_jobs[$];

  function automatic fx_result_t engine_answer(fx_start_t start);
    fx_result_t result;
    bit writer;
    writer = start.opcode inside {OpInsert, OpDelete, OpUnion, OpIntersect, OpDifference};
    result.ctx = start.ctx;
    result.status = ($urandom_range(3) == 0) ? StatusNotFound : StatusOk;
    result.changed = writer && ($urandom_range(2) != 0);
    result.replaced = (start.opcode == OpInsert) && 1'($urandom);
    result.key = {$urandom, $urandom};
    result.value = {$urandom, $urandom};
    return result;
  endfunction

  // Events at each clock edge, sampled before the design updates
  logic [CsnWidth-1:0] csn_expected;
  bit csn_check;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (csn_check && disp_fe_csn != csn_expected) begin
        scoreboard.fail($sformatf("CSN read %0d, expected %0d", disp_fe_csn, csn_expected));
      end
      csn_expected = scoreboard.csn[fe_disp_csn_tree];
      csn_check = 1;

      if (disp_fe_idle != (scoreboard.in_flight() == 0)) begin
        scoreboard.fail("idle does not match the ops in flight");
      end
      if (scoreboard.in_flight() >= NumContexts && disp_fe_op_ready) begin
        scoreboard.fail("op ready with every context in use");
      end
      if (fe_disp_halt && disp_fe_op_ready) scoreboard.fail("op ready during halt");

      if (fe_disp_op_valid && disp_fe_op_ready) begin
        scoreboard.on_accept(fe_disp_op);
        last_accept_cycle = cycle;
        last_accept_seq   = fe_disp_op.max_count;
      end
      if (disp_search_start_valid && search_disp_start_ready) begin
        scoreboard.on_start(disp_search_start);
        last_start_cycle = cycle;
      end
      if (search_disp_result_valid && disp_search_result_ready) begin
        scoreboard.on_result(search_disp_result);
        last_result_cycle = cycle;
      end
      if (disp_fe_retire_valid && fe_disp_retire_ready) begin
        scoreboard.on_retire(disp_fe_retire);
        last_retire_cycle = cycle;
      end
      if (scoreboard.in_flight() == 0) last_retire_cycle = cycle;
      if (cycle - last_retire_cycle > WatchdogCycles) begin
        $fatal(1, "watchdog: no retirement for %0d cycles with %0d ops in flight", WatchdogCycles,
               scoreboard.in_flight());
      end
    end
  end

  logic retire_valid_before;

  always @(posedge clk) begin
    if (rst_n && disp_fe_retire_valid && !retire_valid_before) begin
      last_retire_valid_rise = cycle;
    end
    retire_valid_before = disp_fe_retire_valid;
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

  // Engine model with random latency and random order of results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_disp_start_ready <= 1'b0;
      search_disp_result_valid <= 1'b0;
      search_disp_result <= '0;
      engine_jobs.delete();
    end else begin
      if (disp_search_start_valid && search_disp_start_ready) begin
        engine_jobs.push_back('{start: disp_search_start,
                              due: cycle + 1 + $urandom_range(latency_max)});
      end
      search_disp_start_ready <= ($urandom_range(99) < start_ready_percent);
      if (!search_disp_result_valid || disp_search_result_ready) begin
        int ready_jobs[$];
        ready_jobs = engine_jobs.find_index(job) with (job.due <= cycle);
        if (ready_jobs.size() != 0) begin
          int pick;
          pick = ready_jobs[$urandom_range(ready_jobs.size()-1)];
          search_disp_result_valid <= 1'b1;
          search_disp_result <= engine_answer(engine_jobs[pick].start);
          engine_jobs.delete(pick);
        end else begin
          search_disp_result_valid <= 1'b0;
        end
      end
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

  // Idle latency of start and retirement
  task automatic test_latency();
    fx_op_t op;
    longint unsigned accept_at;
    quiet_knobs();
    op = source.make(0, 8'(OpSearch), 64'd5);
    op.invalid = 1'b0;
    directed_q.push_back(op);
    while (last_accept_seq != op.max_count) @(posedge clk);
    accept_at = last_accept_cycle;
    while (scoreboard.in_flight() != 0) @(posedge clk);
    if (last_start_cycle - accept_at != 2) begin
      scoreboard.fail($sformatf("idle start latency %0d cycles", last_start_cycle - accept_at));
    end
    if (last_retire_valid_rise - last_result_cycle != 3) begin
      scoreboard.fail(
          $sformatf("idle retire latency %0d cycles", last_retire_valid_rise - last_result_cycle));
    end
    drain("latency");
    $display("latency: start %0d, retire %0d cycles", last_start_cycle - accept_at,
             last_retire_valid_rise - last_result_cycle);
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

  int unsigned random_ops_total;
  int unsigned random_before;

  initial begin
    int unsigned ops;
    if (!$value$plusargs("OPS=%d", ops)) ops = 4000;
    scoreboard = new();
    source = new();
    quiet_knobs();
    cycle = 0;
    csn_check = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    test_latency();
    test_release_offsets();
    test_full();
    test_halt();
    random_before = scoreboard.retired;
    test_random(ops / 2, NumRings, 4, 3);
    test_random(ops / 4, 2, 2, 1);
    test_random(ops / 4, NumRings, 16, 4);
    random_ops_total = scoreboard.retired - random_before;

    if (!disp_fe_idle) scoreboard.fail("not idle at the end");
    $display("accepted %0d, started %0d, retired %0d, random %0d, errors %0d", scoreboard.accepted,
             scoreboard.started, scoreboard.retired, random_ops_total, scoreboard.errors);
    if (scoreboard.errors == 0 && scoreboard.accepted == scoreboard.retired &&
        random_ops_total >= MinRandomOps) begin
      $display("PASSED");
    end else begin
      $error("FAILED");
    end
    $finish;
  end

endmodule

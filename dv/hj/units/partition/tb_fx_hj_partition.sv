// Unit testbench of the partition unit
module tb_fx_hj_partition;
  import fx_hj_pkg::*;
  import tb_fx_hj_partition_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned PassTimeout = 200_000;
  localparam int unsigned RateTuples = 65_536;
  localparam real RateTarget = 0.9;
  localparam int unsigned RandomJobs = 14;

  logic            clk;
  logic            rst_n;
  hj_job_t         fe_unit_job;
  logic            fe_unit_job_start;
  logic            fe_unit_abort;
  logic            hash_part_valid;
  hj_hashed_t      hash_part_tuple;
  logic            part_hash_ready;
  logic            part_out_line_valid;
  hj_line_t        part_out_line;
  logic            out_part_line_ready;
  logic            part_fe_pass_done;
  hj_part_result_t part_fe_result;
  logic            part_fe_idle;

  fx_hj_partition u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_unit_job        (fe_unit_job),
      .fe_unit_job_start  (fe_unit_job_start),
      .fe_unit_abort      (fe_unit_abort),
      .hash_part_valid    (hash_part_valid),
      .hash_part_tuple    (hash_part_tuple),
      .part_hash_ready    (part_hash_ready),
      .part_out_line_valid(part_out_line_valid),
      .part_out_line      (part_out_line),
      .out_part_line_ready(out_part_line_ready),
      .part_fe_pass_done  (part_fe_pass_done),
      .part_fe_result     (part_fe_result),
      .part_fe_idle       (part_fe_idle)
  );

  // Scoreboard state
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  longint unsigned cycle = 0;
  part_job         job;
  part_model       model;
  hj_line_t        expected              [$];
  int unsigned     passes_done = 0;
  bit              job_open = 0;
  bit              aborted = 0;
  int unsigned     ready_permille = 1000;
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  int unsigned     accepted = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", (job == null) ? "no job" : job.name, message);
  endfunction

  // Output ready with the job's backpressure
  always @(negedge clk) begin
    out_part_line_ready <= ($urandom_range(0, 999) < ready_permille);
  end

  // A strobed byte must fall inside the table or the output array
  function automatic void check_range(hj_line_t line);
    longint unsigned table_end = job.table_base + EntryBytes * job.partitions();
    longint unsigned output_end = job.output_base + HjTupleBytes * job.tuples.size();
    if (line.addr[5:0] != '0) fail($sformatf("line address %h not 64-byte aligned", line.addr));
    for (int unsigned b = 0; b < HjLineBytes; b++) begin
      longint unsigned address = line.addr + b;
      if (!line.strobe[b]) continue;
      if (!((address >= job.table_base) && (address < table_end)) &&
          !((address >= job.output_base) && (address < output_end))) begin
        fail($sformatf("strobe on byte %h outside the table and the output array", address));
        return;
      end
    end
  endfunction

  // Line monitor
  always @(posedge clk) begin
    if (rst_n && fe_unit_abort && part_out_line_valid) begin
      fail("line offered during an abort");
    end
    if (rst_n && part_out_line_valid && out_part_line_ready) begin
      hj_line_t want;
      checks++;
      if (!job_open) begin
        fail($sformatf("line %h sent with no job open", part_out_line.addr));
      end else begin
        check_range(part_out_line);
        if (expected.size() == 0) begin
          fail($sformatf("unexpected line %h strobe %h", part_out_line.addr, part_out_line.strobe));
        end else begin
          want = expected.pop_front();
          if (part_out_line.addr != want.addr) begin
            fail($sformatf("line address %h, expected %h", part_out_line.addr, want.addr));
          end
          if (part_out_line.strobe != want.strobe) begin
            fail($sformatf(
                 "line %h strobe %h, expected %h", want.addr, part_out_line.strobe, want.strobe));
          end
          for (int unsigned b = 0; b < HjLineBytes; b++) begin
            if (want.strobe[b] && (part_out_line.data[b*8+:8] != want.data[b*8+:8])) begin
              fail($sformatf(
                   "line %h byte %0d is %h, expected %h",
                   want.addr,
                   b,
                   part_out_line.data[b*8+:8],
                   want.data[b*8+:8]
                   ));
              break;
            end
          end
        end
      end
    end
  end

  // Pass monitor
  always @(posedge clk) begin
    if (rst_n && part_fe_pass_done) begin
      checks++;
      if (!job_open || aborted) begin
        fail("pass done with no job running");
      end else if (passes_done == 0) begin
        if (expected.size() != 0)
          fail($sformatf("table done with %0d lines unsent", expected.size()));
        expected = model.output_lines;
      end else if (passes_done == 1) begin
        if (expected.size() != 0) begin
          fail($sformatf("second pass done with %0d lines unsent", expected.size()));
        end
        if (part_fe_result.tuples != model.placed) begin
          fail($sformatf("tuples placed %0d, expected %0d", part_fe_result.tuples, model.placed));
        end
        if (part_fe_result.mismatch != model.mismatch) begin
          fail($sformatf("mismatch %0d, expected %0d", part_fe_result.mismatch, model.mismatch));
        end
      end else begin
        fail("third pass done in one job");
      end
      passes_done <= passes_done + 1;
    end
  end

  // Input accept counter for the rate runs
  always @(posedge clk) begin
    if (hash_part_valid && part_hash_ready && !fe_unit_abort) begin
      if (accepted == 0) first_accept_cycle = cycle;
      last_accept_cycle = cycle;
      accepted++;
    end
  end

  task automatic idle_inputs();
    hash_part_valid   = 1'b0;
    hash_part_tuple   = '0;
    fe_unit_job_start = 1'b0;
  endtask

  task automatic start_job(part_job new_job);
    job   = new_job;
    model = new();
    model.predict(job);
    @(negedge clk);
    fe_unit_job = '0;
    fe_unit_job.opcode = HJ_OP_PARTITION;
    fe_unit_job.hash_mode = 1'b1;
    fe_unit_job.bits = 4'(job.bits);
    fe_unit_job.count = HjCountWidth'(job.tuples.size());
    fe_unit_job.output_base = job.output_base;
    fe_unit_job.table_base = job.table_base;
    fe_unit_job.shift = 6'($urandom_range(0, 63));
    fe_unit_job_start = 1'b1;
    fe_unit_abort = 1'b0;
    ready_permille = job.ready_permille;
    expected = model.table_lines;
    passes_done = 0;
    aborted = 0;
    job_open = 1;
    @(negedge clk);
    fe_unit_job_start = 1'b0;
  endtask

  // Hashed tuple as the hash unit would send it, with random table fields
  function automatic hj_hashed_t hashed(int unsigned index, int unsigned partition, bit last);
    hj_hashed_t tuple;
    tuple.tuple = job.tuples[index];
    tuple.partition = HjPartitionWidth'(partition);
    tuple.bucket = HjBucketWidth'($urandom);
    tuple.tag = HjTagWidth'($urandom);
    tuple.last = last;
    return tuple;
  endfunction

  task automatic drive_pass(bit second);
    int unsigned n = job.tuples.size();
    accepted = 0;
    for (int unsigned i = 0; i < n; i++) begin
      while ($urandom_range(
          0, 999
      ) < job.gap_permille) begin
        hash_part_valid = 1'b0;
        @(negedge clk);
      end
      hash_part_valid = 1'b1;
      hash_part_tuple = hashed(i, second ? job.second_pass[i] : job.first_pass[i], i == n - 1);
      do @(posedge clk); while (!part_hash_ready);
      @(negedge clk);
    end
    hash_part_valid = 1'b0;
  endtask

  task automatic wait_pass(int unsigned pass);
    int unsigned waited = 0;
    while (passes_done < pass) begin
      @(negedge clk);
      waited++;
      if (waited > PassTimeout) begin
        fail($sformatf("pass %0d not done after %0d cycles", pass, PassTimeout));
        return;
      end
    end
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    while (!part_fe_idle) begin
      @(negedge clk);
      waited++;
      if (waited > 64) begin
        fail("unit not idle after its job");
        return;
      end
    end
  endtask

  task automatic run_job(part_job new_job);
    start_job(new_job);
    drive_pass(0);
    wait_pass(1);
    repeat ($urandom_range(0, 5)) @(negedge clk);
    drive_pass(1);
    wait_pass(2);
    repeat (4) @(negedge clk);
    wait_idle();
    checks++;
    if (expected.size() != 0) fail($sformatf("%0d lines never sent", expected.size()));
    job_open = 0;
    $display("job %s: bits %0d, %0d tuples, %0d table and %0d output lines, placed %0d%s",
             job.name, job.bits, job.tuples.size(), model.table_lines.size(),
             model.output_lines.size(), model.placed, model.mismatch ? ", mismatch" : "");
  endtask

  // Abort in the first pass (0), in the table write (1) or in the second pass (2)
  task automatic run_aborted_job(part_job new_job, int unsigned where);
    start_job(new_job);
    fork
      begin
        drive_pass(0);
        if (where >= 1) begin
          wait_pass(1);
          if (where == 2) drive_pass(1);
        end
      end
      begin
        if (where == 0) begin
          repeat ($urandom_range(300, 500)) @(negedge clk);
        end else begin
          while (part_hash_ready || (u_dut.state_q == u_dut.PartClear)) @(negedge clk);
          while (u_dut.state_q == u_dut.PartCount) @(negedge clk);
          if (where == 2) begin
            while (passes_done == 0) @(negedge clk);
            repeat ($urandom_range(50, 400)) @(negedge clk);
          end else begin
            repeat ($urandom_range(1, 20)) @(negedge clk);
          end
        end
      end
    join_any
    disable fork;
    // Let lines pile up in the unit before the abort
    ready_permille = 0;
    repeat ($urandom_range(0, 12)) @(negedge clk);
    fe_unit_abort = 1'b1;
    aborted = 1;
    expected.delete();
    // The unit must take and drop tuples and go idle while the abort holds
    for (int unsigned i = 0; i < 20; i++) begin
      hash_part_valid = 1'b1;
      hash_part_tuple = hashed(0, 0, 0);
      @(negedge clk);
      checks++;
      if (!part_hash_ready) fail("tuple refused during an abort");
    end
    hash_part_valid = 1'b0;
    wait_idle();
    job_open = 0;
    $display("job %s: aborted in phase %0d", job.name, where);
  endtask

  // Directed jobs
  function automatic part_job job_one_partition(int unsigned bits, int unsigned count,
                                                int unsigned partition);
    part_job j = new($sformatf("one_partition_%0d", count), bits);
    for (int unsigned i = 0; i < count; i++) j.add(partition);
    return j;
  endfunction

  // Shuffled tuples with a given count per partition
  function automatic part_job job_counts(string name, int unsigned bits, int unsigned counts[$]);
    part_job j = new(name, bits);
    int unsigned order[$];
    foreach (counts[p]) for (int unsigned k = 0; k < counts[p]; k++) order.push_back(p);
    order.shuffle();
    foreach (order[i]) j.add(order[i]);
    return j;
  endfunction

  function automatic part_job job_pattern(string name, int unsigned bits, int unsigned pattern[$],
                                          int unsigned repeats);
    part_job j = new(name, bits);
    for (int unsigned r = 0; r < repeats; r++) foreach (pattern[i]) j.add(pattern[i]);
    return j;
  endfunction

  task automatic run_directed();
    part_job j;
    int unsigned counts[$];

    j = new("count_0", 3);
    run_job(j);

    j = new("count_1", 8);
    j.add(200);
    run_job(j);

    run_job(job_one_partition(8, 1001, 37));
    run_job(job_one_partition(1, 6, 1));

    // Odd counts and empty partitions between them
    counts.delete();
    for (int unsigned p = 0; p < 16; p++) counts.push_back((p % 3 == 0) ? 0 : 2 * p + 1);
    run_job(job_counts("odd_counts", 4, counts));

    // Partitions of 0 to 3 tuples, so most 64-byte blocks hold several partitions
    for (int unsigned round = 0; round < 3; round++) begin
      counts.delete();
      for (int unsigned p = 0; p < 32; p++) counts.push_back($urandom_range(0, 3));
      run_job(job_counts($sformatf("block_boundaries_%0d", round), 5, counts));
    end

    // Only a few partitions used at eight bits
    counts.delete();
    for (int unsigned p = 0; p < 256; p++)
      counts.push_back((p % 29 == 5) ? $urandom_range(1, 9) : 0);
    run_job(job_counts("sparse_bits8", 8, counts));

    // One bit, and the forwarding distances of one and two tuples
    j = new("bits_1", 1);
    j.add_random(301, 5);
    run_job(j);
    run_job(job_pattern("pattern_abab", 2, '{1, 2, 1, 2}, 40));
    run_job(job_pattern("pattern_aab", 2, '{3, 3, 0}, 41));
    run_job(job_pattern("pattern_abca", 3, '{5, 6, 7, 5, 5, 6}, 27));
    j = new("runs", 8);
    j.add_random(3000, 9);
    run_job(j);

    // Starts and ends past 16 bits, with an odd total
    j = new("above_16_bits", 4);
    j.add_random(70_001, 40);
    j.gap_permille = 0;
    run_job(j);

    // The input changes between the passes
    j = new("mismatch_moved", 3);
    j.add_random(203, 3);
    for (int unsigned k = 0; k < 20; k++) begin
      j.second_pass[$urandom_range(0, 202)] = $urandom_range(0, 7);
    end
    run_job(j);
    j = new("mismatch_into_empty", 4);
    for (int unsigned i = 0; i < 50; i++) j.add((i % 2 == 0) ? 3 : 9);
    for (int unsigned i = 40; i < 50; i++) j.second_pass[i] = 12;
    run_job(j);

    // A job of another kind leaves the unit idle
    @(negedge clk);
    fe_unit_job.opcode = HJ_OP_BUILD;
    fe_unit_job_start  = 1'b1;
    @(negedge clk);
    fe_unit_job_start = 1'b0;
    repeat (10) begin
      @(negedge clk);
      checks++;
      if (!part_fe_idle || part_out_line_valid || part_hash_ready)
        fail("unit active in a BUILD job");
    end

    // Aborts, each followed at once by a clean job
    for (int unsigned where = 0; where < 3; where++) begin
      j = new($sformatf("aborted_%0d", where), 8);
      j.add_random(2000, 4);
      run_aborted_job(j, where);
      j = new($sformatf("after_abort_%0d", where), 6);
      j.add_random(500, 3);
      run_job(j);
    end
  endtask

  // Reset in the second pass, then a job started in the first cycle after it
  task automatic run_reset();
    part_job j = new("reset_mid_job", 7);
    j.add_random(1500, 3);
    start_job(j);
    fork
      begin
        drive_pass(0);
        wait_pass(1);
        drive_pass(1);
      end
      begin
        while (passes_done == 0) @(negedge clk);
        repeat ($urandom_range(20, 300)) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    idle_inputs();
    job_open = 0;
    expected.delete();
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (part_out_line_valid || part_fe_pass_done) fail("output during reset");
    end
    rst_n = 1'b1;
    j = new("after_reset", 8);
    j.add_random(700, 2);
    run_job(j);
  endtask

  // Rate of each pass with no gaps and the output always ready
  task automatic run_rate();
    part_job j = new("rate", 8);
    real rate[2];
    j.add_random(RateTuples, 1);
    j.gap_permille   = 0;
    j.ready_permille = 1000;
    start_job(j);
    drive_pass(0);
    rate[0] = real'(accepted) / real'(last_accept_cycle - first_accept_cycle + 1);
    wait_pass(1);
    drive_pass(1);
    rate[1] = real'(accepted) / real'(last_accept_cycle - first_accept_cycle + 1);
    wait_pass(2);
    wait_idle();
    job_open = 0;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      $display("RATE pass %0d: %0d tuples into 256 partitions, %.4f tuples per cycle (target %.1f)",
               pass + 1, RateTuples, rate[pass], RateTarget);
      checks++;
      if (rate[pass] < RateTarget) fail($sformatf("pass %0d rate %.3f", pass + 1, rate[pass]));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    fe_unit_job = '0;
    fe_unit_abort = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_directed();
    run_reset();
    for (int unsigned n = 0; n < RandomJobs; n++) begin
      automatic part_job j = new($sformatf("random_%0d", n), $urandom_range(1, 8));
      j.add_random($urandom_range(0, 4000), $urandom_range(1, 6));
      if ($urandom_range(0, 3) == 0) begin
        for (int unsigned k = 0; k < 5; k++) begin
          if (j.tuples.size() != 0) begin
            j.second_pass[$urandom_range(0, j.tuples.size()-1)] =
                $urandom_range(0, j.partitions() - 1);
          end
        end
      end
      run_job(j);
    end
    run_rate();

    repeat (10) @(negedge clk);
    $display("%0d checks, %0d errors, %0d assertion failures", checks, errors,
             u_dut.u_partition_checker.failures);
    if ((errors == 0) && (checks > 0) && (u_dut.u_partition_checker.failures == 0)) begin
      $display("PASSED");
    end else begin
      $display("FAILED");
    end
    $finish;
  end

endmodule

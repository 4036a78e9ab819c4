// Error responses, reset, ring control and registers

// A mid-input range of 64 bytes of a relation
function automatic fx_hj_range_t fx_hj_mid_range(bit [47:0] base, int unsigned count, int unsigned percent);
  bit [47:0] at = (base + (64'(count) * 16 * percent / 100)) & ~48'h3f;
  return fx_hj_error_rules::range(at, at + 64);
endfunction

// Read errors with reads outstanding, each job followed at once by the next
class fx_hj_test_read_error extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    bit [47:0] build;
    bit [47:0] probe;
    bit [47:0] bad_build;
    bit [47:0] part;
    fx_hj_job jobs[$];

    random_keys(3000, 4000, keys);
    build = env.relation(keys);
    random_keys(6000, 8000, probe_keys);
    probe = env.relation(probe_keys);
    bad_build = random_relation(3000, 4000);
    part = random_relation(5000);
    jobs.push_back(env.job(env.build_desc(build, 3000)));
    env.run_jobs(jobs);

    for (int round = 0; round < 2; round++) begin
      jobs.delete();
      env.rules.input_reads.push_back(fx_hj_mid_range(probe, 6000, round == 0 ? 40 : 90));
      env.rules.input_reads.push_back(fx_hj_mid_range(bad_build, 3000, round == 0 ? 50 : 5));
      env.rules.input_reads.push_back(fx_hj_mid_range(part, 5000, round == 0 ? 60 : 99));
      jobs.push_back(env.job(env.probe_desc(probe, 6000, 0, 32 * 30000)));
      jobs.push_back(env.job(env.probe_desc(random_relation(700, 8000), 700, 0, 32 * 4000)));
      jobs.push_back(env.job(env.build_desc(bad_build, 3000)));
      jobs.push_back(env.job(env.probe_desc(random_relation(300, 8000), 300, 2, 16 * 300)));
      jobs.push_back(env.job(env.build_desc(build, 3000)));
      jobs.push_back(env.job(env.partition_desc(part, 5000, 1, 8, 3)));
      jobs.push_back(env.job(env.partition_desc(random_relation(777), 777, 1, 8, 3)));
      jobs.push_back(env.job(env.probe_desc(probe, 6000, 1, 16 * 6000)));
      env.run_jobs(jobs);
      env.rules.clear();
      foreach (jobs[i]) if (jobs[i].read_error_seen) begin
        $display("job %0d met its read error with %0d reads behind it", jobs[i].serial, jobs[i].reads_behind_error);
        if (round == 0 && jobs[i].reads_behind_error == 0)
          fx_hj_report::error($sformatf("job %0d met its read error with no read outstanding behind it", jobs[i].serial));
      end
    end
  endtask
endclass

class fx_hj_test_write_error extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    bit [47:0] build;
    bit [47:0] probe;
    bit [47:0] part;
    fx_hj_desc_t inner;
    fx_hj_desc_t partition;
    fx_hj_job jobs[$];

    random_keys(3000, 3000, keys);
    build = env.relation(keys);
    probe = env.relation(keys);
    part = random_relation(5000);
    jobs.push_back(env.job(env.build_desc(build, 3000)));
    env.run_jobs(jobs);

    for (int round = 0; round < 2; round++) begin
      jobs.delete();
      inner = env.probe_desc(probe, 3000, 0, 32 * 20000);
      partition = env.partition_desc(part, 5000, 1, 6, 9);
      env.rules.output_writes.push_back(fx_hj_mid_range(inner.output_base, 3000 * 2, round == 0 ? 30 : 95));
      if (round == 0) env.rules.output_writes.push_back(fx_hj_mid_range(partition.output_base, 5000, 50));
      else env.rules.output_writes.push_back(fx_hj_error_rules::range(partition.table_base, partition.table_base + 64));
      jobs.push_back(env.job(inner));
      jobs.push_back(env.job(env.probe_desc(random_relation(500, 3000), 500, 0, 32 * 3000)));
      jobs.push_back(env.job(partition));
      jobs.push_back(env.job(env.partition_desc(random_relation(900), 900, 0, 4, 0)));
      jobs.push_back(env.job(env.probe_desc(probe, 3000, 2, 16 * 3000)));
      env.run_jobs(jobs);
      env.rules.clear();
    end
  endtask
endclass

// Reset of the block alone in mid-job, then a register access, the ring
// enable and the doorbell from the first cycle after reset
class fx_hj_test_reset extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  // AR and AW with W presented before release must be taken in the first
  // cycle after the block leaves reset
  task access_at_release(bit [47:0] sq_base);
    int unsigned ar_edge = 0;
    int unsigned aw_edge = 0;
    int unsigned w_edge = 0;
    int unsigned edge_count = 0;
    bit [31:0] id;
    virtual fx_hj_axil_if lite = env.lite;
    env.drv.lock.get();
    lite.arvalid <= 1;
    lite.araddr <= fx_hj_regs::Id;
    lite.rready <= 1;
    lite.awvalid <= 1;
    lite.awaddr <= fx_hj_regs::SqBaseLo;
    lite.wvalid <= 1;
    lite.wdata <= sq_base[31:0];
    lite.wstrb <= 4'hf;
    lite.bready <= 1;
    @(negedge env.axi.clk);
    env.axi.rst_n = 1;

    // The synchronizer releases at the second edge, so the first cycle
    // after release ends at the third
    while (ar_edge == 0 || aw_edge == 0 || w_edge == 0) begin
      @(posedge env.axi.clk);
      edge_count++;
      if (ar_edge == 0 && lite.arready === 1'b1) begin
        ar_edge = edge_count;
        lite.arvalid <= 0;
      end
      if (aw_edge == 0 && lite.awready === 1'b1) begin
        aw_edge = edge_count;
        lite.awvalid <= 0;
      end
      if (w_edge == 0 && lite.wready === 1'b1) begin
        w_edge = edge_count;
        lite.wvalid <= 0;
      end
      if (edge_count > 50) $fatal(1, "register port took no access within 50 cycles of reset");
    end
    if (ar_edge != 3 || aw_edge != 3 || w_edge != 3)
      fx_hj_report::error($sformatf("register accesses after reset taken at edges %0d, %0d and %0d after rst_n rose, not 3",
                                    ar_edge, aw_edge, w_edge));
    while (lite.rready || lite.bready) begin
      if (lite.rready && lite.rvalid === 1'b1) begin
        id = lite.rdata;
        lite.rready <= 0;
      end
      if (lite.bready && lite.bvalid === 1'b1) lite.bready <= 0;
      if (lite.rready || lite.bready) @(posedge env.axi.clk);
      if (++edge_count > 100) $fatal(1, "no register response after reset");
    end
    if (id !== fx_hj_regs::IdValue) fx_hj_report::error($sformatf("ID read after reset gave 0x%08h", id));
    env.drv.lock.put();
  endtask

  task reset_during(fx_hj_job jobs[$], int unsigned reads_before);
    bit [47:0] sq = env.alloc(64 * 16);
    bit [47:0] cq = env.alloc(32 * 16);
    fx_hj_job after[$];
    fx_hj_desc_t d;
    bit [63:0] keys[$];

    env.agent.post(jobs);
    while (jobs[0].reads < reads_before) @(posedge env.axi.clk);
    repeat ($urandom_range(30)) @(posedge env.axi.clk);

    // Reset, and the next job waiting in the new ring
    env.agent.pause();
    @(negedge env.axi.clk);
    env.axi.rst_n = 0;
    repeat (5) @(negedge env.axi.clk);
    env.write_off_lost();
    access_at_release(sq);

    env.agent.sq_base = sq;
    env.agent.cq_base = cq;
    env.agent.sq_log = 4;
    env.agent.cq_log = 4;
    env.drv.write(fx_hj_regs::SqBaseHi, {16'd0, sq[47:32]});
    env.drv.write(fx_hj_regs::SqSize, 4);
    env.drv.write(fx_hj_regs::CqBaseLo, cq[31:0]);
    env.drv.write(fx_hj_regs::CqBaseHi, {16'd0, cq[47:32]});
    env.drv.write(fx_hj_regs::CqSize, 4);
    random_keys(200, 100, keys);
    d = env.probe_desc(env.relation(keys), 200, 2, 16 * 200);
    after.push_back(env.job(d));
    d = env.build_desc(env.relation(keys), 200);
    after.push_back(env.job(d));
    d = env.probe_desc(env.relation(keys), 200, 0, 32 * 2000);
    after.push_back(env.job(d));
    env.agent.enable();
    env.agent.post(after);
    env.wait_checked(after);
  endtask

  virtual task body();
    bit [63:0] keys[$];
    fx_hj_job jobs[$];
    random_keys(6000, 3000, keys);
    jobs.push_back(env.job(env.build_desc(env.relation(keys), 6000)));
    reset_during(jobs, 3);
    jobs.delete();
    jobs.push_back(env.job(env.partition_desc(random_relation(20000), 20000, 1, 8, 0)));
    reset_during(jobs, 150);
    jobs.delete();
    jobs.push_back(env.job(env.build_desc(env.relation(keys), 6000)));
    env.run_jobs(jobs);
    jobs.delete();
    jobs.push_back(env.job(env.probe_desc(env.relation(keys), 6000, 0, 32 * 100000)));
    reset_during(jobs, 40);
  endtask
endclass

class fx_hj_test_enable_refused extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job jobs[$];
    fx_hj_job later[$];
    bit [31:0] head;
    bit [31:0] tail;
    bit [31:0] status;
    jobs.push_back(env.job(env.partition_desc(random_relation(6000), 6000, 1, 8, 0)));
    env.agent.post(jobs);
    while (jobs[0].reads == 0) @(posedge env.axi.clk);

    // ENABLE to 0 is taken and the running job still completes
    env.drv.write(fx_hj_regs::Ctrl, 0);
    env.drv.expect_reg(fx_hj_regs::Status, fx_hj_regs::Busy, '1, "BUSY while the job runs");
    env.drv.read(fx_hj_regs::SqHead, head);
    env.drv.read(fx_hj_regs::CqTail, tail);
    env.drv.write(fx_hj_regs::Ctrl, 1);
    env.drv.expect_reg(fx_hj_regs::Ctrl, 0, 1, "ENABLE after a refused write");
    env.drv.expect_reg(fx_hj_regs::Status, fx_hj_regs::Busy | fx_hj_regs::EnableRefused, '1, "ENABLE_REFUSED");
    env.drv.expect_reg(fx_hj_regs::SqHead, head, '1, "SQ_HEAD after a refused enable");
    env.drv.expect_reg(fx_hj_regs::CqTail, tail, '1, "CQ_TAIL after a refused enable");

    // No further fetch while ENABLE is 0
    later.push_back(env.job(env.build_desc(random_relation(10), 10)));
    env.agent.post(later);
    env.wait_checked(jobs);
    env.cycles(500);
    if (later[0].fetch_last_beat != 0) fx_hj_report::error("a descriptor was fetched while ENABLE was 0");
    env.drv.expect_reg(fx_hj_regs::Status, fx_hj_regs::EnableRefused, '1, "idle with ENABLE_REFUSED");

    // Accepted once idle
    env.agent.enable();
    env.drv.expect_reg(fx_hj_regs::Status, 0, '1, "after the enable");
    env.drv.expect_reg(fx_hj_regs::Ctrl, 1, 1, "ENABLE");
    env.drv.expect_reg(fx_hj_regs::SqHead, 0, '1, "SQ_HEAD after the enable");
    env.drv.expect_reg(fx_hj_regs::CqTail, 0, '1, "CQ_TAIL after the enable");
    later.delete();
    later.push_back(env.job(env.build_desc(random_relation(10), 10)));
    env.run_jobs(later);
  endtask
endclass

class fx_hj_test_fetch_error extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job jobs[$];
    fx_hj_job again[$];
    bit [47:0] in = random_relation(50, 20);
    env.drv.write(fx_hj_regs::IntEnable, 2);
    for (int i = 0; i < 3; i++) jobs.push_back(env.job(env.build_desc(in, 50)));
    env.rules.fetch_reads.push_back(fx_hj_error_rules::range(env.agent.sq_base + 64, env.agent.sq_base + 128));
    env.agent.post(jobs);
    while (env.mem.fetch_errors == 0) @(posedge env.axi.clk);
    env.cycles(400);
    if (jobs[0].outcome == null) fx_hj_report::error("the job ahead of the failed fetch did not complete");
    if (jobs[1].cpl_seen || jobs[2].cpl_seen) fx_hj_report::error("a job completed after the fetch error");
    env.drv.expect_reg(fx_hj_regs::Status, fx_hj_regs::FetchError | fx_hj_regs::TableValid, '1, "FETCH_ERROR");
    env.drv.expect_reg(fx_hj_regs::SqHead, 1, '1, "SQ_HEAD at the failed descriptor");
    env.drv.expect_reg(fx_hj_regs::IntStatus, 2, 2, "INT_STATUS.ERROR");
    if (env.axi.irq !== 1'b1) fx_hj_report::error("irq low with ERROR enabled and set");
    env.drv.write(fx_hj_regs::IntStatus, 3);
    env.drv.expect_reg(fx_hj_regs::IntStatus, 0, '1, "INT_STATUS after clearing");

    // Restart
    env.rules.clear();
    env.agent.disable_ring();
    env.agent.wait_idle();
    env.agent.enable();
    env.drv.expect_reg(fx_hj_regs::Status, fx_hj_regs::TableValid, '1, "STATUS after restart");
    again.push_back(env.job(jobs[1].desc));
    again.push_back(env.job(jobs[2].desc));
    env.run_jobs(again);
  endtask
endclass

class fx_hj_test_cpl_error extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job first[$];
    fx_hj_job second[$];
    fx_hj_job third[$];
    bit [47:0] in = random_relation(50, 20);
    env.drv.write(fx_hj_regs::IntEnable, 2);
    first.push_back(env.job(env.build_desc(in, 50)));
    env.run_jobs(first);
    env.cycles(100);
    env.drv.write(fx_hj_regs::IntStatus, 3);
    env.rules.cpl_writes.push_back(fx_hj_error_rules::range(env.agent.cq_base + 32, env.agent.cq_base + 64));
    second.push_back(env.job(env.probe_desc(in, 50, 0, 32 * 500)));
    env.run_jobs(second);
    env.cycles(200);
    if (!second[0].cpl_error) fx_hj_report::error("completion write was not the failed one");
    env.drv.expect_reg(fx_hj_regs::Status, fx_hj_regs::CplError | fx_hj_regs::TableValid, '1, "CPL_ERROR");
    env.drv.expect_reg(fx_hj_regs::CqTail, 2, '1, "CQ_TAIL past the failed entry");
    env.drv.expect_reg(fx_hj_regs::IntStatus, 2, 3, "ERROR and no COMPLETION after a failed completion write");
    env.drv.expect_reg(fx_hj_regs::JobsDone, 1, '1, "JOBS_DONE not counting the failed completion");
    if (env.axi.irq !== 1'b1) fx_hj_report::error("irq low with ERROR enabled and set");

    // The ring has stopped
    third.push_back(env.job(env.probe_desc(in, 50, 1, 16 * 50)));
    env.agent.post(third);
    env.cycles(600);
    if (third[0].fetch_last_beat != 0) fx_hj_report::error("a descriptor was fetched after the completion error");
    env.drv.expect_reg(fx_hj_regs::SqHead, 2, '1, "SQ_HEAD after the completion error");

    env.rules.clear();
    env.drv.write(fx_hj_regs::IntStatus, 3);
    env.agent.disable_ring();
    env.agent.wait_idle();
    env.agent.enable();
    third.delete();
    third.push_back(env.job(env.probe_desc(in, 50, 1, 16 * 50)));
    env.run_jobs(third);
    fetched_then_stopped(in);
  endtask

  // Two jobs posted together, the first completion failing. A descriptor
  // already fetched at the failure still runs and writes its completion, and
  // one not yet fetched is never fetched.
  task fetched_then_stopped(bit [47:0] in);
    fx_hj_job jobs[$];
    bit [31:0] done_before;
    // JOBS_DONE counts at the last completion's write response
    env.cycles(200);
    env.drv.read(fx_hj_regs::JobsDone, done_before);
    jobs.push_back(env.job(env.probe_desc(random_relation(2000, 20), 2000, 0, 32 * 8000)));
    jobs.push_back(env.job(env.probe_desc(in, 50, 2, 16 * 50)));
    env.rules.cpl_writes.push_back(fx_hj_error_rules::range(env.agent.cq_base + 32, env.agent.cq_base + 64));
    env.agent.post(jobs);
    while (!jobs[0].cpl_seen) @(posedge env.axi.clk);
    env.cycles(1500);
    if (jobs[1].fetch_last_beat != 0) begin
      $display("the next descriptor was fetched before the completion error, so it must complete");
      env.wait_checked(jobs[1:1]);
      env.drv.expect_reg(fx_hj_regs::JobsDone, done_before + 1, '1, "JOBS_DONE after the job fetched before the stop");
    end else begin
      $display("the next descriptor was not fetched before the completion error");
      env.drv.expect_reg(fx_hj_regs::JobsDone, done_before, '1, "JOBS_DONE after a failed completion");
    end
    env.drv.expect_reg(fx_hj_regs::Status, fx_hj_regs::CplError | fx_hj_regs::TableValid, '1, "CPL_ERROR");
    env.rules.clear();
    env.agent.disable_ring();
    env.agent.wait_idle();
    env.agent.enable();
  endtask
endclass

// Completion ring full: the engine waits for entries to come back
class fx_hj_test_cq_full extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.setup_rings(3, 1);
    body();
    env.finish();
  endtask

  virtual task body();
    fx_hj_job jobs[$];
    bit [47:0] in = random_relation(40, 20);
    env.agent.hold_cq = 1;
    for (int i = 0; i < 6; i++) jobs.push_back(env.job(env.build_desc(in, 40 - i)));
    env.agent.post(jobs);
    env.cycles(2000);
    if (env.mem.cpl_issued != 2)
      fx_hj_report::error($sformatf("%0d completions written into a ring of 2 with none returned", env.mem.cpl_issued));
    env.drv.expect_reg(fx_hj_regs::CqTail, 0, '1, "CQ_TAIL of a full ring");
    env.agent.release_held();
    env.cycles(1500);
    if (env.mem.cpl_issued != 4)
      fx_hj_report::error($sformatf("%0d completions after two entries came back, expected 4", env.mem.cpl_issued));
    env.agent.hold_cq = 0;
    env.wait_checked(jobs);
  endtask
endclass

class fx_hj_test_interrupt extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job jobs[$];
    bit [47:0] in = random_relation(20, 20);
    env.drv.expect_reg(fx_hj_regs::JobsDone, 0, '1, "JOBS_DONE after reset");
    jobs.push_back(env.job(env.build_desc(in, 20)));
    env.run_jobs(jobs);
    env.cycles(100);
    env.drv.expect_reg(fx_hj_regs::IntStatus, 1, '1, "COMPLETION");
    env.drv.expect_reg(fx_hj_regs::JobsDone, 1, '1, "JOBS_DONE");
    if (env.axi.irq !== 1'b0) fx_hj_report::error("irq high with interrupts disabled");
    env.drv.write(fx_hj_regs::IntEnable, 1);
    env.cycles(2);
    if (env.axi.irq !== 1'b1) fx_hj_report::error("irq low with COMPLETION set and enabled");
    env.drv.write(fx_hj_regs::IntEnable, 2);
    env.cycles(2);
    if (env.axi.irq !== 1'b0) fx_hj_report::error("irq high with only ERROR enabled");
    env.drv.write(fx_hj_regs::IntEnable, 3);
    env.drv.write(fx_hj_regs::IntStatus, 1);
    env.cycles(2);
    if (env.axi.irq !== 1'b0) fx_hj_report::error("irq high after COMPLETION was cleared");
    env.drv.expect_reg(fx_hj_regs::IntStatus, 0, '1, "INT_STATUS after clearing");

    // irq follows each completion
    for (int i = 0; i < 5; i++) begin
      jobs.delete();
      jobs.push_back(env.job(env.probe_desc(in, 20, i % 3, 4096)));
      env.agent.post(jobs);
      while (env.axi.irq !== 1'b1) @(posedge env.axi.clk);
      env.wait_checked(jobs);
      env.drv.write(fx_hj_regs::IntStatus, 1);
      env.cycles(2);
      if (env.axi.irq !== 1'b0) fx_hj_report::error("irq stayed high after clearing");
    end
    env.drv.expect_reg(fx_hj_regs::JobsDone, 6, '1, "JOBS_DONE after six jobs");
  endtask
endclass

class fx_hj_test_registers extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [7:0] listed[15] = '{fx_hj_regs::Ctrl, fx_hj_regs::Status, fx_hj_regs::IntStatus, fx_hj_regs::IntEnable,
                             fx_hj_regs::JobsDone, fx_hj_regs::SqBaseLo, fx_hj_regs::SqBaseHi, fx_hj_regs::SqSize,
                             fx_hj_regs::SqTail, fx_hj_regs::SqHead, fx_hj_regs::CqBaseLo, fx_hj_regs::CqBaseHi,
                             fx_hj_regs::CqSize, fx_hj_regs::CqHead, fx_hj_regs::CqTail};
    bit [7:0] unlisted[6] = '{8'h18, 8'h1c, 8'h34, 8'h54, 8'h80, 8'hfc};
    env.drv.expect_reg(fx_hj_regs::Id, fx_hj_regs::IdValue, '1, "ID");
    foreach (listed[i]) env.drv.expect_reg(listed[i], 0, '1, "reset value");
    foreach (unlisted[i]) begin
      env.drv.write(unlisted[i], '1);
      env.drv.expect_reg(unlisted[i], 0, '1, "unlisted offset");
    end
    env.drv.write(fx_hj_regs::SqBaseLo, 32'hffff_ffff);
    env.drv.expect_reg(fx_hj_regs::SqBaseLo, 32'hffff_ffc0, '1, "SQ_BASE_LO low bits");
    env.drv.write(fx_hj_regs::CqBaseLo, 32'h1234_567f);
    env.drv.expect_reg(fx_hj_regs::CqBaseLo, 32'h1234_5640, '1, "CQ_BASE_LO low bits");
    env.drv.write(fx_hj_regs::SqBaseHi, 32'h0000_abcd);
    env.drv.expect_reg(fx_hj_regs::SqBaseHi, 32'h0000_abcd, 32'h0000_ffff, "SQ_BASE_HI");
    env.drv.write(fx_hj_regs::IntEnable, 32'h3, 4'h0);
    env.drv.expect_reg(fx_hj_regs::IntEnable, 32'h3, 32'h3, "INT_ENABLE written with no strobe");
    env.drv.write(fx_hj_regs::IntEnable, 0);
    env.drv.write(fx_hj_regs::Id, 0);
    env.drv.expect_reg(fx_hj_regs::Id, fx_hj_regs::IdValue, '1, "ID after a write");
    env.drv.write(fx_hj_regs::Status, '1);
    env.drv.expect_reg(fx_hj_regs::Status, 0, '1, "STATUS after a write");
    env.drv.write(fx_hj_regs::SqTail, 32'h0000_0fff);
    env.drv.expect_reg(fx_hj_regs::SqTail, 32'h0000_0001, 32'h0000_0fff, "SQ_TAIL kept modulo a ring of 2");
    env.drv.write(fx_hj_regs::SqTail, 0);

    // Sizes read back as written
    env.drv.write(fx_hj_regs::SqSize, 9);
    env.drv.expect_reg(fx_hj_regs::SqSize, 9, 32'hf, "SQ_SIZE");
    env.drv.write(fx_hj_regs::CqSize, 15);
    env.drv.expect_reg(fx_hj_regs::CqSize, 15, 32'hf, "CQ_SIZE written as 15");

    // Ring sizes out of range act as 1 and 12: a ring of 0 holds two slots
    env.setup_rings(0, 0);
    env.drv.expect_reg(fx_hj_regs::SqSize, 0, 32'hf, "SQ_SIZE written as 0");
    env.drv.expect_reg(fx_hj_regs::CqSize, 0, 32'hf, "CQ_SIZE written as 0");
    begin
      fx_hj_job jobs[$];
      bit [47:0] in = random_relation(8, 4);
      for (int i = 0; i < 5; i++) begin
        jobs.delete();
        jobs.push_back(env.job(env.build_desc(in, 8)));
        env.run_jobs(jobs);
      end

      // Rings of 4,096, one set as 15 and taken as 12
      env.setup_rings(15, 12);
      env.drv.expect_reg(fx_hj_regs::SqSize, 15, 32'hf, "SQ_SIZE written as 15");
      env.drv.expect_reg(fx_hj_regs::CqSize, 12, 32'hf, "CQ_SIZE");
      env.drv.expect_reg(fx_hj_regs::SqHead, 0, '1, "SQ_HEAD of a new ring");
      for (int i = 0; i < 3; i++) begin
        jobs.delete();
        repeat (20) jobs.push_back(env.job(env.probe_desc(in, 8, i, 4096)));
        env.run_jobs(jobs);
      end
    end
    cq_head_returns();
    env.finish();
  endtask

  // Hand back entries of a ring of four by CQ_HEAD and count the
  // completions that follow each write
  task return_entries(bit [31:0] head, longint unsigned returned, longint unsigned want_issued, string what);
    env.agent.consumed = returned;
    env.mem.cq_released = returned;
    env.drv.write(fx_hj_regs::CqHead, head);
    env.cycles(1500);
    if (env.mem.cpl_issued != want_issued)
      fx_hj_report::error($sformatf("%s: %0d completions written, expected %0d", what, env.mem.cpl_issued, want_issued));
    env.drv.expect_reg(fx_hj_regs::CqTail, 32'(want_issued % 4), '1, what);
  endtask

  task cq_head_returns();
    fx_hj_job jobs[$];
    bit [47:0] in = random_relation(20, 10);
    env.setup_rings(4, 2);
    env.agent.hold_cq = 1;
    for (int i = 0; i < 12; i++) jobs.push_back(env.job(env.build_desc(in, 20 - i)));
    env.agent.post(jobs);
    env.cycles(2000);
    if (env.mem.cpl_issued != 4)
      fx_hj_report::error($sformatf("%0d completions written into a ring of 4 with none returned", env.mem.cpl_issued));

    // Head 1 returns entry 0, head 3 then entries 1 and 2, and a head equal
    // to CQ_TAIL on the full ring returns all four
    return_entries(1, 1, 5, "CQ_HEAD 1 on a full ring");
    return_entries(3, 3, 7, "CQ_HEAD 3 with entries 1 to 3 and 0 written");
    return_entries(3, 7, 11, "CQ_HEAD equal to CQ_TAIL on a full ring");
    env.agent.hold_cq = 0;
    env.wait_checked(jobs);
  endtask
endclass

// Random jobs with read and write errors and resets of the block among them
class fx_hj_test_random_errors extends fx_hj_test_random_mix;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  // A 64-byte line that lies wholly inside [lo, hi), or none
  function bit pick_line(bit [47:0] lo, bit [47:0] hi, output fx_hj_range_t r);
    bit [47:0] first = (lo + 63) & ~48'h3f;
    if (hi < first + 64) return 0;
    r.lo = first + 64 * $urandom_range((hi - first) / 64 - 1);
    r.hi = r.lo + 64;
    return 1;
  endfunction

  function void add_error(ref fx_hj_desc_t d, input bit table_may_change);
    fx_hj_range_t in = fx_hj_ref_model::input_beats(d);
    fx_hj_range_t r;
    if (fx_hj_ref_model::decode_status(d) != StatusOk || d.count < 8) return;

    // Read errors on a PROBE only where the buffer holds every record
    if ($urandom_range(1) == 0) begin
      if (d.opcode == 3) begin
        d.flags = ($urandom_range(1) + 1) << 1;
        d.skip = 0;
        d.capacity = 16 * (d.count + 1);
        d.output_base = env.alloc(d.capacity);
      end
      if (pick_line(in.lo, in.hi, r)) env.rules.input_reads.push_back(r);
      return;
    end

    if (d.opcode == 1 && pick_line(d.output_base, d.output_base + 16 * d.count, r))
      env.rules.output_writes.push_back(r);
    if (d.opcode == 3 && !table_may_change) begin
      bit [255:0] records[$];
      int unsigned size;
      d.skip = 0;
      env.model.all_records(d, env.sb.shadow, records);
      size = fx_hj_ref_model::record_bytes(d);
      d.capacity = size * (records.size() + 1);
      d.output_base = env.alloc(d.capacity);
      if (env.model.table_valid && pick_line(d.output_base, d.output_base + size * records.size(), r))
        env.rules.output_writes.push_back(r);
    end
  endfunction

  virtual task body();
    int unsigned rounds = 30;
    int unsigned resets = 0;
    fx_hj_job resumes[$];
    void'($value$plusargs("ROUNDS=%d", rounds));
    repeat (800) pool_keys.push_back({$urandom, $urandom});
    for (int round = 0; round < rounds; round++) begin
      fx_hj_job jobs[$];
      bit build_ahead = 0;
      int unsigned n = $urandom_range(6, 1);
      if ($urandom_range(3) == 0) env.mem.set_backpressure(100);
      else env.mem.set_backpressure($urandom_range(95, 40), $urandom_range(40), $urandom_range(80));
      jobs = resumes;
      resumes.delete();
      repeat (n) begin
        fx_hj_desc_t d = random_desc();
        if ($urandom_range(2) == 0) add_error(d, build_ahead);
        if (d.opcode == 2) build_ahead = 1;
        jobs.push_back(env.job(d));
      end
      env.agent.post(jobs);
      if ($urandom_range(4) == 0) begin
        env.cycles($urandom_range(3000));
        env.reset_block($urandom_range(8, 1));
        env.wait_released();
        env.setup_rings(2, 2);
        resets++;
      end
      env.wait_checked(jobs);
      env.rules.clear();
      foreach (jobs[i]) begin
        if (jobs[i].lost) continue;
        if (jobs[i].outcome.cpl.status == StatusOutputFull && $urandom_range(3) != 0)
          resumes.push_back(env.job(env.resume_desc(jobs[i].desc, jobs[i].outcome.cpl)));
      end
    end
    env.mem.set_backpressure(100);
    $display("random errors: %0d rounds, %0d resets", rounds, resets);
  endtask
endclass

// A PROBE that stops OUTPUT_FULL with a read error on input after its stop,
// and with a write error on a record before it
class fx_hj_test_full_then_error extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  // The stopping tuple is the last of its page, so no burst holds it and
  // the tuples after it. Stops at tuples 3, 11 and 23 keep the input base
  // 64-byte aligned.
  task stop_then_read_error(bit [63:0] probe_keys[$], int unsigned join_kind, int unsigned stop_tuple,
                            int unsigned capacity, fx_hj_status_e want, bit write_error);
    fx_hj_desc_t d;
    fx_hj_job j;
    bit [47:0] next_page;
    bit [47:0] base = env.relation_in_page(probe_keys, 4096 - 16 * (stop_tuple + 1));

    d = env.probe_desc(base, probe_keys.size(), join_kind, capacity);
    next_page = (base + 4095) & ~48'hfff;
    env.rules.input_reads.push_back(fx_hj_error_rules::range(next_page + 64, next_page + 128));
    env.rules.input_reads.push_back(fx_hj_error_rules::range(next_page + 4096 + 1024, next_page + 4096 + 1088));
    if (write_error) env.rules.output_writes.push_back(fx_hj_error_rules::range(d.output_base + 64 * 20, d.output_base + 64 * 21));
    env.run_one(d, j);
    env.rules.clear();

    $display("PROBE join %0d stopping at tuple %0d: status %0d, read errors met %0b, write errors met %0b",
             join_kind, stop_tuple, j.outcome.cpl.status, j.read_error_seen, j.write_error_seen);
    if (j.outcome.cpl.status != want || (want == StatusOutputFull && j.outcome.cpl.tuples != stop_tuple))
      fx_hj_report::error($sformatf("the model gives %s for a PROBE meant to stop at tuple %0d with status %0d",
                                    fx_hj_cpl_string(j.outcome.cpl), stop_tuple, want));
    if (!j.read_error_seen)
      fx_hj_report::error("no error response reached the PROBE, so the read error after its stop was not exercised");
    if (write_error && !j.write_error_seen)
      fx_hj_report::error("no write error response reached the PROBE");
  endtask

  virtual task body();
    bit [63:0] key = {$urandom, $urandom};
    bit [63:0] keys[$];
    bit [63:0] payloads[$];
    bit [63:0] probe_keys[$];
    fx_hj_job jobs[$];

    // 300 copies of one key among 500 others
    random_keys(500, 0, keys);
    for (int i = 0; i < 300; i++) keys.push_back(key);
    keys.shuffle();
    jobs.push_back(env.job(env.build_desc(env.relation(keys), keys.size())));
    env.run_jobs(jobs);

    // INNER stopping in the records of tuple 3
    random_keys(3, 0, probe_keys);
    probe_keys.push_back(key);
    for (int i = 0; i < 700; i++) probe_keys.push_back(i % 3 == 0 ? keys[$urandom_range(keys.size() - 1)] : {$urandom, $urandom});
    stop_then_read_error(probe_keys, 0, 3, 32 * 100, StatusOutputFull, 0);

    // ANTI and SEMI stopping at tuples 11 and 23
    probe_keys.delete();
    random_keys(700, 0, probe_keys);
    stop_then_read_error(probe_keys, 2, 11, 16 * 11, StatusOutputFull, 0);
    probe_keys.delete();
    for (int i = 0; i < 700; i++) probe_keys.push_back(keys[$urandom_range(keys.size() - 1)]);
    stop_then_read_error(probe_keys, 1, 23, 16 * 23, StatusOutputFull, 0);

    // A write error on a record before the stop still ends it MEM_ERROR
    probe_keys.delete();
    random_keys(3, 0, probe_keys);
    probe_keys.push_back(key);
    for (int i = 0; i < 700; i++) probe_keys.push_back({$urandom, $urandom});
    stop_then_read_error(probe_keys, 0, 3, 32 * 100, StatusMemError, 1);
  endtask
endclass

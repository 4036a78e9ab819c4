// Tests where register writes meet the engine, and a stalled table write

class fx_hj_test_requests_meet extends fx_hj_test;
  bit stop;

  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job jobs[$];
    bit [47:0] in = random_relation(40, 30);

    // ENABLE to 0 while a descriptor's fetch is in flight: the descriptor
    // still runs and completes
    jobs.push_back(env.job(env.build_desc(in, 40)));
    env.agent.post(jobs);
    while (env.mem.fetch_inflight == 0) @(posedge env.axi.clk);
    env.drv.write(fx_hj_regs::Ctrl, 0);
    env.wait_checked(jobs);
    env.agent.wait_idle();
    env.drv.expect_reg(fx_hj_regs::SqHead, 1, '1, "SQ_HEAD after the fetch that met ENABLE 0");
    env.agent.enable();

    // Write-1-to-clear of COMPLETION as completions arrive. The register
    // block's checker holds the rule for a clear in the cycle of a set.
    stop = 0;
    fork
      while (!stop) env.drv.write(fx_hj_regs::IntStatus, 1);
    join_none
    jobs.delete();
    for (int i = 0; i < 40; i++) jobs.push_back(env.job(env.probe_desc(in + 16 * (i % 8), 1 + i % 3, i % 3, 4096)));
    env.run_jobs(jobs);
    stop = 1;
    env.cycles(20);

    // With no clear pending, the next completion leaves COMPLETION set
    jobs.delete();
    jobs.push_back(env.job(env.probe_desc(in, 40, 0, 4096)));
    env.run_jobs(jobs);
    env.cycles(100);
    env.drv.expect_reg(fx_hj_regs::IntStatus, 1, 1, "COMPLETION after the last job");
  endtask
endclass

// PARTITIONs of 256 partitions with the W channel mostly stalled, so that
// the partition table's lines wait for room toward the output unit
class fx_hj_test_table_write_stall extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job jobs[$];
    bit [47:0] in = random_relation(600);
    env.mem.w_ready_pct = 8;
    jobs.push_back(env.job(env.partition_desc(in, 600, 1, 8, 0)));
    jobs.push_back(env.job(env.partition_desc(in, 600, 0, 8, 56)));
    jobs.push_back(env.job(env.partition_desc(in, 37, 1, 8, 3)));
    env.run_jobs(jobs);
    env.mem.w_ready_pct = 100;
    jobs.delete();
    jobs.push_back(env.job(env.partition_desc(in, 600, 1, 8, 0)));
    env.run_jobs(jobs);
  endtask
endclass

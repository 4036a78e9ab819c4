// Rate and latency runs against the 150 ns memory with no backpressure

class fx_hj_test_perf extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
    env.sb.quiet = 1;
  endfunction

  function void report(string kind, string what, real value, real target, bit at_least, string unit);
    bit met = at_least ? value >= target : value <= target;
    $display("%s %s: %0.3f %s, target %s %0.3f, make hj-top-%s, %s", kind, what, value, unit,
             at_least ? "at least" : "at most", target, env.test_name, met ? "met" : "MISSED");
    if (!met) fx_hj_report::error($sformatf("%s target missed: %s", kind, what));
  endfunction

  function void distinct_keys(int unsigned n, ref bit [63:0] keys[$]);
    bit seen[bit [63:0]];
    while (keys.size() < n) begin
      bit [63:0] k = {$urandom, $urandom};
      if (!seen.exists(k)) begin
        seen[k] = 1;
        keys.push_back(k);
      end
    end
  endfunction
endclass

class fx_hj_test_rate_partition extends fx_hj_test_perf;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job j;
    longint unsigned pass1;
    longint unsigned pass2;
    env.run_one(env.partition_desc(random_relation(65536), 65536, 1, 8, 0), j);
    if (j.outcome.cpl.status != StatusOk) return;
    pass1 = j.table_first_aw - j.first_read;
    pass2 = j.last_write_beat - j.pass2_first_read + 1;
    $display("PARTITION pass 1: first input read at %0d, last input beat at %0d, first table write at %0d",
             j.first_read, j.last_pass1_beat, j.table_first_aw);
    $display("PARTITION pass 2: first input read at %0d, last line write beat at %0d", j.pass2_first_read,
             j.last_write_beat);
    report("RATE", "PARTITION pass 1, 65536 tuples, 256 partitions, HASH, first input read to first table write",
           65536.0 / pass1, 0.9, 1, "tuples per cycle");
    report("RATE", "PARTITION pass 2, first input read to last line write beat", 65536.0 / pass2, 0.9, 1,
           "tuples per cycle");
  endtask
endclass

class fx_hj_test_rate_build extends fx_hj_test_perf;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    fx_hj_job j;
    distinct_keys(8192, keys);
    env.run_one(env.build_desc(env.relation(keys), 8192), j);
    report("RATE", "BUILD of 8192 distinct keys, first input read to completion write",
           8192.0 / (j.cpl_aw - j.first_read), 0.9, 1, "tuples per cycle");
  endtask
endclass

class fx_hj_test_rate_probe extends fx_hj_test_perf;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    fx_hj_job j;
    distinct_keys(8192 + 32768, keys);
    for (int i = 0; i < 65536; i++)
      probe_keys.push_back(i % 2 == 0 ? keys[$urandom_range(8191)] : keys[8192 + i / 2]);
    probe_keys.shuffle();
    keys = keys[0:8191];
    env.run_one(env.build_desc(env.relation(keys), 8192), j);
    env.run_one(env.probe_desc(env.relation(probe_keys), 65536, 0, 32 * 65536), j);
    report("RATE", "PROBE of 65536 tuples, half matching, INNER, first input read to last record write beat",
           65536.0 / (j.last_write_beat - j.first_read + 1), 0.9, 1, "probe tuples per cycle");
  endtask
endclass

class fx_hj_test_rate_matches extends fx_hj_test_perf;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    bit [63:0] key = {$urandom, $urandom};
    fx_hj_job j;
    repeat (8192) keys.push_back(key);
    env.run_one(env.build_desc(env.relation(keys), 8192), j);
    keys = '{key};
    env.run_one(env.probe_desc(env.relation(keys), 1, 0, 32 * 8192), j);
    report("RECORDS", $sformatf("INNER records of one probe tuple with 8192 matches, %0d write beats from %0d to %0d",
                                j.write_beats, j.first_write_beat, j.last_write_beat),
           real'(j.write_beats) / (j.last_write_beat - j.first_write_beat + 1), 1.0, 1, "records per cycle");
  endtask
endclass

class fx_hj_test_latency_probe extends fx_hj_test_perf;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    fx_hj_job j;
    distinct_keys(1000, keys);
    env.run_one(env.build_desc(env.relation(keys), 1000), j);
    env.cycles(500);
    keys = '{keys[417]};
    env.run_one(env.probe_desc(env.relation(keys), 1, 0, 4096), j);
    report("LATENCY", $sformatf("idle PROBE of one matching tuple, descriptor last beat at %0d to completion write at %0d",
                                j.fetch_last_beat, j.cpl_aw),
           real'(j.cpl_aw - j.fetch_last_beat), 200, 0, "cycles");
  endtask
endclass

// A long mix of jobs with random sizes, modes and backpressure
class fx_hj_test_random_mix extends fx_hj_test;
  bit [63:0] pool_keys[$];

  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.setup_rings(2, 2);
    body();
    env.finish();
  endtask

  // Two jobs in five read a relation that starts in the high half of a beat
  function bit [47:0] pool_relation(int unsigned n, int unsigned spread);
    bit [63:0] keys[$];
    repeat (n) keys.push_back($urandom_range(99) < spread ? {$urandom, $urandom} :
                              pool_keys[$urandom_range(pool_keys.size() - 1)]);
    return env.relation_at_offset(keys, $urandom_range(4) < 2 ? 16 : 32 * $urandom_range(1));
  endfunction

  function fx_hj_desc_t random_desc();
    fx_hj_desc_t d;
    int unsigned n = $urandom_range(9) == 0 ? $urandom_range(3) : $urandom_range(2500);
    case ($urandom_range(9))
      0, 1, 2: begin
        int unsigned bits = $urandom_range(8, 1);
        d = env.partition_desc(pool_relation(n, 100), n, $urandom_range(1), bits, $urandom_range(64 - bits));
      end
      3, 4: begin
        if ($urandom_range(15) == 0) n = $urandom_range(8300, 8193);
        d = env.build_desc(pool_relation(n < 8193 ? n : 8192, 20), n < 8193 ? n : 8192);
        d.count = n;
      end
      default: begin
        int unsigned join_kind = $urandom_range(2);
        int unsigned size = join_kind == 0 ? 32 : 16;
        longint unsigned records = $urandom_range(3) == 0 ? $urandom_range(60, 1) : 4 * n + 8;
        d = env.probe_desc(pool_relation(n, 40), n, join_kind, size * records + ($urandom_range(3) == 0 ? $urandom_range(size - 1) : 0),
                           $urandom_range(5) == 0 ? $urandom_range(4) : 0);
      end
    endcase
    if ($urandom_range(24) == 0) d.input_base |= 64'($urandom_range(15, 1));
    return d;
  endfunction

  virtual task body();
    int unsigned rounds = 30;
    fx_hj_job resumes[$];
    void'($value$plusargs("ROUNDS=%d", rounds));
    repeat (800) pool_keys.push_back({$urandom, $urandom});
    for (int round = 0; round < rounds; round++) begin
      fx_hj_job jobs[$];
      int unsigned n = $urandom_range(8, 1);
      if ($urandom_range(3) == 0) env.mem.set_backpressure(100);
      else env.mem.set_backpressure($urandom_range(95, 40), $urandom_range(40), $urandom_range(80));
      jobs = resumes;
      resumes.delete();
      repeat (n) jobs.push_back(env.job(random_desc()));
      env.run_jobs(jobs);
      foreach (jobs[i]) begin
        fx_hj_cpl_t c = jobs[i].outcome.cpl;
        if (c.status == StatusOutputFull && $urandom_range(3) != 0) begin
          resumes.push_back(env.job(env.resume_desc(jobs[i].desc, c)));
        end
      end
    end
    env.mem.set_backpressure(100);
  endtask
endclass

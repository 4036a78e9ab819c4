// Directed tests of the jobs, chosen by +TEST=<name>

class fx_hj_test;
  fx_hj_env env;

  function new(fx_hj_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  virtual task run();
    env.setup_rings();
    body();
    env.finish();
  endtask

  static function void random_keys(int unsigned n, int unsigned pool, ref bit [63:0] keys[$]);
    for (int unsigned i = 0; i < n; i++)
      keys.push_back(pool == 0 ? {$urandom, $urandom} : 64'h5eed_0000_0000_0000 + $urandom_range(pool - 1));
  endfunction

  function bit [47:0] random_relation(int unsigned n, int unsigned pool = 0);
    bit [63:0] keys[$];
    random_keys(n, pool, keys);
    return env.relation(keys);
  endfunction

  // A build and PROBEs of each join kind
  task join_round(bit [47:0] build_base, int unsigned build_count, bit [47:0] probe_base, int unsigned probe_count,
                  int unsigned capacity_records = 0);
    fx_hj_job jobs[$];
    jobs.push_back(env.job(env.build_desc(build_base, build_count)));
    for (int k = 0; k < 3; k++) begin
      longint unsigned size = k == 0 ? 32 : 16;
      longint unsigned records = capacity_records != 0 ? capacity_records : (k == 0 ? 4 * probe_count + 4 : probe_count + 1);
      jobs.push_back(env.job(env.probe_desc(probe_base, probe_count, k, size * records)));
    end
    env.run_jobs(jobs);
  endtask
endclass

class fx_hj_test_smoke extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [47:0] build = random_relation(100, 60);
    bit [47:0] probe = random_relation(150, 90);
    fx_hj_job jobs[$];
    join_round(build, 100, probe, 150);
    jobs.push_back(env.job(env.partition_desc(probe, 150, 1, 4, 7)));
    jobs.push_back(env.job(env.partition_desc(build, 100, 0, 2, 0)));
    env.run_jobs(jobs);
  endtask
endclass

// Partitions of a few tuples each, so that starts fall inside 64-byte blocks
class fx_hj_test_partition_boundaries extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int round = 0; round < 12; round++) begin
      int unsigned bits = round < 6 ? 2 : 3;
      bit [63:0] keys[$];
      fx_hj_job jobs[$];
      for (int p = 0; p < (1 << bits); p++) begin
        int unsigned n = $urandom_range(9);
        repeat (n) keys.push_back(({$urandom, $urandom} << bits) | p);
      end
      keys.shuffle();
      jobs.push_back(env.job(env.partition_desc(env.relation(keys), keys.size(), 0, bits, 0)));
      env.run_jobs(jobs);
    end
  endtask
endclass

class fx_hj_test_partition_one extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] radix_keys[$];
    bit [63:0] hash_keys[$];
    fx_hj_job jobs[$];
    repeat (1001) radix_keys.push_back({$urandom, $urandom} & ~64'hff | 64'd200);
    // CRC bits 19:12 all 0x5a
    repeat (777) hash_keys.push_back(env.model.key_for_crc({$urandom, $urandom} & ~(64'hff << 12) | (64'h5a << 12)));
    jobs.push_back(env.job(env.partition_desc(env.relation(radix_keys), radix_keys.size(), 0, 8, 0)));
    jobs.push_back(env.job(env.partition_desc(env.relation(hash_keys), hash_keys.size(), 1, 8, 12)));
    jobs.push_back(env.job(env.partition_desc(env.relation(radix_keys), radix_keys.size(), 0, 1, 63)));
    env.run_jobs(jobs);
  endtask
endclass

class fx_hj_test_partition_empty extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    fx_hj_job jobs[$];
    bit [63:0] keys[$];
    repeat (37) keys.push_back(64'($urandom_range(255)) << 20);
    jobs.push_back(env.job(env.partition_desc(env.relation(keys), 37, 0, 8, 20)));
    jobs.push_back(env.job(env.partition_desc(env.relation(keys), 37, 0, 8, 0)));
    jobs.push_back(env.job(env.partition_desc(random_relation(5), 0, 1, 8, 3)));
    jobs.push_back(env.job(env.partition_desc(random_relation(3), 3, 1, 6, 30)));
    env.run_jobs(jobs);
  endtask
endclass

class fx_hj_test_counts extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    int unsigned counts[6] = '{0, 1, 3, 17, 999, 2};
    bit [47:0] build = random_relation(1000, 20);
    bit [47:0] probe = random_relation(1000, 30);
    foreach (counts[i]) begin
      fx_hj_job jobs[$];
      jobs.push_back(env.job(env.partition_desc(build, counts[i], i % 2, 3, 5)));
      env.run_jobs(jobs);
      join_round(build, counts[i], probe, counts[i]);
      join_round(build, counts[(i + 2) % 6], probe, counts[(i + 3) % 6]);
    end
  endtask
endclass

class fx_hj_test_hash_modes extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    int unsigned bits[8] = '{1, 1, 8, 8, 8, 4, 3, 8};
    int unsigned shifts[8] = '{0, 63, 0, 28, 56, 13, 61, 36};
    bit [47:0] base = random_relation(300);
    for (int hash = 0; hash < 2; hash++) begin
      fx_hj_job jobs[$];
      foreach (bits[i]) jobs.push_back(env.job(env.partition_desc(base, 300, hash, bits[i], shifts[i])));
      env.run_jobs(jobs);
    end
  endtask
endclass

// The input is changed when the first beat of the partition table write is seen
class fx_hj_test_count_mismatch extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  task one(int unsigned mode);
    bit [63:0] keys[$];
    bit [47:0] base;
    fx_hj_job j;
    fx_hj_job jobs[$];
    random_keys(400, 0, keys);
    base = env.relation(keys);
    j = env.job(env.partition_desc(base, 400, 0, 3, 0));
    for (int i = 0; i < 12; i++) begin
      int unsigned index = $urandom_range(399);
      bit [63:0] key = keys[index];
      case (mode)
        0: key[2:0] = 0;
        1: key[63:3] = ~key[63:3];
        default: key[2:0] = key[2:0] + 1;
      endcase
      j.change_addr.push_back(base + 16 * index);
      j.change_tuple.push_back({64'hc4a9_6ed0_0000_0000 + index, key});
    end
    jobs.push_back(j);
    // A clean job right behind it must see nothing of the dropped tuples
    jobs.push_back(env.job(env.partition_desc(random_relation(99), 99, 1, 5, 3)));
    env.run_jobs(jobs);
  endtask

  virtual task body();
    for (int mode = 0; mode < 3; mode++) one(mode);
  endtask
endclass

// Keys whose CRC bits 63:52 are equal fill a bucket line and chain on
class fx_hj_test_bucket_overflow extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] build_keys[$];
    bit [63:0] probe_keys[$];
    bit [11:0] bucket = $urandom;
    bit [15:0] tag = $urandom;
    bit [47:0] build;
    bit [47:0] probe;

    // Forty keys of one bucket, some of them twice
    for (int i = 0; i < 40; i++) build_keys.push_back(env.model.key_for_crc({bucket, 16'(i * 7), 36'($urandom)}));
    for (int i = 0; i < 10; i++) build_keys.push_back(build_keys[$urandom_range(39)]);
    // Keys that share bucket and tag and differ below
    for (int i = 0; i < 12; i++) build_keys.push_back(env.model.key_for_crc({bucket, tag, 36'(i + 1)}));
    random_keys(500, 0, build_keys);
    build_keys.shuffle();

    foreach (build_keys[i]) if (i % 3 != 0) probe_keys.push_back(build_keys[i]);
    for (int i = 0; i < 20; i++) probe_keys.push_back(env.model.key_for_crc({bucket, tag, 36'(i + 100)}));
    for (int i = 0; i < 20; i++) probe_keys.push_back(env.model.key_for_crc({bucket, 16'($urandom), 36'($urandom)}));
    probe_keys.shuffle();

    build = env.relation(build_keys);
    probe = env.relation(probe_keys);
    join_round(build, build_keys.size(), probe, probe_keys.size());
  endtask
endclass

// Resume a PROBE until it finishes and collect every record once
class fx_hj_test_resume_base extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  // Records of a chain of resumed jobs, read back in order from their buffers
  task resume_chain(fx_hj_desc_t first, fx_hj_job others[$], int unsigned limit, output int unsigned jobs_run);
    fx_hj_desc_t d = first;
    bit [255:0] want[$];
    bit [255:0] got[$];
    int unsigned size = fx_hj_ref_model::record_bytes(first);
    env.model.all_records(first, env.sb.shadow, want);
    jobs_run = 0;
    forever begin
      fx_hj_job jobs[$];
      fx_hj_job j = env.job(d);
      fx_hj_cpl_t c;
      jobs.push_back(j);
      if (jobs_run == 0) foreach (others[i]) jobs.push_back(others[i]);
      env.run_jobs(jobs);
      jobs_run++;
      c = j.outcome.cpl;
      for (longint unsigned b = 0; b < c.bytes_written; b += size) begin
        bit [255:0] r = env.mem.image.get_beat(d.output_base + b);
        got.push_back(size == 32 ? r : {128'd0, r[128*((d.output_base + b) >> 4 & 1) +: 128]});
      end
      if (c.status != StatusOutputFull || jobs_run >= limit) break;
      d = env.resume_desc(d, c);
    end
    if (got.size() != want.size())
      fx_hj_report::error($sformatf("resumed PROBE gave %0d records in %0d jobs, expected %0d", got.size(), jobs_run,
                                    want.size()));
    foreach (want[i])
      if (i < got.size() && got[i] !== want[i]) begin
        fx_hj_report::error($sformatf("resumed PROBE record %0d is %064h, expected %064h", i, got[i], want[i]));
        break;
      end
    $display("resumed PROBE: %0d records in %0d jobs", got.size(), jobs_run);
  endtask
endclass

class fx_hj_test_many_matches extends fx_hj_test_resume_base;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] key = {$urandom, $urandom};
    bit [63:0] keys[$];
    bit [63:0] payloads[$];
    bit [47:0] build;
    fx_hj_job jobs[$];
    fx_hj_job none[$];
    int unsigned n;
    for (int i = 0; i < 8192; i++) begin
      keys.push_back(key);
      payloads.push_back(64'h9a11_0000_0000_0000 + i);
    end
    build = env.relation(keys, payloads);
    jobs.push_back(env.job(env.build_desc(build, 8192)));
    env.run_jobs(jobs);

    keys = '{key, key ^ 64'h1, key};
    resume_chain(env.probe_desc(env.relation(keys), 3, 0, 64 * 1024), none, 40, n);
    keys = '{key};
    resume_chain(env.probe_desc(env.relation(keys), 1, 0, 32 * 1000), none, 40, n);

    // A buffer below one record
    jobs.delete();
    jobs.push_back(env.job(env.probe_desc(env.relation(keys), 1, 0, 16)));
    jobs.push_back(env.job(env.probe_desc(env.relation(keys), 1, 1, 16)));
    env.run_jobs(jobs);
  endtask
endclass

class fx_hj_test_small_buffer extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [47:0] build = random_relation(50, 10);
    bit [47:0] probe = random_relation(40, 20);
    int unsigned caps[5] = '{0, 1, 15, 16, 31};
    fx_hj_job jobs[$];
    jobs.push_back(env.job(env.build_desc(build, 50)));
    foreach (caps[i]) for (int k = 0; k < 3; k++) jobs.push_back(env.job(env.probe_desc(probe, 40, k, caps[i])));
    for (int k = 0; k < 3; k++) jobs.push_back(env.job(env.probe_desc(probe, 40, k, 32)));
    for (int k = 0; k < 3; k++) jobs.push_back(env.job(env.probe_desc(probe, 40, k, 4096, 32'hffff_ffff)));
    env.run_jobs(jobs);
    worked_example();
  endtask

  // Build 5 (a), 7 (b), 5 (c) and probe 5 (x), 6 (y), 7 (z) one record at a time
  task worked_example();
    bit [63:0] build_keys[$] = '{64'd5, 64'd7, 64'd5};
    bit [63:0] build_payloads[$] = '{64'haaaa, 64'hbbbb, 64'hcccc};
    bit [63:0] probe_keys[$] = '{64'd5, 64'd6, 64'd7};
    bit [63:0] probe_payloads[$] = '{64'h1111, 64'h2222, 64'h3333};
    fx_hj_job j;
    fx_hj_desc_t d;
    env.run_one(env.build_desc(env.relation(build_keys, build_payloads), 3), j);
    d = env.probe_desc(env.relation(probe_keys, probe_payloads), 3, 0, 32);
    for (int step = 0; step < 4; step++) begin
      env.run_one(d, j);
      if (j.outcome.cpl.status != StatusOutputFull) break;
      d = env.resume_desc(d, j.outcome.cpl);
    end
    if (j.outcome.cpl.status != StatusOk) fx_hj_report::error("the worked example did not finish in three jobs");
  endtask
endclass

// No table after reset, after a failed BUILD, and a valid empty one
class fx_hj_test_no_table extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  task probe_all(bit [47:0] probe);
    fx_hj_job jobs[$];
    for (int k = 0; k < 3; k++) jobs.push_back(env.job(env.probe_desc(probe, 20, k, 4096)));
    env.run_jobs(jobs);
  endtask

  task table_valid(bit want);
    env.drv.expect_reg(fx_hj_regs::Status, want ? fx_hj_regs::TableValid : 0, fx_hj_regs::TableValid, "TABLE_VALID");
  endtask

  virtual task body();
    bit [47:0] build = random_relation(30, 10);
    bit [47:0] probe = random_relation(20, 10);
    fx_hj_job j;
    fx_hj_desc_t d;

    table_valid(0);
    probe_all(probe);
    env.run_one(env.build_desc(build, 30), j);
    table_valid(1);
    probe_all(probe);
    env.run_one(env.build_desc(build, 8193), j);
    table_valid(0);
    probe_all(probe);
    env.run_one(env.build_desc(build, 0), j);
    table_valid(1);
    probe_all(probe);
    d = env.build_desc(build | 48'h8, 30);
    env.run_one(d, j);
    table_valid(0);
    probe_all(probe);

    // A read error ends the BUILD with no table
    env.run_one(env.build_desc(build, 30), j);
    env.rules.input_reads.push_back(fx_hj_error_rules::range(build + 64, build + 96));
    env.run_one(env.build_desc(build, 30), j);
    env.rules.clear();
    table_valid(0);
    probe_all(probe);

    // Reset leaves no table
    env.run_one(env.build_desc(build, 30), j);
    env.reset_block();
    env.wait_released();
    env.setup_rings();
    table_valid(0);
    probe_all(probe);
  endtask
endclass

class fx_hj_test_table_full extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    bit [47:0] build;
    fx_hj_job jobs[$];
    random_keys(8193, 0, keys);
    build = env.relation(keys);
    for (int i = 0; i < 1000; i++) probe_keys.push_back(keys[$urandom_range(8192)]);
    random_keys(200, 0, probe_keys);
    jobs.push_back(env.job(env.build_desc(build, 8193)));
    jobs.push_back(env.job(env.probe_desc(env.relation(probe_keys), 1200, 0, 64 * 1024)));
    jobs.push_back(env.job(env.build_desc(build, 8192)));
    jobs.push_back(env.job(env.probe_desc(env.relation(probe_keys), 1200, 0, 64 * 1024)));
    jobs.push_back(env.job(env.probe_desc(env.relation(probe_keys), 1200, 2, 32 * 1024)));
    env.run_jobs(jobs);
  endtask
endclass

// Hundreds of small BUILDs that never touch the buckets of a large_base one
class fx_hj_test_stale_buckets extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] large_keys[$];
    bit used[4096];
    bit [11:0] free_buckets[$];
    bit [47:0] large_base;
    bit [63:0] small_keys[$];
    bit [63:0] probe_keys[$];
    fx_hj_job jobs[$];

    random_keys(8192, 0, large_keys);
    foreach (large_keys[i]) used[env.model.bucket_of(large_keys[i])] = 1;
    foreach (used[b]) if (!used[b]) free_buckets.push_back(b);
    $display("large_base BUILD leaves %0d of 4096 buckets empty", free_buckets.size());
    large_base = env.relation(large_keys);
    jobs.push_back(env.job(env.build_desc(large_base, 8192)));
    env.run_jobs(jobs);

    for (int round = 0; round < 20; round++) begin
      jobs.delete();
      for (int i = 0; i < 15; i++) begin
        small_keys.delete();
        repeat (2) small_keys.push_back(env.model.key_for_crc({free_buckets[$urandom_range(free_buckets.size() - 1)],
                                                               52'({$urandom, $urandom})}));
        jobs.push_back(env.job(env.build_desc(env.relation(small_keys), 2)));
      end
      env.run_jobs(jobs);
    end

    probe_keys = large_keys;
    probe_keys.push_back(small_keys[0]);
    probe_keys.push_back(small_keys[1]);
    jobs.delete();
    jobs.push_back(env.job(env.probe_desc(env.relation(probe_keys), probe_keys.size(), 0, 4096)));
    jobs.push_back(env.job(env.probe_desc(env.relation(probe_keys), probe_keys.size(), 1, 4096)));
    jobs.push_back(env.job(env.probe_desc(env.relation(probe_keys), probe_keys.size(), 2, 16 * probe_keys.size())));
    env.run_jobs(jobs);
  endtask
endclass

// OUTPUT_FULL in mid-stream, the next job at once, then the resumes
class fx_hj_test_output_full extends fx_hj_test_resume_base;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    fx_hj_job jobs[$];
    fx_hj_job next[$];
    int unsigned n;
    random_keys(2000, 1500, keys);
    jobs.push_back(env.job(env.build_desc(env.relation(keys), 2000)));
    env.run_jobs(jobs);
    random_keys(4000, 3000, probe_keys);
    for (int k = 0; k < 3; k++) begin
      bit [47:0] probe = env.relation(probe_keys);
      next.delete();
      next.push_back(env.job(env.probe_desc(random_relation(500, 3000), 500, k, 32 * 2000)));
      resume_chain(env.probe_desc(probe, 4000, k, (k == 0 ? 32 : 16) * 700), next, 40, n);
    end
  endtask
endclass

class fx_hj_test_invalid extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [47:0] in = random_relation(40, 10);
    bit [7:0] opcodes[3] = '{8'd0, 8'd4, 8'd255};
    fx_hj_desc_t d;
    fx_hj_desc_t cases[$];
    fx_hj_job jobs[$];

    // No table yet, so INVALID must win over NO_TABLE
    d = env.probe_desc(in, 10, 3, 4096);
    cases.push_back(d);
    d = env.probe_desc(in, 10, 0, 31);
    cases.push_back(d);
    foreach (cases[i]) jobs.push_back(env.job(cases[i]));
    env.run_jobs(jobs);
    cases.delete();
    jobs.delete();

    // Opcodes
    foreach (opcodes[i]) begin
      d = env.build_desc(in, 10);
      d.opcode = opcodes[i];
      cases.push_back(d);
    end

    // PARTITION fields
    for (int i = 0; i < 12; i++) begin
      d = env.partition_desc(in, 10, i % 2, 4, 2);
      case (i)
        0: d.input_base |= 64'h8;
        1: d.output_base |= 64'h10;
        2: d.table_base |= 64'h8;
        3: d.input_base |= 64'h1 << 48;
        4: d.output_base |= 64'h1 << 63;
        5: d.table_base |= 64'h1 << 50;
        6: d.bits = 0;
        7: d.bits = 9;
        8: begin d.shift = 60; d.bits = 5; end
        9: d.shift = 200;
        10: d.bits = 255;
        default: begin d.count = 0; d.output_base |= 64'h1; end
      endcase
      cases.push_back(d);
    end

    // BUILD fields, with INVALID ahead of TABLE_FULL
    d = env.build_desc(in | 48'h1, 10);
    cases.push_back(d);
    d = env.build_desc(in, 10);
    d.input_base |= 64'h1 << 56;
    cases.push_back(d);
    d = env.build_desc(in | 48'h4, 9000);
    cases.push_back(d);

    // PROBE fields
    for (int i = 0; i < 9; i++) begin
      d = env.probe_desc(in, 10, i % 3, 4096);
      case (i)
        0: d.flags = 8'h06;
        1: d.capacity = 0;
        2: begin d.flags = 8'h00; d.capacity = 31; end
        3: begin d.flags = 8'h02; d.capacity = 15; end
        4: begin d.flags = 8'h04; d.capacity = 15; end
        5: d.input_base |= 64'h3f;
        6: d.output_base |= 64'h20;
        7: d.output_base |= 64'h1 << 48;
        default: d.input_base |= 64'h1 << 60;
      endcase
      cases.push_back(d);
    end

    // Fields of other jobs are ignored, and so are reserved bytes
    d = env.build_desc(in, 10);
    d.flags = 8'hff;
    d.bits = 0;
    d.shift = 99;
    d.output_base = 64'hffff_ffff_ffff_ffff;
    d.table_base = 64'h3;
    d.capacity = 0;
    d.reserved_word = 32'hdead_beef;
    d.reserved_tail = {4{32'hfeed_f00d}};
    cases.push_back(d);
    d = env.probe_desc(in, 10, 1, 4096);
    d.flags |= 8'hf9;
    d.bits = 0;
    d.shift = 255;
    d.table_base = 64'h1;
    cases.push_back(d);
    d = env.partition_desc(in, 10, 0, 8, 56);
    d.flags = 8'h06;
    d.capacity = 3;
    d.skip = 77;
    cases.push_back(d);
    d = env.probe_desc(in, 0, 2, 16);
    cases.push_back(d);

    foreach (cases[i]) jobs.push_back(env.job(cases[i]));
    for (int i = 0; i < jobs.size(); i += 12) env.run_jobs(jobs[i:(i + 11 < jobs.size() ? i + 11 : jobs.size() - 1)]);
  endtask
endclass

// Inputs that start in the high half of a beat, at the end of a 4 KiB page,
// and bases with bits 3:0 set
class fx_hj_test_odd_base extends fx_hj_test;
  function new(fx_hj_env env);
    super.new(env);
  endfunction

  task every_job(bit [47:0] build, bit [47:0] probe, int unsigned count);
    fx_hj_job jobs[$];
    jobs.push_back(env.job(env.partition_desc(build, count, 1, 3, 4)));
    jobs.push_back(env.job(env.partition_desc(probe, count, 0, 5, 0)));
    env.run_jobs(jobs);
    join_round(build, count, probe, count);
  endtask

  virtual task body();
    int unsigned counts[6] = '{0, 1, 2, 3, 33, 999};
    int unsigned page_counts[3] = '{1, 2, 77};
    bit [15:0] low_bits[4] = '{16'h1, 16'h8, 16'hf, 16'h14};
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    bit [47:0] build;
    bit [47:0] probe;
    fx_hj_desc_t d;
    fx_hj_desc_t bad[$];
    fx_hj_job jobs[$];

    random_keys(1000, 300, keys);
    random_keys(1000, 400, probe_keys);

    // Bit 4 of the base set
    build = env.relation_at_offset(keys, 16);
    probe = env.relation_at_offset(probe_keys, 16);
    foreach (counts[i]) every_job(build, probe, counts[i]);

    // First tuple in the last 16 bytes of a page
    foreach (page_counts[i]) begin
      bit [63:0] build_part[$] = keys[0:page_counts[i] - 1];
      bit [63:0] probe_part[$] = probe_keys[0:page_counts[i] - 1];
      every_job(env.relation_in_page(build_part, 4080), env.relation_in_page(probe_part, 4080), page_counts[i]);
    end

    // Bits 3:0 set, with and without tuples
    foreach (low_bits[i]) for (int count = 0; count < 6; count += 5) begin
      d = env.partition_desc(build, count, i % 2, 4, 0);
      d.input_base ^= low_bits[i];
      bad.push_back(d);
      d = env.build_desc(build ^ low_bits[i], count);
      bad.push_back(d);
      d = env.probe_desc(probe ^ low_bits[i], count, i % 3, 4096);
      bad.push_back(d);
    end
    foreach (bad[i]) jobs.push_back(env.job(bad[i]));
    env.run_jobs(jobs);
    foreach (jobs[i])
      if (jobs[i].outcome.cpl.status != StatusInvalid)
        fx_hj_report::error($sformatf("the model takes %s as valid", fx_hj_desc_string(jobs[i].desc)));
  endtask
endclass

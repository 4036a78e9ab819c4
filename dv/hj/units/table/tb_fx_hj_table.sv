// Unit testbench of the join table
module tb_fx_hj_table;
  import fx_hj_pkg::*;

  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned RateProbes = 65536;
  localparam int unsigned ResumeRecords = 2048;
  localparam real RateTarget = 0.9;

  typedef enum int {
    FIELDS_CRC,
    FIELDS_DIRECT
  } fields_e;

  typedef struct {
    logic [HjDataWidth-1:0] data;
    bit                     inner;
    int unsigned            owner;
  } expected_t;

  typedef struct {
    bit          output_full;
    int unsigned tuples;
    int unsigned next_records;
    int unsigned records;
  } probe_outcome_t;

  // Build lists per key, in build order
  class table_model;
    hj_tuple_t   stored      [$];
    int unsigned by_key[logic     [HjKeyWidth-1:0]][$];
    bit          valid;

    function void build(hj_tuple_t tuples[$]);
      stored = tuples;
      by_key.delete();
      foreach (tuples[i]) by_key[tuples[i].key].push_back(i);
      valid = 1'b1;
    endfunction

    function void invalidate();
      valid = 1'b0;
    endfunction

    // Records of a whole probe, each with its probe tuple's place
    function void probe(input hj_join_e kind, input hj_tuple_t probes[$], input int unsigned skip,
                        output expected_t records[$]);
      records.delete();
      foreach (probes[p]) begin
        expected_t tuple_records[$];
        int unsigned hits[$];
        if (valid && by_key.exists(probes[p].key)) hits = by_key[probes[p].key];
        if (kind == HJ_JOIN_INNER) begin
          foreach (hits[m]) begin
            expected_t record;
            record.data  = {64'd0, probes[p].payload, stored[hits[m]].payload, probes[p].key};
            record.inner = 1'b1;
            record.owner = p;
            tuple_records.push_back(record);
          end
        end else if ((kind == HJ_JOIN_SEMI) == (hits.size() != 0)) begin
          expected_t record;
          record.data  = {128'd0, probes[p]};
          record.inner = 1'b0;
          record.owner = p;
          tuple_records.push_back(record);
        end
        foreach (tuple_records[r]) begin
          if ((p != 0) || (r >= skip)) records.push_back(tuple_records[r]);
        end
      end
    endfunction
  endclass

  logic             clk;
  logic             rst_n;
  hj_job_t          fe_unit_job;
  logic             fe_unit_job_start;
  logic             fe_unit_abort;
  logic             fe_table_invalidate;
  logic             fe_table_commit;
  logic             hash_table_valid;
  hj_hashed_t       hash_table_tuple;
  logic             table_hash_ready;
  logic             table_out_record_valid;
  hj_record_t       table_out_record;
  logic             out_table_record_ready;
  logic             out_table_full;
  logic             table_fe_done;
  hj_table_result_t table_fe_result;
  logic             table_fe_valid;
  logic             table_fe_idle;

  fx_hj_table u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fe_unit_job           (fe_unit_job),
      .fe_unit_job_start     (fe_unit_job_start),
      .fe_unit_abort         (fe_unit_abort),
      .fe_table_invalidate   (fe_table_invalidate),
      .fe_table_commit       (fe_table_commit),
      .hash_table_valid      (hash_table_valid),
      .hash_table_tuple      (hash_table_tuple),
      .table_hash_ready      (table_hash_ready),
      .table_out_record_valid(table_out_record_valid),
      .table_out_record      (table_out_record),
      .out_table_record_ready(out_table_record_ready),
      .out_table_full        (out_table_full),
      .table_fe_done         (table_fe_done),
      .table_fe_result       (table_fe_result),
      .table_fe_valid        (table_fe_valid),
      .table_fe_idle         (table_fe_idle)
  );

  table_model       model;
  fields_e          fields;
  int unsigned      checks;
  int unsigned      errors;
  longint unsigned  cycle;

  // Output side: capacity in bytes and random ready
  longint unsigned  capacity;
  longint unsigned  bytes_taken;
  int unsigned      record_bytes;
  int unsigned      ready_percent;
  logic             ready_draw_q;
  hj_record_t       taken         [$];
  bit               done_seen;
  hj_table_result_t done_result;
  int unsigned      done_pulses;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  assign out_table_full = (bytes_taken + record_bytes) > capacity;
  assign out_table_record_ready = ready_draw_q && !out_table_full;

  always @(posedge clk) begin
    ready_draw_q <= ($urandom_range(99) < ready_percent);
    if (rst_n && table_out_record_valid && out_table_record_ready) begin
      taken.push_back(table_out_record);
      bytes_taken <= bytes_taken + record_bytes;
    end
    if (rst_n && table_fe_done) begin
      done_seen   <= 1'b1;
      done_result <= table_fe_result;
      done_pulses <= done_pulses + 1;
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
    end
  endfunction

  // CRC-64 of the key's bytes in memory order, most significant bit first
  function automatic logic [63:0] crc64(input logic [63:0] key);
    logic [63:0] crc = '0;
    for (int b = 0; b < 8; b++) begin
      for (int i = 7; i >= 0; i--) begin
        logic feedback = crc[63] ^ key[8*b+i];
        crc = {crc[62:0], 1'b0};
        if (feedback) crc ^= HjCrcPolynomial;
      end
    end
    return crc;
  endfunction

  function automatic hj_hashed_t hashed(input hj_tuple_t tuple);
    hj_hashed_t result = '0;
    logic [63:0] crc;
    result.tuple = tuple;
    if (fields == FIELDS_CRC) begin
      crc = crc64(tuple.key);
      result.bucket = crc[63:52];
      result.tag = crc[51:36];
    end else begin
      result.bucket = tuple.key[11:0];
      result.tag = tuple.key[27:12];
    end
    result.partition = 8'($urandom);
    return result;
  endfunction

  // Tuple source with random gaps
  task automatic feed(input hj_tuple_t tuples[$], input int unsigned gap_percent);
    int unsigned sent = 0;
    bit          offered = 1'b0;
    while (sent < tuples.size()) begin
      if (!offered) begin
        hj_hashed_t next = hashed(tuples[sent]);
        next.last = (sent == tuples.size() - 1);
        offered   = ($urandom_range(99) >= gap_percent);
        hash_table_valid <= offered;
        hash_table_tuple <= next;
      end
      @(posedge clk);
      if (hash_table_valid && table_hash_ready) begin
        sent++;
        offered = 1'b0;
      end
    end
    hash_table_valid <= 1'b0;
  endtask

  task automatic start_job(input hj_opcode_e opcode, input hj_join_e kind, input int unsigned count,
                           input int unsigned skip);
    hj_job_t job = '0;
    job.opcode = opcode;
    job.join_kind = kind;
    job.count = count;
    job.skip = skip;
    job.hash_mode = 1'b1;
    fe_unit_job <= job;
    fe_unit_job_start <= 1'b1;
    fe_unit_abort <= 1'b0;
    done_seen <= 1'b0;
    done_pulses <= 0;
    @(posedge clk);
    fe_unit_job_start <= 1'b0;
  endtask

  task automatic wait_idle();
    @(posedge clk);
    while (!table_fe_idle) @(posedge clk);
  endtask

  // BUILD as the front end runs it. An abort cycle of 0 runs it to the end.
  task automatic run_build(input hj_tuple_t tuples[$], input int unsigned gap_percent,
                           input int unsigned abort_cycle, output real rate);
    longint unsigned started;
    fe_table_invalidate <= 1'b1;
    model.invalidate();
    @(posedge clk);
    fe_table_invalidate <= 1'b0;
    @(posedge clk);
    check(!table_fe_valid, "table valid after invalidate");
    started = cycle;
    start_job(HJ_OP_BUILD, HJ_JOIN_INNER, tuples.size(), 0);
    fork
      feed(tuples, gap_percent);
      begin
        if (abort_cycle != 0) begin
          repeat (abort_cycle) @(posedge clk);
          fe_unit_abort <= 1'b1;
        end else begin
          while (!done_seen) @(posedge clk);
        end
      end
    join
    rate = 0.0;
    if (abort_cycle == 0) begin
      rate = real'(tuples.size()) / real'(cycle - started);
      check(done_pulses == 1, $sformatf("BUILD of %0d done %0d times", tuples.size(), done_pulses));
      check(done_result.tuples == tuples.size() && !done_result.output_full, $sformatf(
            "BUILD result %0d tuples, expected %0d", done_result.tuples, tuples.size()));
      fe_table_commit <= 1'b1;
      @(posedge clk);
      fe_table_commit <= 1'b0;
      model.build(tuples);
      @(posedge clk);
      check(table_fe_valid, "table not valid after commit");
    end
    wait_idle();
  endtask

  // PROBE as the front end runs it, checked record by record
  task automatic run_probe(input hj_join_e kind, input hj_tuple_t probes[$],
                           input int unsigned skip, input longint unsigned capacity_bytes,
                           input int unsigned ready_pct, input int unsigned gap_percent,
                           input int unsigned abort_cycle, output probe_outcome_t outcome,
                           output real rate);
    expected_t       expected [$];
    longint unsigned started;
    longint unsigned finished;
    int unsigned     limit;
    int unsigned     owner;
    int unsigned     owned;
    string           name;
    name = $sformatf("PROBE %s of %0d skip %0d capacity %0d", kind.name(), probes.size(), skip,
                     capacity_bytes);
    model.probe(kind, probes, skip, expected);
    taken.delete();
    bytes_taken = 0;
    record_bytes = (kind == HJ_JOIN_INNER) ? HjInnerRecordBytes : HjHalfRecordBytes;
    capacity = capacity_bytes;
    ready_percent = ready_pct;
    started = cycle;
    finished = 0;
    start_job(HJ_OP_PROBE, kind, probes.size(), skip);
    fork
      feed(probes, gap_percent);
      begin
        if (abort_cycle != 0) begin
          repeat (abort_cycle) @(posedge clk);
          fe_unit_abort <= 1'b1;
        end else begin
          while (!done_seen) @(posedge clk);
          finished = cycle;
          fe_unit_abort <= done_result.output_full;
        end
      end
    join
    if (finished == 0) finished = cycle;
    wait_idle();
    repeat (4) @(posedge clk);
    rate = real'(probes.size()) / real'(finished - started);

    // Records in order
    limit = (capacity_bytes / record_bytes < expected.size()) ?
        capacity_bytes / record_bytes : expected.size();
    if (abort_cycle == 0) begin
      check(taken.size() == limit, $sformatf(
            "%s: %0d records, expected %0d", name, taken.size(), limit));
    end else begin
      check(taken.size() <= limit, $sformatf(
            "%s: %0d records after abort, at most %0d", name, taken.size(), limit));
    end
    foreach (taken[i]) begin
      if (i >= expected.size()) break;
      check(taken[i].inner == expected[i].inner && taken[i].data == expected[i].data, $sformatf(
            "%s: record %0d is %h, expected %h", name, i, taken[i].data, expected[i].data));
    end

    // Job result
    outcome.records = taken.size();
    outcome.output_full = done_result.output_full;
    outcome.tuples = done_result.tuples;
    outcome.next_records = done_result.next_records;
    if (abort_cycle != 0) return;
    check(done_pulses == 1, $sformatf("%s: done %0d times", name, done_pulses));
    if (taken.size() < expected.size()) begin
      owner = expected[taken.size()].owner;
      owned = (owner == 0) ? skip : 0;
      foreach (taken[i]) if (expected[i].owner == owner) owned++;
      check(
          done_result.output_full && done_result.tuples == owner &&
            done_result.next_records == owned,
          $sformatf(
          "%s: result full %0d tuples %0d next %0d, expected full, %0d, %0d",
          name,
          done_result.output_full,
          done_result.tuples,
          done_result.next_records,
          owner,
          owned
          ));
    end else begin
      check(
          !done_result.output_full && done_result.tuples == probes.size() &&
            done_result.next_records == 0,
          $sformatf(
          "%s: result full %0d tuples %0d next %0d, expected OK, %0d",
          name,
          done_result.output_full,
          done_result.tuples,
          done_result.next_records,
          probes.size()
          ));
    end
  endtask

  // Key pools
  function automatic hj_tuple_t make_tuple(input logic [63:0] key);
    return '{key: key, payload: {$urandom, $urandom}};
  endfunction

  function automatic logic [63:0] direct_key(input int unsigned bucket, input int unsigned tag,
                                             input int unsigned high);
    return {4'd0, 32'(high), 16'(tag), 12'(bucket)};
  endfunction

  // Probe tuples, half of them keys of the build
  function automatic void probe_mix(input hj_tuple_t built[$], input int unsigned count,
                                    input int unsigned hit_percent, output hj_tuple_t probes[$]);
    probes.delete();
    for (int unsigned i = 0; i < count; i++) begin
      if ((built.size() != 0) && ($urandom_range(99) < hit_percent)) begin
        probes.push_back(make_tuple(built[$urandom_range(built.size()-1)].key));
      end else begin
        probes.push_back(make_tuple({$urandom, $urandom} | 64'h8000_0000_0000_0000));
      end
    end
  endfunction

  function automatic hj_join_e random_join();
    return hj_join_e'($urandom_range(2));
  endfunction

  // PROBEs resumed until the whole relation is done, every record checked once
  task automatic resume_until_done(input hj_join_e kind, input hj_tuple_t probes[$],
                                   input longint unsigned capacity_bytes,
                                   input int unsigned ready_pct);
    expected_t      all      [$];
    hj_record_t     joined   [$];
    hj_tuple_t      rest     [$];
    int unsigned    skip = 0;
    int unsigned    jobs = 0;
    probe_outcome_t outcome;
    real            rate;
    model.probe(kind, probes, 0, all);
    rest = probes;
    do begin
      run_probe(kind, rest, skip, capacity_bytes, ready_pct, 0, 0, outcome, rate);
      foreach (taken[i]) joined.push_back(taken[i]);
      jobs++;
      if (outcome.output_full) begin
        rest = rest[outcome.tuples:$];
        skip = outcome.next_records;
      end
    end while (outcome.output_full && jobs < 10000);
    check(joined.size() == all.size(), $sformatf(
          "resumed %s: %0d records, expected %0d", kind.name(), joined.size(), all.size()));
    foreach (joined[i]) begin
      if (i >= all.size()) break;
      check(joined[i].data == all[i].data, $sformatf("resumed %s record %0d", kind.name(), i));
    end
    $display("resumed %s PROBE of %0d tuples: %0d records in %0d jobs", kind.name(), probes.size(),
             joined.size(), jobs);
  endtask

  // Random PROBEs against the current table
  task automatic random_probes(input hj_tuple_t built[$], input int unsigned jobs);
    hj_tuple_t      probes  [$];
    expected_t      expected[$];
    probe_outcome_t outcome;
    real            rate;
    for (int unsigned j = 0; j < jobs; j++) begin
      hj_join_e        kind = random_join();
      int unsigned     skip;
      longint unsigned capacity_bytes;
      int unsigned     size;
      int unsigned     abort_cycle;
      probe_mix(built, $urandom_range(300, 1), $urandom_range(100), probes);
      model.probe(kind, probes, 0, expected);
      case ($urandom_range(
          3
      ))
        0: skip = 0;
        1: skip = $urandom_range(3);
        2: skip = $urandom_range(40);
        default: skip = 100000;
      endcase
      size = (kind == HJ_JOIN_INNER) ? HjInnerRecordBytes : HjHalfRecordBytes;
      case ($urandom_range(
          4
      ))
        0: capacity_bytes = 64'hFFFF_FFFF;
        1: capacity_bytes = expected.size() * size;
        2: capacity_bytes = (expected.size() == 0) ? size : (expected.size() - 1) * size;
        3: capacity_bytes = size * $urandom_range(expected.size() + 1) + $urandom_range(size - 1);
        default: capacity_bytes = size;
      endcase
      abort_cycle = ($urandom_range(9) == 0) ? $urandom_range(200, 1) : 0;
      run_probe(kind, probes, skip, capacity_bytes, $urandom_range(100, 20), $urandom_range(50),
                abort_cycle, outcome, rate);
    end
  endtask

  localparam int unsigned PairSizes[6] = '{2, 3, 4, 17, 64, 1000};

  initial begin
    hj_tuple_t       built       [$];
    hj_tuple_t       probes      [$];
    hj_tuple_t       small_build [$];
    probe_outcome_t  outcome;
    real             build_rate;
    real             probe_rate;
    real             record_rate;
    real             rate;
    longint unsigned started;

    model = new();
    checks = 0;
    errors = 0;
    cycle = 0;
    fields = FIELDS_CRC;
    capacity = 64'hFFFF_FFFF;
    bytes_taken = 0;
    record_bytes = HjInnerRecordBytes;
    ready_percent = 100;
    rst_n = 1'b0;
    fe_unit_job = '0;
    fe_unit_job_start = 1'b0;
    fe_unit_abort = 1'b0;
    fe_table_invalidate = 1'b0;
    fe_table_commit = 1'b0;
    hash_table_valid = 1'b0;
    hash_table_tuple = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Hash of the specification's examples
    check(crc64(64'h0123_4567_89AB_CDEF) == 64'h8014_0022_C009_4B49, "CRC-64 example");
    check(crc64(64'hFFFF_FFFF_FFFF_FFFF) == 64'hFCAC_BEBD_5931_A992, "CRC-64 all ones");

    // No table after reset, and no match if a PROBE runs anyway
    check(!table_fe_valid, "table valid after reset");
    probe_mix(built, 16, 0, probes);
    run_probe(HJ_JOIN_ANTI, probes, 0, 64'hFFFF_FFFF, 100, 0, 0, outcome, rate);
    run_probe(HJ_JOIN_INNER, probes, 0, 64'hFFFF_FFFF, 100, 0, 0, outcome, rate);

    // BUILD of 0 and of 1
    built.delete();
    run_build(built, 0, 0, rate);
    probe_mix(built, 20, 0, probes);
    run_probe(HJ_JOIN_ANTI, probes, 0, 64'hFFFF_FFFF, 70, 10, 0, outcome, rate);
    run_probe(HJ_JOIN_SEMI, probes, 0, 64'hFFFF_FFFF, 70, 10, 0, outcome, rate);
    built.push_back(make_tuple(64'h0123_4567_89AB_CDEF));
    run_build(built, 0, 0, rate);
    probe_mix(built, 30, 50, probes);
    run_probe(HJ_JOIN_INNER, probes, 0, 64'hFFFF_FFFF, 70, 10, 0, outcome, rate);
    run_probe(HJ_JOIN_SEMI, probes, 1, 64'hFFFF_FFFF, 70, 10, 0, outcome, rate);
    run_probe(HJ_JOIN_ANTI, probes, 0, 64'hFFFF_FFFF, 70, 10, 0, outcome, rate);

    // Full table of distinct keys, rates without backpressure
    built.delete();
    for (int unsigned i = 0; i < HjTableTuples; i++) begin
      built.push_back(make_tuple({$urandom, $urandom} & 64'h7FFF_FFFF_FFFF_FFFF));
    end
    run_build(built, 0, 0, build_rate);
    probe_mix(built, RateProbes, 50, probes);
    run_probe(HJ_JOIN_INNER, probes, 0, 64'hFFFF_FFFF, 100, 0, 0, outcome, probe_rate);
    $display("BUILD rate: %0.3f tuples per cycle (8,192 distinct keys, clear included)",
             build_rate);
    $display("PROBE rate: %0.3f probe tuples per cycle (65,536 probes, half matching, INNER)",
             probe_rate);
    check(build_rate >= RateTarget, "BUILD rate below 0.9 tuples per cycle");
    check(probe_rate >= RateTarget, "PROBE rate below 0.9 tuples per cycle");
    random_probes(built, 12);

    // 8,192 copies of one key
    built.delete();
    for (int unsigned i = 0; i < HjTableTuples; i++) begin
      built.push_back(make_tuple(64'h0000_0000_0000_0005));
    end
    run_build(built, 5, 0, rate);
    probes.delete();
    probes.push_back(make_tuple(64'h0000_0000_0000_0006));
    probes.push_back(make_tuple(64'h0000_0000_0000_0005));
    started = cycle;
    run_probe(HJ_JOIN_INNER, probes[1:1], 0, 64'hFFFF_FFFF, 100, 0, 0, outcome, rate);
    record_rate = real'(outcome.records) / real'(cycle - started);
    $display("INNER records: %0.3f per cycle (one probe tuple with 8,192 hits)", record_rate);
    check(record_rate >= RateTarget, "many-match record rate below 0.9 per cycle");
    resume_until_done(HJ_JOIN_INNER, probes, ResumeRecords * HjInnerRecordBytes, 80);
    run_probe(HJ_JOIN_INNER, probes, 100, 64'hFFFF_FFFF, 60, 20, 0, outcome, rate);
    run_probe(HJ_JOIN_INNER, probes[1:1], 9000, 64'hFFFF_FFFF, 60, 20, 0, outcome, rate);
    run_probe(HJ_JOIN_SEMI, probes, 0, 64'hFFFF_FFFF, 60, 20, 0, outcome, rate);
    run_probe(HJ_JOIN_ANTI, probes, 0, 64'hFFFF_FFFF, 60, 20, 0, outcome, rate);

    // Colliding buckets and tags: few buckets, keys equal in bucket and tag
    fields = FIELDS_DIRECT;
    for (int round = 0; round < 3; round++) begin
      built.delete();
      for (int unsigned i = 0; i < $urandom_range(HjTableTuples, 200); i++) begin
        built.push_back(make_tuple(
                        direct_key($urandom_range(3), $urandom_range(2), $urandom_range(60))));
      end
      run_build(built, $urandom_range(30), 0, rate);
      random_probes(built, 8);
    end
    resume_until_done(HJ_JOIN_INNER, built[0:20], 5 * HjInnerRecordBytes, 70);

    // A large BUILD, then small_build ones in other buckets, then its keys again
    built.delete();
    for (int unsigned i = 0; i < HjTableTuples; i++) begin
      built.push_back(make_tuple(direct_key(i % 2048, $urandom_range(65535), i)));
    end
    run_build(built, 0, 0, rate);
    for (int b = 0; b < 40; b++) begin
      small_build.delete();
      for (int unsigned i = 0; i < $urandom_range(16); i++) begin
        small_build.push_back(
            make_tuple(direct_key($urandom_range(4095, 2048), $urandom_range(7), $urandom_range(3))
            ));
      end
      run_build(small_build, 0, 0, rate);
    end
    probe_mix(built, 2000, 100, probes);
    run_probe(HJ_JOIN_INNER, probes, 0, 64'hFFFF_FFFF, 80, 0, 0, outcome, rate);
    check(outcome.records == 0, "stale records of an older BUILD");
    run_probe(HJ_JOIN_ANTI, probes, 0, 64'hFFFF_FFFF, 80, 0, 0, outcome, rate);
    random_probes(small_build, 4);

    // Aborted BUILD leaves no table, and the next BUILD is whole
    run_build(built, 0, $urandom_range(3000, 10), rate);
    check(!table_fe_valid, "table valid after an aborted BUILD");
    built = built[0:999];
    run_build(built, 20, 0, rate);
    random_probes(built, 10);

    // Every build tuple probed back, after BUILDs of even and odd counts, so
    // the last row of the store is read whichever half the last tuple took
    fields = FIELDS_CRC;
    foreach (PairSizes[size]) begin
      built.delete();
      for (int unsigned i = 0; i < PairSizes[size]; i++) begin
        built.push_back(make_tuple({$urandom, $urandom} & 64'h7FFF_FFFF_FFFF_FFFF));
      end
      run_build(built, 0, 0, rate);
      run_probe(HJ_JOIN_INNER, built, 0, 64'hFFFF_FFFF, 100, 0, 0, outcome, rate);
      check(outcome.records == built.size(), "a build tuple not found by its own key");
    end

    // Random rounds
    for (int round = 0; round < 4; round++) begin
      built.delete();
      for (int unsigned i = 0; i < $urandom_range(3000); i++) begin
        built.push_back(make_tuple(64'($urandom_range(1500))));
      end
      run_build(built, $urandom_range(40), 0, rate);
      random_probes(built, 10);
    end

    repeat (10) @(posedge clk);
    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED");
      $fatal(1, "table unit test failed");
    end
    $finish;
  end

endmodule

// Testbench environment: reset, rings, relations in memory and the closing checks

class fx_hj_env;
  virtual fx_hj_axi_if axi;
  virtual fx_hj_axil_if lite;
  fx_hj_error_rules rules;
  fx_hj_ref_model model;
  fx_hj_axi_mem mem;
  fx_hj_axil_driver drv;
  fx_hj_scoreboard sb;
  fx_hj_ring_agent agent;
  string test_name;

  bit [47:0] next_free = 48'h0100_0000_0000;
  bit [31:0] tag_counter;
  fx_hj_job lost[$];

  function new(virtual fx_hj_axi_if axi, virtual fx_hj_axil_if lite);
    this.axi = axi;
    this.lite = lite;
    rules = new();
    model = new(rules);
    mem = new(axi, rules);
    drv = new(lite);
    sb = new(model, mem);
    agent = new(drv, mem, sb.shadow, axi);
  endfunction

  task cycles(int unsigned n);
    repeat (n) @(posedge axi.clk);
  endtask

  // Buffers sit a random distance apart, so bursts meet 4 KiB boundaries and
  // no check of the bytes around one buffer reaches the next.
  function bit [47:0] alloc(longint unsigned bytes);
    bit [47:0] base = (next_free + 4096 + 64 * $urandom_range(63)) & ~48'h3f;
    next_free = base + bytes;
    return base;
  endfunction

  function void poke_tuple(bit [47:0] addr, bit [63:0] key, bit [63:0] payload);
    mem.image.set_tuple(addr, {payload, key});
    sb.shadow.set_tuple(addr, {payload, key});
  endfunction

  function bit [47:0] relation(bit [63:0] keys[$], bit [63:0] payloads[$] = {});
    bit [47:0] base = alloc(16 * keys.size() + 64);
    fill_relation(base, keys, payloads);
    return base;
  endfunction

  // A relation at a 64-byte boundary plus offset, a multiple of 16
  function bit [47:0] relation_at_offset(bit [63:0] keys[$], int unsigned offset);
    bit [63:0] payloads[$];
    bit [47:0] base = alloc(16 * keys.size() + 64 + offset) + offset;
    fill_relation(base, keys, payloads);
    return base;
  endfunction

  // A relation whose first tuple sits page_offset bytes into a 4 KiB page
  function bit [47:0] relation_in_page(bit [63:0] keys[$], int unsigned page_offset, bit [63:0] payloads[$] = {});
    bit [47:0] base = ((alloc(16 * keys.size() + 8192) + 4095) & ~48'hfff) + page_offset;
    fill_relation(base, keys, payloads);
    return base;
  endfunction

  function void fill_relation(bit [47:0] base, bit [63:0] keys[$], bit [63:0] payloads[$]);
    foreach (keys[i]) poke_tuple(base + 16 * i, keys[i], payloads.size() > i ? payloads[i] : {$urandom, $urandom});
    // The tuple slots either side of the relation hold noise that must never be used
    poke_tuple(base + 16 * keys.size(), {$urandom, $urandom}, {$urandom, $urandom});
    if (base[4]) poke_tuple(base - 16, {$urandom, $urandom}, {$urandom, $urandom});
  endfunction

  function fx_hj_desc_t blank(bit [7:0] opcode);
    fx_hj_desc_t d = '0;
    d.opcode = opcode;
    d.user_tag = {8'hc0, 24'(tag_counter++)};
    return d;
  endfunction

  function fx_hj_desc_t partition_desc(bit [47:0] input_base, int unsigned count, bit hash, int unsigned bits,
                                       int unsigned shift);
    fx_hj_desc_t d = blank(1);
    d.flags = hash;
    d.bits = bits;
    d.shift = shift;
    d.input_base = input_base;
    d.count = count;
    d.output_base = alloc(16 * count);
    d.table_base = alloc(8 << bits);
    return d;
  endfunction

  function fx_hj_desc_t build_desc(bit [47:0] input_base, int unsigned count);
    fx_hj_desc_t d = blank(2);
    d.input_base = input_base;
    d.count = count;
    return d;
  endfunction

  function fx_hj_desc_t probe_desc(bit [47:0] input_base, int unsigned count, int unsigned join_kind,
                                   longint unsigned capacity, int unsigned skip = 0);
    fx_hj_desc_t d = blank(3);
    d.flags = join_kind << 1;
    d.input_base = input_base;
    d.count = count;
    d.skip = skip;
    d.capacity = capacity;
    d.output_base = alloc(capacity);
    return d;
  endfunction

  // The resumed PROBE starts at tuple c.tuples, in place
  function fx_hj_desc_t resume_desc(fx_hj_desc_t d, fx_hj_cpl_t c);
    fx_hj_desc_t next = d;
    next.input_base = d.input_base + 64'(c.tuples) * 16;
    next.count = d.count - c.tuples;
    next.skip = c.next_records;
    next.output_base = alloc(d.capacity);
    next.user_tag = {8'hc1, 24'(tag_counter++)};
    return next;
  endfunction

  function fx_hj_job job(fx_hj_desc_t d);
    return agent.make_job(d);
  endfunction

  // Post and wait for every completion to be checked
  task run_jobs(fx_hj_job jobs[$]);
    agent.post(jobs);
    wait_checked(jobs);
  endtask

  task run_one(fx_hj_desc_t d, output fx_hj_job j);
    fx_hj_job jobs[$];
    j = job(d);
    jobs.push_back(j);
    run_jobs(jobs);
  endtask

  task wait_checked(fx_hj_job jobs[$]);
    foreach (jobs[i]) while (jobs[i].outcome == null && !jobs[i].lost) @(posedge axi.clk);
  endtask

  task wait_quiet();
    while (mem.outstanding() != 0) @(posedge axi.clk);
  endtask

  // Reset of the block alone, asserted between clock edges. The memory drops
  // what is outstanding, and jobs cut off leave their outputs undefined.
  task reset_block(int unsigned low_cycles = 6);
    agent.pause();
    drv.lock.get();
    @(negedge axi.clk);
    axi.rst_n = 0;
    repeat (low_cycles) @(negedge axi.clk);
    write_off_lost();
    axi.rst_n = 1;
    drv.lock.put();
  endtask

  function void write_off_lost();
    lost.delete();
    mem.take_inflight(lost);
    foreach (lost[i]) sb.write_off(lost[i]);
    model.reset();
  endfunction

  task wait_released();
    while (axi.in_reset) @(posedge axi.clk);
  endtask

  task start();
    drv.init();
    axi.rst_n = 1;
    #0 axi.rst_n = 0;
    fork
      mem.run();
      sb.run();
    join_none
    if (model.self_check() != 0) $display("model self-check failed");
    cycles(8);
    @(negedge axi.clk);
    axi.rst_n = 1;
    wait_released();
    fork
      agent.poll();
    join_none
  endtask

  task setup_rings(int unsigned sq_log = 4, int unsigned cq_log = 4);
    bit [47:0] sq = alloc(64 << sq_log);
    bit [47:0] cq = alloc(32 << cq_log);
    agent.configure(sq, sq_log, cq, cq_log);
  endtask

  function void report_open();
    foreach (mem.fetched[i])
      $display("job fetched and not completed: %s (%0d reads, %0d read beats, %0d writes)",
               fx_hj_desc_string(mem.fetched[i].desc), mem.fetched[i].reads, mem.fetched[i].read_beats,
               mem.fetched[i].writes);
    foreach (mem.posted[i]) $display("job posted and not fetched: %s", fx_hj_desc_string(mem.posted[i].desc));
    $display("memory transactions outstanding: %0d", mem.outstanding());
  endfunction

  task finish();
    int unsigned failures;
    cycles(200);
    wait_quiet();
    void'(sb.compare_all());
    failures = axi.failures + lite.failures;
    fx_hj_cover::report();
    $display("jobs checked %0d, with mismatches %0d, read errors %0d, write errors %0d, dropped at reset %0d",
             sb.checked, sb.mismatched_jobs, mem.read_error_responses, mem.write_error_responses, mem.dropped_at_reset);
    if (fx_hj_report::errors == 0 && failures == 0 && sb.checked != 0) begin
      $display("PASSED");
    end else begin
      if (sb.checked == 0) $display("no job was checked");
      $display("FAILED: %0d errors, %0d assertion failures", fx_hj_report::errors, failures);
    end
    $finish;
  endtask
endclass

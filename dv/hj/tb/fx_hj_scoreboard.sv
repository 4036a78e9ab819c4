// Completion and memory checks against the reference model

class fx_hj_scoreboard;
  fx_hj_ref_model model;
  fx_hj_axi_mem mem;
  fx_hj_mem_image shadow;

  int unsigned guard = 256;
  longint unsigned checked;
  longint unsigned mismatched_jobs;
  fx_hj_job done[$];
  bit quiet;

  function new(fx_hj_ref_model model, fx_hj_axi_mem mem);
    this.model = model;
    this.mem = mem;
    shadow = new();
  endfunction

  // Beats of [lo, hi) that differ from the expected image
  function int unsigned compare_range(bit [47:0] lo, bit [47:0] hi, string what);
    int unsigned bad = 0;
    lo = lo & ~48'h1f;
    for (bit [47:0] a = lo; a < hi; a += 32) begin
      bit [255:0] got = mem.image.get_beat(a);
      bit [255:0] want = shadow.get_beat(a);
      if (got !== want) begin
        bad++;
        if (bad <= 4)
          fx_hj_report::error($sformatf("%s: memory at 0x%012h is\n  %064h, expected\n  %064h", what, a, got, want));
      end
    end
    if (bad > 4) fx_hj_report::error($sformatf("%s: %0d beats differ in all", what, bad));
    return bad;
  endfunction

  task run();
    forever begin
      fx_hj_job job;
      mem.cpl_box.get(job);
      check(job);
    end
  endtask

  function void check(fx_hj_job job);
    fx_hj_outcome e;
    fx_hj_cpl_t got = fx_hj_unpack_cpl(job.cpl_data);
    string what = $sformatf("job %0d (%s)", job.serial, fx_hj_desc_string(job.desc));
    int unsigned bad = 0;
    int unsigned first_records;

    if (job.change_addr.size() != 0 && !job.changed) begin
      fx_hj_report::error($sformatf("%s: ended with no partition table write, so its input was never changed", what));
      foreach (job.change_addr[i]) mem.image.set_tuple(job.change_addr[i], job.change_tuple[i]);
      job.changed = 1;
    end

    first_records = model.records_of(job.desc, shadow.get_tuple(job.desc.input_base[47:0])[63:0]);
    e = model.run(job.desc, shadow, job.change_addr, job.change_tuple);
    e.cpl.phase = 8'(((job.cpl_number >> job.cq_log) & 1) ^ 1);
    job.outcome = e;

    if (got !== e.cpl) begin
      bad++;
      fx_hj_report::error($sformatf("%s: completion\n  got      %s\n  expected %s", what, fx_hj_cpl_string(got),
                                    fx_hj_cpl_string(e.cpl)));
      if (got.reserved_byte != 0 || got.reserved_tail != 0)
        fx_hj_report::error($sformatf("%s: reserved completion bytes not 0", what));
    end
    if (!e.touches_memory && (job.reads != 0 || job.writes != 0)) begin
      bad++;
      fx_hj_report::error($sformatf("%s: status %0d, but it read %0d and wrote %0d bursts", what, e.cpl.status,
                                    job.reads, job.writes));
    end
    if (e.cpl.status == StatusOk && job.desc.opcode == 2 && job.writes != 0) begin
      bad++;
      fx_hj_report::error($sformatf("%s: a BUILD wrote %0d bursts", what, job.writes));
    end

    if (got === e.cpl) sample(job, e.cpl, first_records);

    if (!job.cpl_error) shadow.set_beat(job.cpl_addr, fx_hj_pack_cpl(e.cpl));
    foreach (e.undefined[i]) begin
      shadow.copy_range(mem.image, e.undefined[i].lo, e.undefined[i].hi);
      bad += compare_range(e.undefined[i].lo - guard, e.undefined[i].lo, {what, " below an undefined range"});
      bad += compare_range(e.undefined[i].hi, e.undefined[i].hi + guard, {what, " above an undefined range"});
    end
    foreach (e.exact[i])
      bad += compare_range(e.exact[i].lo - guard, e.exact[i].hi + guard, what);
    bad += compare_range(job.cpl_addr, job.cpl_addr + 32, {what, " completion entry"});

    if (bad != 0) mismatched_jobs++;
    checked++;
    done.push_back(job);
    if (!quiet)
      $display("[%0d] job %0d done: %s", mem.vif.cycle, job.serial, fx_hj_cpl_string(got));
  endfunction

  // Cover points of a completion that matched the model
  function void sample(fx_hj_job job, fx_hj_cpl_t c, int unsigned first_records);
    fx_hj_desc_t d = job.desc;
    bit ok = c.status == StatusOk;
    bit full = c.status == StatusOutputFull;
    fx_hj_cover::pair(d.opcode, c.status);
    if (d.opcode == 2 && ok && d.count == fx_hj_ref_model::TableTuples) fx_hj_cover::hit(CoverBuildFullTable);
    if (d.opcode == 3 && ok && d.count != 0 && c.bytes_written == d.capacity) fx_hj_cover::hit(CoverProbeExactFill);
    if (d.opcode == 3 && full && c.tuples == 0 && d.skip != 0 && c.next_records > d.skip)
      fx_hj_cover::hit(CoverTupleOverBuffer);
    if (d.opcode == 3 && (ok || full) && d.count != 0 && d.skip != 0 && d.skip >= first_records)
      fx_hj_cover::hit(CoverSkipPastRecords);
    if (d.opcode == 1 && ok && d.bits == 8) fx_hj_cover::hit(CoverPartitionMaxBits);
    if (d.opcode == 1 && ok && int'(d.shift) + int'(d.bits) == 64) fx_hj_cover::hit(CoverPartitionTopBit);
    if (ok && d.count == 0) fx_hj_cover::hit(CoverCountZero);
    if (c.phase == 0) fx_hj_cover::hit(CoverPhaseWrap);
    if (d.opcode == 3 && full && job.read_error_seen) fx_hj_cover::hit(CoverFullThenError);
    if (ok && d.count != 0 && d.input_base[4]) fx_hj_cover::hit(CoverInputHighHalf);
  endfunction

  // Jobs cut off by a reset leave their outputs undefined
  function void write_off(fx_hj_job job);
    fx_hj_range_t regions[$];
    job.write_regions(regions);
    foreach (regions[i]) shadow.copy_range(mem.image, regions[i].lo, regions[i].hi);
    if (job.cpl_addr != 0) shadow.copy_range(mem.image, job.cpl_addr, job.cpl_addr + 32);
  endfunction

  // Every beat either image holds
  function int unsigned compare_all();
    int unsigned bad = 0;
    bit [42:0] index;
    if (mem.image.beats.first(index))
      do begin
        if (mem.image.beats[index] !== shadow.get_beat({index, 5'd0})) begin
          bad++;
          if (bad <= 8)
            fx_hj_report::error($sformatf("final memory at 0x%012h is\n  %064h, expected\n  %064h", {index, 5'd0},
                                          mem.image.beats[index], shadow.get_beat({index, 5'd0})));
        end
      end while (mem.image.beats.next(index));
    if (shadow.beats.first(index))
      do begin
        if (!mem.image.beats.exists(index) && shadow.beats[index] != 0) begin
          bad++;
          if (bad <= 8)
            fx_hj_report::error($sformatf("final memory at 0x%012h was never written, expected\n  %064h", {index, 5'd0},
                                          shadow.beats[index]));
        end
      end while (shadow.beats.next(index));
    if (bad > 8) fx_hj_report::error($sformatf("final memory: %0d beats differ", bad));
    return bad;
  endfunction
endclass

// Host memory behind the manager port: latency, backpressure, reordering,
// error responses, and the port's rules for each job

class fx_hj_axi_mem;
  typedef struct {
    bit [3:0] id;
    bit [47:0] addr;
    int unsigned beats;
    int unsigned sent;
    bit err;
    longint unsigned ready_cycle;
    fx_hj_job job;
    bit pass2;
  } read_t;

  typedef struct {
    bit [3:0] id;
    bit [47:0] addr;
    int unsigned beats;
    int unsigned got;
    bit err;
    fx_hj_job job;
    bit table_write;
  } write_t;

  typedef struct {
    bit [3:0] id;
    bit err;
    longint unsigned ready_cycle;
  } response_t;

  virtual fx_hj_axi_if vif;
  fx_hj_mem_image image;
  fx_hj_error_rules rules;

  // 150 ns at 400 MHz, plus random extra delay and backpressure
  int unsigned read_latency = 60;
  int unsigned write_latency = 60;
  int unsigned extra_delay_max = 0;
  int unsigned extra_delay_pct = 0;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;

  // Rings and jobs
  bit [47:0] sq_base;
  int unsigned sq_log = 1;
  bit [47:0] cq_base;
  int unsigned cq_log = 1;
  fx_hj_job posted[$];
  fx_hj_job fetched[$];
  fx_hj_job completing[$];
  mailbox #(fx_hj_job) cpl_box;
  int unsigned fetch_inflight;
  longint unsigned cpl_issued;
  longint unsigned cq_released;
  longint unsigned fetch_errors;
  longint unsigned cpl_errors;
  longint unsigned dropped_at_reset;
  longint unsigned read_error_responses;
  longint unsigned write_error_responses;

  local read_t rd_q[2][$];
  local write_t aw_q[$];
  local bit [255:0] w_data_q[$];
  local bit [31:0] w_strb_q[$];
  local bit w_last_q[$];
  local response_t b_q[2][$];
  local bit r_valid;
  local bit b_valid;
  local read_t r_cur;
  local response_t b_cur;

  function new(virtual fx_hj_axi_if vif, fx_hj_error_rules rules);
    this.vif = vif;
    this.rules = rules;
    image = new();
    cpl_box = new();
  endfunction

  function void set_backpressure(int unsigned ready_pct, int unsigned delay_pct = 0,
                                 int unsigned delay_max = 0);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_valid_pct = ready_pct;
    b_valid_pct = ready_pct;
    extra_delay_pct = delay_pct;
    extra_delay_max = delay_max;
  endfunction

  // Ring enable from 0 to 1 starts the counts again
  function void ring_enabled(bit [47:0] sq_base, int unsigned sq_log, bit [47:0] cq_base, int unsigned cq_log);
    this.sq_base = sq_base;
    this.sq_log = sq_log;
    this.cq_base = cq_base;
    this.cq_log = cq_log;
    posted.delete();
    fetch_inflight = 0;
    cpl_issued = 0;
    cq_released = 0;
    if (fetched.size() != 0)
      fx_hj_report::error($sformatf("ring enabled with %0d fetched jobs not completed", fetched.size()));
    fetched.delete();
  endfunction

  function int unsigned reads_outstanding(bit [3:0] id);
    return rd_q[id].size();
  endfunction

  function int unsigned writes_unanswered(bit [3:0] id);
    int unsigned n = b_q[id].size();
    foreach (aw_q[i]) if (aw_q[i].id == id) n++;
    return n;
  endfunction

  function int unsigned outstanding();
    return rd_q[0].size() + rd_q[1].size() + b_q[0].size() + b_q[1].size() + aw_q.size();
  endfunction

  local function longint unsigned delay(int unsigned base);
    if (extra_delay_max != 0 && $urandom_range(99) < extra_delay_pct) return base + $urandom_range(extra_delay_max);
    return base;
  endfunction

  local function void drop_all();
    if (vif.cycle > 1) dropped_at_reset += outstanding();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    r_valid = 0;
    b_valid = 0;
  endfunction

  // Jobs cut off by a reset, handed to the environment to write off
  function void take_inflight(ref fx_hj_job lost[$]);
    foreach (fetched[i]) lost.push_back(fetched[i]);
    foreach (completing[i]) lost.push_back(completing[i]);
    foreach (posted[i]) lost.push_back(posted[i]);
    foreach (lost[i]) lost[i].lost = 1;
    fetched.delete();
    completing.delete();
    posted.delete();
    fetch_inflight = 0;
    cpl_issued = 0;
    cq_released = 0;
  endfunction

  local function bit inside_any(fx_hj_range_t regions[$], bit [47:0] addr);
    foreach (regions[i]) if (addr >= regions[i].lo && addr < regions[i].hi) return 1;
    return 0;
  endfunction

  // Read address
  local function void take_read(bit [3:0] id, bit [47:0] addr, bit [7:0] len);
    read_t txn;
    string where = $sformatf("AR id %0d addr 0x%012h len %0d", id, addr, len);
    txn.id = id;
    txn.addr = addr;
    txn.beats = len + 1;
    txn.sent = 0;
    txn.ready_cycle = vif.cycle + delay(read_latency);
    txn.pass2 = 0;

    if (id == 1) begin
      bit [47:0] want;
      if (fetch_inflight >= posted.size()) begin
        fx_hj_report::error($sformatf("%s: descriptor fetch with no posted descriptor", where));
      end else begin
        txn.job = posted[fetch_inflight];
        want = sq_base + 64 * txn.job.slot;
        if (addr != want || len != 1)
          fx_hj_report::error($sformatf("%s: fetch of slot %0d should read 0x%012h with len 1", where,
                                        txn.job.slot, want));
      end
      // Entries written and not returned, plus one for a job held, must leave room
      if (cpl_issued - cq_released + (fetched.size() + fetch_inflight != 0) >= (1 << cq_log))
        fx_hj_report::error($sformatf("%s: fetch with %0d completions written, %0d returned and %0d jobs held in a ring of %0d",
                                      where, cpl_issued, cq_released, fetched.size() + fetch_inflight, 1 << cq_log));
      fetch_inflight++;
      fx_hj_cover::fetches_now(fetch_inflight);
      if (fx_hj_cover::running()) fx_hj_cover::hit(CoverFetchDuringJob);
      txn.err = fx_hj_error_rules::overlaps(rules.fetch_reads, addr, addr + 32 * txn.beats);
    end else begin
      fx_hj_job job = fetched.size() != 0 ? fetched[0] : null;
      txn.job = job;
      txn.err = fx_hj_error_rules::overlaps(rules.input_reads, addr, addr + 32 * txn.beats);
      if (job == null) begin
        fx_hj_report::error($sformatf("%s: input read with no job fetched", where));
      end else begin
        fx_hj_range_t in = fx_hj_ref_model::input_beats(job.desc);
        if (fx_hj_ref_model::decode_status(job.desc) != StatusOk)
          fx_hj_report::error($sformatf("%s: read by a job rejected at decode (%s)", where,
                                        fx_hj_desc_string(job.desc)));
        else if (addr < in.lo || addr + 32 * txn.beats > in.hi)
          fx_hj_report::error($sformatf("%s: outside the input beats [0x%012h, 0x%012h) of job tag 0x%08h",
                                        where, in.lo, in.hi, job.desc.user_tag));
        if (len == 15) fx_hj_cover::hit(CoverReadBurstMax);
        if (len != 15 && (addr + 32 * txn.beats) % 4096 == 0 && addr + 32 * txn.beats < in.hi)
          fx_hj_cover::hit(CoverReadPageEnd);
        if (job.reads == 0) begin
          fx_hj_cover::job_begins();
          job.first_read = vif.cycle;
          if (writes_unanswered(0) != 0)
            fx_hj_report::error($sformatf("%s: first read of job tag 0x%08h with %0d writes of the last job unanswered",
                                          where, job.desc.user_tag, writes_unanswered(0)));
        end
        // Pass 1 asks for each input beat once, so more before the table means pass 2 began early
        if (job.desc.opcode == 1 && !job.table_seen && job.beats_asked >= (in.hi - in.lo) / 32)
          fx_hj_report::error($sformatf("%s: second pass read before the partition table write", where));
        job.beats_asked += txn.beats;
        if (job.table_seen) begin
          if (job.table_beats_pending != 0)
            fx_hj_report::error($sformatf("%s: second pass read before the partition table's last beat", where));
          if (job.pass2_first_read == 0) job.pass2_first_read = vif.cycle;
          txn.pass2 = 1;
        end
        job.reads++;
      end
    end
    if (txn.err) read_error_responses++;
    rd_q[id].push_back(txn);
  endfunction

  // Write address
  local function void take_write(bit [3:0] id, bit [47:0] addr, bit [7:0] len);
    write_t txn;
    string where = $sformatf("AW id %0d addr 0x%012h len %0d", id, addr, len);
    txn.id = id;
    txn.addr = addr;
    txn.beats = len + 1;
    txn.got = 0;
    txn.table_write = 0;

    if (id == 1) begin
      bit [47:0] want = cq_base + 32 * (cpl_issued % (1 << cq_log));
      txn.err = fx_hj_error_rules::overlaps(rules.cpl_writes, addr, addr + 32);
      if (addr != want || len != 0)
        fx_hj_report::error($sformatf("%s: completion %0d should write 0x%012h with len 0", where, cpl_issued, want));
      if (cpl_issued - cq_released >= (1 << cq_log))
        fx_hj_report::error($sformatf("%s: completion ring full (%0d issued, %0d released)", where, cpl_issued,
                                      cq_released));
      if (reads_outstanding(0) != 0)
        fx_hj_report::error($sformatf("%s: completion issued with %0d input reads outstanding", where,
                                      reads_outstanding(0)));
      if (writes_unanswered(0) != 0)
        fx_hj_report::error($sformatf("%s: completion issued with %0d job writes unanswered", where,
                                      writes_unanswered(0)));
      if (fetched.size() == 0) begin
        fx_hj_report::error($sformatf("%s: completion with no job fetched", where));
      end else begin
        txn.job = fetched.pop_front();
        txn.job.cpl_aw = vif.cycle;
        txn.job.cpl_number = cpl_issued;
        txn.job.cpl_addr = addr;
        txn.job.cq_log = cq_log;
        completing.push_back(txn.job);
      end
      cpl_issued++;
      fx_hj_cover::job_ends();
      if (cpl_issued - cq_released == (1 << cq_log)) fx_hj_cover::hit(CoverCompletionFull);
    end else begin
      txn.job = fetched.size() != 0 ? fetched[0] : null;
      txn.err = fx_hj_error_rules::overlaps(rules.output_writes, addr, addr + 32 * txn.beats);
      if (txn.job == null) begin
        fx_hj_report::error($sformatf("%s: job write with no job fetched", where));
      end else begin
        txn.job.writes++;
        if (len == 15) fx_hj_cover::hit(CoverWriteBurstMax);
        if (len != 15 && txn.job.desc.opcode == 3 && (addr + 32 * txn.beats) % 4096 == 0)
          fx_hj_cover::hit(CoverWritePageEnd);
        if (txn.job.in_table_lines(addr)) begin
          txn.table_write = 1;
          if (txn.job.pass2_first_read != 0)
            fx_hj_report::error($sformatf("%s: partition table write after the second pass began", where));
          if (!txn.job.table_seen) txn.job.table_first_aw = vif.cycle;
          txn.job.table_seen = 1;
          txn.job.table_beats_pending += txn.beats;
        end
      end
    end
    if (txn.err) write_error_responses++;
    aw_q.push_back(txn);
  endfunction

  local function void commit_beat(write_t txn, bit [255:0] data, bit [31:0] strobe, bit last);
    bit [47:0] addr = txn.addr + 32 * txn.got;
    bit is_last = txn.got + 1 == txn.beats;
    if (last != is_last)
      fx_hj_report::error($sformatf("W id %0d beat %0d of %0d at 0x%012h: wlast %0b", txn.id, txn.got, txn.beats,
                                    addr, last));
    if (txn.job != null && txn.id == 0) begin
      fx_hj_range_t regions[$];
      txn.job.write_regions(regions);
      for (int b = 0; b < 32; b++)
        if (strobe[b] && !inside_any(regions, addr + b)) begin
          fx_hj_report::error($sformatf("W at 0x%012h strobe 0x%08h: byte %0d outside the output of job tag 0x%08h (%s)",
                                        addr, strobe, b, txn.job.desc.user_tag, fx_hj_desc_string(txn.job.desc)));
          break;
        end
      fx_hj_cover::job_beat(addr, strobe, txn.got == 0);
      if (txn.job.first_write_beat == 0) txn.job.first_write_beat = vif.cycle;
      txn.job.last_write_beat = vif.cycle;
      txn.job.write_beats++;
      if (txn.table_write) begin
        if (!txn.job.changed && txn.job.change_addr.size() != 0) begin
          foreach (txn.job.change_addr[i]) image.set_tuple(txn.job.change_addr[i], txn.job.change_tuple[i]);
          txn.job.changed = 1;
        end
        txn.job.table_beats_pending--;
      end
    end
    if (txn.id == 1 && strobe != '1)
      fx_hj_report::error($sformatf("completion write at 0x%012h with strobe 0x%08h", addr, strobe));
    if (!txn.err) image.write_strobed(addr, data, strobe);
    if (txn.id == 1 && txn.job != null) begin
      txn.job.cpl_seen = 1;
      txn.job.cpl_data = data;
      txn.job.cpl_error = txn.err;
      if (txn.err) cpl_errors++;
      foreach (completing[i]) if (completing[i] == txn.job) begin
        completing.delete(i);
        break;
      end
      void'(cpl_box.try_put(txn.job));
    end
    if (txn.err && txn.job != null && txn.id == 0) txn.job.write_error_seen = 1;
  endfunction

  local function void drain_writes();
    while (aw_q.size() != 0 && w_data_q.size() != 0) begin
      write_t txn = aw_q[0];
      commit_beat(txn, w_data_q.pop_front(), w_strb_q.pop_front(), w_last_q.pop_front());
      txn.got++;
      aw_q[0] = txn;
      if (txn.got == txn.beats) begin
        response_t b;
        b.id = txn.id;
        b.err = txn.err;
        b.ready_cycle = vif.cycle + delay(write_latency);
        b_q[txn.id].push_back(b);
        void'(aw_q.pop_front());
      end
    end
  endfunction

  local function void read_beat_sent();
    fx_hj_job job = r_cur.job;
    r_cur.sent++;
    if (r_cur.id == 0 && job != null) begin
      job.read_beats++;
      job.last_read_beat = vif.cycle;
      if (!r_cur.pass2) job.last_pass1_beat = vif.cycle;
      if (r_cur.err && !job.read_error_seen) begin
        job.read_error_seen = 1;
        job.reads_behind_error = rd_q[0].size() - 1;
      end
    end
    if (r_cur.sent == r_cur.beats) begin
      if (r_cur.id == 1) begin
        if (fetch_inflight != 0) fetch_inflight--;
        fx_hj_cover::fetches_now(fetch_inflight);
        if (r_cur.err) begin
          fetch_errors++;
        end else if (job != null) begin
          job.fetch_last_beat = vif.cycle;
          foreach (posted[i]) if (posted[i] == job) begin
            posted.delete(i);
            break;
          end
          fetched.push_back(job);
        end
      end
      void'(rd_q[r_cur.id].pop_front());
    end else begin
      rd_q[r_cur.id][0] = r_cur;
    end
  endfunction

  // One clock edge: take the handshakes, then drive the next outputs
  local task step();
    bit ar_fire = vif.arvalid === 1'b1 && vif.arready === 1'b1;
    bit aw_fire = vif.awvalid === 1'b1 && vif.awready === 1'b1;
    bit w_fire = vif.wvalid === 1'b1 && vif.wready === 1'b1;
    bit r_fire = r_valid && vif.rready === 1'b1;
    bit b_fire = b_valid && vif.bready === 1'b1;

    if (vif.in_reset) begin
      drop_all();
      vif.arready <= 0;
      vif.awready <= 0;
      vif.wready <= 0;
      vif.rvalid <= 0;
      vif.bvalid <= 0;
      return;
    end

    // Responses taken in this cycle count before its requests, and a
    // completion before the next job's first read
    if (r_fire) begin
      read_beat_sent();
      r_valid = 0;
    end
    if (b_fire) begin
      void'(b_q[b_cur.id].pop_front());
      b_valid = 0;
    end
    if (aw_fire) take_write(vif.awid, vif.awaddr, vif.awlen);
    if (ar_fire) take_read(vif.arid, vif.araddr, vif.arlen);
    if (w_fire) begin
      w_data_q.push_back(vif.wdata);
      w_strb_q.push_back(vif.wstrb);
      w_last_q.push_back(vif.wlast);
    end
    drain_writes();

    // Next read beat, from any ID whose head is due
    if (!r_valid) begin
      int ready_ids[$];
      for (int id = 0; id < 2; id++)
        if (rd_q[id].size() != 0 && rd_q[id][0].ready_cycle <= vif.cycle) ready_ids.push_back(id);
      if (ready_ids.size() != 0 && $urandom_range(99) < r_valid_pct) begin
        r_cur = rd_q[ready_ids[$urandom_range(ready_ids.size() - 1)]][0];
        r_valid = 1;
      end
    end

    // Next write response
    if (!b_valid) begin
      int ready_ids[$];
      for (int id = 0; id < 2; id++)
        if (b_q[id].size() != 0 && b_q[id][0].ready_cycle <= vif.cycle) ready_ids.push_back(id);
      if (ready_ids.size() != 0 && $urandom_range(99) < b_valid_pct) begin
        b_cur = b_q[ready_ids[$urandom_range(ready_ids.size() - 1)]][0];
        b_valid = 1;
      end
    end

    vif.arready <= $urandom_range(99) < ar_ready_pct;
    vif.awready <= $urandom_range(99) < aw_ready_pct;
    vif.wready <= $urandom_range(99) < w_ready_pct;
    vif.rvalid <= r_valid;
    vif.bvalid <= b_valid;
    if (r_valid) begin
      vif.rid <= r_cur.id;
      vif.rdata <= r_cur.err ? {8{32'hdead_beef}} : image.get_beat(r_cur.addr + 32 * r_cur.sent);
      vif.rresp <= r_cur.err ? 2'b10 : 2'b00;
      vif.rlast <= r_cur.sent + 1 == r_cur.beats;
    end else begin
      vif.rid <= 'x;
      vif.rdata <= 'x;
      vif.rresp <= 'x;
      vif.rlast <= 'x;
    end
    if (b_valid) begin
      vif.bid <= b_cur.id;
      vif.bresp <= b_cur.err ? 2'b10 : 2'b00;
    end else begin
      vif.bid <= 'x;
      vif.bresp <= 'x;
    end
  endtask

  task run();
    vif.arready <= 0;
    vif.awready <= 0;
    vif.wready <= 0;
    vif.rvalid <= 0;
    vif.bvalid <= 0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass

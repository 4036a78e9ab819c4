// Classes of the front end unit testbench
package tb_fx_frontend_pkg;
  import fx_pkg::*;

  typedef virtual tb_fx_frontend_if vif_t;

  // Register map, written from the interface specification
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegFatalCause = 12'h00c;
  localparam bit [11:0] RegIntStatus = 12'h010;
  localparam bit [11:0] RegIntEnable = 12'h014;
  localparam bit [11:0] RegPoolBaseLo = 12'h020;
  localparam bit [11:0] RegPoolBaseHi = 12'h024;
  localparam bit [11:0] RegPoolSize = 12'h028;
  localparam bit [11:0] RegBump = 12'h02c;
  localparam bit [11:0] RegAvailable = 12'h030;
  localparam bit [11:0] RegStackDepth = 12'h034;
  localparam bit [11:0] RegLimboCount = 12'h038;
  localparam bit [11:0] RegFreeListBaseLo = 12'h03c;
  localparam bit [11:0] RegFreeListBaseHi = 12'h040;
  localparam bit [11:0] RegTreeSel = 12'h060;
  localparam bit [11:0] RegTreeRoot = 12'h064;
  localparam bit [11:0] RegTreeInfo = 12'h068;
  localparam bit [11:0] RegTreeCmd = 12'h06c;
  localparam bit [11:0] RegTreeCsn = 12'h070;

  localparam bit [11:0] RingSqBaseLo = 12'h00;
  localparam bit [11:0] RingSqBaseHi = 12'h04;
  localparam bit [11:0] RingSqSize = 12'h08;
  localparam bit [11:0] RingSqTail = 12'h0c;
  localparam bit [11:0] RingSqHead = 12'h10;
  localparam bit [11:0] RingCqBaseLo = 12'h14;
  localparam bit [11:0] RingCqBaseHi = 12'h18;
  localparam bit [11:0] RingCqSize = 12'h1c;
  localparam bit [11:0] RingCqHead = 12'h20;
  localparam bit [11:0] RingCqTail = 12'h24;
  localparam bit [11:0] RingCtrl = 12'h28;
  localparam bit [11:0] RingStatus = 12'h2c;

  function automatic bit [11:0] ring_reg(int ring, bit [11:0] offset);
    return 12'h100 + 12'(ring) * 12'h40 + offset;
  endfunction

  // AXI4-Lite manager
  class fe_lite;
    vif_t vif;
    int unsigned errors;

    function new(vif_t vif);
      this.vif = vif;
    endfunction

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
      @(negedge vif.clk);
      vif.s_axil_awvalid = 1'b1;
      vif.s_axil_awaddr  = addr;
      vif.s_axil_wvalid  = 1'b1;
      vif.s_axil_wdata   = data;
      vif.s_axil_wstrb   = strb;
      vif.s_axil_bready  = 1'b1;
      do @(posedge vif.clk); while (!vif.s_axil_awready);
      if (!vif.s_axil_wready) begin
        errors++;
        $error("lite: awready without wready");
      end
      @(negedge vif.clk);
      vif.s_axil_awvalid = 1'b0;
      vif.s_axil_wvalid  = 1'b0;
      while (!vif.s_axil_bvalid) @(negedge vif.clk);
      @(posedge vif.clk);
      if (vif.s_axil_bresp != 2'b00) begin
        errors++;
        $error("lite: write to %h answered %0d", addr, vif.s_axil_bresp);
      end
      @(negedge vif.clk);
      vif.s_axil_bready = 1'b0;
    endtask

    // A write offered in the cycle given, or at once if that has passed, and
    // the cycle in which it was taken
    task write_at(bit [11:0] addr, bit [31:0] data, int unsigned cycle, output int unsigned taken);
      @(negedge vif.clk);
      while (vif.cycle < cycle) @(negedge vif.clk);
      vif.s_axil_awvalid = 1'b1;
      vif.s_axil_awaddr = addr;
      vif.s_axil_wvalid = 1'b1;
      vif.s_axil_wdata = data;
      vif.s_axil_wstrb = 4'hf;
      vif.s_axil_bready = 1'b1;
      taken = vif.cycle;
      @(posedge vif.clk);
      while (!vif.s_axil_awready) begin
        @(negedge vif.clk);
        taken = vif.cycle;
        @(posedge vif.clk);
      end
      @(negedge vif.clk);
      vif.s_axil_awvalid = 1'b0;
      vif.s_axil_wvalid  = 1'b0;
      while (!vif.s_axil_bvalid) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.s_axil_bready = 1'b0;
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      @(negedge vif.clk);
      vif.s_axil_arvalid = 1'b1;
      vif.s_axil_araddr  = addr;
      vif.s_axil_rready  = 1'b1;
      do @(posedge vif.clk); while (!vif.s_axil_arready);
      @(negedge vif.clk);
      vif.s_axil_arvalid = 1'b0;
      while (!vif.s_axil_rvalid) @(negedge vif.clk);
      @(posedge vif.clk);
      data = vif.s_axil_rdata;
      if (vif.s_axil_rresp != 2'b00) begin
        errors++;
        $error("lite: read of %h answered %0d", addr, vif.s_axil_rresp);
      end
      @(negedge vif.clk);
      vif.s_axil_rready = 1'b0;
    endtask

    task expect_read(bit [11:0] addr, bit [31:0] expected, string what,
                     bit [31:0] mask = 32'hffff_ffff);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        errors++;
        $error("register %s at %h reads %h, expected %h", what, addr, data & mask, expected & mask);
      end
    endtask
  endclass

  // Reference model of rings, decode and completions
  class fe_model;
    int unsigned errors;

    int unsigned sq_log2[NumRings];
    int unsigned cq_log2[NumRings];
    bit [47:0] sq_base[NumRings];
    bit [47:0] cq_base[NumRings];

    fx_desc_t posted[NumRings][$];
    int unsigned fetched[NumRings];
    int unsigned dispatched[NumRings];
    int fail_index[NumRings];
    bit [127:0] result_reg[NumRings][NumResultRegs];
    int unsigned pending_write[NumRings][NumResultRegs];
    fx_cpl_t expected_cpl[NumRings][$];
    fx_cpl_t written_cpl[NumRings][$];
    int unsigned cpl_written[NumRings];
    bit [NumRings-1:0] done_seen;
    bit [NumRings-1:0] fetch_error_seen;

    int unsigned total_ops;
    int unsigned total_invalid;
    int unsigned total_set_ops;
    int unsigned total_set_invalid;
    int unsigned total_composed;
    int unsigned total_cpl;

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    function void restart(int ring);
      posted[ring].delete();
      fetched[ring] = 0;
      dispatched[ring] = 0;
      fail_index[ring] = -1;
      expected_cpl[ring].delete();
      written_cpl[ring].delete();
      cpl_written[ring] = 0;
      for (int index = 0; index < NumResultRegs; index++) begin
        result_reg[ring][index] = '0;
        if (pending_write[ring][index] != 0)
          fail($sformatf("ring %0d restarted with writers", ring));
      end
    endfunction

    function bit supported(bit [7:0] opcode);
      return opcode inside {[8'h01 : 8'h0c]};
    endfunction

    function bit set_operation(bit [7:0] opcode);
      return opcode inside {8'h0a, 8'h0b, 8'h0c};
    endfunction

    // Key composition as the specification states it
    function bit [63:0] compose(int ring, fx_desc_t desc, output bit bad, output bit early);
      bit [63:0] key = desc.key;
      bad   = 0;
      early = 0;
      for (int field = 0; field < 4; field++) begin
        fx_compose_t c = desc.compose[field];
        int unsigned w = c.width;
        int unsigned s = c.src_offset;
        int unsigned d = c.dst_offset;
        bit [63:0] m;
        bit [63:0] half;
        bit [63:0] bits;
        if (!c.enable) continue;
        if (w == 0 || w > 64 || s + w > 64 || d + w > 64) begin
          bad = 1;
          continue;
        end
        if (pending_write[ring][c.src_index] != 0) early = 1;
        m = (w == 64) ? '1 : ((64'd1 << w) - 1);
        half = c.value_half ? result_reg[ring][c.src_index][127:64] :
            result_reg[ring][c.src_index][63:0];
        bits = (half >> s) & m;
        key = (key & ~(m << d)) | (bits << d);
      end
      return key;
    endfunction

    // A set operation also needs tree_b and tree_out, with an output apart from its inputs
    function bit expect_invalid(fx_desc_t desc, bit bad);
      if (!supported(desc.opcode) || desc.tree_a >= 64 || bad) return 1;
      if (!set_operation(desc.opcode)) return 0;
      return desc.tree_b >= 64 || desc.tree_out >= 64 || desc.tree_out == desc.tree_a ||
          desc.tree_out == desc.tree_b;
    endfunction

    // Op handed to the dispatcher
    function void check_op(fx_op_t op);
      int ring = op.ring;
      fx_desc_t desc;
      bit bad;
      bit early;
      bit [63:0] key;
      bit invalid;
      if (dispatched[ring] >= posted[ring].size()) begin
        fail($sformatf("ring %0d: op with tag %h beyond the posted descriptors", ring, op.tag));
        return;
      end
      if (fail_index[ring] >= 0 && dispatched[ring] >= fail_index[ring]) begin
        fail($sformatf("ring %0d: op %0d from a failed fetch", ring, dispatched[ring]));
      end
      desc = posted[ring][dispatched[ring]];
      key = compose(ring, desc, bad, early);
      invalid = expect_invalid(desc, bad);
      if (early)
        fail($sformatf(
             "ring %0d op %0d read a register before its writer retired", ring, dispatched[ring]));
      if (op.tag !== desc.tag || op.opcode !== desc.opcode || op.invalid !== invalid ||
          op.result_write !== desc.flags.result_write ||
          op.result_index !== desc.flags.result_index) begin
        fail($sformatf(
             "ring %0d op %0d: tag %h/%h opcode %h/%h invalid %0d/%0d rw %0d/%0d",
             ring,
             dispatched[ring],
             op.tag,
             desc.tag,
             op.opcode,
             desc.opcode,
             op.invalid,
             invalid,
             op.result_write,
             desc.flags.result_write
             ));
      end
      if (!invalid) begin
        if (op.key !== key || op.tree_a !== desc.tree_a[5:0] || op.upper_key !== desc.upper_key ||
            op.value !== desc.value || op.out_addr !== desc.out_addr[47:0] ||
            op.max_count !== desc.max_count) begin
          fail($sformatf(
               "ring %0d op %0d: key %h expected %h, fields differ",
               ring,
               dispatched[ring],
               op.key,
               key
               ));
        end
        if (set_operation(
                desc.opcode
            ) && (op.tree_b !== desc.tree_b[5:0] || op.tree_out !== desc.tree_out[5:0])) begin
          fail($sformatf("ring %0d op %0d: set operation trees differ", ring, dispatched[ring]));
        end
        if (key != desc.key) total_composed++;
        if (set_operation(desc.opcode)) total_set_ops++;
      end else begin
        total_invalid++;
        if (set_operation(desc.opcode) && supported(desc.opcode) && desc.tree_a < 64 && !bad) begin
          total_set_invalid++;
        end
      end
      if (desc.flags.result_write) pending_write[ring][desc.flags.result_index]++;
      dispatched[ring]++;
      total_ops++;
    endfunction

    // Retirement seen at the front end port
    function void on_retire(fx_retire_t r);
      fx_cpl_t cpl;
      int ring = r.ring;
      if (r.result_write) begin
        if (pending_write[ring][r.result_index] == 0) fail("retire of an unknown writer");
        else pending_write[ring][r.result_index]--;
        result_reg[ring][r.result_index] = {r.value, r.key};
      end
      cpl = '0;
      cpl.key = r.key;
      cpl.value = r.value;
      cpl.tag = r.tag;
      cpl.opcode = r.opcode;
      cpl.status = r.status;
      cpl.replaced = r.replaced;
      cpl.csn_a = r.csn_a;
      cpl.csn_b = r.csn_b;
      cpl.csn_out = r.csn_out;
      expected_cpl[ring].push_back(cpl);
    endfunction

    // Completion write on its way to memory
    function void check_cpl(fx_cpl_write_t w);
      int ring = w.ring;
      fx_cpl_t got = fx_cpl_t'(w.data);
      fx_cpl_t expected;
      int unsigned slot;
      bit phase;
      bit [47:0] addr;
      if (expected_cpl[ring].size() == 0) begin
        fail($sformatf("ring %0d: completion write with nothing retired", ring));
        return;
      end
      expected = expected_cpl[ring].pop_front();
      slot = cpl_written[ring] % (1 << cq_log2[ring]);
      phase = ((cpl_written[ring] >> cq_log2[ring]) % 2) == 0;
      expected.phase = phase;
      addr = cq_base[ring] + 48'(32 * slot);
      if (w.addr !== addr) begin
        fail($sformatf(
             "ring %0d completion %0d at %h, expected %h", ring, cpl_written[ring], w.addr, addr));
      end
      if (got !== expected) begin
        fail($sformatf(
             "ring %0d completion %0d is %h, expected %h", ring, cpl_written[ring], got, expected));
      end
      written_cpl[ring].push_back(expected);
      cpl_written[ring]++;
      total_cpl++;
    endfunction
  endclass

  // Host memory, descriptor fetches, completion writes and their responses
  class fe_memory;
    vif_t vif;
    fe_model model;
    bit [255:0] mem[bit [47:0]];

    typedef struct {
      int unsigned due;
      bit [255:0] data;
      bit last;
      bit error;
    } beat_t;

    beat_t beats[NumRings][$];
    int unsigned beat_last_due[NumRings];
    int unsigned done_due[NumRings][$];
    int unsigned done_last_due[NumRings];
    int unsigned fetch_requests[NumRings];
    int unsigned done_cycles[NumRings][$];
    int unsigned fetch_ready_pct = 80;
    int unsigned cpl_ready_pct = 80;
    bit [15:0] cpl_ready_pattern;
    int unsigned cpl_pattern_period;
    int unsigned latency_min = 10;
    int unsigned latency_max = 80;
    int error_ring = -1;
    int unsigned last_beat_cycle[NumRings];
    int unsigned last_cpl_cycle;
    int unsigned errors;

    function new(vif_t vif, fe_model model);
      this.vif   = vif;
      this.model = model;
    endfunction

    function bit [255:0] load(bit [47:0] addr);
      if (mem.exists(addr)) return mem[addr];
      return '0;
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    function void take_fetch(fx_fetch_req_t req);
      int ring = req.ring;
      int unsigned size = 1 << model.sq_log2[ring];
      int unsigned first = model.fetched[ring];
      int unsigned slot = first % size;
      int unsigned count = (int'(req.len) + 1) / 2;
      int unsigned latency = $urandom_range(latency_max, latency_min);
      int unsigned due = vif.cycle + latency;
      int error_beat = -1;
      if (model.fail_index[ring] >= 0) fail($sformatf("ring %0d fetched after an error", ring));
      if (req.len[0] !== 1'b1 || count == 0 || count > 16) fail("fetch length");
      if (req.addr !== model.sq_base[ring] + 48'(64 * slot)) begin
        fail($sformatf("ring %0d fetch at %h, expected slot %0d", ring, req.addr, slot));
      end
      if (slot + count > size) fail($sformatf("ring %0d fetch crosses the ring end", ring));
      if ((req.addr & 48'hfff) + 48'(64 * count) > 48'h1000) fail("fetch crosses 4 KiB");
      if (first + count > model.posted[ring].size()) begin
        fail($sformatf("ring %0d fetches %0d beyond the doorbell", ring, count));
      end
      if (error_ring == ring) begin
        error_beat = $urandom_range(2 * count - 1, 0);
        model.fail_index[ring] = first;
        error_ring = -1;
      end
      if (due < beat_last_due[ring]) due = beat_last_due[ring];
      for (int beat = 0; beat < 2 * count; beat++) begin
        beat_t b;
        b.due   = due + beat;
        b.data  = load(req.addr + 48'(32 * beat));
        b.last  = beat == 2 * count - 1;
        b.error = beat == error_beat;
        beats[ring].push_back(b);
      end
      beat_last_due[ring] = due + 2 * count;
      model.fetched[ring] += count;
      fetch_requests[ring]++;
    endfunction

    function void take_cpl(fx_cpl_write_t w);
      int ring = w.ring;
      int unsigned due = vif.cycle + $urandom_range(30, 3);
      model.check_cpl(w);
      last_cpl_cycle = vif.cycle;
      mem[w.addr] = w.data;
      if (due < done_last_due[ring]) due = done_last_due[ring];
      done_due[ring].push_back(due);
      done_last_due[ring] = due + 1;
    endfunction

    // At the clock edge
    function void sample ();
      if (vif.fe_mem_fetch_valid && vif.mem_fe_fetch_ready) take_fetch(vif.fe_mem_fetch);
      if (vif.fe_mem_cpl_valid && vif.mem_fe_cpl_ready) take_cpl(vif.fe_mem_cpl);
      if (vif.mem_fe_fetch_beat_valid && vif.mem_fe_fetch_beat.last) begin
        last_beat_cycle[vif.mem_fe_fetch_beat.ring] = vif.cycle;
      end
      if (vif.mem_fe_cpl_done_valid) begin
        model.done_seen[vif.mem_fe_cpl_done.ring] = 1'b1;
        done_cycles[vif.mem_fe_cpl_done.ring].push_back(vif.cycle);
      end
      if (vif.mem_fe_fetch_beat_valid && vif.mem_fe_fetch_beat.error) begin
        model.fetch_error_seen[vif.mem_fe_fetch_beat.ring] = 1'b1;
      end
    endfunction

    // Between clock edges
    function void drive();
      int start = $urandom_range(NumRings - 1, 0);
      bit idle = 1;
      vif.mem_fe_fetch_ready = $urandom_range(99, 0) < fetch_ready_pct;
      if (cpl_pattern_period != 0) begin
        vif.mem_fe_cpl_ready = cpl_ready_pattern[vif.cycle%cpl_pattern_period];
      end else begin
        vif.mem_fe_cpl_ready = $urandom_range(99, 0) < cpl_ready_pct;
      end
      vif.mem_fe_fetch_beat_valid = 1'b0;
      vif.mem_fe_cpl_done_valid   = 1'b0;
      for (int offset = 0; offset < NumRings; offset++) begin
        int ring = (start + offset) % NumRings;
        if (beats[ring].size() != 0 && beats[ring][0].due <= vif.cycle &&
            !vif.mem_fe_fetch_beat_valid) begin
          beat_t b = beats[ring].pop_front();
          vif.mem_fe_fetch_beat_valid = 1'b1;
          vif.mem_fe_fetch_beat.ring  = 3'(ring);
          vif.mem_fe_fetch_beat.data  = b.data;
          vif.mem_fe_fetch_beat.last  = b.last;
          vif.mem_fe_fetch_beat.error = b.error;
        end
        if (done_due[ring].size() != 0 && done_due[ring][0] <= vif.cycle &&
            !vif.mem_fe_cpl_done_valid) begin
          void'(done_due[ring].pop_front());
          vif.mem_fe_cpl_done_valid = 1'b1;
          vif.mem_fe_cpl_done.ring  = 3'(ring);
          vif.mem_fe_cpl_done.error = $urandom_range(49, 0) == 0;
        end
        if (beats[ring].size() != 0 || done_due[ring].size() != 0) idle = 0;
      end
      vif.mem_fe_idle = idle && !vif.mem_fe_fetch_beat_valid && !vif.mem_fe_cpl_done_valid;
    endfunction
  endclass

  // Dispatcher: takes ops with backpressure and retires them in ring order
  class fe_dispatcher;
    vif_t vif;
    fe_model model;
    fx_op_t held[NumRings][$];
    int unsigned held_due[NumRings][$];
    bit presenting;
    fx_retire_t current;
    int unsigned op_ready_pct = 80;
    int unsigned delay_max = 40;
    int unsigned last_op_cycle;
    int unsigned op_cycles[NumRings][$];
    int unsigned last_retire_cycle;
    int unsigned retire_count;
    int unsigned retire_stalls;
    int unsigned retire_stall_runs;
    bit stalled;
    bit force_busy;

    function new(vif_t vif, fe_model model);
      this.vif   = vif;
      this.model = model;
    endfunction

    function bit empty();
      for (int ring = 0; ring < NumRings; ring++) if (held[ring].size() != 0) return 0;
      return !presenting;
    endfunction

    function void sample ();
      if (vif.fe_disp_op_valid && vif.disp_fe_op_ready) begin
        fx_op_t op = vif.fe_disp_op;
        model.check_op(op);
        held[op.ring].push_back(op);
        held_due[op.ring].push_back(vif.cycle + $urandom_range(delay_max, 1));
        op_cycles[op.ring].push_back(vif.cycle);
        last_op_cycle = vif.cycle;
      end
      if (vif.disp_fe_retire_valid && !vif.fe_disp_retire_ready) begin
        retire_stalls++;
        if (!stalled) retire_stall_runs++;
      end
      stalled = vif.disp_fe_retire_valid && !vif.fe_disp_retire_ready;
      if (vif.disp_fe_retire_valid && vif.fe_disp_retire_ready) begin
        model.on_retire(current);
        presenting = 0;
        last_retire_cycle = vif.cycle;
        retire_count++;
      end
    endfunction

    function void drive();
      vif.disp_fe_op_ready = $urandom_range(99, 0) < op_ready_pct;
      if (!presenting) begin
        int start = $urandom_range(NumRings - 1, 0);
        for (int offset = 0; offset < NumRings && !presenting; offset++) begin
          int ring = (start + offset) % NumRings;
          if (held[ring].size() != 0 && held_due[ring][0] <= vif.cycle) begin
            fx_op_t op = held[ring].pop_front();
            void'(held_due[ring].pop_front());
            current = '0;
            current.ring = op.ring;
            current.tag = op.tag;
            current.opcode = op.opcode;
            current.result_write = op.result_write;
            current.result_index = op.result_index;
            if (op.invalid) begin
              current.status = StatusInvalid;
            end else begin
              current.status = fx_status_e'($urandom_range(1, 0) ? StatusOk : StatusNotFound);
              current.key = {$urandom, $urandom};
              current.value = {$urandom, $urandom};
              current.csn_a = $urandom;
            end
            presenting = 1;
          end
        end
      end
      vif.disp_fe_retire_valid = presenting;
      vif.disp_fe_retire = current;
      vif.disp_fe_idle = empty() && !force_busy;
    endfunction
  endclass

  // Software: configures rings, posts descriptors and consumes completions
  class fe_software;
    vif_t vif;
    fe_lite lite;
    fe_model model;
    fe_memory memory;
    int unsigned consumed[NumRings];
    bit paused[NumRings];
    int unsigned errors;

    function new(vif_t vif, fe_lite lite, fe_model model, fe_memory memory);
      this.vif = vif;
      this.lite = lite;
      this.model = model;
      this.memory = memory;
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    task configure(int ring, int unsigned sq_log2, int unsigned cq_log2, bit [47:0] sq_base,
                   bit [47:0] cq_base);
      lite.write(ring_reg(ring, RingCtrl), 0);
      model.sq_log2[ring] = sq_log2;
      model.cq_log2[ring] = cq_log2;
      model.sq_base[ring] = sq_base;
      model.cq_base[ring] = cq_base;
      for (int slot = 0; slot < (1 << cq_log2); slot++) begin
        memory.mem[cq_base+48'(32*slot)] = '0;
      end
      lite.write(ring_reg(ring, RingSqBaseLo), sq_base[31:0]);
      lite.write(ring_reg(ring, RingSqBaseHi), 32'(sq_base[47:32]));
      lite.write(ring_reg(ring, RingSqSize), sq_log2);
      lite.write(ring_reg(ring, RingCqBaseLo), cq_base[31:0]);
      lite.write(ring_reg(ring, RingCqBaseHi), 32'(cq_base[47:32]));
      lite.write(ring_reg(ring, RingCqSize), cq_log2);
      model.restart(ring);
      consumed[ring] = 0;
      lite.write(ring_reg(ring, RingCtrl), 1);
    endtask

    function fx_desc_t random_desc();
      fx_desc_t desc;
      int pick;
      desc = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      pick = $urandom_range(99, 0);
      if (pick < 55) desc.opcode = 8'($urandom_range(8, 4));
      else if (pick < 65) desc.opcode = 8'h01;
      else if (pick < 75) desc.opcode = 8'($urandom_range(3, 2));
      else if (pick < 95) desc.opcode = 8'($urandom_range(12, 9));
      else desc.opcode = $urandom_range(1, 0) ? 8'h00 : 8'($urandom_range(255, 13));
      desc.tree_a = ($urandom_range(19, 0) == 0) ? 8'($urandom_range(255, 64)) :
          8'($urandom_range(63, 0));
      pick = $urandom_range(99, 0);
      if (pick < 5) desc.tree_b = 8'($urandom_range(255, 64));
      else if (pick < 30) desc.tree_b = desc.tree_a;
      else desc.tree_b = 8'($urandom_range(63, 0));
      pick = $urandom_range(99, 0);
      if (pick < 5) desc.tree_out = 8'($urandom_range(255, 64));
      else if (pick < 12) desc.tree_out = desc.tree_a;
      else if (pick < 19) desc.tree_out = desc.tree_b;
      else desc.tree_out = 8'($urandom_range(63, 0));
      desc.flags.result_write = $urandom_range(99, 0) < 40;
      for (int field = 0; field < 4; field++) begin
        fx_compose_t c = desc.compose[field];
        int unsigned w = $urandom_range(64, 1);
        c.enable = $urandom_range(99, 0) < 30;
        c.width = 7'(w);
        c.src_offset = 6'($urandom_range(64 - w, 0));
        c.dst_offset = 6'($urandom_range(64 - w, 0));
        if ($urandom_range(49, 0) == 0) begin
          w = $urandom_range(64, 2);
          case ($urandom_range(
              3, 0
          ))
            0: c.width = 7'd0;
            1: c.width = 7'($urandom_range(127, 65));
            2: begin
              c.width = 7'(w);
              c.src_offset = 6'($urandom_range(63, 65 - w));
            end
            default: begin
              c.width = 7'(w);
              c.dst_offset = 6'($urandom_range(63, 65 - w));
            end
          endcase
        end
        desc.compose[field] = c;
      end
      return desc;
    endfunction

    // Post up to count descriptors, as many as the ring has room for
    task post(int ring, int unsigned count);
      bit [31:0] head;
      int unsigned size = 1 << model.sq_log2[ring];
      int unsigned tail = model.posted[ring].size();
      int unsigned room;
      int unsigned n;
      lite.read(ring_reg(ring, RingSqHead), head);
      room = size - 1 - ((tail - head) % size);
      n = (count < room) ? count : room;
      if (n == 0) return;
      for (int i = 0; i < n; i++) begin
        fx_desc_t desc = random_desc();
        bit [47:0] addr = model.sq_base[ring] + 48'(64 * ((tail + i) % size));
        desc.tag = 16'(tail + i);
        memory.mem[addr] = desc[255:0];
        memory.mem[addr+32] = desc[511:256];
        model.posted[ring].push_back(desc);
      end
      lite.write(ring_reg(ring, RingSqTail), (tail + n) % size);
    endtask

    // Take every new completion by its phase, then return the slots
    task consume(int ring);
      int unsigned size = 1 << model.cq_log2[ring];
      int unsigned taken = 0;
      forever begin
        int unsigned slot = consumed[ring] % size;
        bit phase = ((consumed[ring] / size) % 2) == 0;
        fx_cpl_t entry = fx_cpl_t'(memory.load(model.cq_base[ring] + 48'(32 * slot)));
        if (entry.phase !== phase) break;
        if (consumed[ring] >= model.written_cpl[ring].size()) begin
          fail($sformatf(
               "ring %0d: entry %0d carries a new phase but was never written", ring, consumed[ring]
               ));
          break;
        end
        if (entry !== model.written_cpl[ring][consumed[ring]]) begin
          fail($sformatf("ring %0d: entry %0d in memory differs", ring, consumed[ring]));
        end
        consumed[ring]++;
        taken++;
      end
      if (taken != 0) lite.write(ring_reg(ring, RingCqHead), consumed[ring] % size);
    endtask
  endclass

endpackage

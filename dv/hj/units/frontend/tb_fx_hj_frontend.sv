// Unit testbench of the hash-join front end and memory unit
module tb_fx_hj_frontend;
  import fx_hj_pkg::*;
  import tb_fx_hj_frontend_pkg::*;

  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned DescToStartBudget = 4;
  localparam int unsigned IdleToCompletionBudget = 4;

  logic clk;
  tb_fx_hj_frontend_if vif (.clk(clk));

  hj_model         model;
  hj_memory        memory;
  hj_lite          lite;
  hj_units         responders;

  // Software's view of the rings
  longint unsigned sq_base;
  int unsigned     sq_log2;
  int unsigned     sq_tail;
  longint unsigned cq_base;
  int unsigned     cq_log2;
  int unsigned     jobs_planned;
  int unsigned     jobs_done;
  bit              consume;
  bit              completion_seen;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial vif.cycle = 0;
  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  // Front end and memory unit
  logic           fe_mem_fetch_valid;
  hj_read_addr_t  fe_mem_fetch;
  logic           mem_fe_fetch_ready;
  hj_write_addr_t fe_mem_cpl_aw;
  logic           mem_fe_cpl_aw_ready;
  logic           fe_mem_cpl_w_valid;
  hj_write_beat_t fe_mem_cpl_w;
  logic           mem_fe_cpl_w_ready;
  logic           mem_fe_cpl_b_valid;
  logic           mem_fe_cpl_b_error;

  fx_hj_frontend u_frontend (
      .clk                    (clk),
      .rst_n                  (vif.rst_n),
      .s_axil_awvalid         (vif.s_axil_awvalid),
      .s_axil_awready         (vif.s_axil_awready),
      .s_axil_awaddr          (vif.s_axil_awaddr),
      .s_axil_wvalid          (vif.s_axil_wvalid),
      .s_axil_wready          (vif.s_axil_wready),
      .s_axil_wdata           (vif.s_axil_wdata),
      .s_axil_wstrb           (vif.s_axil_wstrb),
      .s_axil_bvalid          (vif.s_axil_bvalid),
      .s_axil_bready          (vif.s_axil_bready),
      .s_axil_bresp           (vif.s_axil_bresp),
      .s_axil_arvalid         (vif.s_axil_arvalid),
      .s_axil_arready         (vif.s_axil_arready),
      .s_axil_araddr          (vif.s_axil_araddr),
      .s_axil_rvalid          (vif.s_axil_rvalid),
      .s_axil_rready          (vif.s_axil_rready),
      .s_axil_rdata           (vif.s_axil_rdata),
      .s_axil_rresp           (vif.s_axil_rresp),
      .irq                    (vif.irq),
      .fe_mem_fetch_valid     (fe_mem_fetch_valid),
      .fe_mem_fetch           (fe_mem_fetch),
      .mem_fe_fetch_ready     (mem_fe_fetch_ready),
      .mem_fe_fetch_beat_valid(vif.mem_fe_fetch_beat_valid),
      .mem_fe_fetch_beat      (vif.mem_fe_fetch_beat),
      .fe_mem_cpl_aw_valid    (vif.fe_mem_cpl_aw_valid),
      .fe_mem_cpl_aw          (fe_mem_cpl_aw),
      .mem_fe_cpl_aw_ready    (mem_fe_cpl_aw_ready),
      .fe_mem_cpl_w_valid     (fe_mem_cpl_w_valid),
      .fe_mem_cpl_w           (fe_mem_cpl_w),
      .mem_fe_cpl_w_ready     (mem_fe_cpl_w_ready),
      .mem_fe_cpl_b_valid     (mem_fe_cpl_b_valid),
      .mem_fe_cpl_b_error     (mem_fe_cpl_b_error),
      .fe_unit_job            (vif.fe_unit_job),
      .fe_unit_job_start      (vif.fe_unit_job_start),
      .fe_unit_abort          (vif.fe_unit_abort),
      .fe_table_invalidate    (vif.fe_table_invalidate),
      .fe_table_commit        (vif.fe_table_commit),
      .fe_stream_cmd_valid    (vif.fe_stream_cmd_valid),
      .fe_stream_cmd          (vif.fe_stream_cmd),
      .stream_fe_cmd_ready    (vif.stream_fe_cmd_ready),
      .stream_fe_idle         (vif.stream_fe_idle),
      .stream_fe_error        (vif.stream_fe_error),
      .hash_fe_idle           (vif.hash_fe_idle),
      .part_fe_pass_done      (vif.part_fe_pass_done),
      .part_fe_result         (vif.part_fe_result),
      .part_fe_idle           (vif.part_fe_idle),
      .table_fe_done          (vif.table_fe_done),
      .table_fe_result        (vif.table_fe_result),
      .table_fe_valid         (vif.table_fe_valid),
      .table_fe_idle          (vif.table_fe_idle),
      .out_fe_idle            (vif.out_fe_idle),
      .out_fe_error           (vif.out_fe_error),
      .out_fe_bytes           (vif.out_fe_bytes)
  );

  fx_hj_memory u_memory (
      .clk                    (clk),
      .rst_n                  (vif.rst_n),
      .fe_mem_fetch_valid     (fe_mem_fetch_valid),
      .fe_mem_fetch           (fe_mem_fetch),
      .mem_fe_fetch_ready     (mem_fe_fetch_ready),
      .mem_fe_fetch_beat_valid(vif.mem_fe_fetch_beat_valid),
      .mem_fe_fetch_beat      (vif.mem_fe_fetch_beat),
      .fe_mem_cpl_aw_valid    (vif.fe_mem_cpl_aw_valid),
      .fe_mem_cpl_aw          (fe_mem_cpl_aw),
      .mem_fe_cpl_aw_ready    (mem_fe_cpl_aw_ready),
      .fe_mem_cpl_w_valid     (fe_mem_cpl_w_valid),
      .fe_mem_cpl_w           (fe_mem_cpl_w),
      .mem_fe_cpl_w_ready     (mem_fe_cpl_w_ready),
      .mem_fe_cpl_b_valid     (mem_fe_cpl_b_valid),
      .mem_fe_cpl_b_error     (mem_fe_cpl_b_error),
      .stream_mem_ar_valid    (vif.stream_mem_ar_valid),
      .stream_mem_ar          (vif.stream_mem_ar),
      .mem_stream_ar_ready    (vif.mem_stream_ar_ready),
      .mem_stream_beat_valid  (vif.mem_stream_beat_valid),
      .mem_stream_beat        (vif.mem_stream_beat),
      .out_mem_aw_valid       (vif.out_mem_aw_valid),
      .out_mem_aw             (vif.out_mem_aw),
      .mem_out_aw_ready       (vif.mem_out_aw_ready),
      .out_mem_w_valid        (vif.out_mem_w_valid),
      .out_mem_w              (vif.out_mem_w),
      .mem_out_w_ready        (vif.mem_out_w_ready),
      .mem_out_b_valid        (vif.mem_out_b_valid),
      .mem_out_b_error        (vif.mem_out_b_error),
      .m_axi_awvalid          (vif.m_axi_awvalid),
      .m_axi_awready          (vif.m_axi_awready),
      .m_axi_awid             (vif.m_axi_awid),
      .m_axi_awaddr           (vif.m_axi_awaddr),
      .m_axi_awlen            (vif.m_axi_awlen),
      .m_axi_awsize           (vif.m_axi_awsize),
      .m_axi_awburst          (vif.m_axi_awburst),
      .m_axi_awcache          (vif.m_axi_awcache),
      .m_axi_awprot           (vif.m_axi_awprot),
      .m_axi_wvalid           (vif.m_axi_wvalid),
      .m_axi_wready           (vif.m_axi_wready),
      .m_axi_wdata            (vif.m_axi_wdata),
      .m_axi_wstrb            (vif.m_axi_wstrb),
      .m_axi_wlast            (vif.m_axi_wlast),
      .m_axi_bvalid           (vif.m_axi_bvalid),
      .m_axi_bready           (vif.m_axi_bready),
      .m_axi_bid              (vif.m_axi_bid),
      .m_axi_bresp            (vif.m_axi_bresp),
      .m_axi_arvalid          (vif.m_axi_arvalid),
      .m_axi_arready          (vif.m_axi_arready),
      .m_axi_arid             (vif.m_axi_arid),
      .m_axi_araddr           (vif.m_axi_araddr),
      .m_axi_arlen            (vif.m_axi_arlen),
      .m_axi_arsize           (vif.m_axi_arsize),
      .m_axi_arburst          (vif.m_axi_arburst),
      .m_axi_arcache          (vif.m_axi_arcache),
      .m_axi_arprot           (vif.m_axi_arprot),
      .m_axi_rvalid           (vif.m_axi_rvalid),
      .m_axi_rready           (vif.m_axi_rready),
      .m_axi_rid              (vif.m_axi_rid),
      .m_axi_rdata            (vif.m_axi_rdata),
      .m_axi_rresp            (vif.m_axi_rresp),
      .m_axi_rlast            (vif.m_axi_rlast)
  );

  // Watchdog
  initial begin
    wait (vif.cycle == WatchdogCycles);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $fatal(1, "FAILED");
  end

  // Latency of the front end's own steps. A descriptor counts only if it
  // arrives with every earlier job answered and every unit idle, and the
  // units count as idle only once no stream command waits.
  longint unsigned last_desc_beat;
  longint unsigned idle_since;
  bit              job_running;
  bit              fetch_failed;
  bit              timing_start;
  int unsigned     fetched_ok;
  int unsigned     answered;
  int unsigned     desc_to_start_worst;
  int unsigned     idle_to_cpl_worst;
  int unsigned     latency_samples;
  logic            units_idle;

  assign units_idle = vif.stream_fe_idle && vif.hash_fe_idle && vif.part_fe_idle &&
      vif.table_fe_idle && vif.out_fe_idle;

  always @(posedge clk) begin
    if (!vif.rst_n) begin
      job_running <= 1'b0;
      timing_start <= 1'b0;
      fetch_failed <= 1'b0;
      fetched_ok <= 0;
      answered <= 0;
    end else begin
      if (mem_fe_cpl_b_valid) answered <= answered + 1;
      if (vif.mem_fe_fetch_beat_valid) begin
        fetch_failed <= vif.mem_fe_fetch_beat.last ? 1'b0 :
            fetch_failed || vif.mem_fe_fetch_beat.error;
        if (vif.mem_fe_fetch_beat.last && !(fetch_failed || vif.mem_fe_fetch_beat.error)) begin
          fetched_ok <= fetched_ok + 1;
          last_desc_beat <= vif.cycle;
          timing_start <= (fetched_ok == answered) && units_idle;
        end
      end
      if (!units_idle || vif.fe_stream_cmd_valid) idle_since <= vif.cycle + 1;
      if (vif.fe_unit_job_start) begin
        job_running <= 1'b1;
        if (timing_start && vif.cycle - last_desc_beat > desc_to_start_worst) begin
          desc_to_start_worst = vif.cycle - last_desc_beat;
        end
        timing_start <= 1'b0;
      end
      if (vif.fe_mem_cpl_aw_valid && job_running) begin
        job_running <= 1'b0;
        latency_samples++;
        if (vif.cycle - idle_since > idle_to_cpl_worst) idle_to_cpl_worst = vif.cycle - idle_since;
      end
    end
  end

  // Interrupt on each completion response, once enabled
  always @(posedge clk) begin
    if (vif.rst_n && mem_fe_cpl_b_valid && !mem_fe_cpl_b_error) completion_seen <= 1'b1;
  end

  // Software
  task automatic reset_dut(int unsigned cycles);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    vif.rst_n <= 1'b1;
    @(posedge clk);
    model.table_valid = 0;
    model.expected.delete();
    model.expected_plan.delete();
    model.closed.delete();
    jobs_done = 0;
  endtask

  task automatic configure(int unsigned new_sq_log2, int unsigned new_cq_log2);
    sq_log2 = new_sq_log2;
    cq_log2 = new_cq_log2;
    sq_base = 64'h0000_1000_0000 + 64 * $urandom_range(4095);
    cq_base = 64'h0000_2000_0000 + 64 * $urandom_range(4095);
    lite.write(RegCtrl, 0);
    lite.write(RegSqBaseLo, sq_base[31:0] | 32'($urandom_range(63)));
    lite.write(RegSqBaseHi, sq_base[47:32]);
    lite.write(RegSqSize, sq_log2);
    lite.write(RegCqBaseLo, cq_base[31:0] | 32'($urandom_range(63)));
    lite.write(RegCqBaseHi, cq_base[47:32]);
    lite.write(RegCqSize, cq_log2);
    lite.write(RegCtrl, 1);
    model.restart(cq_base, cq_log2);
    sq_tail = 0;
    lite.expect_read(RegCtrl, 1, "CTRL after enable");
  endtask

  function automatic job_plan make_plan(int unsigned opcode, int unsigned count, fault_e fault);
    job_plan plan;
    longint unsigned slot;
    plan = new();
    slot = jobs_planned++;
    plan.desc = '0;
    plan.desc.opcode = 8'(opcode);
    plan.desc.user_tag = $urandom;
    plan.desc.input_base = InputRegion + slot * JobStride + 16 * $urandom_range(3);
    plan.desc.output_base = OutputRegion + slot * JobStride;
    plan.desc.table_base = TableRegion + slot * JobStride;
    plan.desc.count = count;
    plan.desc.bits = 8'($urandom_range(8, 1));
    plan.desc.shift = 8'($urandom_range(64 - plan.desc.bits));
    plan.desc.flags = {5'($urandom), 2'($urandom_range(2)), 1'($urandom)};
    plan.desc.capacity = 32 + $urandom_range(4096);
    plan.desc.skip = $urandom_range(3);
    plan.desc.reserved = {4{$urandom}};
    plan.desc.reserved_capacity = $urandom;
    plan.fault = fault;
    plan.records = (opcode == 3) ? $urandom_range(12) : 0;
    if ((fault == FaultWriteError || stops_full(fault)) && plan.records == 0) plan.records = 1;
    plan.tuples = (count != 0) ? $urandom_range(count - 1) : 0;
    plan.next_records = $urandom_range(5);
    return plan;
  endfunction

  // Fault drawn to suit the job
  function automatic fault_e draw_fault(int unsigned opcode, int unsigned count);
    int unsigned pick;
    if (count == 0 || $urandom_range(99) < 75) return FaultNone;
    pick = $urandom_range(4);
    case (opcode)
      1: return (pick == 0) ? FaultReadError : (pick == 1) ? FaultWriteError : FaultMismatch;
      2: return FaultReadError;
      default: begin
        case (pick)
          0: return FaultReadError;
          1: return FaultWriteError;
          2: return FaultOutputFull;
          3: return FaultFullAndWriteError;
          default: return FaultFullThenReadError;
        endcase
      end
    endcase
  endfunction

  function automatic job_plan random_plan();
    int unsigned opcode;
    int unsigned count;
    job_plan plan;
    opcode = $urandom_range(3, 1);
    count  = ($urandom_range(9) == 0) ? $urandom_range(400) : $urandom_range(24);
    if (opcode == 2 && $urandom_range(19) == 0) count = 8192 + $urandom_range(1);
    plan = make_plan(opcode, count, draw_fault(opcode, count));
    if ($urandom_range(19) == 0) plan.desc.opcode = 8'($urandom_range(255, 4));
    return plan;
  endfunction

  // Descriptors go into the ring through the memory's back door
  task automatic post(job_plan plan, bit predict = 1);
    longint unsigned beat;
    beat = (sq_base + 64 * sq_tail) >> 5;
    memory.data[beat] = plan.desc[255:0];
    memory.data[beat+1] = plan.desc[511:256];
    if (predict) model.add(plan);
    sq_tail = (sq_tail + 1) % (1 << sq_log2);
  endtask

  task automatic doorbell();
    lite.write(RegSqTail, sq_tail);
  endtask

  // Post a list, never more than the ring holds at once
  task automatic run_jobs(job_plan plans[$]);
    foreach (plans[i]) begin
      if (model.expected.size() >= (1 << sq_log2) - 1) begin
        doorbell();
        while (model.expected.size() >= (1 << sq_log2) - 1) @(posedge clk);
      end
      post(plans[i]);
      if ($urandom_range(3) == 0) doorbell();
    end
    doorbell();
    wait_drained();
  endtask

  // Every expected completion seen and answered
  task automatic wait_drained();
    longint unsigned start;
    start = vif.cycle;
    while (model.expected.size() != 0 || memory.cpl_b_count != memory.cpl_aw_count) begin
      @(posedge clk);
      if (vif.cycle - start > 100_000) begin
        check(0, $sformatf("%0d completions still expected", model.expected.size()));
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Completions are returned at random times while this runs
  initial begin
    consume = 0;
    forever begin
      @(posedge clk);
      if (consume && vif.rst_n && model.cpl_consumed != model.cpl_seen && $urandom_range(
              15
          ) == 0) begin
        int unsigned seen;
        seen = model.cpl_seen;
        lite.write(RegCqHead, seen % (1 << cq_log2));
        model.cpl_consumed = seen;
      end
    end
  end

  task automatic check_ring_registers(string phase);
    bit [31:0] value;
    lite.expect_read(RegSqHead, sq_tail, {phase, ": SQ_HEAD"});
    lite.expect_read(RegCqTail, model.cq_tail, {phase, ": CQ_TAIL"});
    lite.read(RegStatus, value);
    check(value[StatusBusy] == 0, {phase, ": still busy"});
    check(value[StatusTableValid] == model.table_valid, $sformatf(
          "%s: TABLE_VALID %0d, expected %0d", phase, value[StatusTableValid], model.table_valid));
  endtask

  // Register access rules
  task automatic test_registers();
    bit [31:0] value;
    bit [31:0] pattern;
    lite.expect_read(RegId, IdValue, "ID");
    lite.expect_read(RegCtrl, 0, "CTRL after reset");
    lite.expect_read(RegStatus, 0, "STATUS after reset");
    lite.expect_read(RegJobsDone, 0, "JOBS_DONE after reset");
    for (int unsigned offset = 8'h00; offset < 8'h60; offset += 4) begin
      lite.expect_read(8'(offset), (offset == RegId) ? IdValue : 0, $sformatf(
                       "offset %h after reset", offset));
    end
    repeat (4) begin
      pattern = $urandom;
      lite.write(RegSqBaseLo, pattern);
      lite.expect_read(RegSqBaseLo, pattern & 32'hFFFF_FFC0, "SQ_BASE_LO");
      lite.write(RegSqBaseHi, pattern);
      lite.expect_read(RegSqBaseHi, pattern & 32'h0000_FFFF, "SQ_BASE_HI");
      lite.write(RegCqBaseLo, ~pattern);
      lite.expect_read(RegCqBaseLo, ~pattern & 32'hFFFF_FFC0, "CQ_BASE_LO");
      lite.write(RegCqBaseHi, ~pattern);
      lite.expect_read(RegCqBaseHi, ~pattern & 32'h0000_FFFF, "CQ_BASE_HI");
      lite.write(RegSqSize, pattern);
      lite.expect_read(RegSqSize, pattern & 32'hF, "SQ_SIZE");
      lite.write(RegCqSize, pattern >> 4);
      lite.expect_read(RegCqSize, (pattern >> 4) & 32'hF, "CQ_SIZE");
      lite.write(RegIntEnable, pattern);
      lite.expect_read(RegIntEnable, pattern & 32'h3, "INT_ENABLE");
      // Read-only and unlisted offsets keep their values
      lite.write(RegId, pattern);
      lite.write(RegSqHead, pattern);
      lite.write(RegCqTail, pattern);
      lite.write(RegJobsDone, pattern);
      lite.write(8'h5C, pattern);
      lite.expect_read(RegId, IdValue, "ID after a write");
      lite.expect_read(RegSqHead, 0, "SQ_HEAD after a write");
      lite.expect_read(RegCqTail, 0, "CQ_TAIL after a write");
      lite.expect_read(RegJobsDone, 0, "JOBS_DONE after a write");
      lite.expect_read(8'h5C, 0, "unlisted offset");
    end

    // Doorbells keep their low SQ_SIZE or CQ_SIZE bits, sizes clamp to 1 to 12
    lite.write(RegSqSize, 3);
    lite.write(RegSqTail, 32'hFFFF_FFFD);
    lite.expect_read(RegSqTail, 5, "SQ_TAIL masked to eight slots");
    lite.write(RegSqSize, 0);
    lite.write(RegSqTail, 3);
    lite.expect_read(RegSqTail, 1, "SQ_TAIL of a size-0 ring, taken as 2 slots");
    lite.write(RegSqSize, 15);
    lite.write(RegSqTail, 32'hFFFF);
    lite.expect_read(RegSqTail, 32'hFFF, "SQ_TAIL of a size-15 ring, taken as 4096 slots");
    lite.write(RegCqSize, 2);
    lite.write(RegCqHead, 7);
    lite.expect_read(RegCqHead, 3, "CQ_HEAD masked to four entries");
    lite.write(RegIntEnable, 0);
    lite.write(RegSqTail, 0);
    lite.write(RegCqHead, 0);
    lite.expect_read(RegIntStatus, 0, "INT_STATUS with nothing done");
    check(vif.irq == 0, "irq with nothing pending");
  endtask

  // Every INVALID rule, the precedence, and the edges that are still valid
  task automatic test_decode();
    job_plan plans[$];
    job_plan plan;

    // A PROBE before any BUILD has no table
    plans.push_back(make_plan(3, 4, FaultNone));

    for (int opcode = 0; opcode < 8; opcode++) begin
      if (opcode inside {[1 : 3]}) continue;
      plan = make_plan(opcode, 4, FaultNone);
      plans.push_back(plan);
    end
    plan = make_plan(255, 4, FaultNone);
    plans.push_back(plan);

    // PARTITION fields
    for (int which = 0; which < 3; which++) begin
      plan = make_plan(1, 4, FaultNone);
      case (which)
        0: plan.desc.input_base[3] = 1;
        1: plan.desc.output_base[4] = 1;
        default: plan.desc.table_base[0] = 1;
      endcase
      plans.push_back(plan);
      plan = make_plan(1, 4, FaultNone);
      case (which)
        0: plan.desc.input_base[48] = 1;
        1: plan.desc.output_base[63] = 1;
        default: plan.desc.table_base[52] = 1;
      endcase
      plans.push_back(plan);
    end
    plan = make_plan(1, 4, FaultNone);
    plan.desc.bits = 0;
    plans.push_back(plan);
    plan = make_plan(1, 4, FaultNone);
    plan.desc.bits = 9;
    plan.desc.shift = 0;
    plans.push_back(plan);
    plan = make_plan(1, 4, FaultNone);
    plan.desc.bits = 200;
    plan.desc.shift = 0;
    plans.push_back(plan);
    plan = make_plan(1, 4, FaultNone);
    plan.desc.bits = 2;
    plan.desc.shift = 63;
    plans.push_back(plan);
    plan = make_plan(1, 4, FaultNone);
    plan.desc.bits = 1;
    plan.desc.shift = 255;
    plans.push_back(plan);
    // Still valid: shift + bits of 64, bits of 8, a misaligned field it ignores
    plan = make_plan(1, 4, FaultNone);
    plan.desc.bits = 8;
    plan.desc.shift = 56;
    plans.push_back(plan);

    // Input bases on each 16-byte boundary of a line are valid
    for (int tuple = 0; tuple < 4; tuple++) begin
      plan = make_plan(1, 5, FaultNone);
      plan.desc.input_base[5:4] = 2'(tuple);
      plans.push_back(plan);
    end

    // BUILD fields, precedence over TABLE_FULL, and the size limit
    plan = make_plan(2, 4, FaultNone);
    plan.desc.input_base[4] = 1;
    plans.push_back(plan);
    plan = make_plan(2, 4, FaultNone);
    plan.desc.input_base[2] = 1;
    plans.push_back(plan);
    plan = make_plan(2, 9000, FaultNone);
    plan.desc.input_base[47+1] = 1;
    plans.push_back(plan);
    plan = make_plan(2, 8193, FaultNone);
    plans.push_back(plan);
    plan = make_plan(2, 32'hFFFF_FFFF, FaultNone);
    plans.push_back(plan);
    plan = make_plan(2, 6, FaultNone);
    plan.desc.output_base[0] = 1;
    plan.desc.table_base[1] = 1;
    plan.desc.opcode = 2;
    plans.push_back(plan);

    // PROBE fields, each ahead of NO_TABLE
    plan = make_plan(3, 4, FaultNone);
    plan.desc.flags[2:1] = 3;
    plans.push_back(plan);
    for (int kind = 0; kind < 3; kind++) begin
      plan = make_plan(3, 4, FaultNone);
      plan.desc.flags[2:1] = 2'(kind);
      plan.desc.capacity = (kind == 0) ? 31 : 15;
      plans.push_back(plan);
      plan = make_plan(3, 4, FaultNone);
      plan.desc.flags[2:1] = 2'(kind);
      plan.desc.capacity = (kind == 0) ? 32 : 16;
      plans.push_back(plan);
    end
    plan = make_plan(3, 4, FaultNone);
    plan.desc.input_base[63] = 1;
    plans.push_back(plan);
    plan = make_plan(3, 4, FaultNone);
    plan.desc.output_base[2] = 1;
    plans.push_back(plan);
    plan = make_plan(3, 4, FaultNone);
    plan.desc.output_base[4] = 1;
    plans.push_back(plan);
    plan = make_plan(3, 4, FaultNone);
    plan.desc.table_base[2] = 1;
    plans.push_back(plan);

    // A BUILD of exactly 8,192, then PROBEs against its table
    plans.push_back(make_plan(2, 8192, FaultNone));
    plans.push_back(make_plan(3, 4, FaultNone));
    plan = make_plan(3, 1, FaultNone);
    plan.desc.input_base[5:4] = 2'b11;
    plans.push_back(plan);
    plan = make_plan(3, 4, FaultNone);
    plan.desc.input_base[8] = 1;
    plan.desc.input_base[3] = 1;
    plans.push_back(plan);
    plan = make_plan(3, 0, FaultNone);
    plan.desc.capacity = 16;
    plan.desc.flags[2:1] = 1;
    plans.push_back(plan);
    plan = make_plan(3, 4, FaultNone);
    plan.desc.flags[2:1] = 3;
    plans.push_back(plan);

    // A rejected BUILD leaves no table
    plans.push_back(make_plan(2, 8193, FaultNone));
    plans.push_back(make_plan(3, 4, FaultNone));
    plans.push_back(make_plan(2, 0, FaultNone));
    plans.push_back(make_plan(3, 0, FaultNone));
    plans.push_back(make_plan(1, 0, FaultNone));
    run_jobs(plans);
  endtask

  // One job of each opcode with every fault the units can report
  task automatic test_sequences();
    job_plan plans[$];
    plans.push_back(make_plan(2, 17, FaultNone));
    plans.push_back(make_plan(1, 33, FaultNone));
    plans.push_back(make_plan(1, 9, FaultMismatch));
    plans.push_back(make_plan(1, 40, FaultReadError));
    plans.push_back(make_plan(1, 5, FaultWriteError));
    plans.push_back(make_plan(3, 30, FaultOutputFull));
    plans.push_back(make_plan(3, 30, FaultFullAndWriteError));
    plans.push_back(make_plan(3, 30, FaultFullThenReadError));
    plans.push_back(make_plan(3, 7, FaultFullThenReadError));
    plans.push_back(make_plan(3, 1, FaultFullThenReadError));
    plans.push_back(make_plan(3, 20, FaultWriteError));
    plans.push_back(make_plan(3, 64, FaultReadError));
    plans.push_back(make_plan(3, 3, FaultNone));
    plans.push_back(make_plan(2, 50, FaultReadError));
    plans.push_back(make_plan(3, 3, FaultNone));
    plans.push_back(make_plan(2, 1, FaultNone));
    plans.push_back(make_plan(3, 1, FaultNone));
    run_jobs(plans);
  endtask

  task automatic test_random(int unsigned count);
    job_plan plans[$];
    repeat (count) plans.push_back(random_plan());
    run_jobs(plans);
  endtask

  // The completion ring fills and the fetch waits for a free entry
  task automatic test_credits();
    job_plan plans[$];
    bit [31:0] value;
    consume = 0;
    configure(3, 1);
    repeat (5) plans.push_back(make_plan(2, 3, FaultNone));
    foreach (plans[i]) post(plans[i]);
    doorbell();
    repeat (1500) @(posedge clk);
    check(model.cpl_seen == 2, $sformatf("%0d completions in a full two-entry ring", model.cpl_seen
          ));
    lite.read(RegSqHead, value);
    check(value inside {2, 3}, $sformatf("SQ_HEAD %0d with the completion ring full", value));
    lite.expect_read(RegCqTail, 0, "CQ_TAIL of a full ring");
    lite.write(RegCqHead, 0);
    model.cpl_consumed = 2;
    consume = 1;
    wait_drained();
    consume = 0;
    check(model.cpl_seen == 5, "completions after the ring was freed");
  endtask

  // CQ_HEAD writes of each kind on a ring of four entries. After each one
  // the engine writes completions until the ring is full again or every
  // posted job is done, and the count must match the model's.
  typedef enum int {
    HeadTail,
    HeadOldest,
    HeadPartial,
    HeadKeepOne,
    HeadOutside
  } head_kind_e;

  task automatic return_and_check(head_kind_e kind, int unsigned step, int unsigned posted);
    int unsigned entries;
    int unsigned held;
    int unsigned oldest;
    int unsigned head;
    int unsigned expected_seen;
    entries = 1 << cq_log2;
    held = model.cpl_seen - model.cpl_consumed;
    oldest = model.cpl_consumed % entries;
    case (kind)
      HeadTail: head = model.cq_tail;
      HeadOldest: head = oldest;
      HeadPartial: head = (oldest + $urandom_range(held - 1, 1)) % entries;
      HeadKeepOne: head = (oldest + held - 1) % entries;
      default: head = (model.cq_tail + $urandom_range(entries - held - 1, 1)) % entries;
    endcase
    lite.write(RegCqHead, head);
    model.return_entries(head);
    repeat (1500) @(posedge clk);
    expected_seen = model.cpl_consumed + entries;
    if (expected_seen > posted) expected_seen = posted;
    check(model.cpl_seen == expected_seen, $sformatf(
          "step %0d, %s head %0d: %0d completions, expected %0d",
          step,
          kind.name(),
          head,
          model.cpl_seen,
          expected_seen
          ));
    lite.expect_read(RegCqHead, head, $sformatf("CQ_HEAD at step %0d", step));
    lite.expect_read(RegCqTail, model.cq_tail, $sformatf("CQ_TAIL at step %0d", step));
    lite.expect_read(RegSqHead, model.cpl_seen % (1 << sq_log2), $sformatf(
                     "SQ_HEAD at step %0d", step));
  endtask

  task automatic post_jobs(int unsigned count, ref int unsigned posted);
    repeat (count) post(make_plan(2, 3, FaultNone));
    posted += count;
    doorbell();
  endtask

  task automatic test_credit_returns();
    int unsigned posted;
    consume = 0;
    posted  = 0;
    configure(3, 2);
    post_jobs(6, posted);
    repeat (1500) @(posedge clk);
    check(model.cpl_seen == 4, $sformatf("%0d completions in a ring of four", model.cpl_seen));
    lite.expect_read(RegSqHead, 4, "SQ_HEAD with the completion ring full");
    // Full ring, head equal to the tail: every entry comes back
    return_and_check(HeadTail, 1, posted);
    // Head at the oldest entry of a ring that is not full: nothing comes back
    return_and_check(HeadOldest, 2, posted);
    post_jobs(3, posted);
    repeat (1500) @(posedge clk);
    check(model.cpl_seen == 8, $sformatf("%0d completions after the oldest head", model.cpl_seen));
    // Part of a full ring, then part of a ring that is not full
    return_and_check(HeadPartial, 3, posted);
    return_and_check(HeadPartial, 4, posted);
    // A head past the tail, outside the written entries, returns them all
    post_jobs(1, posted);
    repeat (1500) @(posedge clk);
    return_and_check(HeadKeepOne, 5, posted);
    return_and_check(HeadOutside, 6, posted);
    post_jobs(5, posted);
    repeat (1500) @(posedge clk);
    check(model.cpl_seen == model.cpl_consumed + 4, $sformatf(
          "%0d completions after an outside head, %0d returned", model.cpl_seen, model.cpl_consumed
          ));
    consume = 1;
    wait_drained();
    consume = 0;
    check(model.cpl_seen == posted, "completions after the last return");
  endtask

  // A descriptor fetched before the ring stops still runs and completes,
  // whether ENABLE is written 0 or a completion write fails
  task automatic test_stop_with_fetched();
    job_plan plan;
    bit [31:0] value;
    bit [31:0] done_before;

    configure(3, 3);
    consume = 1;
    post(make_plan(1, 400, FaultNone));
    post(make_plan(2, 3, FaultNone));
    doorbell();
    do lite.read(RegSqHead, value); while (value != 2);
    lite.write(RegCtrl, 0);
    post(make_plan(2, 3, FaultNone), 0);
    doorbell();
    wait_drained();
    repeat (300) @(posedge clk);
    check(model.cpl_seen == 2, $sformatf("%0d completions after ENABLE 0", model.cpl_seen));
    lite.expect_read(RegSqHead, 2, "SQ_HEAD after ENABLE 0");

    configure(3, 3);
    lite.read(RegJobsDone, done_before);
    lite.write(RegIntStatus, 3);
    memory.write_error[(cq_base>>5)] = 1;
    post(make_plan(1, 400, FaultNone));
    post(make_plan(2, 3, FaultNone));
    doorbell();
    do lite.read(RegSqHead, value); while (value != 2);
    post(make_plan(2, 3, FaultNone), 0);
    doorbell();
    wait_drained();
    repeat (300) @(posedge clk);
    lite.read(RegStatus, value);
    check(value[StatusCplError], "CPL_ERROR after a failed completion");
    check(model.cpl_seen == 2, $sformatf("%0d completions after a failed one", model.cpl_seen));
    lite.expect_read(RegSqHead, 2, "SQ_HEAD after a failed completion");
    lite.expect_read(RegCqTail, 2, "CQ_TAIL after a failed and a good completion");
    lite.expect_read(RegJobsDone, done_before + 1, "JOBS_DONE counts only the good completion");
    lite.expect_read(RegIntStatus, 3, "INT_STATUS after a failed and a good completion");
    memory.write_error.delete();
    lite.write(RegIntStatus, 3);
    consume = 0;
  endtask

  // A fetch error stops the ring, and enable restarts it
  task automatic test_fetch_error();
    job_plan first;
    job_plan failing;
    job_plan later;
    bit [31:0] value;
    configure(2, 2);
    consume = 1;
    first   = make_plan(2, 40, FaultNone);
    failing = make_plan(2, 3, FaultNone);
    later   = make_plan(2, 3, FaultNone);
    post(first);
    memory.read_error[((sq_base+64*sq_tail)>>5)+$urandom_range(1)] = 1;
    post(failing, 0);
    post(later, 0);
    doorbell();
    wait_drained();
    do lite.read(RegStatus, value); while (!value[StatusFetchError]);
    repeat (200) @(posedge clk);
    lite.expect_read(RegSqHead, 1, "SQ_HEAD at the failed descriptor");
    lite.read(RegIntStatus, value);
    check(value[1] == 1, "INT_STATUS.ERROR after a fetch error");
    check(model.cpl_seen == 1, "completions after a fetch error");
    lite.write(RegIntEnable, 2);
    @(posedge clk);
    check(vif.irq == 1, "irq with ERROR enabled");
    lite.write(RegIntStatus, 2);
    @(posedge clk);
    check(vif.irq == 0, "irq after ERROR cleared");
    lite.write(RegIntEnable, 0);
    memory.read_error.delete();
    configure(2, 2);
    lite.expect_read(RegStatus, {27'd0, 1'b0, model.table_valid, 3'd0}, "STATUS after restart");
    lite.expect_read(RegSqHead, 0, "SQ_HEAD after restart");
    test_random(6);
    consume = 0;
  endtask

  // A completion write error stops the ring with CQ_TAIL moved on
  task automatic test_cpl_error();
    job_plan plan;
    bit [31:0] value;
    bit [31:0] done_before;
    configure(3, 3);
    consume = 1;
    lite.read(RegJobsDone, done_before);
    lite.write(RegIntStatus, 3);
    memory.write_error[(cq_base>>5)] = 1;
    plan = make_plan(1, 6, FaultNone);
    post(plan);
    doorbell();
    wait_drained();
    do lite.read(RegStatus, value); while (!value[StatusCplError]);
    lite.expect_read(RegCqTail, 1, "CQ_TAIL past the failed entry");
    lite.expect_read(RegJobsDone, done_before, "JOBS_DONE after a failed completion");
    lite.expect_read(RegIntStatus, 2, "INT_STATUS after a failed completion, ERROR only");
    lite.write(RegIntStatus, 3);
    plan = make_plan(2, 2, FaultNone);
    post(plan, 0);
    doorbell();
    repeat (300) @(posedge clk);
    lite.expect_read(RegSqHead, 1, "SQ_HEAD of a stopped ring");
    memory.write_error.delete();
    configure(3, 3);
    test_random(4);
    consume = 0;
  endtask

  // ENABLE from 0 to 1 is refused while a job runs
  task automatic test_refused_enable();
    job_plan plan;
    bit [31:0] value;
    configure(2, 2);
    plan = make_plan(1, 400, FaultNone);
    post(plan);
    doorbell();
    do lite.read(RegStatus, value); while (!value[StatusBusy]);
    lite.write(RegCtrl, 0);
    lite.write(RegCtrl, 1);
    lite.expect_read(RegCtrl, 0, "CTRL after a refused enable");
    lite.read(RegStatus, value);
    check(value[StatusEnableRefused] && value[StatusBusy], $sformatf(
          "STATUS %h after a refused enable", value));
    wait_drained();
    lite.read(RegStatus, value);
    check(value[StatusEnableRefused] && !value[StatusBusy], "ENABLE_REFUSED kept");
    configure(2, 2);
    lite.read(RegStatus, value);
    check(!value[StatusEnableRefused], "ENABLE_REFUSED cleared by an accepted enable");
  endtask

  // Interrupt on completion, cleared by writing 1
  task automatic test_interrupt();
    job_plan plans[$];
    bit [31:0] value;
    configure(2, 2);
    lite.write(RegIntStatus, 3);
    lite.write(RegIntEnable, 1);
    check(vif.irq == 0, "irq before a completion");
    completion_seen = 0;
    plans.push_back(make_plan(3, 2, FaultNone));
    run_jobs(plans);
    check(completion_seen, "no completion response seen");
    check(vif.irq == 1, "irq after a completion");
    lite.read(RegIntStatus, value);
    check(value[0] == 1, "INT_STATUS.COMPLETION after a completion");
    lite.write(RegIntStatus, 2);
    check(vif.irq == 1, "irq after clearing the other bit");
    lite.write(RegIntStatus, 1);
    @(posedge clk);
    check(vif.irq == 0, "irq after clearing COMPLETION");
    lite.write(RegIntEnable, 0);
  endtask

  // Reset in mid-job, with a read and a write waiting as reset ends
  task automatic test_reset();
    job_plan plan;
    bit [31:0] value;
    configure(2, 2);
    plan = make_plan(1, 400, FaultNone);
    post(plan);
    doorbell();
    do lite.read(RegStatus, value); while (!value[StatusBusy]);
    repeat ($urandom_range(300)) @(posedge clk);
    vif.rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    vif.s_axil_arvalid <= 1'b1;
    vif.s_axil_araddr  <= RegId;
    vif.s_axil_awvalid <= 1'b1;
    vif.s_axil_awaddr  <= RegIntEnable;
    vif.s_axil_wvalid  <= 1'b1;
    vif.s_axil_wdata   <= 32'h3;
    @(posedge clk);
    check(!vif.s_axil_arready && !vif.s_axil_awready, "register port ready in reset");
    vif.rst_n <= 1'b1;
    @(posedge clk);
    check(vif.s_axil_arready && vif.s_axil_awready && vif.s_axil_wready,
          "access not taken in the first cycle after reset");
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wvalid  <= 1'b0;
    vif.s_axil_rready  <= 1'b1;
    vif.s_axil_bready  <= 1'b1;
    @(posedge clk);
    check(vif.s_axil_rvalid && vif.s_axil_rdata == IdValue, "ID read in the first cycle");
    check(vif.s_axil_bvalid, "write response after the first cycle");
    @(posedge clk);
    vif.s_axil_rready <= 1'b0;
    vif.s_axil_bready <= 1'b0;
    model.table_valid = 0;
    model.expected.delete();
    model.expected_plan.delete();
    model.closed.delete();
    lite.expect_read(RegIntEnable, 3, "INT_ENABLE written in the first cycle");
    lite.write(RegIntEnable, 0);
    lite.expect_read(RegCtrl, 0, "CTRL after reset");
    lite.expect_read(RegStatus, 0, "STATUS after reset");
    lite.expect_read(RegJobsDone, 0, "JOBS_DONE after reset");
    lite.expect_read(RegSqHead, 0, "SQ_HEAD after reset");
    lite.expect_read(RegCqTail, 0, "CQ_TAIL after reset");
    lite.expect_read(RegSqSize, 0, "SQ_SIZE after reset");
    configure(2, 2);
    consume = 1;
    test_random(8);
    consume = 0;
  endtask

  initial begin
    int unsigned random_jobs;
    model = new();
    memory = new(vif, model);
    lite = new(vif);
    responders = new(vif, model, memory);
    jobs_planned = 0;
    desc_to_start_worst = 0;
    idle_to_cpl_worst = 0;
    latency_samples = 0;
    if (!$value$plusargs("JOBS=%d", random_jobs)) random_jobs = 120;

    vif.rst_n = 1'b0;
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_wvalid = 1'b0;
    vif.s_axil_bready = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_rready = 1'b0;
    vif.s_axil_awaddr = '0;
    vif.s_axil_araddr = '0;
    vif.s_axil_wdata = '0;
    vif.s_axil_wstrb = '0;
    fork
      memory.run();
      responders.run();
    join_none
    repeat (5) @(posedge clk);
    vif.rst_n <= 1'b1;
    @(posedge clk);

    test_registers();
    configure(4, 4);
    consume = 1;
    test_decode();
    test_sequences();
    check_ring_registers("directed jobs");
    configure($urandom_range(4, 1), $urandom_range(3, 1));
    test_random(random_jobs);
    check_ring_registers("random jobs");
    consume = 0;
    test_credits();
    test_credit_returns();
    test_stop_with_fetched();
    test_fetch_error();
    test_cpl_error();
    test_refused_enable();
    test_interrupt();
    test_reset();
    check_ring_registers("after reset");

    check(latency_samples != 0, "no latency sample");
    $display("LATENCY descriptor last beat to job start: %0d cycles (budget %0d)",
             desc_to_start_worst, DescToStartBudget);
    $display("LATENCY units idle to completion issue: %0d cycles (budget %0d)", idle_to_cpl_worst,
             IdleToCompletionBudget);
    check(desc_to_start_worst <= DescToStartBudget, "descriptor to start over budget");
    check(idle_to_cpl_worst <= IdleToCompletionBudget, "idle to completion over budget");
    check(responders.starts != 0, "no job started");

    $display("%0d jobs planned, %0d started, %0d checks, %0d errors", jobs_planned,
             responders.starts, checks, errors);
    if (errors == 0 && checks != 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED");
    end
    $finish;
  end

endmodule

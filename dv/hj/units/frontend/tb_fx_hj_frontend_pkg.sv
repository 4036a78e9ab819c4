// Classes of the front end and memory unit testbench
package tb_fx_hj_frontend_pkg;
  import fx_hj_pkg::*;

  typedef virtual tb_fx_hj_frontend_if vif_t;

  // Register offsets and bits, from the specification
  localparam bit [7:0] RegId = 8'h00;
  localparam bit [7:0] RegCtrl = 8'h04;
  localparam bit [7:0] RegStatus = 8'h08;
  localparam bit [7:0] RegIntStatus = 8'h0C;
  localparam bit [7:0] RegIntEnable = 8'h10;
  localparam bit [7:0] RegJobsDone = 8'h14;
  localparam bit [7:0] RegSqBaseLo = 8'h20;
  localparam bit [7:0] RegSqBaseHi = 8'h24;
  localparam bit [7:0] RegSqSize = 8'h28;
  localparam bit [7:0] RegSqTail = 8'h2C;
  localparam bit [7:0] RegSqHead = 8'h30;
  localparam bit [7:0] RegCqBaseLo = 8'h40;
  localparam bit [7:0] RegCqBaseHi = 8'h44;
  localparam bit [7:0] RegCqSize = 8'h48;
  localparam bit [7:0] RegCqHead = 8'h4C;
  localparam bit [7:0] RegCqTail = 8'h50;
  localparam bit [31:0] IdValue = 32'h484A_0001;

  localparam int StatusBusy = 0;
  localparam int StatusFetchError = 1;
  localparam int StatusCplError = 2;
  localparam int StatusTableValid = 3;
  localparam int StatusEnableRefused = 4;

  localparam longint unsigned InputRegion = 64'h0000_4000_0000;
  localparam longint unsigned OutputRegion = 64'h0000_8000_0000;
  localparam longint unsigned TableRegion = 64'h0000_C000_0000;
  localparam longint unsigned JobStride = 64'h1_0000;

  typedef enum int {
    FaultNone,
    FaultReadError,
    FaultWriteError,
    FaultOutputFull,
    FaultMismatch,
    FaultFullAndWriteError,
    FaultFullThenReadError
  } fault_e;

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // Beats that hold the bytes of count tuples from a 16-byte aligned base
  function automatic int unsigned input_beats(longint unsigned base, longint unsigned count);
    if (count == 0) return 0;
    return int'(((base + 16 * count - 1) >> 5) - (base >> 5)) + 1;
  endfunction

  // Faults that stop a PROBE OUTPUT_FULL first
  function automatic bit stops_full(fault_e fault);
    return fault inside {FaultOutputFull, FaultFullAndWriteError, FaultFullThenReadError};
  endfunction

  // Data of input beats, and of result beats, by beat index
  function automatic logic [HjDataWidth-1:0] input_pattern(longint unsigned index);
    return {8{index[31:0] ^ 32'h5a5a_0000}};
  endfunction

  function automatic logic [HjDataWidth-1:0] output_pattern(longint unsigned index);
    return {8{~index[31:0]}};
  endfunction

  // One job as the testbench plans it: its descriptor, the faults the
  // responders and memory inject, and what the units report.
  class job_plan;
    hj_desc_t    desc;
    fault_e      fault;
    int unsigned tuples;
    int unsigned next_records;
    int unsigned records;
    bit          accepted;
    hj_cpl_t     expected;
  endclass

  // Expected behaviour from the specification, in ring order
  class hj_model;
    job_plan plans[longint unsigned];
    hj_cpl_t expected[$];
    job_plan expected_plan[$];
    job_plan closed[$];
    bit table_valid;
    int unsigned next_job;
    int unsigned cpl_seen;
    int unsigned cpl_consumed;
    longint unsigned cq_base;
    int unsigned cq_log2;
    int unsigned cq_tail;
    bit phase;
    bit stop_checks_tail;

    function automatic void restart(longint unsigned base, int unsigned log2);
      cq_base = base;
      cq_log2 = log2;
      cq_tail = 0;
      phase = 1'b1;
      cpl_seen = 0;
      cpl_consumed = 0;
      expected.delete();
      expected_plan.delete();
    endfunction

    // Input bases are 16-byte aligned, output and table bases 64-byte aligned
    function automatic bit address_bad(logic [63:0] address, int unsigned alignment);
      return (address % alignment != 0) || (address[63:48] != 0);
    endfunction

    // Status before any read, in the order of precedence
    function automatic hj_status_e decode(hj_desc_t d, bit valid_table);
      bit bad;
      int unsigned join_kind;
      int unsigned record;
      join_kind = d.flags[2:1];
      bad = 0;
      case (d.opcode)
        8'd1: begin
          bad = address_bad(d.input_base, 16) || address_bad(d.output_base, 64) || address_bad(
              d.table_base, 64) || d.bits < 1 || d.bits > 8 || (int'(d.shift) + int'(d.bits)) > 64;
        end
        8'd2: bad = address_bad(d.input_base, 16);
        8'd3: begin
          record = (join_kind == 0) ? 32 : 16;
          bad = address_bad(d.input_base, 16) || address_bad(d.output_base, 64) || join_kind == 3 ||
              d.capacity < record;
        end
        default: bad = 1;
      endcase
      if (bad) return HJ_STATUS_INVALID;
      if (d.opcode == 8'd2 && d.count > 8192) return HJ_STATUS_TABLE_FULL;
      if (d.opcode == 8'd3 && !valid_table) return HJ_STATUS_NO_TABLE;
      return HJ_STATUS_OK;
    endfunction

    // Add a planned job in ring order and work out its completion
    function automatic void add(job_plan plan);
      hj_status_e status;
      hj_cpl_t entry;
      int unsigned record;
      entry = '0;
      entry.user_tag = plan.desc.user_tag;
      entry.opcode = plan.desc.opcode;
      status = decode(plan.desc, table_valid);
      plan.accepted = (status == HJ_STATUS_OK);
      if (plan.accepted) begin
        record = (plan.desc.flags[2:1] == 0) ? 32 : 16;
        case (plan.fault)
          FaultReadError, FaultWriteError, FaultFullAndWriteError: status = HJ_STATUS_MEM_ERROR;
          FaultOutputFull, FaultFullThenReadError: status = HJ_STATUS_OUTPUT_FULL;
          FaultMismatch: status = HJ_STATUS_COUNT_MISMATCH;
          default: status = HJ_STATUS_OK;
        endcase
        if (status != HJ_STATUS_MEM_ERROR) begin
          case (plan.desc.opcode)
            8'd1: entry.tuples = (plan.fault == FaultMismatch) ? plan.tuples : plan.desc.count;
            8'd2: entry.tuples = plan.desc.count;
            default: begin
              entry.tuples = stops_full(plan.fault) ? plan.tuples : plan.desc.count;
              entry.next_records = stops_full(plan.fault) ? plan.next_records : 0;
              entry.bytes_written = plan.records * record;
            end
          endcase
        end
      end
      entry.status = status;
      if (plan.desc.opcode == 8'd2) begin
        table_valid = (status == HJ_STATUS_OK);
      end
      plan.expected = entry;
      plans[plan.desc.input_base] = plan;
      expected.push_back(entry);
      expected_plan.push_back(plan);
    endfunction

    // A CQ_HEAD write returns every written entry before the new head,
    // counted from the oldest entry not yet returned. A head equal to the
    // tail, or one outside the written entries, returns them all.
    function automatic void return_entries(int unsigned head);
      int unsigned entries;
      int unsigned held;
      int unsigned distance;
      entries = 1 << cq_log2;
      held = cpl_seen - cpl_consumed;
      distance = (head + entries - cpl_consumed % entries) % entries;
      if (head == cq_tail || distance >= held) begin
        cpl_consumed = cpl_seen;
      end else begin
        cpl_consumed += distance;
      end
    endfunction

    // A completion write seen at the memory port
    function automatic void completion(longint unsigned address, logic [HjDataWidth-1:0] data);
      hj_cpl_t seen;
      hj_cpl_t want;
      seen = data;
      check(expected.size() != 0, $sformatf("unexpected completion at %h: %h", address, data));
      if (expected.size() == 0) return;
      want = expected.pop_front();
      closed.push_back(expected_plan.pop_front());
      want.phase = {7'd0, phase};
      check(address == cq_base + 32 * cq_tail, $sformatf(
            "completion %0d at %h, expected slot %0d at %h",
            cpl_seen,
            address,
            cq_tail,
            cq_base + 32 * cq_tail
            ));
      check(seen == want, $sformatf(
            "completion %0d: tag %h op %0d status %0d phase %0d tuples %0d next %0d bytes %0d, expected tag %h op %0d status %0d phase %0d tuples %0d next %0d bytes %0d",
            cpl_seen,
            seen.user_tag,
            seen.opcode,
            seen.status,
            seen.phase,
            seen.tuples,
            seen.next_records,
            seen.bytes_written,
            want.user_tag,
            want.opcode,
            want.status,
            want.phase,
            want.tuples,
            want.next_records,
            want.bytes_written
            ));
      check(cpl_seen - cpl_consumed < (1 << cq_log2), $sformatf(
            "completion %0d written with %0d entries unconsumed in a ring of %0d",
            cpl_seen,
            cpl_seen - cpl_consumed,
            1 << cq_log2
            ));
      cpl_seen++;
      cq_tail = (cq_tail + 1) % (1 << cq_log2);
      if (cq_tail == 0) phase = !phase;
    endfunction
  endclass

  // AXI4 subordinate with random latency, backpressure and error responses
  class hj_memory;
    vif_t vif;
    hj_model model;
    logic [HjDataWidth-1:0] data[longint unsigned];
    bit read_error[longint unsigned];
    bit write_error[longint unsigned];
    int unsigned ready_percent = 70;
    int unsigned latency_min = 4;
    int unsigned latency_max = 40;
    int unsigned cpl_b_count;
    int unsigned cpl_aw_count;

    typedef struct {
      logic [3:0] id;
      longint unsigned addr;
      int unsigned len;
      longint unsigned due;
    } burst_t;

    typedef struct {
      logic [3:0] id;
      bit error;
      longint unsigned due;
    } response_t;

    burst_t reads[$];
    burst_t writes[$];
    response_t responses[$];
    int unsigned read_beat;
    int unsigned write_beat;
    bit write_failed;

    function new(vif_t vif, hj_model model);
      this.vif   = vif;
      this.model = model;
    endfunction

    function automatic bit chance(int unsigned percent);
      return $urandom_range(99) < percent;
    endfunction

    function automatic logic [HjDataWidth-1:0] read_data(longint unsigned index);
      if (data.exists(index)) return data[index];
      return input_pattern(index);
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          reads.delete();
          writes.delete();
          responses.delete();
          read_beat = 0;
          write_beat = 0;
          write_failed = 0;
          vif.m_axi_arready <= 1'b0;
          vif.m_axi_awready <= 1'b0;
          vif.m_axi_wready  <= 1'b0;
          vif.m_axi_rvalid  <= 1'b0;
          vif.m_axi_bvalid  <= 1'b0;
          continue;
        end

        // Requests
        if (vif.m_axi_arvalid && vif.m_axi_arready) begin
          reads.push_back('{vif.m_axi_arid, vif.m_axi_araddr, vif.m_axi_arlen,
                          vif.cycle + $urandom_range(latency_max, latency_min)});
        end
        if (vif.m_axi_awvalid && vif.m_axi_awready) begin
          writes.push_back('{vif.m_axi_awid, vif.m_axi_awaddr, vif.m_axi_awlen, 0});
          if (vif.m_axi_awid == HjIdCompletion) cpl_aw_count++;
        end

        // Write data into the burst at the head
        if (vif.m_axi_wvalid && vif.m_axi_wready) begin
          longint unsigned index;
          index = (writes[0].addr >> 5) + write_beat;
          check(vif.m_axi_wlast == (write_beat == writes[0].len), $sformatf(
                "WLAST %0d on beat %0d of a %0d-beat burst",
                vif.m_axi_wlast,
                write_beat,
                writes[0].len + 1
                ));
          if (write_error.exists(index)) write_failed = 1;
          if (writes[0].id == HjIdCompletion) begin
            check(vif.m_axi_wstrb == '1, "completion beat without every strobe");
            model.completion(writes[0].addr + 32 * write_beat, vif.m_axi_wdata);
          end else begin
            check(vif.m_axi_wdata == output_pattern(index), $sformatf(
                  "output beat at %h carries %h", index << 5, vif.m_axi_wdata));
          end
          begin
            logic [HjDataWidth-1:0] old;
            old = read_data(index);
            for (int b = 0; b < HjStrbWidth; b++) begin
              if (vif.m_axi_wstrb[b]) old[8*b+:8] = vif.m_axi_wdata[8*b+:8];
            end
            data[index] = old;
          end
          if (write_beat == writes[0].len) begin
            responses.push_back('{writes[0].id, write_failed,
                                vif.cycle + $urandom_range(latency_max, latency_min)});
            void'(writes.pop_front());
            write_beat   = 0;
            write_failed = 0;
          end else begin
            write_beat++;
          end
        end

        // Read data and write responses taken
        if (vif.m_axi_rvalid && vif.m_axi_rready) begin
          if (read_beat == reads[0].len) begin
            void'(reads.pop_front());
            read_beat = 0;
          end else begin
            read_beat++;
          end
        end
        if (vif.m_axi_bvalid && vif.m_axi_bready) begin
          if (responses[0].id == HjIdCompletion) cpl_b_count++;
          void'(responses.pop_front());
        end

        // Next cycle's outputs
        vif.m_axi_arready <= chance(ready_percent);
        vif.m_axi_awready <= chance(ready_percent);
        vif.m_axi_wready  <= (writes.size() != 0) && chance(ready_percent);

        if (!(vif.m_axi_rvalid && !vif.m_axi_rready)) begin
          if (reads.size() != 0 && reads[0].due <= vif.cycle && chance(80)) begin
            longint unsigned index;
            index = (reads[0].addr >> 5) + read_beat;
            vif.m_axi_rvalid <= 1'b1;
            vif.m_axi_rid <= reads[0].id;
            vif.m_axi_rdata <= read_data(index);
            vif.m_axi_rresp <= read_error.exists(
                index
            ) ? ($urandom_range(
                1
            ) ? 2'b10 : 2'b11) : 2'b00;
            vif.m_axi_rlast <= (read_beat == reads[0].len);
          end else begin
            vif.m_axi_rvalid <= 1'b0;
          end
        end

        if (!(vif.m_axi_bvalid && !vif.m_axi_bready)) begin
          if (responses.size() != 0 && responses[0].due <= vif.cycle && chance(80)) begin
            vif.m_axi_bvalid <= 1'b1;
            vif.m_axi_bid <= responses[0].id;
            vif.m_axi_bresp <= responses[0].error ? ($urandom_range(1) ? 2'b10 : 2'b11) : 2'b00;
          end else begin
            vif.m_axi_bvalid <= 1'b0;
          end
        end
      end
    endtask
  endclass

  // AXI4-Lite manager with random gaps and response backpressure
  class hj_lite;
    vif_t vif;
    semaphore port;

    function new(vif_t vif);
      this.vif = vif;
      port = new(1);
    endfunction

    task automatic write(bit [7:0] addr, bit [31:0] value);
      port.get(1);
      write_unlocked(addr, value);
      port.put(1);
    endtask

    task automatic read(bit [7:0] addr, output bit [31:0] value);
      port.get(1);
      read_unlocked(addr, value);
      port.put(1);
    endtask

    task automatic write_unlocked(bit [7:0] addr, bit [31:0] value);
      int unsigned address_delay;
      int unsigned data_delay;
      int unsigned cycle;
      bit taken;
      address_delay = $urandom_range(2);
      data_delay = $urandom_range(2);
      cycle = 0;
      taken = 0;
      while (!taken) begin
        if (cycle == address_delay) begin
          vif.s_axil_awvalid <= 1'b1;
          vif.s_axil_awaddr  <= addr;
        end
        if (cycle == data_delay) begin
          vif.s_axil_wvalid <= 1'b1;
          vif.s_axil_wdata  <= value;
          vif.s_axil_wstrb  <= 4'($urandom);
        end
        @(posedge vif.clk);
        taken = vif.s_axil_awvalid && vif.s_axil_awready;
        check(vif.s_axil_awready == vif.s_axil_wready, "AWREADY and WREADY differ");
        cycle++;
      end
      vif.s_axil_awvalid <= 1'b0;
      vif.s_axil_wvalid  <= 1'b0;
      do begin
        vif.s_axil_bready <= ($urandom_range(3) != 0);
        @(posedge vif.clk);
      end while (!(vif.s_axil_bvalid && vif.s_axil_bready));
      check(vif.s_axil_bresp == 2'b00, "register write not OKAY");
      vif.s_axil_bready <= 1'b0;
    endtask

    task automatic read_unlocked(bit [7:0] addr, output bit [31:0] value);
      repeat ($urandom_range(2)) @(posedge vif.clk);
      vif.s_axil_arvalid <= 1'b1;
      vif.s_axil_araddr  <= addr;
      do @(posedge vif.clk); while (!vif.s_axil_arready);
      vif.s_axil_arvalid <= 1'b0;
      do begin
        vif.s_axil_rready <= ($urandom_range(3) != 0);
        @(posedge vif.clk);
      end while (!(vif.s_axil_rvalid && vif.s_axil_rready));
      check(vif.s_axil_rresp == 2'b00, "register read not OKAY");
      value = vif.s_axil_rdata;
      vif.s_axil_rready <= 1'b0;
    endtask

    task automatic expect_read(bit [7:0] addr, bit [31:0] want, string name);
      bit [31:0] value;
      read(addr, value);
      check(value == want, $sformatf("%s reads %h, expected %h", name, value, want));
    endtask
  endclass

  // The stream, hash, partition, table and output units as the contract
  // describes them, driven from each job's plan
  class hj_units;
    vif_t vif;
    hj_model model;
    hj_memory memory;

    // Job seen by the units
    hj_job_t job;
    job_plan plan;
    bit job_open;
    int unsigned commands;
    int unsigned invalidates;
    int unsigned commits;
    bit abort_seen;
    bit abort_before;
    int unsigned starts;

    // Stream
    bit pass_active;
    int unsigned pass_number;
    longint unsigned pass_base;
    int unsigned beats_total;
    int unsigned beats_issued;
    int unsigned beats_received;
    int unsigned bursts_open;
    bit pass_error;
    bit pass_complete;
    bit pass_first_beat;
    bit error_pulse;
    int unsigned late_error_wait;

    // Partition and table
    bit pipe_busy;
    int unsigned part_dones;
    int unsigned pipe_delay;
    bit pipe_output_full;
    bit done_pending;
    bit table_valid;
    int unsigned hash_busy;

    // Output
    typedef struct {
      longint unsigned addr;
      int unsigned beats;
    } burst_t;
    burst_t bursts[$];
    burst_t data_bursts[$];
    int unsigned w_beat;
    int unsigned responses_open;
    bit out_error;
    int unsigned out_bytes;

    function new(vif_t vif, hj_model model, hj_memory memory);
      this.vif = vif;
      this.model = model;
      this.memory = memory;
    endfunction

    function automatic bit chance(int unsigned percent);
      return $urandom_range(99) < percent;
    endfunction

    function automatic void reset_state();
      job_open = 0;
      pass_active = 0;
      pass_complete = 0;
      pass_first_beat = 0;
      error_pulse = 0;
      late_error_wait = 0;
      pipe_busy = 0;
      done_pending = 0;
      table_valid = 0;
      hash_busy = 0;
      bursts.delete();
      data_bursts.delete();
      w_beat = 0;
      responses_open = 0;
      out_error = 0;
      out_bytes = 0;
      commands = 0;
      invalidates = 0;
      commits = 0;
      abort_seen = 0;
    endfunction

    // Records or lines go out as bursts of up to 16 beats
    function automatic void queue_write(longint unsigned addr, int unsigned beats);
      while (beats != 0) begin
        int unsigned length;
        length = (beats > 16) ? 16 : beats;
        bursts.push_back('{addr, length});
        addr += 32 * length;
        beats -= length;
      end
    endfunction

    // Checks made when the job's completion is seen
    function automatic void close_job(job_plan done);
      int unsigned want_commands;
      bit faulted;
      check(invalidates == (done.desc.opcode == 8'd2), $sformatf(
            "job %h: %0d table invalidates", done.desc.user_tag, invalidates));
      check(commits == (done.desc.opcode == 8'd2 && done.expected.status == HJ_STATUS_OK),
            $sformatf("job %h: %0d table commits", done.desc.user_tag, commits));
      if (done.accepted) begin
        faulted = done.fault inside {FaultReadError, FaultWriteError, FaultOutputFull,
                                     FaultFullAndWriteError, FaultFullThenReadError};
        check(abort_seen == faulted, $sformatf(
              "job %h: abort %0d with fault %s", done.desc.user_tag, abort_seen, done.fault.name()
              ));
        want_commands = (done.desc.opcode == 8'd1) ? 2 : 1;
        if (!faulted) begin
          check(commands == want_commands, $sformatf(
                "job %h: %0d stream commands, expected %0d",
                done.desc.user_tag,
                commands,
                want_commands
                ));
        end
      end else begin
        check(commands == 0 && !abort_seen, $sformatf(
              "rejected job %h: %0d stream commands", done.desc.user_tag, commands));
      end
      commands = 0;
      invalidates = 0;
      commits = 0;
      abort_seen = 0;
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          reset_state();
          vif.stream_fe_cmd_ready <= 1'b0;
          vif.stream_fe_idle <= 1'b1;
          vif.stream_fe_error <= 1'b0;
          vif.stream_mem_ar_valid <= 1'b0;
          vif.hash_fe_idle <= 1'b1;
          vif.part_fe_pass_done <= 1'b0;
          vif.part_fe_idle <= 1'b1;
          vif.table_fe_done <= 1'b0;
          vif.table_fe_valid <= 1'b0;
          vif.table_fe_idle <= 1'b1;
          vif.out_fe_idle <= 1'b1;
          vif.out_fe_error <= 1'b0;
          vif.out_fe_bytes <= '0;
          vif.out_mem_aw_valid <= 1'b0;
          vif.out_mem_w_valid <= 1'b0;
          continue;
        end
        sample ();
        drive();
      end
    endtask

    function automatic void sample ();
      // Job control
      if (vif.fe_table_invalidate) begin
        invalidates++;
        table_valid = 0;
      end
      if (vif.fe_table_commit) begin
        commits++;
        table_valid = 1;
      end
      if (vif.fe_unit_abort && !abort_before) abort_seen = 1;
      abort_before = vif.fe_unit_abort;
      if (vif.fe_unit_job_start) begin
        job = vif.fe_unit_job;
        check(model.plans.exists(job.input_base), $sformatf(
              "start of an unplanned job at %h", job.input_base));
        plan = model.plans[job.input_base];
        check(plan.accepted, $sformatf("start of rejected job %h", plan.desc.user_tag));
        check(
            job.opcode == plan.desc.opcode && job.count == plan.desc.count &&
              job.output_base == plan.desc.output_base[47:0] &&
              job.table_base == plan.desc.table_base[47:0] && job.skip == plan.desc.skip &&
              job.capacity == plan.desc.capacity && job.hash_mode == plan.desc.flags[0] &&
              job.bits == plan.desc.bits[3:0] && job.shift == plan.desc.shift[5:0],
            $sformatf("job %h fields differ from its descriptor", plan.desc.user_tag));
        if (plan.desc.opcode == 8'd3) begin
          check(job.join_kind == hj_join_e'(plan.desc.flags[2:1]), "join kind differs");
        end
        check(memory.cpl_b_count == memory.cpl_aw_count,
              "job started before the last completion's response");
        check(model.expected_plan.size() != 0 && model.expected_plan[0] == plan, $sformatf(
              "job %h started out of ring order", plan.desc.user_tag));
        job_open = 1;
        starts++;
        out_error   = 0;
        out_bytes   = 0;
        pass_number = 0;
        part_dones  = 0;
        // Faults that the memory injects
        if (plan.fault == FaultReadError) begin
          longint unsigned beats;
          beats = input_beats(plan.desc.input_base, plan.desc.count);
          memory.read_error[(plan.desc.input_base>>5)+$urandom_range(beats-1)] = 1;
        end
      end

      // Stream commands and reads
      if (vif.fe_stream_cmd_valid && vif.stream_fe_cmd_ready) begin
        check(job_open, "stream command outside a job");
        check(vif.fe_stream_cmd.base == job.input_base && vif.fe_stream_cmd.count == job.count,
              "stream command differs from the job");
        check(pass_number < ((job.opcode == HJ_OP_PARTITION) ? 2 : 1),
              "more stream commands than passes");
        check(pass_number == 0 || part_dones != 0, "second pass before the first pass was done");
        commands++;
        pass_number++;
        pass_active = 1;
        pass_base = job.input_base >> 5;
        beats_total = input_beats(job.input_base, job.count);
        beats_issued = 0;
        beats_received = 0;
        bursts_open = 0;
        pass_error = 0;
        pass_first_beat = 0;
        pass_complete = 0;
        pipe_busy = 1;
        pipe_delay = 0;
      end
      if (vif.stream_mem_ar_valid && vif.mem_stream_ar_ready) begin
        beats_issued += vif.stream_mem_ar.len + 1;
        bursts_open++;
      end
      if (vif.mem_stream_beat_valid) begin
        check(pass_active && bursts_open != 0, "stream beat with no read open");
        check(vif.mem_stream_beat.data == input_pattern(pass_base + beats_received), $sformatf(
              "stream beat %0d carries %h", beats_received, vif.mem_stream_beat.data));
        beats_received++;
        pass_first_beat = 1;
        if (vif.mem_stream_beat.last) bursts_open--;
        if (vif.mem_stream_beat.error && !pass_error) begin
          pass_error  = 1;
          error_pulse = 1;
        end
      end
      if (pass_active && bursts_open == 0 && !(vif.stream_mem_ar_valid && !vif.mem_stream_ar_ready) &&
          (beats_issued == beats_total || vif.fe_unit_abort || pass_error)) begin
        pass_active   = 0;
        pass_complete = !pass_error && !vif.fe_unit_abort;
      end

      // Output unit
      if (vif.out_mem_aw_valid && vif.mem_out_aw_ready) begin
        data_bursts.push_back(bursts.pop_front());
        responses_open++;
      end
      if (vif.out_mem_w_valid && vif.mem_out_w_ready) begin
        if (w_beat + 1 == data_bursts[0].beats) begin
          void'(data_bursts.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (vif.mem_out_b_valid) begin
        check(responses_open != 0, "output response with no write open");
        responses_open--;
        if (vif.mem_out_b_error) out_error = 1;
      end

      pipeline();

      while (model.closed.size() != 0) close_job(model.closed.pop_front());
    endfunction

    // Partition unit and table: act once the pass is complete, or at the
    // first beat for a PROBE that fills its buffer
    function automatic void pipeline();
      bit early;
      if (!job_open || done_pending) return;
      if (vif.fe_unit_abort) begin
        if (!pass_active) pipe_busy = 0;
        return;
      end
      // After a read error the stream sends no more tuples, so the pipeline
      // goes idle once the stream has drained, as the units do
      if (pass_error && !pass_active) begin
        pipe_busy = 0;
        return;
      end
      // A PARTITION of no tuples reports its second pass without waiting for
      // the second command, as the partition unit does.
      early = (job.opcode == HJ_OP_PARTITION) && (job.count == 0) && (part_dones == 1);
      if (job.opcode == HJ_OP_PARTITION && part_dones == 2) begin
        if (pass_complete) pipe_busy = 0;
        return;
      end
      if (!early) begin
        if (!pipe_busy) return;
        if (job.opcode == HJ_OP_PROBE && stops_full(plan.fault)) begin
          if (!pass_first_beat) return;
        end else if (!pass_complete) begin
          return;
        end
      end
      pipe_busy = 1;
      if (pipe_delay < 3) begin
        pipe_delay++;
        return;
      end
      hash_busy = 2;
      case (job.opcode)
        HJ_OP_PARTITION: begin
          if (part_dones == 0) begin
            queue_write(job.table_base, 2);
          end else begin
            queue_write(job.output_base, 2 * ((job.count + 3) / 4 > 4 ? 4 : (job.count + 3) / 4));
          end
        end
        HJ_OP_PROBE: begin
          int unsigned bytes;
          bytes = plan.records * ((job.join_kind == HJ_JOIN_INNER) ? 32 : 16);
          if (bytes != 0) queue_write(job.output_base, (bytes + 31) / 32);
          out_bytes = bytes;
        end
        default: ;
      endcase
      if (plan.fault == FaultWriteError || plan.fault == FaultFullAndWriteError) begin
        memory.write_error[job.output_base>>5] = 1;
      end
      done_pending = 1;
    endfunction

    function automatic void drive();
      bit part_done;
      bit table_done;
      part_done  = 0;
      table_done = 0;

      // Done pulses
      if (done_pending && !vif.fe_unit_abort) begin
        if (job.opcode == HJ_OP_PARTITION) begin
          part_done = 1;
          part_dones++;
          pipe_delay = 0;
          vif.part_fe_result.tuples   <= (plan.fault == FaultMismatch) ? plan.tuples : job.count;
          vif.part_fe_result.mismatch <= (plan.fault == FaultMismatch);
        end else begin
          table_done = 1;
          vif.table_fe_result.output_full <= (job.opcode == HJ_OP_PROBE) && stops_full(plan.fault);
          vif.table_fe_result.tuples <= stops_full(plan.fault) ? plan.tuples : job.count;
          vif.table_fe_result.next_records <= stops_full(plan.fault) ? plan.next_records : 0;
          // A read error of the input that is left, in the cycle of the
          // table's done or up to two cycles later
          if (plan.fault == FaultFullThenReadError) late_error_wait = 1 + $urandom_range(2);
        end
        done_pending = 0;
        pipe_busy = 0;
      end else if (done_pending) begin
        done_pending = 0;
        pipe_busy = 0;
      end
      vif.part_fe_pass_done <= part_done;
      vif.table_fe_done <= table_done;
      vif.table_fe_valid <= table_valid;
      if (hash_busy != 0) hash_busy--;
      vif.hash_fe_idle  <= (hash_busy == 0);
      vif.part_fe_idle  <= !(pipe_busy && job.opcode == HJ_OP_PARTITION) || !job_open;
      vif.table_fe_idle <= !(pipe_busy && job.opcode != HJ_OP_PARTITION) || !job_open;

      // Stream
      if (late_error_wait != 0) begin
        late_error_wait--;
        if (late_error_wait == 0) error_pulse = 1;
      end
      vif.stream_fe_error <= error_pulse;
      error_pulse = 0;
      vif.stream_fe_cmd_ready <= !pass_active && chance(70);
      vif.stream_fe_idle <= !pass_active;
      if (!(vif.stream_mem_ar_valid && !vif.mem_stream_ar_ready)) begin
        if (pass_active && !vif.fe_unit_abort && !pass_error && beats_issued < beats_total &&
            bursts_open < 4 && !(vif.stream_mem_ar_valid) && chance(
                70
            )) begin
          int unsigned length;
          length = beats_total - beats_issued;
          if (length > 16) length = 16;
          vif.stream_mem_ar_valid <= 1'b1;
          vif.stream_mem_ar.addr  <= (pass_base + beats_issued) << 5;
          vif.stream_mem_ar.len   <= length - 1;
        end else begin
          vif.stream_mem_ar_valid <= 1'b0;
        end
      end

      // Output
      vif.out_fe_error <= out_error;
      vif.out_fe_bytes <= out_bytes;
      if (!(vif.out_mem_aw_valid && !vif.mem_out_aw_ready)) begin
        if (bursts.size() != 0 && !(vif.out_mem_aw_valid) && chance(70)) begin
          vif.out_mem_aw_valid <= 1'b1;
          vif.out_mem_aw.addr  <= bursts[0].addr;
          vif.out_mem_aw.len   <= bursts[0].beats - 1;
        end else begin
          vif.out_mem_aw_valid <= 1'b0;
        end
      end
      if (!(vif.out_mem_w_valid && !vif.mem_out_w_ready)) begin
        int unsigned beat;
        beat = w_beat;
        if (data_bursts.size() != 0 && chance(75)) begin
          vif.out_mem_w_valid  <= 1'b1;
          vif.out_mem_w.data   <= output_pattern((data_bursts[0].addr >> 5) + beat);
          vif.out_mem_w.strobe <= '1;
          vif.out_mem_w.last   <= (beat + 1 == data_bursts[0].beats);
        end else begin
          vif.out_mem_w_valid <= 1'b0;
        end
      end
      vif.out_fe_idle <= (bursts.size() == 0) && (data_bursts.size() == 0) &&
          (responses_open == 0) && !vif.out_mem_aw_valid;
    endfunction
  endclass

endpackage

`timescale 1ns / 1ps
// Unit testbench of the output unit
module tb_fx_hj_output;
  import fx_hj_pkg::*;

  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned RandomJobs = 60;
  localparam int unsigned RateRecords = 4096;
  localparam int unsigned AlignRecords = 192;
  localparam real RateTarget = 0.99;
  localparam int unsigned JobTimeout = 100_000;
  localparam int unsigned ResponseLatency = 60;

  typedef enum int {
    JOB_RECORDS,
    JOB_LINES
  } job_kind_e;

  // One job and its environment. Weighted choices go through a roll, which
  // every solver handles.
  class output_job;
    rand job_kind_e kind;
    rand hj_join_e join_kind;
    rand int unsigned records;
    rand int unsigned capacity_roll;
    rand int unsigned capacity;
    rand int unsigned base_page;
    rand int unsigned base_block;
    rand int unsigned record_gap_pct;
    rand int unsigned aw_ready_pct;
    rand int unsigned w_ready_pct;
    rand bit abort;
    rand int unsigned abort_cycle;
    rand int unsigned error_roll;
    rand int unsigned kind_roll;
    rand int unsigned abort_roll;

    constraint c_shape {
      (kind_roll < 75) -> kind == JOB_RECORDS;
      (kind_roll >= 75) -> kind == JOB_LINES;
      kind_roll < 100;
      abort_roll < 100;
      join_kind inside {HJ_JOIN_INNER, HJ_JOIN_SEMI, HJ_JOIN_ANTI};
      records inside {[0 : 1500]};
      capacity_roll < 100;
      (capacity_roll < 30) -> capacity inside {[16 : 2000]};
      (capacity_roll >= 30) -> capacity inside {[2001 : 1000000]};
      base_page < 1 << 16;
      base_block < 64;
      record_gap_pct inside {[0 : 70]};
      aw_ready_pct inside {[20 : 100]};
      w_ready_pct inside {[20 : 100]};
      abort == (abort_roll >= 85);
      abort_cycle < 2000;
      error_roll < 100;
    }

    function logic [HjAddrWidth-1:0] base();
      return HjAddrWidth'(base_page) * 4096 + base_block * 64;
    endfunction

    function int unsigned record_bytes();
      return (join_kind == HJ_JOIN_INNER) ? HjInnerRecordBytes : HjHalfRecordBytes;
    endfunction
  endclass

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  hj_job_t fe_unit_job;
  logic fe_unit_job_start;
  logic fe_unit_abort;
  logic part_out_line_valid;
  hj_line_t part_out_line;
  logic out_part_line_ready;
  logic table_out_record_valid;
  hj_record_t table_out_record;
  logic out_table_record_ready;
  logic out_table_full;
  logic out_mem_aw_valid;
  hj_write_addr_t out_mem_aw;
  logic mem_out_aw_ready;
  logic out_mem_w_valid;
  hj_write_beat_t out_mem_w;
  logic mem_out_w_ready;
  logic mem_out_b_valid;
  logic mem_out_b_error;
  logic out_fe_idle;
  logic out_fe_error;
  logic [HjCountWidth-1:0] out_fe_bytes;

  fx_hj_output u_output (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fe_unit_job           (fe_unit_job),
      .fe_unit_job_start     (fe_unit_job_start),
      .fe_unit_abort         (fe_unit_abort),
      .part_out_line_valid   (part_out_line_valid),
      .part_out_line         (part_out_line),
      .out_part_line_ready   (out_part_line_ready),
      .table_out_record_valid(table_out_record_valid),
      .table_out_record      (table_out_record),
      .out_table_record_ready(out_table_record_ready),
      .out_table_full        (out_table_full),
      .out_mem_aw_valid      (out_mem_aw_valid),
      .out_mem_aw            (out_mem_aw),
      .mem_out_aw_ready      (mem_out_aw_ready),
      .out_mem_w_valid       (out_mem_w_valid),
      .out_mem_w             (out_mem_w),
      .mem_out_w_ready       (mem_out_w_ready),
      .mem_out_b_valid       (mem_out_b_valid),
      .mem_out_b_error       (mem_out_b_error),
      .out_fe_idle           (out_fe_idle),
      .out_fe_error          (out_fe_error),
      .out_fe_bytes          (out_fe_bytes)
  );

  // Results
  int unsigned checks;
  int unsigned failures;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // Memory model: bytes written, bursts waiting for their W beats, responses
  output_job current;
  byte unsigned written[logic [HjAddrWidth-1:0]];
  byte unsigned expected[logic [HjAddrWidth-1:0]];
  hj_write_addr_t aw_q[$];
  longint unsigned response_q[$];
  int unsigned w_beat;
  longint unsigned job_first_beat;
  longint unsigned job_last_beat;
  int unsigned job_beats;
  int unsigned bursts_written;
  int unsigned beats_written;
  bit inject_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      response_q.delete();
      w_beat = 0;
      mem_out_aw_ready <= 1'b0;
      mem_out_w_ready  <= 1'b0;
      mem_out_b_valid  <= 1'b0;
      mem_out_b_error  <= 1'b0;
    end else begin
      if (out_mem_aw_valid && mem_out_aw_ready) aw_q.push_back(out_mem_aw);
      if (out_mem_w_valid && mem_out_w_ready) begin
        logic [HjAddrWidth-1:0] addr;
        check(aw_q.size() != 0, "W beat without its AW");
        if (aw_q.size() != 0) begin
          addr = aw_q[0].addr + w_beat * 32;
          for (int index = 0; index < HjStrbWidth; index++) begin
            if (out_mem_w.strobe[index]) begin
              written[addr+index] = out_mem_w.data[8*index+:8];
            end
          end
          check(out_mem_w.last == (w_beat == int'(aw_q[0].len)), "W last on the wrong beat");
          beats_written++;
          if (job_beats == 0) job_first_beat = cycle;
          job_last_beat = cycle;
          job_beats++;
          if (w_beat == int'(aw_q[0].len)) begin
            void'(aw_q.pop_front());
            response_q.push_back(cycle + ResponseLatency + $urandom_range(20));
            bursts_written++;
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      mem_out_b_valid <= 1'b0;
      mem_out_b_error <= 1'b0;
      if (response_q.size() != 0 && response_q[0] <= cycle) begin
        void'(response_q.pop_front());
        mem_out_b_valid <= 1'b1;
        mem_out_b_error <= inject_error && ($urandom_range(9) == 0);
      end
      mem_out_aw_ready <= (current != null) && ($urandom_range(99) < current.aw_ready_pct);
      mem_out_w_ready  <= (current != null) && ($urandom_range(99) < current.w_ready_pct);
    end
  end

  int unsigned errors_seen;
  always @(posedge clk) begin
    if (rst_n && mem_out_b_valid && mem_out_b_error) errors_seen++;
  end

  function automatic logic [HjDataWidth-1:0] random_data();
    logic [HjDataWidth-1:0] data;
    for (int index = 0; index < HjDataWidth / 32; index++) data[32*index+:32] = $urandom();
    return data;
  endfunction

  task automatic wait_idle();
    longint unsigned start;
    start = cycle;
    @(posedge clk);
    while (!out_fe_idle) begin
      @(posedge clk);
      if (cycle - start > JobTimeout) begin
        check(1'b0, "output unit did not go idle");
        return;
      end
    end
  endtask

  // Records, sent like the table does: a record that meets a full buffer
  // ends the job. Valid stays high between back-to-back records, because
  // under the Verilator build a low and a high update in one time step lost
  // the high one.
  task automatic send_records(output_job job, output longint unsigned first_take,
                              output longint unsigned last_take, output int unsigned taken);
    int unsigned offset;
    taken = 0;
    offset = 0;
    first_take = 0;
    last_take = 0;
    for (int unsigned index = 0; index < job.records; index++) begin
      hj_record_t record;
      record.data  = random_data();
      record.inner = (job.join_kind == HJ_JOIN_INNER);
      if (!record.inner) record.data[HjDataWidth-1:HjTupleBits] = '0;
      while ($urandom_range(
          99
      ) < job.record_gap_pct) begin
        table_out_record_valid <= 1'b0;
        @(posedge clk);
      end
      if (job.abort && cycle >= job.abort_cycle + first_take && taken != 0) break;
      table_out_record_valid <= 1'b1;
      table_out_record <= record;
      do @(posedge clk); while (!out_table_record_ready && !out_table_full);
      if (!out_table_record_ready) break;
      if (taken == 0) first_take = cycle;
      last_take = cycle;
      for (int byte_index = 0; byte_index < job.record_bytes(); byte_index++) begin
        expected[job.base()+offset+byte_index] = record.data[8*byte_index+:8];
      end
      offset += job.record_bytes();
      taken++;
    end
    table_out_record_valid <= 1'b0;
  endtask

  // Partition lines at distinct 64-byte blocks with random strobes
  task automatic send_lines(output_job job);
    for (int unsigned index = 0; index < job.records / 4; index++) begin
      hj_line_t line;
      line.addr   = job.base() + index * HjLineBytes;
      line.data   = {random_data(), random_data()};
      line.strobe = {$urandom(), $urandom()};
      if ($urandom_range(3) == 0) line.strobe = '1;
      while ($urandom_range(
          99
      ) < job.record_gap_pct) begin
        part_out_line_valid <= 1'b0;
        @(posedge clk);
      end
      part_out_line_valid <= 1'b1;
      part_out_line <= line;
      do @(posedge clk); while (!out_part_line_ready);
      for (int byte_index = 0; byte_index < HjLineBytes; byte_index++) begin
        if (line.strobe[byte_index]) begin
          expected[line.addr+byte_index] = line.data[8*byte_index+:8];
        end
      end
    end
    part_out_line_valid <= 1'b0;
  endtask

  task automatic run_job(output_job job, output real rate);
    longint unsigned first_take;
    longint unsigned last_take;
    int unsigned taken;
    current = job;
    written.delete();
    expected.delete();
    inject_error = (job.error_roll < 10);
    errors_seen  = 0;
    job_beats    = 0;
    fe_unit_job <= '0;
    fe_unit_job.opcode <= (job.kind == JOB_LINES) ? HJ_OP_PARTITION : HJ_OP_PROBE;
    fe_unit_job.join_kind <= job.join_kind;
    fe_unit_job.output_base <= job.base();
    fe_unit_job.capacity <= job.capacity;
    fe_unit_job_start <= 1'b1;
    @(posedge clk);
    fe_unit_job_start <= 1'b0;
    @(posedge clk);
    taken = 0;
    rate  = 0.0;
    if (job.kind == JOB_LINES) begin
      send_lines(job);
    end else begin
      send_records(job, first_take, last_take, taken);
      if (taken > 1) rate = real'(taken) / real'(last_take - first_take + 1);
    end
    if (job.abort) fe_unit_abort <= 1'b1;
    wait_idle();
    fe_unit_abort <= 1'b0;

    // Every byte as expected, and none written outside
    foreach (expected[addr]) begin
      if (!written.exists(addr)) begin
        check(1'b0, $sformatf("byte %h not written", addr));
        break;
      end
      check(written[addr] == expected[addr], $sformatf(
            "byte %h is %h, expected %h", addr, written[addr], expected[addr]));
    end
    foreach (written[addr]) begin
      if (!expected.exists(addr)) begin
        check(1'b0, $sformatf("byte %h written outside the output", addr));
        break;
      end
    end
    if (job.kind == JOB_RECORDS) begin
      check(out_fe_bytes == taken * job.record_bytes(), $sformatf(
            "%0d bytes counted for %0d records", out_fe_bytes, taken));
      check(out_fe_bytes <= job.capacity, "bytes past the capacity");
      if (!job.abort && taken < job.records) begin
        check(out_fe_bytes + job.record_bytes() > job.capacity, "stopped with room left");
      end
    end
    check(out_fe_error == (errors_seen != 0), "error flag does not match the responses");
    check(aw_q.size() == 0 && response_q.size() == 0, "idle with writes open");
    current = null;
  endtask

  // With records every cycle and the port always ready, W carries a beat in
  // every cycle from the job's first beat to its last
  function automatic void check_w_stream();
    $display("W STREAM output: %0d beats in %0d cycles", job_beats,
             job_last_beat - job_first_beat + 1);
    check(job_beats != 0 && job_last_beat - job_first_beat + 1 == job_beats, $sformatf(
          "%0d W beats over %0d cycles", job_beats, job_last_beat - job_first_beat + 1));
  endfunction

  initial begin
    output_job job;
    real rate;
    rst_n = 1'b0;
    fe_unit_job = '0;
    fe_unit_job_start = 1'b0;
    fe_unit_abort = 1'b0;
    part_out_line_valid = 1'b0;
    part_out_line = '0;
    table_out_record_valid = 1'b0;
    table_out_record = '0;
    current = null;
    checks = 0;
    failures = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(out_fe_idle, "not idle after reset");

    // Rate of INNER records with the write channel always ready
    job = new();
    if (!job.randomize() with {
          kind == JOB_RECORDS;
          join_kind == HJ_JOIN_INNER;
          capacity_roll >= 30;
          capacity == 1000000;
          record_gap_pct == 0;
          aw_ready_pct == 100;
          w_ready_pct == 100;
          abort == 0;
          error_roll >= 10;
        }) begin
      $fatal(1, "rate job did not randomize");
    end
    job.records = RateRecords;
    run_job(job, rate);
    $display("THROUGHPUT output: %0.3f INNER records per cycle over %0d records", rate,
             RateRecords);
    check(rate >= RateTarget, $sformatf("record rate %0.3f below %0.2f", rate, RateTarget));
    check_w_stream();

    // INNER records every cycle from each 64-byte place in a page. The
    // first burst is cut short at a page end in the last eight places, and
    // the last burst takes every length.
    for (int unsigned block = 0; block < 64; block++) begin
      job = new();
      if (!job.randomize() with {
            kind == JOB_RECORDS;
            join_kind == HJ_JOIN_INNER;
            capacity_roll >= 30;
            capacity == 1000000;
            base_block == block;
            record_gap_pct == 0;
            aw_ready_pct == 100;
            w_ready_pct == 100;
            abort == 0;
            error_roll >= 10;
          }) begin
        $fatal(1, "alignment job did not randomize");
      end
      job.records = AlignRecords + block;
      run_job(job, rate);
      check_w_stream();
    end

    // A buffer of exactly one record, and one that a SEMI job fills half way into a beat
    job = new();
    void'(job.randomize() with {
      kind == JOB_RECORDS;
      join_kind == HJ_JOIN_SEMI;
      capacity == 48;
      records == 10;
      abort == 0;
    });
    run_job(job, rate);
    job = new();
    void'(job.randomize() with {
      kind == JOB_RECORDS;
      join_kind == HJ_JOIN_INNER;
      capacity == 32;
      records == 3;
      abort == 0;
    });
    run_job(job, rate);

    for (int unsigned index = 0; index < RandomJobs; index++) begin
      job = new();
      if (!job.randomize()) $fatal(1, "random job did not randomize");
      run_job(job, rate);
    end

    repeat (10) @(posedge clk);
    $display("%0d checks, %0d failures, %0d bursts, %0d beats, %0d cycles", checks, failures,
             bursts_written, beats_written, cycle);
    if (failures == 0 && checks > 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED");
    end
    $finish;
  end

endmodule

`timescale 1ns / 1ps
// Unit testbench of the stream unit with the hash unit behind it
module tb_fx_hj_stream;
  import fx_hj_pkg::*;
  import tb_fx_hj_stream_pkg::*;

  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned RandomPasses = 70;
  localparam int unsigned MemoryLatency = 60;
  localparam int unsigned RateTuples = 16384;
  localparam real RateTarget = 0.99;
  localparam int unsigned InFlightTarget = 4;
  localparam int unsigned PassTimeout = 200_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  // Design under test
  hj_job_t job;
  logic fe_unit_abort;
  logic fe_stream_cmd_valid;
  hj_stream_cmd_t fe_stream_cmd;
  logic stream_fe_cmd_ready;
  logic stream_fe_idle;
  logic stream_fe_error;
  logic stream_mem_ar_valid;
  hj_read_addr_t stream_mem_ar;
  logic mem_stream_ar_ready;
  logic mem_stream_beat_valid;
  hj_read_beat_t mem_stream_beat;
  logic stream_hash_valid;
  hj_tuple_t stream_hash_tuple;
  logic stream_hash_last;
  logic hash_stream_ready;
  logic hash_out_valid;
  hj_hashed_t hash_out_tuple;
  logic out_hash_ready;
  logic hash_fe_idle;

  fx_hj_stream u_stream (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_unit_abort        (fe_unit_abort),
      .fe_stream_cmd_valid  (fe_stream_cmd_valid),
      .fe_stream_cmd        (fe_stream_cmd),
      .stream_fe_cmd_ready  (stream_fe_cmd_ready),
      .stream_fe_idle       (stream_fe_idle),
      .stream_fe_error      (stream_fe_error),
      .stream_mem_ar_valid  (stream_mem_ar_valid),
      .stream_mem_ar        (stream_mem_ar),
      .mem_stream_ar_ready  (mem_stream_ar_ready),
      .mem_stream_beat_valid(mem_stream_beat_valid),
      .mem_stream_beat      (mem_stream_beat),
      .stream_hash_valid    (stream_hash_valid),
      .stream_hash_tuple    (stream_hash_tuple),
      .stream_hash_last     (stream_hash_last),
      .hash_stream_ready    (hash_stream_ready)
  );

  fx_hj_hash u_hash (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_unit_job      (job),
      .fe_unit_abort    (fe_unit_abort),
      .stream_hash_valid(stream_hash_valid),
      .stream_hash_tuple(stream_hash_tuple),
      .stream_hash_last (stream_hash_last),
      .hash_stream_ready(hash_stream_ready),
      .hash_out_valid   (hash_out_valid),
      .hash_out_tuple   (hash_out_tuple),
      .out_hash_ready   (out_hash_ready),
      .hash_fe_idle     (hash_fe_idle)
  );

  // Results
  int unsigned checks;
  int unsigned failures;
  int unsigned passes_run[pass_kind_e];

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Clock and watchdog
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

  // Pass under way, read by the memory model and the consumer
  stream_pass current;
  hj_hashed_t expected_q[$];
  int unsigned received;
  longint unsigned first_tuple_cycle;
  longint unsigned last_tuple_cycle;
  int unsigned error_pulses;

  // Memory model: reads in order on one ID, about 150 ns plus random delays
  read_burst_t read_q[$];
  int unsigned beat_index;
  longint unsigned last_due;
  logic [HjAddrWidth-1:0] next_read_addr;
  logic [HjAddrWidth-1:0] pass_end;
  int unsigned bursts_accepted;
  int unsigned bursts_returned;
  int unsigned in_flight_max;

  task automatic accept_read();
    read_burst_t burst;
    int unsigned extra;
    check(stream_mem_ar.addr[4:0] == '0, "read address not beat aligned");
    check(stream_mem_ar.len < HjLenWidth'(HjBurstBeats), "read longer than 16 beats");
    check(
        int'(stream_mem_ar.addr[11:5]) + int'(stream_mem_ar.len) < PageBytes / BeatBytes, $sformatf(
        "read at %h of %0d beats crosses 4 KiB", stream_mem_ar.addr, int'(stream_mem_ar.len) + 1));
    check(stream_mem_ar.addr == next_read_addr, $sformatf(
          "read at %h, expected %h", stream_mem_ar.addr, next_read_addr));
    burst.addr  = stream_mem_ar.addr;
    burst.beats = int'(stream_mem_ar.len) + 1;
    check(burst.addr + burst.beats * BeatBytes <= pass_end, "read past the pass's last beat");
    next_read_addr = burst.addr + burst.beats * BeatBytes;
    extra = (current == null) ? 0 : $urandom_range(current.latency_extra);
    burst.due = cycle + MemoryLatency + extra;
    if (burst.due < last_due) burst.due = last_due;
    last_due = burst.due;
    read_q.push_back(burst);
    bursts_accepted++;
    if (bursts_accepted - bursts_returned > in_flight_max) begin
      in_flight_max = bursts_accepted - bursts_returned;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q.delete();
      bursts_returned = bursts_accepted;
      beat_index = 0;
      last_due = 0;
      mem_stream_ar_ready <= 1'b0;
      mem_stream_beat_valid <= 1'b0;
      mem_stream_beat <= '0;
    end else begin
      if (stream_mem_ar_valid && mem_stream_ar_ready) accept_read();
      mem_stream_ar_ready <= (current != null) && ($urandom_range(99) < current.ar_ready_pct);
      if (current != null && read_q.size() != 0 && read_q[0].due <= cycle && $urandom_range(
              99
          ) >= current.beat_gap_pct) begin
        logic [HjAddrWidth-1:0] addr;
        int unsigned pass_beat;
        addr = read_q[0].addr + beat_index * BeatBytes;
        pass_beat = int'((addr - current.first_beat()) / BeatBytes);
        mem_stream_beat_valid <= 1'b1;
        mem_stream_beat.data  <= memory_beat(addr, current.salt);
        mem_stream_beat.last  <= (beat_index + 1 == read_q[0].beats);
        mem_stream_beat.error <= (current.kind == PASS_ERROR) && (pass_beat == current.error_beat);
        beat_index++;
        if (beat_index == read_q[0].beats) begin
          void'(read_q.pop_front());
          beat_index = 0;
          bursts_returned++;
        end
      end else begin
        mem_stream_beat_valid <= 1'b0;
      end
    end
  end

  // Consumer behind the hash unit. Tuples taken during an abort are
  // dropped by the real consumers, so they are not compared.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hash_ready <= 1'b0;
    end else begin
      if (hash_out_valid && out_hash_ready && !fe_unit_abort) begin
        if (received == 0) first_tuple_cycle = cycle;
        last_tuple_cycle = cycle;
        if (received < expected_q.size()) begin
          check(hash_out_tuple == expected_q[received], $sformatf(
                {
                  "tuple %0d: got key %h partition %h bucket %h tag %h last %b, ",
                  "expected key %h partition %h bucket %h tag %h last %b"
                },
                received,
                hash_out_tuple.tuple.key,
                hash_out_tuple.partition,
                hash_out_tuple.bucket,
                hash_out_tuple.tag,
                hash_out_tuple.last,
                expected_q[received].tuple.key,
                expected_q[received].partition,
                expected_q[received].bucket,
                expected_q[received].tag,
                expected_q[received].last
                ));
        end else begin
          check(1'b0, $sformatf("tuple %0d beyond the %0d expected", received, expected_q.size()));
        end
        received++;
      end
      out_hash_ready <= (current != null) && ($urandom_range(99) < current.out_ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n && stream_fe_error) error_pulses++;
  end

  // While reset is asserted no valid leaves either unit
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!stream_mem_ar_valid && !stream_hash_valid && !hash_out_valid,
            "valid high during reset");
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle(int unsigned expected_count);
    longint unsigned start;
    start = cycle;
    @(posedge clk);
    while (!(stream_fe_idle && hash_fe_idle && received >= expected_count)) begin
      @(posedge clk);
      if (cycle - start > PassTimeout) begin
        check(1'b0, $sformatf("pass did not end: %0d of %0d tuples", received, expected_count));
        return;
      end
    end
  endtask

  task automatic apply_reset(int unsigned count);
    rst_n <= 1'b0;
    wait_cycles(count);
    rst_n <= 1'b1;
  endtask

  // One pass: the front end's part of the protocol and the checks at its end
  task automatic run_pass(stream_pass pass);
    int unsigned expected_count;
    logic [HjAddrWidth-1:0] base;
    base = pass.base();
    expected_count = pass.count;
    if (pass.kind == PASS_ERROR) expected_count = pass.tuples_before(pass.error_beat);

    current = pass;
    passes_run[pass.kind]++;
    job.hash_mode <= pass.hash_mode;
    job.bits <= 4'(pass.bits);
    job.shift <= 6'(pass.shift);
    expected_q.delete();
    for (int unsigned index = 0; index < expected_count; index++) begin
      expected_q.push_back(expected_hashed(
                           memory_tuple(
                               base + index * HjTupleBytes, pass.salt
                           ),
                           pass.hash_mode,
                           4'(pass.bits),
                           6'(pass.shift),
                           index + 1 == pass.count
                           ));
    end
    received = 0;
    error_pulses = 0;
    next_read_addr = pass.first_beat();
    pass_end = pass.first_beat() + pass.beats() * BeatBytes;

    fe_stream_cmd_valid <= 1'b1;
    fe_stream_cmd.base  <= base;
    fe_stream_cmd.count <= pass.count;
    do @(posedge clk); while (!stream_fe_cmd_ready);
    fe_stream_cmd_valid <= 1'b0;

    case (pass.kind)
      PASS_NORMAL: begin
        wait_idle(pass.count);
        wait_cycles(2);
        check(received == pass.count, $sformatf("%0d tuples of %0d", received, pass.count));
        check(next_read_addr == pass_end, "not every beat of the pass was read");
        check(error_pulses == 0, "error pulse without an error beat");
      end
      PASS_ERROR: begin
        // Beats before the error beat still go out in full
        wait_idle(expected_count);
        wait_cycles(20);
        check(error_pulses == 1, $sformatf("%0d error pulses", error_pulses));
        check(received == expected_count, $sformatf(
              "%0d tuples before the error beat, expected %0d", received, expected_count));
        fe_unit_abort <= 1'b1;
        wait_cycles($urandom_range(1, 4));
        fe_unit_abort <= 1'b0;
        @(posedge clk);
      end
      PASS_ABORT: begin
        wait_cycles(pass.stop_cycle);
        fe_unit_abort <= 1'b1;
        @(posedge clk);
        wait_idle(0);
        check(read_q.size() == 0, "stream idle with reads outstanding");
        check(received <= pass.count, "more tuples than the pass holds");
        fe_unit_abort <= 1'b0;
        @(posedge clk);
      end
      default: begin
        wait_cycles(pass.stop_cycle);
        apply_reset($urandom_range(1, 4));
        @(posedge clk);
        check(stream_fe_cmd_ready && stream_fe_idle && hash_fe_idle,
              "not idle in the first cycle after reset");
      end
    endcase
    current = null;
  endtask

  function automatic stream_pass new_pass();
    stream_pass pass;
    pass = new();
    return pass;
  endfunction

  // Directed pass with a fixed count, base block, tuple in the block and kind
  task automatic directed(int unsigned count, int unsigned block, pass_kind_e kind,
                          int unsigned tuple = 0);
    stream_pass pass;
    pass = new_pass();
    if (!pass.randomize() with {
          count == local:: count;
          base_block == local:: block;
          base_tuple == local:: tuple;
          kind == local:: kind;
        }) begin
      $fatal(1, "directed pass did not randomize");
    end
    run_pass(pass);
  endtask

  // Reference CRC against the published check value and the specification's keys
  task automatic check_model();
    byte unsigned text[];
    text = new[9];
    foreach (text[index]) text[index] = 8'h31 + index;
    check(crc64_bytes(text) == 64'h6C40_DF5F_0B49_7347, "model CRC of 123456789");
    check(crc64_key(64'h0) == 64'h0, "model CRC of key 0");
    check(crc64_key(64'h1) == 64'h6E4D_3E59_3561_EE88, "model CRC of key 1");
    check(crc64_key(64'h0123_4567_89AB_CDEF) == 64'h8014_0022_C009_4B49,
          "model CRC of key 0123456789ABCDEF");
    check(crc64_key('1) == 64'hFCAC_BEBD_5931_A992, "model CRC of all ones");
  endtask

  // Throughput with the consumer always ready and no read backpressure
  task automatic rate_pass(int unsigned tuple);
    stream_pass pass;
    real rate;
    pass = new_pass();
    if (!pass.randomize() with {
          kind == PASS_NORMAL;
          base_block == 0;
          base_tuple == local:: tuple;
          ar_ready_pct == 100;
          out_ready_pct == 100;
          beat_gap_pct == 0;
          latency_extra == 20;
        }) begin
      $fatal(1, "rate pass did not randomize");
    end
    pass.count = RateTuples;
    in_flight_max = 0;
    run_pass(pass);
    rate = real'(RateTuples) / real'(last_tuple_cycle - first_tuple_cycle + 1);
    $display(
        "THROUGHPUT stream: %0.3f tuples per cycle over %0d tuples from offset %0d, at most %0d reads in flight",
        rate, RateTuples, tuple * HjTupleBytes, in_flight_max);
    check(rate >= RateTarget, $sformatf("stream rate %0.3f below %0.2f", rate, RateTarget));
    check(in_flight_max >= InFlightTarget, $sformatf("only %0d reads in flight", in_flight_max));
  endtask

  initial begin
    stream_pass pass;
    rst_n = 1'b0;
    fe_unit_abort = 1'b0;
    fe_stream_cmd_valid = 1'b0;
    fe_stream_cmd = '0;
    job = '0;
    job.opcode = HJ_OP_PARTITION;
    current = null;
    checks = 0;
    failures = 0;
    received = 0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    check(stream_fe_cmd_ready && stream_fe_idle, "not ready in the first cycle after reset");

    check_model();

    // Counts of 0, 1, 2 and odd, and passes that cross a 4 KiB boundary
    directed(0, 0, PASS_NORMAL);
    directed(1, 0, PASS_NORMAL);
    directed(2, 63, PASS_NORMAL);
    directed(3, 63, PASS_NORMAL);
    directed(5, 63, PASS_NORMAL);
    directed(33, 60, PASS_NORMAL);
    directed(257, 57, PASS_NORMAL);
    directed(1024, 0, PASS_NORMAL);

    // Bases with bit 4 set: odd and even counts, a count of 1, and a start at
    // the last tuple of a 4 KiB page
    directed(1, 0, PASS_NORMAL, 1);
    directed(1, 63, PASS_NORMAL, 3);
    directed(2, 63, PASS_NORMAL, 3);
    directed(3, 63, PASS_NORMAL, 3);
    directed(4, 0, PASS_NORMAL, 1);
    directed(5, 62, PASS_NORMAL, 3);
    directed(6, 0, PASS_NORMAL, 3);
    directed(33, 60, PASS_NORMAL, 1);
    directed(258, 57, PASS_NORMAL, 3);
    directed(1023, 0, PASS_NORMAL, 1);
    directed(2, 0, PASS_NORMAL, 2);
    directed(0, 63, PASS_NORMAL, 3);
    directed(1, 0, PASS_NORMAL, 0);

    // Error on the first and on the last beat, abort and reset mid-pass
    pass = new_pass();
    if (!pass.randomize() with {
          count == 100;
          kind == PASS_ERROR;
          error_beat == 0;
        }) begin
      $fatal(1, "error pass did not randomize");
    end
    run_pass(pass);
    pass = new_pass();
    if (!pass.randomize() with {
          count == 101;
          kind == PASS_ERROR;
          error_beat == 50;
        }) begin
      $fatal(1, "error pass did not randomize");
    end
    run_pass(pass);
    pass = new_pass();
    if (!pass.randomize() with {
          count == 100;
          base_tuple == 1;
          kind == PASS_ERROR;
          error_beat == 0;
        }) begin
      $fatal(1, "error pass did not randomize");
    end
    run_pass(pass);
    pass = new_pass();
    if (!pass.randomize() with {
          count == 100;
          base_tuple == 3;
          kind == PASS_ERROR;
          error_beat == 1;
        }) begin
      $fatal(1, "error pass did not randomize");
    end
    run_pass(pass);
    pass = new_pass();
    if (!pass.randomize() with {
          count == 100;
          base_tuple == 1;
          kind == PASS_ERROR;
          error_beat == 50;
        }) begin
      $fatal(1, "error pass did not randomize");
    end
    run_pass(pass);
    directed(200, 0, PASS_NORMAL);
    directed(600, 10, PASS_ABORT);
    directed(600, 10, PASS_NORMAL);
    directed(600, 10, PASS_RESET);
    directed(600, 10, PASS_NORMAL);
    directed(601, 10, PASS_ABORT, 1);
    directed(600, 10, PASS_NORMAL, 1);

    rate_pass(0);
    rate_pass(1);

    for (int unsigned index = 0; index < RandomPasses; index++) begin
      pass = new_pass();
      if (!pass.randomize()) $fatal(1, "random pass did not randomize");
      run_pass(pass);
    end

    wait_cycles(10);
    $display("passes: %0d normal, %0d error, %0d abort, %0d reset", passes_run[PASS_NORMAL],
             passes_run[PASS_ERROR], passes_run[PASS_ABORT], passes_run[PASS_RESET]);
    $display("%0d checks, %0d failures, %0d cycles", checks, failures, cycle);
    if (failures == 0 && checks > 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED");
    end
    $finish;
  end

endmodule

// Formal harness of the output unit in PROBE jobs: every record taken is
// written once, at its place in the result buffer, and nothing else is
module fx_hj_output_formal
  import fx_hj_pkg::*;
#(
    parameter int unsigned FifoDepth       = 4,
    parameter int unsigned BurstQueueDepth = 2,
    parameter int unsigned PauseCycles     = 2,
    parameter int unsigned ReadyBound      = 8
) (
    input logic       clk,
    input logic       start,
    input logic [1:0] join_kind,
    input logic [6:0] base_line,
    input logic [7:0] capacity,
    input logic       abort,
    input logic       record_valid,
    input logic       aw_ready,
    input logic       w_ready,
    input logic       b_valid,
    input logic       b_error
);

  localparam int unsigned HalfBits = HjDataWidth / 2;
  localparam int unsigned Halves = 16;
  localparam int unsigned QueueSlots = 4;
  localparam int unsigned AddrBits = 14;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  hj_job_t job;
  hj_job_t job_q;
  hj_record_t record;
  logic record_ready;
  logic table_full;
  logic aw_valid;
  hj_write_addr_t aw;
  logic w_valid;
  hj_write_beat_t w;
  logic idle;
  logic error;
  logic [HjCountWidth-1:0] bytes;
  logic line_ready;

  always_comb begin
    job = job_q;
    if (start) begin
      job = '0;
      job.opcode = HJ_OP_PROBE;
      job.join_kind = hj_join_e'(join_kind);
      job.output_base = HjAddrWidth'({base_line, 6'd0});
      job.capacity = HjCountWidth'(capacity);
    end
  end

  fx_hj_output #(
      .FifoDepth      (FifoDepth),
      .BurstQueueDepth(BurstQueueDepth),
      .PauseCycles    (PauseCycles)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fe_unit_job           (job),
      .fe_unit_job_start     (start),
      .fe_unit_abort         (abort),
      .part_out_line_valid   (1'b0),
      .part_out_line         ('0),
      .out_part_line_ready   (line_ready),
      .table_out_record_valid(record_valid),
      .table_out_record      (record),
      .out_table_record_ready(record_ready),
      .out_table_full        (table_full),
      .out_mem_aw_valid      (aw_valid),
      .out_mem_aw            (aw),
      .mem_out_aw_ready      (aw_ready),
      .out_mem_w_valid       (w_valid),
      .out_mem_w             (w),
      .mem_out_w_ready       (w_ready),
      .mem_out_b_valid       (b_valid),
      .mem_out_b_error       (b_error),
      .out_fe_idle           (idle),
      .out_fe_error          (error),
      .out_fe_bytes          (bytes)
  );

  // Job and records as the harness sees them
  logic active_q;
  logic aborted_q;
  logic inner_q;
  logic [4:0] taken_q;
  logic [Halves-1:0] written_q;
  logic [7:0] ready_wait_q;
  logic record_take;
  logic [8:0] record_bytes;
  logic [8:0] taken_bytes;

  assign record_take  = record_valid && record_ready;
  assign record_bytes = inner_q ? 9'd32 : 9'd16;
  assign taken_bytes  = inner_q ? 9'(taken_q) << 5 : 9'(taken_q) << 4;

  // Record k of the job carries k + 1 in the low byte of each half
  always_comb begin
    record = '0;
    record.inner = inner_q;
    record.data[7:0] = 8'(taken_q) + 8'd1;
    if (inner_q) begin
      record.data[HalfBits+:8] = 8'(taken_q) + 8'd1;
    end
  end

  // Bursts whose AW has gone, oldest first
  hj_write_addr_t queue_q[QueueSlots];
  logic [2:0] queue_head_q;
  logic [2:0] queue_tail_q;
  logic [HjLenWidth-1:0] beat_q;
  logic [3:0] owed_q;
  logic aw_take;
  logic w_take;
  logic b_owed;
  logic [AddrBits-1:0] beat_addr;
  hj_write_addr_t head;

  assign aw_take = aw_valid && aw_ready;
  assign w_take = w_valid && w_ready;
  assign head = queue_q[queue_head_q[1:0]];
  assign beat_addr = AddrBits'(head.addr) + AddrBits'({beat_q, 5'd0});
  assign b_owed = (owed_q != '0);

  // Bytes of each half of the beat, relative to the job's base
  logic [AddrBits-1:0] half_offset[2];
  logic [3:0] half_index[2];
  logic [7:0] half_record[2];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_offset[h] = beat_addr + AddrBits'(16 * h) - AddrBits'(job_q.output_base);
      half_index[h]  = half_offset[h][7:4];
      half_record[h] = inner_q ? 8'(half_offset[h][7:5]) : 8'(half_offset[h][7:4]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q <= '0;
      active_q <= 1'b0;
      aborted_q <= 1'b0;
      inner_q <= 1'b0;
      taken_q <= '0;
      written_q <= '0;
      ready_wait_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      beat_q <= '0;
      owed_q <= '0;
    end else begin
      if (start) begin
        job_q <= job;
        active_q <= 1'b1;
        aborted_q <= 1'b0;
        inner_q <= (join_kind == 2'd0);
        taken_q <= '0;
        written_q <= '0;
        ready_wait_q <= '0;
      end else begin
        if (abort) begin
          aborted_q <= 1'b1;
        end
        if (record_take) begin
          taken_q <= taken_q + 1'b1;
        end
        if (w_take) begin
          for (int h = 0; h < 2; h++) begin
            if (w.strobe[16*h+:16] != '0) begin
              written_q[half_index[h]] <= 1'b1;
            end
          end
        end
        if (record_valid) begin
          ready_wait_q <= '0;
        end else if (active_q && !idle && aw_ready && w_ready && (b_valid || !b_owed)) begin
          ready_wait_q <= ready_wait_q + 1'b1;
        end
      end
      if (aw_take) begin
        queue_q[queue_tail_q[1:0]] <= aw;
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (w_take) begin
        beat_q <= w.last ? '0 : beat_q + 1'b1;
        if (w.last) begin
          queue_head_q <= queue_head_q + 1'b1;
        end
      end
      owed_q <= owed_q + 4'(w_take && w.last) - 4'(b_valid);
    end
  end

  // Front end, table and memory rules
  always_comb begin
    if (rst_n) begin
      assume (!start || (idle && !record_valid));
      assume (!start || (join_kind != 2'd3));
      assume (!record_valid || (active_q && !aborted_q && !abort && !start));
      assume (!abort || (active_q && !start));
      assume (!b_valid || b_owed);
    end
  end

  logic record_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_wait_q <= 1'b0;
    end else begin
      record_wait_q <= record_valid && !record_ready;
    end
  end

  always_comb begin
    if (rst_n && record_wait_q && !abort) begin
      assume (record_valid);
    end
  end

  // W beats follow their AW, and the last one is marked
  always_comb begin
    if (rst_n && w_valid) begin
      assert (queue_head_q != queue_tail_q);
      assert (w.last == (beat_q == head.len));
    end
    if (rst_n) begin
      assert ((queue_tail_q - queue_head_q) <= 3'(QueueSlots));
    end
    if (rst_n && aw_valid) begin
      assert (aw.addr[HjAddrWidth-1:AddrBits] == '0);
    end
  end

  // Every strobed half belongs to a record already taken, carries that
  // record's number and is written once
  always_comb begin
    if (rst_n && w_valid) begin
      for (int h = 0; h < 2; h++) begin
        if (w.strobe[16*h+:16] != '0) begin
          assert (w.strobe[16*h+:16] == '1);
          assert (active_q);
          assert (half_offset[h] < AddrBits'(taken_bytes));
          assert (w.data[HalfBits*h+:8] == half_record[h] + 8'd1);
          assert (!written_q[half_index[h]]);
        end
      end
    end
  end

  // Bytes reported, room kept, and every record written once the unit is idle
  always_comb begin
    if (rst_n && active_q) begin
      assert (bytes == HjCountWidth'(taken_bytes));
      assert (taken_bytes <= 9'(job_q.capacity));
      assert (table_full == (9'(job_q.capacity) - taken_bytes < record_bytes));
      if (idle) begin
        assert (written_q == Halves'((17'd1 << (taken_bytes >> 4)) - 1'b1));
      end
    end
  end

  // Progress: with no record offered and the port ready, the unit goes idle
  // within a bound
  always_comb begin
    if (rst_n) begin
      assert (ready_wait_q <= 8'(ReadyBound));
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (active_q && idle && inner_q && (taken_q == 4));
      cover (active_q && idle && !inner_q && (taken_q == 5) && table_full);
      cover (active_q && idle && !inner_q && (taken_q == 3) && written_q[2] && aborted_q);
      cover (active_q && w_take && (w.strobe == {16'hffff, 16'h0000}) && !inner_q);
      cover (active_q && aw_take && (aw.addr[11:5] == '1) && (aw.len == 0) && (taken_q > 2));
    end
  end

endmodule

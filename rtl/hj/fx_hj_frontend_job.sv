// Decode and job sequencing. A descriptor is decoded in the cycle it is taken
// from the fetch buffer, and a rejected one goes straight to its completion.
// An accepted job starts the units in the next cycle, sends one stream command
// per pass, and waits for the partition or table results. On an error or a
// full result buffer it raises abort, and in every case it issues the
// completion only once every unit reports idle.
module fx_hj_frontend_job
  import fx_hj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor buffer
    input  logic     fetch_desc_valid,
    input  hj_desc_t fetch_desc,
    output logic     job_desc_take,

    // Job control
    output hj_job_t fe_unit_job,
    output logic    fe_unit_job_start,
    output logic    fe_unit_abort,
    output logic    fe_table_invalidate,
    output logic    fe_table_commit,

    // Stream unit
    output logic           fe_stream_cmd_valid,
    output hj_stream_cmd_t fe_stream_cmd,
    input  logic           stream_fe_cmd_ready,
    input  logic           stream_fe_idle,
    input  logic           stream_fe_error,

    // Other units
    input logic                                hash_fe_idle,
    input logic                                part_fe_pass_done,
    input hj_part_result_t                     part_fe_result,
    input logic                                part_fe_idle,
    input logic                                table_fe_done,
    input hj_table_result_t                    table_fe_result,
    input logic                                table_fe_valid,
    input logic                                table_fe_idle,
    input logic                                out_fe_idle,
    input logic                                out_fe_error,
    input logic             [HjCountWidth-1:0] out_fe_bytes,

    // Completion
    output logic    job_cpl_issue,
    output hj_cpl_t job_cpl,
    input  logic    cpl_job_done,
    output logic    job_active,
    output logic    job_entry_held
);

  typedef enum logic [2:0] {
    JobIdle,
    JobStart,
    JobRun,
    JobBetween,
    JobDrain,
    JobReject,
    JobWait
  } job_state_e;

  localparam logic [HjCountWidth-1:0] TableLimit = HjCountWidth'(HjTableTuples);
  localparam int unsigned InnerRecordLog2 = $clog2(HjInnerRecordBytes);
  localparam int unsigned HalfRecordLog2 = $clog2(HjHalfRecordBytes);

  job_state_e                    state_q;
  hj_job_t                       job_q;
  hj_status_e                    reject_status_q;
  logic       [            31:0] user_tag_q;
  logic       [             7:0] opcode_q;
  logic                          first_done_q;
  logic                          last_done_q;
  logic                          stream_cmd_valid_q;
  logic                          abort_q;
  logic                          mem_error_q;
  logic                          read_error_q;
  logic                          output_full_q;
  logic                          mismatch_q;
  logic       [HjCountWidth-1:0] tuples_q;
  logic       [HjCountWidth-1:0] next_records_q;
  logic                          commit_q;

  hj_desc_t                      desc;
  hj_job_t                       decoded;
  logic                          is_partition;
  logic                          is_build;
  logic                          is_probe;
  logic                          input_bad;
  logic                          output_bad;
  logic                          table_bad;
  logic                          fields_bad;
  logic                          invalid;
  logic                          table_full;
  logic                          no_table;
  logic                          accept;
  logic       [             8:0] shift_end;
  logic       [             1:0] join_field;
  logic                          capacity_short;

  logic                          running;
  logic                          abort_set;
  logic                          all_idle;
  logic                          drain_done;
  logic                          mem_error;
  logic                          table_full_done;
  logic                          data_error;
  logic                          read_error_due;
  logic                          partition_last;
  hj_status_e                    run_status;

  localparam logic [5:0] LineOffsetMask = 6'h3f;
  localparam logic [5:0] TupleOffsetMask = 6'h0f;

  // Misaligned, or a bit above the port's address width
  function automatic logic address_bad(input logic [63:0] address, input logic [5:0] offset_mask);
    logic [63:0] checked;
    checked = address & {{(64 - HjAddrWidth) {1'b1}}, {(HjAddrWidth - 6) {1'b0}}, offset_mask};
    address_bad = (checked != '0);
  endfunction

  // Decode
  assign desc = fetch_desc;
  assign is_partition = (desc.opcode == HJ_OP_PARTITION);
  assign is_build = (desc.opcode == HJ_OP_BUILD);
  assign is_probe = (desc.opcode == HJ_OP_PROBE);
  assign input_bad = address_bad(desc.input_base, TupleOffsetMask);
  assign output_bad = address_bad(desc.output_base, LineOffsetMask);
  assign table_bad = address_bad(desc.table_base, LineOffsetMask);
  assign shift_end = {1'b0, desc.shift} + {1'b0, desc.bits};
  assign join_field = desc.flags[HjFlagJoinLsb+:2];
  assign capacity_short = (join_field == HJ_JOIN_INNER) ?
      (desc.capacity[HjCountWidth-1:InnerRecordLog2] == '0) :
      (desc.capacity[HjCountWidth-1:HalfRecordLog2] == '0);

  always_comb begin
    fields_bad = 1'b0;
    if (is_partition) begin
      fields_bad = input_bad || output_bad || table_bad || (desc.bits == 8'd0) ||
          (desc.bits > 8'(HjPartitionBitsMax)) || (shift_end > 9'd64);
    end else if (is_build) begin
      fields_bad = input_bad;
    end else if (is_probe) begin
      fields_bad = input_bad || output_bad || (join_field == 2'd3) || capacity_short;
    end
  end

  assign invalid = !(is_partition || is_build || is_probe) || fields_bad;
  assign table_full = is_build && (desc.count > TableLimit);
  assign no_table = is_probe && !table_fe_valid;
  assign accept = !invalid && !table_full && !no_table;

  always_comb begin
    decoded = '0;
    decoded.opcode = hj_opcode_e'(desc.opcode);
    decoded.hash_mode = desc.flags[HjFlagHashMode];
    decoded.join_kind = is_probe ? hj_join_e'(join_field) : HJ_JOIN_INNER;
    decoded.bits = desc.bits[3:0];
    decoded.shift = desc.shift[HjShiftWidth-1:0];
    decoded.input_base = desc.input_base[HjAddrWidth-1:0];
    decoded.count = desc.count;
    decoded.skip = desc.skip;
    decoded.output_base = desc.output_base[HjAddrWidth-1:0];
    decoded.capacity = desc.capacity;
    decoded.table_base = desc.table_base[HjAddrWidth-1:0];
  end

  // A job is taken only with every unit idle, which also covers the table's
  // clear after reset.
  assign job_desc_take = (state_q == JobIdle) && fetch_desc_valid && all_idle;
  assign fe_table_invalidate = job_desc_take && is_build;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (job_desc_take && accept) begin
      job_q <= decoded;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_status_q <= HJ_STATUS_OK;
      user_tag_q <= '0;
      opcode_q <= '0;
    end else if (job_desc_take) begin
      reject_status_q <= invalid ? HJ_STATUS_INVALID :
          table_full ? HJ_STATUS_TABLE_FULL :
          no_table ? HJ_STATUS_NO_TABLE : HJ_STATUS_OK;
      user_tag_q <= desc.user_tag;
      opcode_q <= desc.opcode;
    end
  end

  assign fe_unit_job = job_q;
  assign fe_unit_job_start = (state_q == JobStart);

  // Sequencing
  // The output unit clears its error flag at the start pulse, so a flag left
  // from the last job can still be high in the start cycle. Errors are taken
  // only after it.
  assign running = (state_q == JobRun) || (state_q == JobBetween) || (state_q == JobDrain);
  assign abort_set = running && (read_error_due || out_fe_error ||
      (table_fe_done && table_fe_result.output_full));
  assign all_idle = stream_fe_idle && hash_fe_idle && part_fe_idle && table_fe_idle && out_fe_idle;
  assign drain_done = (state_q == JobDrain) && all_idle && !stream_cmd_valid_q;
  assign partition_last = (job_q.opcode == HJ_OP_PARTITION) && first_done_q && part_fe_pass_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= JobIdle;
    end else begin
      unique case (state_q)
        JobIdle: begin
          if (job_desc_take) begin
            state_q <= accept ? JobStart : JobReject;
          end
        end
        JobStart: begin
          state_q <= JobRun;
        end
        JobRun: begin
          if (abort_set || partition_last ||
              ((job_q.opcode != HJ_OP_PARTITION) && table_fe_done)) begin
            state_q <= JobDrain;
          end else if ((job_q.opcode == HJ_OP_PARTITION) && part_fe_pass_done) begin
            state_q <= JobBetween;
          end
        end
        // The second pass waits for the table's writes to drain, so that its
        // first read goes out after the table's last write beat. With a count
        // of 0 the partition unit can report the second pass before it is
        // sent, and the job then drains once the command is taken.
        JobBetween: begin
          if (abort_set) begin
            state_q <= JobDrain;
          end else if (out_fe_idle) begin
            state_q <= (last_done_q || part_fe_pass_done) ? JobDrain : JobRun;
          end
        end
        JobDrain: begin
          if (drain_done) begin
            state_q <= JobWait;
          end
        end
        JobReject: begin
          state_q <= JobWait;
        end
        JobWait: begin
          if (cpl_job_done) begin
            state_q <= JobIdle;
          end
        end
        default: state_q <= JobIdle;
      endcase
    end
  end

  // Pass reports of a PARTITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_done_q <= 1'b0;
      last_done_q  <= 1'b0;
    end else if (state_q == JobStart) begin
      first_done_q <= 1'b0;
      last_done_q  <= 1'b0;
    end else if (running && part_fe_pass_done) begin
      first_done_q <= 1'b1;
      last_done_q  <= first_done_q;
    end
  end

  // Stream commands, one per pass, held until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_cmd_valid_q <= 1'b0;
    end else if ((job_desc_take && accept) || ((state_q == JobBetween) && !abort_set && out_fe_idle)
                 || stream_fe_cmd_ready) begin
      stream_cmd_valid_q <= (job_desc_take && accept) ||
          ((state_q == JobBetween) && !abort_set && out_fe_idle);
    end
  end

  assign fe_stream_cmd_valid = stream_cmd_valid_q;
  assign fe_stream_cmd.base  = job_q.input_base;
  assign fe_stream_cmd.count = job_q.count;

  // Abort, raised until the next start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (abort_set || (job_desc_take && accept)) begin
      abort_q <= abort_set;
    end
  end

  assign fe_unit_abort = abort_q;

  // Results. A read error takes effect where its beat stands in the input.
  // The stream still sends every tuple before the failed beat, so we wait
  // until those have all been taken. If the table has stopped OUTPUT_FULL by
  // then, no tuple of the failed read would have been used and the job keeps
  // OUTPUT_FULL. A write error always counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= 1'b0;
    end else if ((running && stream_fe_error) || (state_q == JobStart)) begin
      read_error_q <= (state_q != JobStart);
    end
  end

  assign table_full_done = (state_q == JobRun) && (job_q.opcode != HJ_OP_PARTITION) &&
      table_fe_done && table_fe_result.output_full;
  assign read_error_due = running && read_error_q && stream_fe_idle && hash_fe_idle &&
      part_fe_idle && table_fe_idle && !output_full_q && !table_full_done;
  assign data_error = running && (out_fe_error || read_error_due);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_error_q <= 1'b0;
    end else if (data_error || (state_q == JobStart)) begin
      mem_error_q <= (state_q != JobStart);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_full_q <= 1'b0;
      mismatch_q <= 1'b0;
      tuples_q <= '0;
      next_records_q <= '0;
    end else if (state_q == JobStart) begin
      output_full_q <= 1'b0;
      mismatch_q <= 1'b0;
      tuples_q <= '0;
      next_records_q <= '0;
    end else if (running && partition_last) begin
      mismatch_q <= part_fe_result.mismatch;
      tuples_q   <= part_fe_result.tuples;
    end else if ((state_q == JobRun) && (job_q.opcode != HJ_OP_PARTITION) && table_fe_done) begin
      output_full_q <= table_fe_result.output_full;
      tuples_q <= table_fe_result.tuples;
      next_records_q <= table_fe_result.output_full ? table_fe_result.next_records : '0;
    end
  end

  // Completion entry
  assign mem_error = mem_error_q || data_error;

  always_comb begin
    if (mem_error) begin
      run_status = HJ_STATUS_MEM_ERROR;
    end else if (output_full_q) begin
      run_status = HJ_STATUS_OUTPUT_FULL;
    end else if (mismatch_q) begin
      run_status = HJ_STATUS_COUNT_MISMATCH;
    end else begin
      run_status = HJ_STATUS_OK;
    end
  end

  logic unused_reserved;
  assign unused_reserved = ^{desc.reserved, desc.reserved_capacity};

  assign job_cpl_issue   = drain_done || (state_q == JobReject);

  always_comb begin
    job_cpl = '0;
    job_cpl.user_tag = user_tag_q;
    job_cpl.opcode = opcode_q;
    if (state_q == JobReject) begin
      job_cpl.status = reject_status_q;
    end else begin
      job_cpl.status = run_status;
      if (!mem_error) begin
        job_cpl.tuples = tuples_q;
        job_cpl.next_records = next_records_q;
        job_cpl.bytes_written = (job_q.opcode == HJ_OP_PROBE) ? out_fe_bytes : '0;
      end
    end
  end

  // Commit of a BUILD that ends OK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= drain_done && (job_q.opcode == HJ_OP_BUILD) && (run_status == HJ_STATUS_OK);
    end
  end

  assign fe_table_commit = commit_q;

  assign job_active = (state_q != JobIdle);
  assign job_entry_held = (state_q != JobIdle) && (state_q != JobWait);

endmodule

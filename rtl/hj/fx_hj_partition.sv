// Radix partitioner. The first pass counts the tuples of each partition in a
// register file, a prefix sum turns the counts into start positions and sends
// the partition table, and the second pass places every tuple at its
// partition's write pointer through the write-combining lines. A tuple is
// accepted only with a line FIFO entry reserved for it and then runs down a
// fixed pipeline, so the output's ready never reaches back into the pipeline.
module fx_hj_partition
  import fx_hj_pkg::*;
#(
    parameter int unsigned LineFifoDepth = 6
) (
    input logic clk,
    input logic rst_n,

    // Job control, of which only the partition fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hj_job_t fe_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    fe_unit_job_start,
    input logic    fe_unit_abort,

    // Hashed tuples
    input  logic       hash_part_valid,
    // Bucket, tag and last are table fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  hj_hashed_t hash_part_tuple,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       part_hash_ready,

    // Line writes
    output logic     part_out_line_valid,
    output hj_line_t part_out_line,
    input  logic     out_part_line_ready,

    // Pass results
    output logic            part_fe_pass_done,
    output hj_part_result_t part_fe_result,
    output logic            part_fe_idle
);

  localparam int unsigned CreditWidth = $clog2(LineFifoDepth + 1);
  localparam int unsigned IndexWidth = HjPartitionWidth;
  localparam int unsigned EntryBits = 2 * HjCountWidth;
  localparam int unsigned EntriesPerLine = HjLineBytes / 8;
  localparam int unsigned SlotWidth = $clog2(EntriesPerLine);
  localparam int unsigned LineShift = $clog2(HjLineBytes);
  localparam int unsigned HalfWidth = HjCountWidth / 2;

  typedef enum logic [2:0] {
    PartIdle,
    PartClear,
    PartCount,
    PartSum,
    PartTable,
    PartPlace
  } part_state_e;

  // Tuple in the pointer pipeline
  typedef struct packed {
    logic [HjPartitionWidth-1:0] partition;
    hj_tuple_t                   tuple;
  } part_slot_t;

  // Tuple with its position, after the pointer stage
  typedef struct packed {
    logic [HjPartitionWidth-1:0] partition;
    hj_tuple_t                   tuple;
    logic [HjCountWidth-1:0]     position;
    logic [HjCountWidth-1:0]     next;
    logic [1:0]                  first;
    logic                        last;
    logic                        drop;
  } part_placed_t;

  // Start and end position of a partition
  typedef struct packed {
    logic [HjCountWidth-1:0] stop;
    logic [HjCountWidth-1:0] start;
  } part_bounds_t;

  part_state_e                         state_q;
  logic         [      IndexWidth-1:0] index_q;
  logic         [      IndexWidth-1:0] last_index_q;
  logic         [      IndexWidth-1:0] partition_mask;
  logic         [    HjCountWidth-1:0] remaining_q;
  logic                                remaining_zero;
  logic         [     CreditWidth-1:0] credits_q;
  logic                                credit_take;
  logic         [                 1:0] credit_give;
  logic         [    HjCountWidth-1:0] placed_q;
  logic                                mismatch_q;
  logic                                pass_done_q;
  logic                                placing;
  logic                                start_partition;

  // Input and pointer pipeline
  logic                                accept;
  logic                                in_valid_1_q;
  part_slot_t                          in_1_q;
  logic                                in_valid_2_q;
  part_slot_t                          in_2_q;
  logic                                placed_valid_3_q;
  part_placed_t                        placed_3_q;
  logic                                placed_valid_4_q;
  logic         [    HjCountWidth-1:0] placed_next_4_q;
  logic                                forward_stage3_2_q;
  logic                                forward_stage4_2_q;
  logic         [    HjCountWidth-1:0] value_2;
  logic         [    HjCountWidth-1:0] value_plus_2;
  logic         [    HjCountWidth-1:0] stop_minus_2;
  part_placed_t                        placed_2;
  logic                                pipe_busy;

  // Count and pointer file, bounds file
  logic                                counter_read;
  logic         [      IndexWidth-1:0] counter_raddr;
  logic         [    HjCountWidth-1:0] counter_rdata;
  logic                                counter_write;
  logic         [      IndexWidth-1:0] counter_waddr;
  logic         [    HjCountWidth-1:0] counter_wdata;
  part_bounds_t                        bounds_rdata;
  part_bounds_t                        bounds_wdata;

  // Prefix sum and partition table
  logic                                sum_issue;
  logic                                sum_closes_line;
  logic                                sum_valid_2_q;
  logic         [      IndexWidth-1:0] sum_index_2_q;
  logic                                sum_closes_2_q;
  logic                                sum_valid_3_q;
  logic         [      IndexWidth-1:0] sum_index_3_q;
  logic                                sum_closes_3_q;
  logic         [    HjCountWidth-1:0] sum_count_3_q;
  logic                                sum_valid_4_q;
  logic         [      IndexWidth-1:0] sum_index_4_q;
  logic                                sum_closes_4_q;
  logic         [    HjCountWidth-1:0] sum_count_4_q;
  logic         [       HalfWidth-1:0] sum_start_low_4_q;
  logic         [       HalfWidth-1:0] sum_stop_low_4_q;
  logic                                sum_carry_4_q;
  logic         [       HalfWidth-1:0] total_low_q;
  logic         [       HalfWidth-1:0] total_high_q;
  logic         [         HalfWidth:0] sum_low_3;
  logic         [       HalfWidth-1:0] sum_high_4;
  logic         [    HjCountWidth-1:0] sum_start_4;
  logic         [    HjCountWidth-1:0] sum_stop_4;
  logic         [       SlotWidth-1:0] sum_slot_4;
  logic                                table_push_5_q;
  logic         [     HjAddrWidth-1:0] table_addr_5_q;
  logic         [      HjLineBits-1:0] table_data_5_q;
  logic         [     HjLineBytes-1:0] table_strobe_5_q;

  // Lines and FIFO
  logic                                lines_valid;
  hj_line_t                            lines_line;
  logic                                fifo_push;
  hj_line_t                            fifo_line;
  logic                                fifo_pop;
  logic                                fifo_head_valid;
  logic         [     CreditWidth-1:0] fifo_occupancy;
  logic                                release_3;

  assign placing = state_q == PartPlace;
  assign start_partition = fe_unit_job_start && (fe_unit_job.opcode == HJ_OP_PARTITION);
  assign partition_mask = IndexWidth'((9'd1 << fe_unit_job.bits) - 9'd1);
  assign remaining_zero = remaining_q == '0;

  // Input
  always_comb begin
    part_hash_ready = 1'b0;
    if (fe_unit_abort) begin
      part_hash_ready = 1'b1;
    end else if (state_q == PartCount) begin
      part_hash_ready = !remaining_zero;
    end else if (placing) begin
      part_hash_ready = !remaining_zero && (credits_q != '0);
    end
  end

  assign accept = hash_part_valid && part_hash_ready && !fe_unit_abort;

  // Phase control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= PartIdle;
      index_q      <= '0;
      last_index_q <= '0;
      remaining_q  <= '0;
      pass_done_q  <= 1'b0;
    end else begin
      pass_done_q <= 1'b0;
      if (start_partition) begin
        state_q      <= PartClear;
        index_q      <= '0;
        last_index_q <= partition_mask;
        remaining_q  <= fe_unit_job.count;
      end else if (fe_unit_job_start || fe_unit_abort) begin
        state_q <= PartIdle;
      end else begin
        if (accept) begin
          remaining_q <= remaining_q - 1'b1;
        end
        unique case (state_q)
          PartClear: begin
            index_q <= index_q + 1'b1;
            if (index_q == last_index_q) begin
              state_q <= PartCount;
              index_q <= '0;
            end
          end
          PartCount: begin
            if (remaining_zero && !pipe_busy) begin
              state_q <= PartSum;
            end
          end
          PartSum: begin
            if (sum_issue) begin
              index_q <= index_q + 1'b1;
              if (index_q == last_index_q) begin
                state_q <= PartTable;
              end
            end
          end
          PartTable: begin
            if (!sum_valid_2_q && !sum_valid_3_q && !sum_valid_4_q && !table_push_5_q &&
                (fifo_occupancy == '0)) begin
              state_q     <= PartPlace;
              remaining_q <= fe_unit_job.count;
              pass_done_q <= 1'b1;
            end
          end
          // The second done waits a cycle after the first, even for an empty job
          PartPlace: begin
            if (remaining_zero && !pipe_busy && (fifo_occupancy == '0) && !pass_done_q) begin
              state_q     <= PartIdle;
              pass_done_q <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Pipeline valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_1_q     <= 1'b0;
      in_valid_2_q     <= 1'b0;
      placed_valid_3_q <= 1'b0;
      placed_valid_4_q <= 1'b0;
    end else if (fe_unit_abort || fe_unit_job_start) begin
      in_valid_1_q     <= 1'b0;
      in_valid_2_q     <= 1'b0;
      placed_valid_3_q <= 1'b0;
      placed_valid_4_q <= 1'b0;
    end else begin
      in_valid_1_q     <= accept;
      in_valid_2_q     <= in_valid_1_q;
      placed_valid_3_q <= in_valid_2_q;
      placed_valid_4_q <= placed_valid_3_q;
    end
  end

  assign pipe_busy = in_valid_1_q || in_valid_2_q || placed_valid_3_q || placed_valid_4_q;

  // Pipeline data
  always_ff @(posedge clk) begin
    if (accept) begin
      in_1_q.partition <= hash_part_tuple.partition & last_index_q;
      in_1_q.tuple     <= hash_part_tuple.tuple;
    end
    if (in_valid_1_q) begin
      in_2_q <= in_1_q;
    end
    if (in_valid_2_q) begin
      placed_3_q <= placed_2;
    end
    if (placed_valid_3_q) begin
      placed_next_4_q <= placed_3_q.next;
    end
  end

  // Forward selects. The pipeline never stalls, so the partitions that will
  // sit in stages 3 and 4 behind a tuple are known while it is in stage 1.
  // The compares are made there and registered, which keeps them out of the
  // pointer loop of stage 2.
  always_ff @(posedge clk) begin
    if (in_valid_1_q) begin
      forward_stage3_2_q <= in_valid_2_q && (in_2_q.partition == in_1_q.partition);
      forward_stage4_2_q <= placed_valid_3_q && (placed_3_q.partition == in_1_q.partition);
    end
  end

  // Count and pointer file. The two writes that a read issued one stage ahead
  // cannot see are forwarded, the younger one first.
  always_comb begin
    if (forward_stage3_2_q) begin
      value_2 = placed_3_q.next;
    end else if (forward_stage4_2_q) begin
      value_2 = placed_next_4_q;
    end else begin
      value_2 = counter_rdata;
    end
  end

  assign value_plus_2 = value_2 + 1'b1;
  assign stop_minus_2 = bounds_rdata.stop - 1'b1;

  // Position, drop and line fields
  always_comb begin
    placed_2.partition = in_2_q.partition;
    placed_2.tuple     = in_2_q.tuple;
    placed_2.position  = value_2;
    placed_2.drop      = placing && (value_2 == bounds_rdata.stop);
    placed_2.last      = placing && (value_2 == stop_minus_2);
    placed_2.next      = placed_2.drop ? value_2 : value_plus_2;
    if (value_2[HjCountWidth-1:2] == bounds_rdata.start[HjCountWidth-1:2]) begin
      placed_2.first = bounds_rdata.start[1:0];
    end else begin
      placed_2.first = 2'd0;
    end
  end

  // File ports
  assign sum_closes_line = (index_q[SlotWidth-1:0] == '1) || (index_q == last_index_q);
  assign sum_issue = (state_q == PartSum) && !fe_unit_abort && (!sum_closes_line || (credits_q != '0));

  always_comb begin
    counter_read  = in_valid_1_q || sum_issue;
    counter_raddr = sum_issue ? index_q : in_1_q.partition;

    counter_write = 1'b0;
    counter_waddr = placed_3_q.partition;
    counter_wdata = placed_3_q.next;
    if (state_q == PartClear) begin
      counter_write = 1'b1;
      counter_waddr = index_q;
      counter_wdata = '0;
    end else if (sum_valid_4_q) begin
      counter_write = 1'b1;
      counter_waddr = sum_index_4_q;
      counter_wdata = sum_start_4;
    end else if (placed_valid_3_q) begin
      counter_write = 1'b1;
    end
  end

  fx_ram_1r1w #(
      .Depth(HjPartitions),
      .Width(HjCountWidth)
  ) u_counters (
      .clk  (clk),
      .re   (counter_read),
      .raddr(counter_raddr),
      .rdata(counter_rdata),
      .we   (counter_write),
      .waddr(counter_waddr),
      .wdata(counter_wdata)
  );

  fx_ram_1r1w #(
      .Depth(HjPartitions),
      .Width(EntryBits)
  ) u_bounds (
      .clk  (clk),
      .re   (in_valid_1_q && placing),
      .raddr(in_1_q.partition),
      .rdata(bounds_rdata),
      .we   (sum_valid_4_q),
      .waddr(sum_index_4_q),
      .wdata(bounds_wdata)
  );

  // Prefix sum. The count read is registered first, and the running total is
  // added in two 16-bit halves a stage apart with the carry registered between
  // them. A 32-bit add in one stage left the loop without margin at the slow
  // corner.
  assign sum_low_3 = {1'b0, total_low_q} + {1'b0, sum_count_3_q[HalfWidth-1:0]};
  assign sum_high_4 = total_high_q + sum_count_4_q[HjCountWidth-1:HalfWidth] +
      HalfWidth'(sum_carry_4_q);
  assign sum_start_4 = {total_high_q, sum_start_low_4_q};
  assign sum_stop_4 = {sum_high_4, sum_stop_low_4_q};
  assign sum_slot_4 = sum_index_4_q[SlotWidth-1:0];
  assign bounds_wdata.start = sum_start_4;
  assign bounds_wdata.stop = sum_stop_4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_2_q  <= 1'b0;
      sum_valid_3_q  <= 1'b0;
      sum_valid_4_q  <= 1'b0;
      table_push_5_q <= 1'b0;
    end else if (fe_unit_abort || fe_unit_job_start) begin
      sum_valid_2_q  <= 1'b0;
      sum_valid_3_q  <= 1'b0;
      sum_valid_4_q  <= 1'b0;
      table_push_5_q <= 1'b0;
    end else begin
      sum_valid_2_q  <= sum_issue;
      sum_valid_3_q  <= sum_valid_2_q;
      sum_valid_4_q  <= sum_valid_3_q;
      table_push_5_q <= sum_valid_4_q && sum_closes_4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_issue) begin
      sum_index_2_q  <= index_q;
      sum_closes_2_q <= sum_closes_line;
    end
    if (sum_valid_2_q) begin
      sum_index_3_q  <= sum_index_2_q;
      sum_closes_3_q <= sum_closes_2_q;
      sum_count_3_q  <= counter_rdata;
    end
    if (sum_valid_3_q) begin
      sum_index_4_q     <= sum_index_3_q;
      sum_closes_4_q    <= sum_closes_3_q;
      sum_count_4_q     <= sum_count_3_q;
      sum_start_low_4_q <= total_low_q;
      sum_stop_low_4_q  <= sum_low_3[HalfWidth-1:0];
      sum_carry_4_q     <= sum_low_3[HalfWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_low_q  <= '0;
      total_high_q <= '0;
    end else if (start_partition) begin
      total_low_q  <= '0;
      total_high_q <= '0;
    end else begin
      if (sum_valid_3_q) begin
        total_low_q <= sum_low_3[HalfWidth-1:0];
      end
      if (sum_valid_4_q) begin
        total_high_q <= sum_high_4;
      end
    end
  end

  // Partition table lines. Entry slot 0 clears the rest of the line, so a
  // short table sends zeros past its last entry.
  always_ff @(posedge clk) begin
    if (sum_valid_4_q) begin
      if (sum_slot_4 == '0) begin
        table_data_5_q <= '0;
      end
      table_data_5_q[sum_slot_4*EntryBits+:EntryBits] <= {sum_count_4_q, sum_start_4};
      if (sum_closes_4_q) begin
        table_addr_5_q <= fe_unit_job.table_base +
            HjAddrWidth'({sum_index_4_q[IndexWidth-1:SlotWidth], {LineShift{1'b0}}});
        for (int unsigned slot = 0; slot < EntriesPerLine; slot++) begin
          table_strobe_5_q[slot*8+:8] <= {8{SlotWidth'(slot) <= sum_slot_4}};
        end
      end
    end
  end

  // Second pass results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q   <= '0;
      mismatch_q <= 1'b0;
    end else if (start_partition) begin
      placed_q   <= '0;
      mismatch_q <= 1'b0;
    end else if (placing && placed_valid_3_q) begin
      if (placed_3_q.drop) begin
        mismatch_q <= 1'b1;
      end else begin
        placed_q <= placed_q + 1'b1;
      end
    end
  end

  assign part_fe_pass_done = pass_done_q;
  assign part_fe_result.tuples = placed_q;
  assign part_fe_result.mismatch = mismatch_q;

  // Write-combining lines
  fx_hj_partition_lines u_lines (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (fe_unit_abort || fe_unit_job_start),
      .output_base    (fe_unit_job.output_base),
      .place_valid    (placing && placed_valid_3_q && !placed_3_q.drop),
      .place_partition(placed_3_q.partition),
      .place_tuple    (placed_3_q.tuple),
      .place_position (placed_3_q.position),
      .place_first    (placed_3_q.first),
      .place_last     (placed_3_q.last),
      .line_valid     (lines_valid),
      .line           (lines_line)
  );

  // Line FIFO and its credits. A credit is taken for every second-pass tuple
  // and every table line at issue, and a tuple that sends no line returns its
  // credit at the pointer stage.
  assign release_3 = placing && placed_valid_3_q &&
      (placed_3_q.drop || (!placed_3_q.last && (placed_3_q.position[1:0] != 2'd3)));
  assign fifo_push = (lines_valid || table_push_5_q) && !fe_unit_abort;

  always_comb begin
    fifo_line = lines_line;
    if (table_push_5_q) begin
      fifo_line.addr   = table_addr_5_q;
      fifo_line.data   = table_data_5_q;
      fifo_line.strobe = table_strobe_5_q;
    end
  end

  fx_hj_partition_fifo #(
      .Depth(LineFifoDepth)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fe_unit_abort || fe_unit_job_start),
      .push_valid(fifo_push),
      .push_line (fifo_line),
      .head_valid(fifo_head_valid),
      .head_line (part_out_line),
      .head_ready(out_part_line_ready),
      .occupancy (fifo_occupancy)
  );

  // An abort withdraws the line at once, because the output unit takes no
  // further line of an ended job.
  assign part_out_line_valid = fifo_head_valid && !fe_unit_abort;
  assign fifo_pop = part_out_line_valid && out_part_line_ready;
  assign credit_take = (accept && placing) || (sum_issue && sum_closes_line);
  assign credit_give = 2'(fifo_pop) + 2'(release_3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CreditWidth'(LineFifoDepth);
    end else if (fe_unit_abort || fe_unit_job_start) begin
      credits_q <= CreditWidth'(LineFifoDepth);
    end else begin
      credits_q <= credits_q + CreditWidth'(credit_give) - CreditWidth'(credit_take);
    end
  end

  assign part_fe_idle = !pipe_busy && !sum_valid_2_q && !sum_valid_3_q && !sum_valid_4_q &&
      !table_push_5_q &&
      (fifo_occupancy == '0) && (state_q != PartClear) && (state_q != PartSum) &&
      (state_q != PartTable);

endmodule

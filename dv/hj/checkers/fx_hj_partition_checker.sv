// Protocol and invariant checks of the partition unit
module fx_hj_partition_checker
  import fx_hj_pkg::*;
#(
    parameter int unsigned LineFifoDepth = 6
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input hj_job_t                                fe_unit_job,
    input logic                                   fe_unit_job_start,
    input logic                                   fe_unit_abort,
    input logic                                   hash_part_valid,
    input logic                                   part_hash_ready,
    input logic                                   part_out_line_valid,
    input hj_line_t                               part_out_line,
    input logic                                   out_part_line_ready,
    input logic                                   part_fe_pass_done,
    input hj_part_result_t                        part_fe_result,
    input logic                                   part_fe_idle,
    input logic            [                 2:0] state,
    input logic                                   pipe_busy,
    input logic            [                 3:0] credits,
    input logic            [                 3:0] fifo_occupancy,
    input logic                                   fifo_push,
    input logic                                   fifo_pop,
    input logic                                   place_valid,
    input logic                                   place_closes,
    input logic            [                 3:0] bank_enable,
    input logic            [                 3:0] bank_write,
    input logic                                   counter_write,
    input logic                                   sum_issue,
    input logic            [    HjCountWidth-1:0] placed_position,
    input logic            [    HjCountWidth-1:0] placed_next,
    input logic                                   placed_drop,
    input logic                                   placed_valid,
    input logic            [HjPartitionWidth-1:0] placed_partition,
    input logic                                   placed_valid_4,
    input logic                                   in_valid_2,
    input logic            [HjPartitionWidth-1:0] in_partition_2,
    input logic                                   forward_stage3,
    input logic                                   forward_stage4
);

  // Phase codes of the unit
  localparam logic [2:0] PartIdle = 3'd0;
  localparam logic [2:0] PartClear = 3'd1;
  localparam logic [2:0] PartCount = 3'd2;
  localparam logic [2:0] PartSum = 3'd3;
  localparam logic [2:0] PartTable = 3'd4;
  localparam logic [2:0] PartPlace = 3'd5;

  logic                        accept;
  logic                        line_fire;
  logic                        table_line;
  logic                        output_line;
  int unsigned                 low_byte;
  int unsigned                 high_byte;
  logic        [HjAddrWidth:0] table_end;
  logic        [HjAddrWidth:0] output_end;
  logic        [HjAddrWidth:0] line_low;
  logic        [HjAddrWidth:0] line_high;

  // Failures are counted for the testbench's verdict as well as reported
  int unsigned                 failures = 0;

  function automatic void failed(string name);
    failures++;
    $error("partition checker: %s failed", name);
  endfunction

  assign accept = hash_part_valid && part_hash_ready && !fe_unit_abort;
  assign line_fire = part_out_line_valid && out_part_line_ready;

  // Strobed span of the line on offer
  always_comb begin
    low_byte  = HjLineBytes;
    high_byte = 0;
    for (int unsigned b = 0; b < HjLineBytes; b++) begin
      if (part_out_line.strobe[HjLineBytes-1-b]) low_byte = HjLineBytes - 1 - b;
      if (part_out_line.strobe[b]) high_byte = b;
    end
  end

  assign table_end = (HjAddrWidth + 1)'(fe_unit_job.table_base) +
      (HjAddrWidth + 1)'((32'd8 << fe_unit_job.bits));
  assign output_end = (HjAddrWidth + 1)'(fe_unit_job.output_base) +
      (HjAddrWidth + 1)'({fe_unit_job.count, 4'h0});
  assign line_low = (HjAddrWidth + 1)'(part_out_line.addr) + (HjAddrWidth + 1)'(low_byte);
  assign line_high = (HjAddrWidth + 1)'(part_out_line.addr) + (HjAddrWidth + 1)'(high_byte);
  assign table_line = (line_low >= (HjAddrWidth + 1)'(fe_unit_job.table_base)) &&
      (line_high < table_end);
  assign output_line = (line_low >= (HjAddrWidth + 1)'(fe_unit_job.output_base)) &&
      (line_high < output_end);

  // Line handshake: a line holds until taken, unless an abort or a start ends the job
  line_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_out_line_valid && !out_part_line_ready |=>
      fe_unit_abort || fe_unit_job_start || $past(
      fe_unit_job_start
  ) || (part_out_line_valid && $stable(
      part_out_line
  )))
  else failed("line_hold");

  // Lines are aligned, carry strobes, and write nothing outside the table or the output array
  line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_out_line_valid |-> (part_out_line.addr[5:0] == '0) && (part_out_line.strobe != '0))
  else failed("line_aligned");
  line_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_out_line_valid |-> table_line || output_line)
  else failed("line_inside");

  // Table lines come before the second pass, and output lines hold whole tuples in one run
  table_before_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_out_line_valid && (state != PartPlace) |-> table_line)
  else failed("table_before_place");
  output_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_out_line_valid && (state == PartPlace) |->
      (low_byte % HjTupleBytes == 0) && (high_byte % HjTupleBytes == HjTupleBytes - 1) &&
      ($countones(
      part_out_line.strobe
  ) == high_byte - low_byte + 1))
  else failed("output_run");

  // No line is offered during an abort or while the unit reports idle
  abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) fe_unit_abort |-> !part_out_line_valid)
  else failed("abort_quiet");
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) part_fe_idle |-> !part_out_line_valid)
  else failed("idle_quiet");

  // Tuples are taken only in a pass, and every tuple is taken during an abort
  accept_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (state == PartCount) || (state == PartPlace))
  else failed("accept_in_pass");
  abort_takes :
  assert property (@(posedge clk) disable iff (!rst_n) fe_unit_abort |-> part_hash_ready)
  else failed("abort_takes");

  // Credits: every reserved or filled entry is counted once, so the FIFO never overflows
  credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credits) + 32'(fifo_occupancy) <= LineFifoDepth)
  else failed("credits_bound");
  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !fifo_pop |-> fifo_occupancy < 4'(LineFifoDepth))
  else failed("fifo_no_overflow");
  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_occupancy != '0)
  else failed("fifo_no_underflow");
  credits_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == PartIdle) && !pipe_busy && (fifo_occupancy == '0) |->
      credits == 4'(LineFifoDepth))
  else failed("credits_returned");

  // The counter file has one write port: clear, prefix sum and tuples never meet
  clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == PartClear) |-> !pipe_busy && !sum_issue)
  else failed("clear_alone");
  sum_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_issue |-> !pipe_busy && (state == PartSum))
  else failed("sum_alone");

  // Line banks: one write at most, and a tuple that closes its line writes no bank
  bank_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_enable & bank_write))
  else failed("bank_one_write");
  closing_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_valid && place_closes |-> (bank_enable & bank_write) == '0)
  else failed("closing_no_write");
  open_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) place_valid && !place_closes |-> $onehot(
      bank_enable & bank_write
  ))
  else failed("open_one_write");

  // A pointer advances by one per placed tuple and never past a dropped one
  pointer_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed_valid && (state == PartPlace) |->
      (placed_drop ? placed_next == placed_position : placed_next == placed_position + 1'b1))
  else failed("pointer_step");
  pointer_written :
  assert property (@(posedge clk) disable iff (!rst_n) placed_valid |-> counter_write)
  else failed("pointer_written");

  // The forward selects registered in stage 1 match the stages they name
  logic [HjPartitionWidth-1:0] placed_partition_4_q;

  always_ff @(posedge clk) begin
    placed_partition_4_q <= placed_partition;
  end

  forward_stage3_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_2 |-> forward_stage3 == (placed_valid && (placed_partition == in_partition_2)))
  else failed("forward_stage3_match");
  forward_stage4_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_2 |->
      forward_stage4 == (placed_valid_4 && (placed_partition_4_q == in_partition_2)))
  else failed("forward_stage4_match");

  // Pass done is a pulse, with nothing left in the pipeline or the FIFO
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) part_fe_pass_done |=> !part_fe_pass_done)
  else failed("done_pulse");
  done_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_fe_pass_done |-> !pipe_busy && (fifo_occupancy == '0))
  else failed("done_empty");
  done_tuples :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_fe_pass_done && (state == PartIdle) |-> part_fe_result.tuples <= fe_unit_job.count)
  else failed("done_tuples");

endmodule

bind fx_hj_partition fx_hj_partition_checker #(
    .LineFifoDepth(LineFifoDepth)
) u_partition_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .fe_unit_job        (fe_unit_job),
    .fe_unit_job_start  (fe_unit_job_start),
    .fe_unit_abort      (fe_unit_abort),
    .hash_part_valid    (hash_part_valid),
    .part_hash_ready    (part_hash_ready),
    .part_out_line_valid(part_out_line_valid),
    .part_out_line      (part_out_line),
    .out_part_line_ready(out_part_line_ready),
    .part_fe_pass_done  (part_fe_pass_done),
    .part_fe_result     (part_fe_result),
    .part_fe_idle       (part_fe_idle),
    .state              (state_q),
    .pipe_busy          (pipe_busy),
    .credits            (credits_q),
    .fifo_occupancy     (fifo_occupancy),
    .fifo_push          (fifo_push),
    .fifo_pop           (fifo_pop),
    .place_valid        (u_lines.place_valid),
    .place_closes       (u_lines.place_closes),
    .bank_enable        (u_lines.bank_enable),
    .bank_write         (u_lines.bank_write),
    .counter_write      (counter_write),
    .sum_issue          (sum_issue),
    .placed_position    (placed_3_q.position),
    .placed_next        (placed_3_q.next),
    .placed_drop        (placed_3_q.drop),
    .placed_valid       (placed_valid_3_q),
    .placed_partition   (placed_3_q.partition),
    .placed_valid_4     (placed_valid_4_q),
    .in_valid_2         (in_valid_2_q),
    .in_partition_2     (in_2_q.partition),
    .forward_stage3     (forward_stage3_2_q),
    .forward_stage4     (forward_stage4_2_q)
);

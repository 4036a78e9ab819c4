// Protocol and invariant checks of the output unit
module fx_hj_output_checker
  import fx_hj_pkg::*;
#(
    parameter int unsigned FifoDepth = 64,
    parameter int unsigned LevelWidth = 7,
    parameter int unsigned BurstQueueDepth = 8,
    parameter int unsigned QueueCountWidth = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input hj_job_t                              fe_unit_job,
    input logic                                 fe_unit_job_start,
    input logic                                 fe_unit_abort,
    input logic                                 part_out_line_valid,
    input hj_line_t                             part_out_line,
    input logic                                 out_part_line_ready,
    input logic                                 table_out_record_valid,
    input hj_record_t                           table_out_record,
    input logic                                 out_table_record_ready,
    input logic                                 out_table_full,
    input logic                                 out_mem_aw_valid,
    input hj_write_addr_t                       out_mem_aw,
    input logic                                 mem_out_aw_ready,
    input logic                                 out_mem_w_valid,
    input hj_write_beat_t                       out_mem_w,
    input logic                                 mem_out_w_ready,
    input logic                                 mem_out_b_valid,
    input logic                                 out_fe_idle,
    input logic           [   HjCountWidth-1:0] out_fe_bytes,
    input logic           [     LevelWidth-1:0] level_q,
    input logic           [QueueCountWidth-1:0] queue_used,
    input logic           [                7:0] responses_q
);

  localparam int unsigned PageBeats = 128;
  localparam int unsigned LenQueueDepth = 64;

  logic aw_take;
  logic w_take;
  logic [HjLenWidth-1:0] len_queue_q[LenQueueDepth];
  int unsigned len_write_q;
  int unsigned len_read_q;
  int unsigned w_beat_q;

  assign aw_take = out_mem_aw_valid && mem_out_aw_ready;
  assign w_take  = out_mem_w_valid && mem_out_w_ready;

  // Channel stability
  assert_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mem_aw_valid && !mem_out_aw_ready |=> out_mem_aw_valid && $stable(
      out_mem_aw
  ));
  assert_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mem_w_valid && !mem_out_w_ready |=> out_mem_w_valid && $stable(
      out_mem_w
  ));

  // Burst shape: beat aligned, at most 16 beats, inside one 4 KiB page
  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mem_aw_valid |-> (out_mem_aw.addr[4:0] == '0) &&
      (out_mem_aw.len < HjLenWidth'(HjBurstBeats)) &&
      (int'(out_mem_aw.addr[11:5]) + int'(out_mem_aw.len) < PageBeats));

  // Every W beat belongs to a burst whose AW has gone, and the last beat
  // of each burst carries last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_write_q <= 0;
      len_read_q <= 0;
      w_beat_q <= 0;
    end else begin
      if (aw_take) begin
        len_queue_q[len_write_q%LenQueueDepth] <= out_mem_aw.len;
        len_write_q <= len_write_q + 1;
      end
      if (w_take) begin
        if (out_mem_w.last) begin
          len_read_q <= len_read_q + 1;
          w_beat_q   <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mem_w_valid |-> len_read_q < len_write_q);
  assert_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mem_w_valid && (len_read_q < len_write_q) |->
      out_mem_w.last == (w_beat_q == int'(len_queue_q[len_read_q%LenQueueDepth])));
  assert_w_strobe_partial_only_at_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mem_w_valid && (fe_unit_job.opcode == HJ_OP_PROBE) && (w_beat_q != 0) &&
      !out_mem_w.last |-> out_mem_w.strobe == '1);

  // Records written once. In a PROBE every strobed byte lies above every
  // byte the job wrote before it and below the bytes of the records taken,
  // and whenever the unit is idle the bytes written equal the bytes taken.
  logic [HjAddrWidth-1:0] addr_queue_q[LenQueueDepth];
  logic probe_q;
  logic [HjAddrWidth-1:0] written_end_q;
  logic [HjCountWidth-1:0] written_bytes_q;
  logic [HjCountWidth-1:0] taken_bytes_q;
  logic [HjAddrWidth-1:0] beat_addr;
  logic [HjAddrWidth-1:0] strobe_low;
  logic [HjAddrWidth-1:0] strobe_high;
  logic [HjCountWidth-1:0] strobe_count;

  assign beat_addr = addr_queue_q[len_read_q%LenQueueDepth] + HjAddrWidth'(w_beat_q * 32);

  always_comb begin
    strobe_low   = '0;
    strobe_high  = '0;
    strobe_count = '0;
    for (int b = HjStrbWidth - 1; b >= 0; b--) begin
      if (out_mem_w.strobe[b]) strobe_low = beat_addr + HjAddrWidth'(b);
    end
    for (int b = 0; b < HjStrbWidth; b++) begin
      if (out_mem_w.strobe[b]) begin
        strobe_high  = beat_addr + HjAddrWidth'(b);
        strobe_count = strobe_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_q <= 1'b0;
      written_end_q <= '0;
      written_bytes_q <= '0;
      taken_bytes_q <= '0;
    end else if (fe_unit_job_start) begin
      probe_q <= (fe_unit_job.opcode == HJ_OP_PROBE);
      written_end_q <= fe_unit_job.output_base;
      written_bytes_q <= '0;
      taken_bytes_q <= '0;
    end else begin
      if (aw_take) begin
        addr_queue_q[len_write_q%LenQueueDepth] <= out_mem_aw.addr;
      end
      if (table_out_record_valid && out_table_record_ready) begin
        taken_bytes_q <= taken_bytes_q + (table_out_record.inner ? 32'd32 : 32'd16);
      end
      if (w_take && (out_mem_w.strobe != '0)) begin
        written_end_q   <= strobe_high + 1'b1;
        written_bytes_q <= written_bytes_q + strobe_count;
      end
    end
  end

  assert_record_bytes_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_take && probe_q && !fe_unit_job_start && (out_mem_w.strobe != '0) |->
      (strobe_low >= written_end_q) &&
      (strobe_high < fe_unit_job.output_base + HjAddrWidth'(taken_bytes_q)));
  assert_full_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_q && !fe_unit_job_start |->
      out_table_full == (fe_unit_job.capacity - taken_bytes_q <
      ((fe_unit_job.join_kind == HJ_JOIN_INNER) ? 32'd32 : 32'd16)));
  assert_record_bytes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_q && out_fe_idle && !fe_unit_job_start |-> written_bytes_q == taken_bytes_q);

  // Records and capacity. The table may withdraw a record when the buffer
  // is full or the job is aborted.
  assert_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fe_unit_abort)
      table_out_record_valid && !out_table_record_ready && !out_table_full |=> fe_unit_abort ||
      table_out_record_valid && $stable(
      table_out_record
  ));
  assert_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_table_full |-> !out_table_record_ready);
  assert_bytes_in_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fe_unit_job_start && (fe_unit_job.opcode == HJ_OP_PROBE) |->
      out_fe_bytes <= fe_unit_job.capacity);
  assert_record_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_out_record_valid && out_table_record_ready |->
      table_out_record.inner == (fe_unit_job.join_kind == HJ_JOIN_INNER));
  assert_line_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fe_unit_abort)
      part_out_line_valid && !out_part_line_ready |=> fe_unit_abort ||
      (part_out_line_valid && $stable(
      part_out_line
  )));
  assert_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_out_line_valid |-> part_out_line.addr[5:0] == '0);

  // Staging and response bookkeeping
  assert_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level_q) <= FifoDepth);
  assert_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_used) <= BurstQueueDepth);
  assert_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mem_out_b_valid |-> responses_q != '0);
  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fe_idle |-> !out_mem_aw_valid && !out_mem_w_valid && (responses_q == '0));

endmodule

bind fx_hj_output fx_hj_output_checker #(
    .FifoDepth      (FifoDepth),
    .LevelWidth     (LevelWidth),
    .BurstQueueDepth(BurstQueueDepth),
    .QueueCountWidth(QueueCountWidth)
) u_checker (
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
    .out_fe_idle           (out_fe_idle),
    .out_fe_bytes          (out_fe_bytes),
    .level_q               (level_q),
    .queue_used            (queue_used),
    .responses_q           (responses_q)
);

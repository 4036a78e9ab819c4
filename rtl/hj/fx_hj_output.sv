// Output unit. Records are packed into 32-byte beats at the job's next
// output address and staged in a FIFO, and partition lines take the same
// path as two-beat bursts. A burst closes at 16 beats, at the last beat of a
// 4 KiB page, or when the record stream pauses, and only then is its AW
// queued. While records arrive every cycle, a burst's first beat leaves the
// FIFO only once the FIFO holds a whole burst and a flush delay of beats,
// so W beats run back to back whatever the buffer's alignment.
module fx_hj_output
  import fx_hj_pkg::*;
#(
    parameter int unsigned FifoDepth = 64,
    parameter int unsigned BurstQueueDepth = 8,
    parameter int unsigned PauseCycles = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  hj_job_t                           fe_unit_job,
    input  logic                              fe_unit_job_start,
    input  logic                              fe_unit_abort,
    input  logic                              part_out_line_valid,
    input  hj_line_t                          part_out_line,
    output logic                              out_part_line_ready,
    input  logic                              table_out_record_valid,
    input  hj_record_t                        table_out_record,
    output logic                              out_table_record_ready,
    output logic                              out_table_full,
    output logic                              out_mem_aw_valid,
    output hj_write_addr_t                    out_mem_aw,
    input  logic                              mem_out_aw_ready,
    output logic                              out_mem_w_valid,
    output hj_write_beat_t                    out_mem_w,
    input  logic                              mem_out_w_ready,
    input  logic                              mem_out_b_valid,
    input  logic                              mem_out_b_error,
    output logic                              out_fe_idle,
    output logic                              out_fe_error,
    output logic           [HjCountWidth-1:0] out_fe_bytes
);

  localparam int unsigned BeatBytes = HjDataWidth / 8;
  localparam int unsigned BeatLsb = $clog2(BeatBytes);
  localparam int unsigned HalfBits = HjDataWidth / 2;
  localparam int unsigned HalfBytes = HjStrbWidth / 2;
  localparam int unsigned PageLsb = 12;
  localparam int unsigned BeatCountWidth = $clog2(HjBurstBeats) + 1;
  localparam int unsigned BurstLenWidth = $clog2(HjBurstBeats);
  localparam int unsigned PtrWidth = $clog2(FifoDepth);
  localparam int unsigned LevelWidth = PtrWidth + 1;
  localparam int unsigned QueuePtrWidth = $clog2(BurstQueueDepth);
  localparam int unsigned QueueCountWidth = QueuePtrWidth + 1;
  localparam int unsigned PauseWidth = $clog2(PauseCycles + 1);
  localparam int unsigned ResponseWidth = 8;
  localparam int unsigned LineBeats = HjLineBits / HjDataWidth;
  localparam logic [LevelWidth-1:0] RecordLevelLimit = LevelWidth'(FifoDepth);
  localparam logic [LevelWidth-1:0] LineLevelLimit = LevelWidth'(FifoDepth - LineBeats);
  localparam logic [PauseWidth-1:0] PauseLimit = PauseWidth'(PauseCycles);
  localparam int unsigned LeadWanted = HjBurstBeats + PauseCycles;
  localparam int unsigned LeadBeats = (LeadWanted < FifoDepth) ? LeadWanted : FifoDepth;
  localparam logic [LevelWidth-1:0] LeadLevel = LevelWidth'(LeadBeats);
  localparam logic [ResponseWidth-1:0] ResponseMax = '1;

  typedef struct packed {
    logic [HjDataWidth-1:0] data;
    logic [HjStrbWidth-1:0] strobe;
  } staged_beat_t;

  // Job state
  logic [HjAddrWidth-1:0] record_addr_q;
  logic [HjCountWidth-1:0] room_q;
  logic [HjCountWidth-1:0] bytes_q;
  logic inner_q;
  logic error_q;
  logic [HjCountWidth-1:0] record_bytes;
  logic line_job;

  // Record packing
  logic record_take;
  logic half_high;
  logic asm_valid_q;
  logic [HalfBits-1:0] asm_data_q;
  logic asm_en;
  logic record_emit;
  staged_beat_t record_beat;
  logic [PauseWidth-1:0] pause_q;
  logic pause_en;
  logic staged_open;
  logic flush;
  logic [LevelWidth-1:0] record_level;
  logic record_room;

  // Bursts
  logic burst_open_q;
  logic [HjAddrWidth-1:0] burst_addr_q;
  logic [BeatCountWidth-1:0] burst_beats_q;
  logic emit;
  logic [HjAddrWidth-1:0] emit_addr;
  logic [BeatCountWidth-1:0] emit_beats;
  logic emit_close;
  logic close;
  logic burst_en;

  // Partition lines
  logic line_take;
  logic line_high_q;
  logic [HjAddrWidth-1:0] line_addr_q;
  staged_beat_t line_high_beat_q;

  // Staging FIFO
  logic fifo_write;
  staged_beat_t fifo_wdata;
  staged_beat_t fifo_rdata;
  logic fifo_read;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [LevelWidth-1:0] level_q;
  logic level_en;

  // Burst queue, shared by the AW issue and the W sender
  hj_write_addr_t burst_queue_q[BurstQueueDepth];
  logic [QueueCountWidth-1:0] queue_write_q;
  logic [QueueCountWidth-1:0] queue_issue_q;
  logic [QueueCountWidth-1:0] queue_done_q;
  logic queue_push;
  hj_write_addr_t queue_entry;
  logic [QueueCountWidth-1:0] queue_used;
  logic queue_room;
  logic aw_take;

  // W sender
  logic head_valid_q;
  logic [BurstLenWidth-1:0] w_beat_q;
  logic w_permit;
  logic [HjLenWidth-1:0] w_len;
  logic w_take;
  logic w_last;
  logic burst_first;
  logic lead_ready;
  logic head_en;
  logic w_beat_en;
  logic [ResponseWidth-1:0] responses_q;
  logic responses_en;

  // Job state
  assign line_job = (fe_unit_job.opcode == HJ_OP_PARTITION);
  assign record_bytes = inner_q ? HjCountWidth'(HjInnerRecordBytes) :
      HjCountWidth'(HjHalfRecordBytes);
  assign out_table_full = inner_q ? (room_q[HjCountWidth-1:5] == '0) :
      (room_q[HjCountWidth-1:4] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_addr_q <= '0;
      room_q <= '0;
      bytes_q <= '0;
      inner_q <= 1'b0;
    end else if (fe_unit_job_start) begin
      record_addr_q <= fe_unit_job.output_base;
      room_q <= fe_unit_job.capacity;
      bytes_q <= '0;
      inner_q <= (fe_unit_job.join_kind == HJ_JOIN_INNER);
    end else if (record_take) begin
      record_addr_q <= record_addr_q + HjAddrWidth'(record_bytes);
      room_q <= room_q - record_bytes;
      bytes_q <= bytes_q + record_bytes;
    end
  end

  assign out_fe_bytes = bytes_q;

  // Record admission. Every record holds one staging slot from its handshake
  // on, and a low half waiting for its high half holds it in asm_valid_q.
  assign record_level = level_q + LevelWidth'(asm_valid_q);
  assign record_room = (record_level < RecordLevelLimit);
  assign out_table_record_ready = !line_job && !out_table_full && record_room && queue_room &&
      !flush;
  assign record_take = table_out_record_valid && out_table_record_ready;

  // Packing. A half record at an odd 16-byte place completes the beat,
  // whose low half is still waiting unless a flush already wrote it. A
  // flush writes a waiting low half on its own.
  assign half_high = record_addr_q[BeatLsb-1];
  assign record_emit = record_take && (table_out_record.inner || half_high);

  always_comb begin
    if (!record_take) begin
      record_beat.data   = {{HalfBits{1'b0}}, asm_data_q};
      record_beat.strobe = {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}};
    end else if (table_out_record.inner) begin
      record_beat.data   = table_out_record.data;
      record_beat.strobe = '1;
    end else begin
      record_beat.data   = {table_out_record.data[HalfBits-1:0], asm_data_q};
      record_beat.strobe = {{HalfBytes{1'b1}}, {HalfBytes{asm_valid_q}}};
    end
  end

  assign asm_en = (record_take && !table_out_record.inner) || flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_valid_q <= 1'b0;
    end else if (asm_en) begin
      asm_valid_q <= record_take && !half_high;
    end
  end

  always_ff @(posedge clk) begin
    if (record_take && !table_out_record.inner && !half_high) begin
      asm_data_q <= table_out_record.data[HalfBits-1:0];
    end
  end

  // Pause flush. Staged data is written after PauseCycles cycles without a
  // record, and at once when the buffer is full or the job is aborted,
  // because no record follows then.
  assign staged_open = asm_valid_q || burst_open_q;
  assign pause_en = record_take || (pause_q != PauseLimit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else if (pause_en) begin
      pause_q <= record_take ? '0 : pause_q + 1'b1;
    end
  end

  assign flush = staged_open && queue_room &&
      ((pause_q == PauseLimit) || out_table_full || fe_unit_abort);

  // Burst forming. A beat closes its burst at 16 beats or at the end of
  // its page, and a flush closes the open burst after its waiting half.
  assign emit = record_emit || (flush && asm_valid_q);
  assign emit_addr = {record_addr_q[HjAddrWidth-1:BeatLsb], BeatLsb'(0)};
  assign emit_beats = burst_open_q ? burst_beats_q + 1'b1 : BeatCountWidth'(1);
  assign emit_close = (emit_beats == BeatCountWidth'(HjBurstBeats)) ||
      (emit_addr[PageLsb-1:BeatLsb] == '1);
  assign close = (emit && emit_close) || flush;
  assign burst_en = emit || flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
    end else if (burst_en) begin
      burst_open_q <= !close;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      burst_beats_q <= emit_beats;
      if (!burst_open_q) begin
        burst_addr_q <= emit_addr;
      end
    end
  end

  // Partition lines, low beat in the cycle of the handshake, high beat next
  assign out_part_line_ready = line_job && !line_high_q && !staged_open &&
      (level_q <= LineLevelLimit) && queue_room;
  assign line_take = part_out_line_valid && out_part_line_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_high_q <= 1'b0;
    end else if (line_take || line_high_q) begin
      line_high_q <= line_take;
    end
  end

  always_ff @(posedge clk) begin
    if (line_take) begin
      line_addr_q <= part_out_line.addr;
      line_high_beat_q.data <= part_out_line.data[HjLineBits-1:HjDataWidth];
      line_high_beat_q.strobe <= part_out_line.strobe[HjLineBytes-1:HjStrbWidth];
    end
  end

  // Staging FIFO
  assign fifo_write = emit || line_take || line_high_q;

  always_comb begin
    if (line_high_q) begin
      fifo_wdata = line_high_beat_q;
    end else if (line_take) begin
      fifo_wdata.data   = part_out_line.data[HjDataWidth-1:0];
      fifo_wdata.strobe = part_out_line.strobe[HjStrbWidth-1:0];
    end else begin
      fifo_wdata = record_beat;
    end
  end

  fx_ram_1r1w #(
      .Depth(FifoDepth),
      .Width($bits(staged_beat_t))
  ) u_staging_ram (
      .clk  (clk),
      .re   (fifo_read),
      .raddr(read_ptr_q),
      .rdata(fifo_rdata),
      .we   (fifo_write),
      .waddr(write_ptr_q),
      .wdata(fifo_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (fifo_write) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (fifo_read) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  assign level_en = fifo_write || fifo_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (level_en) begin
      level_q <= level_q + LevelWidth'(fifo_write) - LevelWidth'(fifo_read);
    end
  end

  // Burst queue
  assign queue_push = close || line_high_q;
  assign queue_used = queue_write_q - queue_done_q;
  assign queue_room = (queue_used < QueueCountWidth'(BurstQueueDepth));

  always_comb begin
    if (line_high_q) begin
      queue_entry.addr = line_addr_q;
      queue_entry.len  = HjLenWidth'(LineBeats - 1);
    end else begin
      queue_entry.addr = (emit && !burst_open_q) ? emit_addr : burst_addr_q;
      queue_entry.len  = HjLenWidth'(emit ? emit_beats : burst_beats_q) - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      burst_queue_q[queue_write_q[QueuePtrWidth-1:0]] <= queue_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
    end else if (queue_push) begin
      queue_write_q <= queue_write_q + 1'b1;
    end
  end

  // AW issue, held back only if the response counter would overflow
  assign out_mem_aw_valid = (queue_issue_q != queue_write_q) && (responses_q != ResponseMax);
  assign out_mem_aw = burst_queue_q[queue_issue_q[QueuePtrWidth-1:0]];
  assign aw_take = out_mem_aw_valid && mem_out_aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_issue_q <= '0;
    end else if (aw_take) begin
      queue_issue_q <= queue_issue_q + 1'b1;
    end
  end

  // W sender. The head beat waits in the RAM output register, and its
  // burst may send only once that burst's AW has gone out.
  assign w_permit = (queue_done_q != queue_issue_q);
  assign out_mem_w_valid = head_valid_q && w_permit;
  assign w_len = burst_queue_q[queue_done_q[QueuePtrWidth-1:0]].len;
  assign w_last = (HjLenWidth'(w_beat_q) == w_len);
  assign out_mem_w.data = fifo_rdata.data;
  assign out_mem_w.strobe = fifo_rdata.strobe;
  assign out_mem_w.last = w_last;
  assign w_take = out_mem_w_valid && mem_out_w_ready;

  // While records come every cycle, the first beat of a burst is read only
  // once the FIFO holds LeadBeats beats. Otherwise a burst cut short at a
  // page end drains before the 16-beat burst behind it is staged, and the
  // last burst of a stream waits PauseCycles for its flush, leaving W idle.
  assign burst_first = !head_valid_q || w_last;
  assign lead_ready = (pause_q != '0) || (level_q >= LeadLevel);
  assign fifo_read = (level_q != '0) && (!head_valid_q || w_take) && (!burst_first || lead_ready);
  assign head_en = fifo_read || w_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_en) begin
      head_valid_q <= fifo_read;
    end
  end

  assign w_beat_en = w_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
      queue_done_q <= '0;
    end else if (w_beat_en) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
      if (w_last) begin
        queue_done_q <= queue_done_q + 1'b1;
      end
    end
  end

  // Write responses
  assign responses_en = aw_take || mem_out_b_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responses_q <= '0;
    end else if (responses_en) begin
      responses_q <= responses_q + ResponseWidth'(aw_take) - ResponseWidth'(mem_out_b_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else if (mem_out_b_valid && mem_out_b_error) begin
      error_q <= 1'b1;
    end else if (fe_unit_job_start) begin
      error_q <= 1'b0;
    end
  end

  assign out_fe_error = error_q;
  logic unused_job;
  assign unused_job = ^{fe_unit_job.hash_mode, fe_unit_job.bits, fe_unit_job.shift,
                        fe_unit_job.input_base, fe_unit_job.count, fe_unit_job.skip,
                        fe_unit_job.table_base};

  assign out_fe_idle = !staged_open && !line_high_q && (level_q == '0) && !head_valid_q &&
      (queue_done_q == queue_write_q) && (responses_q == '0);

endmodule

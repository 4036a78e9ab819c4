// Stream unit. A pass reads the beats that hold its tuples in INCR bursts
// of up to 16 beats that stay inside a 4 KiB page, with FIFO room reserved
// for every beat of a burst before it is issued, so returning beats are
// always taken. The FIFO's RAM output register holds the head beat, and its
// two tuples leave low half first, except that a base with bit 4 set skips
// the low half of the first beat. An error beat ends the pass: it and every
// later beat are dropped while the reads still out come back.
module fx_hj_stream
  import fx_hj_pkg::*;
#(
    parameter int unsigned FifoDepth = 2 * HjReadsInFlight * HjBurstBeats
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           fe_unit_abort,
    input  logic           fe_stream_cmd_valid,
    input  hj_stream_cmd_t fe_stream_cmd,
    output logic           stream_fe_cmd_ready,
    output logic           stream_fe_idle,
    output logic           stream_fe_error,
    output logic           stream_mem_ar_valid,
    output hj_read_addr_t  stream_mem_ar,
    input  logic           mem_stream_ar_ready,
    input  logic           mem_stream_beat_valid,
    input  hj_read_beat_t  mem_stream_beat,
    output logic           stream_hash_valid,
    output hj_tuple_t      stream_hash_tuple,
    output logic           stream_hash_last,
    input  logic           hash_stream_ready
);

  localparam int unsigned BeatBytes = HjDataWidth / 8;
  localparam int unsigned BeatLsb = $clog2(BeatBytes);
  localparam int unsigned PageLsb = 12;
  localparam int unsigned PageBeatWidth = PageLsb - BeatLsb;
  localparam int unsigned PageWidth = HjAddrWidth - PageLsb;
  localparam int unsigned BurstLenWidth = $clog2(HjBurstBeats);
  localparam int unsigned PtrWidth = $clog2(FifoDepth);
  localparam int unsigned LevelWidth = PtrWidth + 1;
  localparam int unsigned ReserveWidth = LevelWidth + 1;
  localparam logic [ReserveWidth-1:0] ReserveLimit = ReserveWidth'(FifoDepth - HjBurstBeats);
  localparam logic [BurstLenWidth-1:0] BurstLenMax = BurstLenWidth'(HjBurstBeats - 1);

  // Issue side
  logic [PageWidth-1:0] page_q;
  logic [PageBeatWidth-1:0] page_beat_q;
  logic [HjCountWidth-1:0] beats_left_q;
  logic drop_q;
  logic ar_valid_q;
  hj_read_addr_t ar_q;
  logic [LevelWidth-1:0] outstanding_q;
  logic cmd_take;
  logic cmd_skip_low;
  logic [HjCountWidth-1:0] cmd_beats;
  logic [ReserveWidth-1:0] reserved;
  logic issue;
  logic ar_slot_free;
  logic [BurstLenWidth-1:0] count_len;
  logic [BurstLenWidth-1:0] page_len;
  logic [PageBeatWidth-1:0] page_room;
  logic [BurstLenWidth-1:0] burst_len;
  logic [HjCountWidth-1:0] burst_beats;
  logic [HjCountWidth-1:0] beats_left_next;
  logic [PageBeatWidth:0] page_beat_next;
  logic issue_en;
  logic ar_valid_en;
  logic outstanding_en;
  logic [LevelWidth-1:0] outstanding_next;
  logic beats_left_zero;

  // Beat input stage
  logic in_valid_q;
  hj_read_beat_t in_beat_q;
  logic in_keep;
  logic in_error;

  // Tuple FIFO
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [LevelWidth-1:0] level_q;
  logic [HjDataWidth-1:0] fifo_rdata;
  logic fifo_read;
  logic level_en;
  logic drop_en;

  // Unpacking
  logic head_valid_q;
  logic half_q;
  logic skip_low_q;
  logic skip_low_en;
  logic [HjCountWidth-1:0] tuples_left_q;
  logic out_valid_q;
  hj_tuple_t out_tuple_q;
  logic out_last_q;
  logic out_load;
  logic tuple_last;
  logic head_done;
  logic head_en;
  logic tuples_en;
  logic error_q;

  // Pass command
  assign stream_fe_cmd_ready = stream_fe_idle && !fe_unit_abort;
  assign cmd_take = fe_stream_cmd_valid && stream_fe_cmd_ready;

  // Beats from the one that holds the base to the one that holds the last
  // tuple. A base in the high half adds a beat for an even count.
  assign cmd_skip_low = fe_stream_cmd.base[BeatLsb-1] && (fe_stream_cmd.count != '0);
  assign cmd_beats = (fe_stream_cmd.count >> 1) +
      HjCountWidth'(fe_stream_cmd.count[0] || cmd_skip_low);

  // Burst length, cut at 16 beats, the pass's end and the page's end
  assign beats_left_zero = (beats_left_q == '0);
  assign count_len = (beats_left_q[HjCountWidth-1:BurstLenWidth] != '0) ? BurstLenMax :
      BurstLenWidth'(beats_left_q[BurstLenWidth-1:0] - 1'b1);
  assign page_room = ~page_beat_q;
  assign page_len = (page_room >= PageBeatWidth'(BurstLenMax)) ? BurstLenMax :
      BurstLenWidth'(page_room);
  assign burst_len = (count_len < page_len) ? count_len : page_len;
  assign burst_beats = HjCountWidth'(burst_len) + 1'b1;
  assign page_beat_next = {1'b0, page_beat_q} + (PageBeatWidth + 1)'(burst_len) + 1'b1;

  // A read goes out only if the FIFO can hold a whole burst beyond every
  // beat already reserved
  assign reserved = ReserveWidth'(outstanding_q) + ReserveWidth'(in_valid_q) +
      ReserveWidth'(level_q);
  assign ar_slot_free = !ar_valid_q || mem_stream_ar_ready;
  assign issue = !beats_left_zero && !drop_q && !fe_unit_abort && ar_slot_free &&
      (reserved <= ReserveLimit);

  // Address and remaining beats. The next count is an AND-OR of the
  // command's count and the issue's difference rather than a mux, so that
  // synthesis does not share one adder between them and put the late
  // command select in front of its carry chain.
  assign issue_en = cmd_take || issue || fe_unit_abort || in_error;
  assign beats_left_next = ({HjCountWidth{cmd_take}} & cmd_beats) |
      ({HjCountWidth{issue && !in_error}} & (beats_left_q - burst_beats));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
    end else if (issue_en) begin
      beats_left_q <= beats_left_next;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      page_q <= fe_stream_cmd.base[HjAddrWidth-1:PageLsb];
      page_beat_q <= fe_stream_cmd.base[PageLsb-1:BeatLsb];
    end else if (issue) begin
      page_beat_q <= page_beat_next[PageBeatWidth-1:0];
      if (page_beat_next[PageBeatWidth]) begin
        page_q <= page_q + 1'b1;
      end
    end
  end

  // Read request register, held until taken even through an abort
  assign ar_valid_en = issue || mem_stream_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_valid_en) begin
      ar_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_q.addr <= {page_q, page_beat_q, BeatLsb'(0)};
      ar_q.len  <= HjLenWidth'(burst_len);
    end
  end

  assign stream_mem_ar_valid = ar_valid_q;
  assign stream_mem_ar = ar_q;

  // Beats issued and not yet returned
  assign outstanding_en = issue || mem_stream_beat_valid;
  assign outstanding_next = outstanding_q + (issue ? LevelWidth'(burst_beats) : '0) -
      LevelWidth'(mem_stream_beat_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (outstanding_en) begin
      outstanding_q <= outstanding_next;
    end
  end

  // Beat input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= mem_stream_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_stream_beat_valid) begin
      in_beat_q <= mem_stream_beat;
    end
  end

  assign in_keep  = in_valid_q && !in_beat_q.error && !drop_q && !fe_unit_abort;
  assign in_error = in_valid_q && in_beat_q.error && !drop_q && !fe_unit_abort;

  // Drop mode from an error beat or an abort to the next pass
  assign drop_en  = cmd_take || in_error || fe_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (drop_en) begin
      drop_q <= !cmd_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else begin
      error_q <= in_error;
    end
  end

  assign stream_fe_error = error_q;

  // Tuple FIFO
  fx_ram_1r1w #(
      .Depth(FifoDepth),
      .Width(HjDataWidth)
  ) u_fifo_ram (
      .clk  (clk),
      .re   (fifo_read),
      .raddr(read_ptr_q),
      .rdata(fifo_rdata),
      .we   (in_keep),
      .waddr(write_ptr_q),
      .wdata(in_beat_q.data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (in_keep) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  // An abort empties the FIFO at once by moving the read pointer up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (fe_unit_abort) begin
      read_ptr_q <= write_ptr_q;
    end else if (fifo_read) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  assign level_en = in_keep || fifo_read || fe_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (level_en) begin
      if (fe_unit_abort) begin
        level_q <= '0;
      end else begin
        level_q <= level_q + LevelWidth'(in_keep) - LevelWidth'(fifo_read);
      end
    end
  end

  // Unpacking. The head beat stays in the RAM's output register, which
  // holds while no read is made, and a read is made only when the head beat
  // is gone or leaves in this cycle.
  assign out_load = head_valid_q && (!out_valid_q || hash_stream_ready) && !fe_unit_abort;
  assign tuple_last = (tuples_left_q == HjCountWidth'(1));
  assign head_done = out_load && (half_q || tuple_last);
  assign fifo_read = (level_q != '0) && (!head_valid_q || head_done) && !fe_unit_abort;
  assign head_en = fifo_read || head_done || fe_unit_abort;

  // The first beat of a pass whose base has bit 4 set starts at its high half
  assign skip_low_en = cmd_take || fifo_read || fe_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_low_q <= 1'b0;
    end else if (skip_low_en) begin
      skip_low_q <= cmd_take && cmd_skip_low;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      half_q <= 1'b0;
    end else if (head_en) begin
      head_valid_q <= fifo_read;
      half_q <= fifo_read && skip_low_q;
    end else if (out_load) begin
      half_q <= 1'b1;
    end
  end

  assign tuples_en = cmd_take || out_load || fe_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuples_left_q <= '0;
    end else if (tuples_en) begin
      if (cmd_take) begin
        tuples_left_q <= fe_stream_cmd.count;
      end else if (fe_unit_abort) begin
        tuples_left_q <= '0;
      end else begin
        tuples_left_q <= tuples_left_q - 1'b1;
      end
    end
  end

  // Tuple register toward the hash unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load || hash_stream_ready || fe_unit_abort) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_tuple_q <= half_q ? fifo_rdata[HjDataWidth-1:HjTupleBits] : fifo_rdata[HjTupleBits-1:0];
      out_last_q  <= tuple_last;
    end
  end

  assign stream_hash_valid = out_valid_q;
  assign stream_hash_tuple = out_tuple_q;
  assign stream_hash_last = out_last_q;

  assign stream_fe_idle = beats_left_zero && !ar_valid_q && (outstanding_q == '0) &&
      !in_valid_q && (level_q == '0) && !head_valid_q && !out_valid_q;

  logic unused_beat_last;
  assign unused_beat_last = in_beat_q.last;

endmodule

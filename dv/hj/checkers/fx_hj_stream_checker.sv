// Protocol and invariant checks of the stream unit
module fx_hj_stream_checker
  import fx_hj_pkg::*;
#(
    parameter int unsigned FifoDepth  = 128,
    parameter int unsigned LevelWidth = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fe_unit_abort,
    input logic                            fe_stream_cmd_valid,
    input hj_stream_cmd_t                  fe_stream_cmd,
    input logic                            stream_fe_cmd_ready,
    input logic                            stream_fe_idle,
    input logic                            stream_fe_error,
    input logic                            stream_mem_ar_valid,
    input hj_read_addr_t                   stream_mem_ar,
    input logic                            mem_stream_ar_ready,
    input logic                            mem_stream_beat_valid,
    input logic                            mem_stream_beat_error,
    input logic                            stream_hash_valid,
    input hj_tuple_t                       stream_hash_tuple,
    input logic                            stream_hash_last,
    input logic                            hash_stream_ready,
    input logic           [LevelWidth-1:0] outstanding_q,
    input logic           [LevelWidth-1:0] level_q,
    input logic                            in_valid_q,
    input logic                            in_error
);

  localparam int unsigned PageBeats = 128;

  // Command and read request handshakes
  assert_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_stream_cmd_valid && !stream_fe_cmd_ready |=> fe_stream_cmd_valid && $stable(
      fe_stream_cmd
  ));
  assert_cmd_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stream_fe_cmd_ready |-> stream_fe_idle);
  assert_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_mem_ar_valid && !mem_stream_ar_ready |=> stream_mem_ar_valid && $stable(
      stream_mem_ar
  ));

  // Read shape: beat aligned, at most 16 beats, inside one 4 KiB page
  assert_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_mem_ar_valid |-> (stream_mem_ar.addr[4:0] == '0) &&
      (stream_mem_ar.len < HjLenWidth'(HjBurstBeats)) &&
      (int'(stream_mem_ar.addr[11:5]) + int'(stream_mem_ar.len) < PageBeats));

  // No new read during an abort
  assert_abort_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_unit_abort && !(stream_mem_ar_valid && !mem_stream_ar_ready) |=> !stream_mem_ar_valid);

  // Reservation: every beat in flight or buffered has a FIFO slot
  assert_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(outstanding_q) + int'(in_valid_q) + int'(level_q) <= FifoDepth);
  assert_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_stream_beat_valid |-> outstanding_q != '0);

  // Tuple handshake toward the hash unit, which an abort may cut
  assert_tuple_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fe_unit_abort)
      stream_hash_valid && !hash_stream_ready && !fe_unit_abort |=> fe_unit_abort ||
      (stream_hash_valid && $stable(
      {stream_hash_tuple, stream_hash_last}
  )));
  assert_abort_no_tuple :
  assert property (@(posedge clk) disable iff (!rst_n) fe_unit_abort |=> !stream_hash_valid);

  // Error pulse follows an error beat, and idle means nothing held
  assert_error_source :
  assert property (@(posedge clk) disable iff (!rst_n) stream_fe_error |-> $past(in_error));
  assert_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_fe_idle |-> !stream_mem_ar_valid && !stream_hash_valid && (outstanding_q == '0) &&
      (level_q == '0));

  // Each pass, against the checker's own record: it reads exactly the beats
  // that hold its tuples, in order and each once, and hands on each tuple
  // once, none from a failed beat or after an abort
  localparam int unsigned BeatLsb = 5;
  localparam int unsigned BeatAddrWidth = HjAddrWidth - BeatLsb;

  logic pass_q;
  logic [HjCountWidth-1:0] count_q;
  logic [HjAddrWidth-BeatLsb+1:0] first_tuple_q;
  logic [BeatAddrWidth-1:0] first_beat_q;
  logic [HjCountWidth-1:0] beats_q;
  logic [HjCountWidth-1:0] issued_q;
  logic [HjCountWidth-1:0] returned_q;
  logic [HjCountWidth-1:0] taken_q;
  logic aborted_q;
  logic error_seen_q;
  logic [HjCountWidth-1:0] error_beat_q;
  logic [3:0] ready_wait_q;
  logic cmd_take;
  logic tuple_take;
  logic [HjAddrWidth-1:0] cmd_end;
  logic [HjCountWidth-1:0] cmd_beats;
  logic [HjCountWidth-1:0] tuple_beat;
  logic clean;

  assign cmd_take = fe_stream_cmd_valid && stream_fe_cmd_ready;
  assign tuple_take = stream_hash_valid && hash_stream_ready && !fe_unit_abort;
  assign cmd_end = fe_stream_cmd.base + HjAddrWidth'(fe_stream_cmd.count) * 16 - 1'b1;
  assign cmd_beats = (fe_stream_cmd.count == '0) ? '0 :
      HjCountWidth'(cmd_end[HjAddrWidth-1:BeatLsb] - fe_stream_cmd.base[HjAddrWidth-1:BeatLsb]) + 1'b1;
  assign tuple_beat = HjCountWidth'((first_tuple_q + HjCountWidth'(taken_q)) >> 1) -
      HjCountWidth'(first_beat_q);
  assign clean = pass_q && !aborted_q && !error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
      count_q <= '0;
      first_tuple_q <= '0;
      first_beat_q <= '0;
      beats_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      taken_q <= '0;
      aborted_q <= 1'b0;
      error_seen_q <= 1'b0;
      error_beat_q <= '0;
      ready_wait_q <= '0;
    end else if (cmd_take) begin
      pass_q <= 1'b1;
      count_q <= fe_stream_cmd.count;
      first_tuple_q <= fe_stream_cmd.base[HjAddrWidth-1:BeatLsb-1];
      first_beat_q <= fe_stream_cmd.base[HjAddrWidth-1:BeatLsb];
      beats_q <= cmd_beats;
      issued_q <= '0;
      returned_q <= '0;
      taken_q <= '0;
      aborted_q <= 1'b0;
      error_seen_q <= 1'b0;
      ready_wait_q <= '0;
    end else begin
      if (stream_mem_ar_valid && mem_stream_ar_ready) begin
        issued_q <= issued_q + HjCountWidth'(stream_mem_ar.len) + 1'b1;
      end
      if (mem_stream_beat_valid) begin
        returned_q <= returned_q + 1'b1;
      end
      if (mem_stream_beat_valid && mem_stream_beat_error && !error_seen_q) begin
        error_seen_q <= 1'b1;
        error_beat_q <= returned_q;
      end
      if (tuple_take) begin
        taken_q <= taken_q + 1'b1;
      end
      if (fe_unit_abort) begin
        aborted_q <= 1'b1;
      end
      if (tuple_take) begin
        ready_wait_q <= '0;
      end else if (clean && (returned_q == beats_q) && !stream_fe_idle && hash_stream_ready &&
                   (ready_wait_q != '1)) begin
        ready_wait_q <= ready_wait_q + 1'b1;
      end
    end
  end

  assert_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_mem_ar_valid |-> pass_q && (stream_mem_ar.addr[HjAddrWidth-1:BeatLsb] ==
      first_beat_q + BeatAddrWidth'(issued_q)) &&
      (issued_q + HjCountWidth'(stream_mem_ar.len) + 1'b1 <= beats_q));
  assert_tuple_of_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_hash_valid && !fe_unit_abort |-> pass_q && !aborted_q && (taken_q < count_q) &&
      (stream_hash_last == (taken_q == count_q - 1'b1)) &&
      (!error_seen_q || (tuple_beat < error_beat_q)));
  assert_pass_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_q && stream_fe_idle && clean |-> (issued_q == beats_q) && (taken_q == count_q));

  // Progress: once every beat of a clean pass is back, the next tuple or the
  // end of the pass comes within four cycles in which the hash unit is ready
  assert_tuple_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_wait_q <= 4'd4);

  cover_full_reservation :
  cover property (@(posedge clk) disable iff (!rst_n) int'(outstanding_q) >= 4 * HjBurstBeats);

endmodule

bind fx_hj_stream fx_hj_stream_checker #(
    .FifoDepth (FifoDepth),
    .LevelWidth(LevelWidth)
) u_checker (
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
    .mem_stream_beat_error(mem_stream_beat.error),
    .stream_hash_valid    (stream_hash_valid),
    .stream_hash_tuple    (stream_hash_tuple),
    .stream_hash_last     (stream_hash_last),
    .hash_stream_ready    (hash_stream_ready),
    .outstanding_q        (outstanding_q),
    .level_q              (level_q),
    .in_valid_q           (in_valid_q),
    .in_error             (in_error)
);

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
    .stream_hash_valid    (stream_hash_valid),
    .stream_hash_tuple    (stream_hash_tuple),
    .stream_hash_last     (stream_hash_last),
    .hash_stream_ready    (hash_stream_ready),
    .outstanding_q        (outstanding_q),
    .level_q              (level_q),
    .in_valid_q           (in_valid_q),
    .in_error             (in_error)
);

// Handshake and pipeline checks of the hash unit
module fx_hj_hash_checker
  import fx_hj_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input hj_job_t    fe_unit_job,
    input logic       fe_unit_abort,
    input logic       stream_hash_valid,
    input logic       hash_stream_ready,
    input logic       hash_out_valid,
    input hj_hashed_t hash_out_tuple,
    input logic       out_hash_ready,
    input logic       hash_fe_idle,
    input logic       skid_full_q,
    input logic       valid_s1
);

  int unsigned inside_q;

  // Output handshake, which an abort may cut
  assert_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fe_unit_abort)
      hash_out_valid && !out_hash_ready |=> fe_unit_abort ||
      (hash_out_valid && $stable(
      hash_out_tuple
  )));
  assert_abort_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fe_unit_abort |=> !hash_out_valid &&
      !valid_s1 && !skid_full_q);
  assert_abort_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) fe_unit_abort |-> hash_stream_ready);

  // Ready toward the stream unit comes from the skid flop alone
  assert_ready_from_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fe_unit_abort |-> hash_stream_ready == !skid_full_q);

  // Fields inside their widths
  assert_partition_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      hash_out_valid && (fe_unit_job.bits < 4'd8) |->
      (hash_out_tuple.partition >> fe_unit_job.bits) == '0);

  // Tuples in the unit: at most the skid and two stages, and none when idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 0;
    end else if (fe_unit_abort) begin
      inside_q <= 0;
    end else begin
      inside_q <= inside_q + int'(stream_hash_valid && hash_stream_ready) -
          int'(hash_out_valid && out_hash_ready);
    end
  end

  assert_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q <= 3);
  assert_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || fe_unit_abort)
      hash_fe_idle |-> inside_q == 0 && !hash_out_valid);

endmodule

bind fx_hj_hash fx_hj_hash_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_unit_job      (fe_unit_job),
    .fe_unit_abort    (fe_unit_abort),
    .stream_hash_valid(stream_hash_valid),
    .hash_stream_ready(hash_stream_ready),
    .hash_out_valid   (hash_out_valid),
    .hash_out_tuple   (hash_out_tuple),
    .out_hash_ready   (out_hash_ready),
    .hash_fe_idle     (hash_fe_idle),
    .skid_full_q      (skid_full_q),
    .valid_s1         (valid_s1)
);

// Handshake and invariant checks of the join table
module fx_hj_table_checker
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input hj_job_t                              fe_unit_job,
    input logic                                 fe_unit_job_start,
    input logic                                 fe_unit_abort,
    input logic                                 fe_table_invalidate,
    input logic                                 fe_table_commit,
    input logic                                 hash_table_valid,
    input hj_hashed_t                           hash_table_tuple,
    input logic                                 table_hash_ready,
    input logic                                 table_out_record_valid,
    input hj_record_t                           table_out_record,
    input logic                                 out_table_record_ready,
    input logic                                 out_table_full,
    input logic                                 table_fe_done,
    input logic                                 table_fe_valid,
    input logic                                 table_fe_idle,
    input logic                                 clearing,
    input logic                                 probing,
    input logic                                 state_read,
    input logic                                 state_write_valid,
    input logic                                 allocate,
    input logic             [  OverflowWidth:0] overflow_used,
    input logic                                 build_read_valid,
    input hj_bucket_state_t                     build_state_new,
    input logic                                 slot_write_valid,
    input logic                                 link_write_valid,
    input logic                                 line_read_valid,
    input hj_line_read_t                        line_read,
    input logic                                 store_write_pair,
    input logic                                 store_pair_valid,
    input logic             [StoreRowWidth-1:0] store_pair_row,
    input hj_store_write_t                      store_write,
    input logic                                 store_read_valid,
    input logic                                 probe_state_hold,
    input logic                                 probe_line_hold,
    input logic                                 probe_key_hold
);

  // A run from a random start state sees no reset edge, so the first edge
  // is skipped.
  logic clocked_q = 1'b0;

  always_ff @(posedge clk) begin
    clocked_q <= 1'b1;
  end

  // Reset and the valid flag
  assert_valid_after_reset :
  assert property (@(posedge clk) clocked_q === 1'b1 && !rst_n |=> !table_fe_valid);
  assert_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n) table_fe_valid && !$past(
      table_fe_valid
  ) |-> $past(
      fe_table_commit
  ));
  assert_valid_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) fe_table_invalidate |=> !table_fe_valid);

  // Channels
  // The hash unit may withdraw a waiting tuple once an abort is up
  assert_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hash_table_valid && !table_hash_ready && !fe_unit_abort |=>
      fe_unit_abort || (hash_table_valid && $stable(hash_table_tuple)));
  // An abort withdraws a waiting record
  assert_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_out_record_valid && !out_table_record_ready && !fe_unit_abort |=> table_out_record_valid &&
      $stable(
      table_out_record
  ));
  assert_record_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) table_out_record_valid |-> !out_table_full);
  assert_record_in_probe :
  assert property (@(posedge clk) disable iff (!rst_n) table_out_record_valid |-> probing);
  assert_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) table_fe_done |=> !table_fe_done);
  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) table_fe_idle |-> !table_out_record_valid);

  // BUILD
  assert_build_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_unit_job_start && (fe_unit_job.opcode == HJ_OP_BUILD) |->
      fe_unit_job.count <= HjTableTuples);
  // An abort during the clear opens the input to drop tuples
  assert_clear_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      clearing && !fe_unit_abort |-> !table_hash_ready);
  assert_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      clearing |-> !state_read && !state_write_valid);
  assert_overflow_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      allocate |-> overflow_used < (OverflowWidth + 1)'(HjOverflowLines));
  assert_bucket_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_read_valid |-> build_state_new.count <= BucketCountWidth'(HjTableTuples));
  assert_store_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write_pair |-> store_pair_valid &&
      (store_write.index[HjTupleIndexWidth-1:1] == store_pair_row));
  assert_directory_one_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_read_valid |-> !slot_write_valid && !link_write_valid);

  // PROBE walks only lines that the build allocated
  assert_walk_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_read_valid && line_read.link_read |->
      (OverflowWidth + 1)'(line_read.overflow) < overflow_used);

  // A stage that holds RAM read data issues no read over it
  assert_state_hold :
  assert property (@(posedge clk) disable iff (!rst_n) probe_state_hold |-> !state_read);
  assert_line_hold :
  assert property (@(posedge clk) disable iff (!rst_n) probe_line_hold |-> !line_read_valid);
  assert_key_hold :
  assert property (@(posedge clk) disable iff (!rst_n) probe_key_hold |-> !store_read_valid);

endmodule

bind fx_hj_table fx_hj_table_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fe_unit_job           (fe_unit_job),
    .fe_unit_job_start     (fe_unit_job_start),
    .fe_unit_abort         (fe_unit_abort),
    .fe_table_invalidate   (fe_table_invalidate),
    .fe_table_commit       (fe_table_commit),
    .hash_table_valid      (hash_table_valid),
    .hash_table_tuple      (hash_table_tuple),
    .table_hash_ready      (table_hash_ready),
    .table_out_record_valid(table_out_record_valid),
    .table_out_record      (table_out_record),
    .out_table_record_ready(out_table_record_ready),
    .out_table_full        (out_table_full),
    .table_fe_done         (table_fe_done),
    .table_fe_valid        (table_fe_valid),
    .table_fe_idle         (table_fe_idle),
    .clearing              (clear_busy),
    .probing               (probe_run),
    .state_read            (state_read),
    .state_write_valid     (state_write_valid),
    .allocate              (u_build.allocate),
    .overflow_used         (overflow_used),
    .build_read_valid      (u_build.read_valid_q),
    .build_state_new       (u_build.state_new),
    .slot_write_valid      (slot_write_valid),
    .link_write_valid      (link_write_valid),
    .line_read_valid       (line_read_valid),
    .line_read             (line_read),
    .store_write_pair      (u_store.write_pair),
    .store_pair_valid      (u_store.pair_valid_q),
    .store_pair_row        (u_store.pair_row_q),
    .store_write           (store_write),
    .store_read_valid      (store_read_valid),
    .probe_state_hold      (u_probe.state_valid_q && !u_probe.state_move),
    .probe_line_hold       (u_probe.line_valid_q && !u_probe.line_move),
    .probe_key_hold        (u_probe.key_valid_q && !u_probe.key_move)
);

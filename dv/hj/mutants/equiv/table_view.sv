// Hash table started from reset, for the proofs of its reset-value faults
module table_view
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  hj_job_t          fe_unit_job,
    input  logic             fe_unit_job_start,
    input  logic             fe_unit_abort,
    input  logic             fe_table_invalidate,
    input  logic             fe_table_commit,
    input  logic             hash_table_valid,
    input  hj_hashed_t       hash_table_tuple,
    output logic             table_hash_ready,
    output logic             table_out_record_valid,
    output hj_record_t       table_out_record,
    input  logic             out_table_record_ready,
    input  logic             out_table_full,
    output logic             table_fe_done,
    output hj_table_result_t table_fe_result,
    output logic             table_fe_valid,
    output logic             table_fe_idle
);

  // The first cycle is a reset cycle. Both copies hold this flop with the
  // same initial value, so the proof starts both from reset.
  logic first_q = 1'b1;
  logic core_rst_n;

  always_ff @(posedge clk) first_q <= 1'b0;
  assign core_rst_n = rst_n && !first_q;

  fx_hj_table u_table (
      .*,
      .rst_n(core_rst_n)
  );

endmodule

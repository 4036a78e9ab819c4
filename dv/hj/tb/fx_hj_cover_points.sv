// Covergroups of the verification plan, fed from the testbench classes.
// They sit in a module because Verilator does not resolve a mailbox in a
// package that also holds a class with a covergroup.
module fx_hj_cover_points
  import fx_hj_tb_pkg::*;
(
    input logic clk
);

  bit [7:0] cov_case;
  bit [7:0] cov_pair;

  covergroup cg_case;
    cp_case: coverpoint cov_case {
      bins shared_block = {CoverSharedBlock};
      bins fetch_during_job = {CoverFetchDuringJob};
      bins doorbell_during_job = {CoverDoorbellDuringJob};
      bins head_write_full_ring = {CoverHeadWriteFullRing};
      bins clear_meets_set = {CoverClearMeetsSet};
      bins disable_during_fetch = {CoverDisableDuringFetch};
      bins enable_refused = {CoverEnableRefused};
      bins build_full_table = {CoverBuildFullTable};
      bins probe_exact_fill = {CoverProbeExactFill};
      bins tuple_over_buffer = {CoverTupleOverBuffer};
      bins skip_past_records = {CoverSkipPastRecords};
      bins partition_max_bits = {CoverPartitionMaxBits};
      bins partition_top_bit = {CoverPartitionTopBit};
      bins count_zero = {CoverCountZero};
      bins submission_full = {CoverSubmissionFull};
      bins completion_full = {CoverCompletionFull};
      bins phase_wrap = {CoverPhaseWrap};
      bins read_burst_max = {CoverReadBurstMax};
      bins write_burst_max = {CoverWriteBurstMax};
      bins read_page_end = {CoverReadPageEnd};
      bins write_page_end = {CoverWritePageEnd};
      bins size_clamped = {CoverSizeClamped};
      bins full_then_error = {CoverFullThenError};
      bins input_high_half = {CoverInputHighHalf};
    }
  endgroup

  // Opcode in the high four bits, 0 for an unknown opcode, above the status.
  // Only the pairs the interface specification allows have a bin.
  covergroup cg_pair;
    cp_op_status: coverpoint cov_pair {
      bins partition[] = {8'h10, 8'h11, 8'h15, 8'h16};
      bins build[] = {8'h20, 8'h21, 8'h22, 8'h26};
      bins probe[] = {8'h30, 8'h31, 8'h33, 8'h34, 8'h36};
      bins unknown = {8'h01};
    }
  endgroup

  cg_case case_points = new();
  cg_pair pair_points = new();

  initial begin
    static fx_hj_cover points;
    points = fx_hj_cover::shared();
    forever begin
      @(posedge clk);
      while (points.cases.size() != 0) begin
        cov_case = points.cases.pop_front();
        case_points.sample();
      end
      while (points.pairs.size() != 0) begin
        cov_pair = points.pairs.pop_front();
        pair_points.sample();
      end
    end
  end

endmodule

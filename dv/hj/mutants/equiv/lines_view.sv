// Write-combining lines started from reset, with the line shown only while
// line_valid is high, as the partition unit's line FIFO takes it
module lines_view
  import fx_hj_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          kill,
    input  logic [       HjAddrWidth-1:0] output_base,
    input  logic                          place_valid,
    input  logic [  HjPartitionWidth-1:0] place_partition,
    input  hj_tuple_t                     place_tuple,
    input  logic [      HjCountWidth-1:0] place_position,
    input  logic [                   1:0] place_first,
    input  logic                          place_last,
    output logic [$bits(hj_line_t):0]     seen
);

  // The first cycle is a reset cycle. Both copies hold this flop with the
  // same initial value, so the proof starts both from reset.
  logic first_q = 1'b1;
  logic core_rst_n;
  logic line_valid;
  hj_line_t line;

  always_ff @(posedge clk) first_q <= 1'b0;
  assign core_rst_n = rst_n && !first_q;

  fx_hj_partition_lines u_lines (
      .*,
      .rst_n(core_rst_n)
  );

  assign seen = {line_valid, line_valid ? line : '0};

endmodule

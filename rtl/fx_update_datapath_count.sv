// Child count sum of one node image in three stages. Each stage adds at
// most four operands, which keeps one carry-save level and one 32-bit
// carry chain per cycle.
module fx_update_datapath_count
  import fx_pkg::*;
(
    input logic clk,

    input logic                                   first_enable,
    input logic                                   second_enable,
    input logic                                   third_enable,
    input logic [NodeEntries-1:0][CountWidth-1:0] counts,

    output logic [CountWidth-1:0] total_q
);

  localparam int unsigned FirstGroup = 3;
  localparam int unsigned FirstSums = NodeEntries / FirstGroup;
  localparam int unsigned SecondSums = 4;

  logic [ FirstSums-1:0][CountWidth-1:0] first_d;
  logic [ FirstSums-1:0][CountWidth-1:0] first_q;
  logic [SecondSums-1:0][CountWidth-1:0] second_d;
  logic [SecondSums-1:0][CountWidth-1:0] second_q;
  logic [CountWidth-1:0]                 total_d;

  // Groups of three entries
  always_comb begin
    for (int j = 0; j < int'(FirstSums); j++) begin
      first_d[j] = counts[FirstGroup*j] + counts[FirstGroup*j+1] + counts[FirstGroup*j+2];
    end
  end

  always_ff @(posedge clk) begin
    if (first_enable) begin
      first_q <= first_d;
    end
  end

  // Ten partial sums to four
  assign second_d[0] = first_q[0] + first_q[1] + first_q[2];
  assign second_d[1] = first_q[3] + first_q[4] + first_q[5];
  assign second_d[2] = first_q[6] + first_q[7];
  assign second_d[3] = first_q[8] + first_q[9];

  always_ff @(posedge clk) begin
    if (second_enable) begin
      second_q <= second_d;
    end
  end

  // Four to one
  assign total_d = second_q[0] + second_q[1] + second_q[2] + second_q[3];

  always_ff @(posedge clk) begin
    if (third_enable) begin
      total_q <= total_d;
    end
  end

endmodule

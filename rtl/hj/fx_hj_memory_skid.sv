// Two-entry register slice. Both the output and the ready are flops, so
// neither side sees a path through it, and it passes one transfer a cycle.
module fx_hj_memory_skid #(
    parameter int unsigned Width = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             main_valid_q;
  logic [Width-1:0] main_data_q;
  logic             spare_valid_q;
  logic [Width-1:0] spare_data_q;

  logic             in_fire;
  logic             main_load;

  assign in_fire   = in_valid && !spare_valid_q;
  assign main_load = !main_valid_q || out_ready;

  // Main register, refilled from the spare first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q <= spare_valid_q || in_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_data_q <= '0;
    end else if (main_load && (spare_valid_q || in_fire)) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data;
    end
  end

  // Spare register, filled while the main one is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else if (main_load || in_fire) begin
      spare_valid_q <= !main_load && in_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_data_q <= '0;
    end else if (!main_load && in_fire) begin
      spare_data_q <= in_data;
    end
  end

  assign in_ready  = !spare_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule

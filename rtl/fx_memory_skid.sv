// Two-entry register slice with a registered input ready
module fx_memory_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic main_valid_q;
  logic [Width-1:0] main_q;
  logic spare_valid_q;
  logic [Width-1:0] spare_q;
  logic in_take;
  logic out_take;
  logic main_en;
  logic main_load;
  logic spare_load;
  logic spare_valid_en;

  assign in_ready  = !spare_valid_q;
  assign in_take   = in_valid && in_ready;
  assign out_valid = main_valid_q;
  assign out_data  = main_q;
  assign out_take  = main_valid_q && out_ready;

  // Output register
  assign main_en   = !main_valid_q || out_take;
  assign main_load = main_en && (spare_valid_q || in_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
    end else if (main_en) begin
      main_valid_q <= spare_valid_q || in_take;
    end
  end

  always_ff @(posedge clk) begin
    if (main_load) begin
      main_q <= spare_valid_q ? spare_q : in_data;
    end
  end

  // Spare register, filled while the output stalls
  assign spare_load = in_take && main_valid_q && !out_take;
  assign spare_valid_en = spare_load || (spare_valid_q && main_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else if (spare_valid_en) begin
      spare_valid_q <= spare_load;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_load) begin
      spare_q <= in_data;
    end
  end

endmodule

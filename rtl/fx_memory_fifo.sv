// Flop FIFO of the memory unit
module fx_memory_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    input  logic                  pop,
    output logic [     Width-1:0] head_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  logic [Width-1:0] store_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic count_en;

  assign head_data = store_q[read_ptr_q];
  assign empty = (count_q == '0);
  assign count = count_q;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      store_q[write_ptr_q] <= push_data;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= write_ptr_q + PtrWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= read_ptr_q + PtrWidth'(1);
    end
  end

  assign count_en = push ^ pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= push ? count_q + CountWidth'(1) : count_q - CountWidth'(1);
    end
  end

endmodule

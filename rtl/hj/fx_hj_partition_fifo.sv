// Line FIFO between the partition pipeline and the output unit
module fx_hj_partition_fifo
  import fx_hj_pkg::*;
#(
    parameter int unsigned Depth = 6,
    localparam int unsigned PointerWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic flush,

    input logic     push_valid,
    input hj_line_t push_line,

    output logic     head_valid,
    output hj_line_t head_line,
    input  logic     head_ready,

    output logic [CountWidth-1:0] occupancy
);

  hj_line_t                    entry_q     [Depth];
  logic     [PointerWidth-1:0] write_ptr_q;
  logic     [PointerWidth-1:0] read_ptr_q;
  logic     [  CountWidth-1:0] count_q;
  logic                        pop;

  assign head_valid = count_q != '0;
  assign pop        = head_valid && head_ready;
  assign occupancy  = count_q;

  // Head select over the entries only, so the depth need not be a power of two
  always_comb begin
    head_line = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (read_ptr_q == PointerWidth'(entry)) begin
        head_line = entry_q[entry];
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry_q[write_ptr_q] <= push_line;
    end
  end

  // Pointers and fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_valid) begin
        write_ptr_q <= (write_ptr_q == PointerWidth'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PointerWidth'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_valid != pop) begin
        count_q <= push_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule

// Flop FIFO of the node cache, full and empty from the count register
module fx_nodecache_fifo #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 8,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    input  logic             pop,
    output logic [Width-1:0] head_data,
    output logic             empty,
    output logic             full
);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;

  assign empty = (count_q == '0);
  assign full = (count_q == CountWidth'(Depth));
  assign head_data = mem_q[head_q];

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[tail_q] <= push_data;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == PtrWidth'(Depth - 1)) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == PtrWidth'(Depth - 1)) ? '0 : head_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule

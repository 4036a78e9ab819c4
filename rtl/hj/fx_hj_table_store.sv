// Tuple store of the table, two build tuples to a 256-bit row. The RAM has
// no write mask, so an even tuple waits in a register for its odd partner
// and the pair is written as one row. A build that ends on an even tuple
// flushes it alone with a zero upper half before the build reports done.
module fx_hj_table_store
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_start,

    // Build writes
    input  logic            write_valid,
    input  hj_store_write_t write,
    input  logic            flush,
    output logic            pair_pending,

    // Probe reads
    input  logic                         read_valid,
    input  logic [HjTupleIndexWidth-1:0] read_index,
    output logic [   StoreDataWidth-1:0] read_data
);

  logic                           pair_valid_q;
  hj_tuple_t                      pair_tuple_q;
  logic      [ StoreRowWidth-1:0] pair_row_q;
  logic                           write_odd;
  logic                           write_pair;
  logic                           write_alone;
  logic                           ram_we;
  logic      [ StoreRowWidth-1:0] ram_addr;
  logic      [StoreDataWidth-1:0] ram_wdata;

  assign write_odd   = write.index[0];
  assign write_pair  = write_valid && write_odd;
  assign write_alone = flush && pair_valid_q;

  // Pair register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else if (job_start || write_pair || write_alone) begin
      pair_valid_q <= 1'b0;
    end else if (write_valid) begin
      pair_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && !write_odd) begin
      pair_tuple_q <= write.tuple;
      pair_row_q   <= write.index[HjTupleIndexWidth-1:1];
    end
  end

  assign pair_pending = pair_valid_q;

  // Row write or read
  assign ram_we = write_pair || write_alone;

  always_comb begin
    if (ram_we) begin
      ram_addr  = pair_row_q;
      ram_wdata = write_pair ? {write.tuple, pair_tuple_q} : {HjTupleBits'(0), pair_tuple_q};
    end else begin
      ram_addr  = read_index[HjTupleIndexWidth-1:1];
      ram_wdata = '0;
    end
  end

  fx_ram_sp #(
      .Depth       (StoreRows),
      .Width       (StoreDataWidth),
      .NarrowMacros(1'b1)
  ) u_rows (
      .clk  (clk),
      .ce   (ram_we || read_valid),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(read_data)
  );

  // The probe picks the half of the row itself
  logic unused_index;
  assign unused_index = read_index[0];

endmodule

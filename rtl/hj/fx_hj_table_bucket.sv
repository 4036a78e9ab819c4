// Per-bucket state of the table in eight one-read one-write register files.
// A clear writes zeros to one row of every file per cycle, so the whole
// state is empty 128 cycles after its start. A read returns the whole row of
// the addressed file the next cycle and holds it until the next read.
module fx_hj_table_bucket
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Clear
    input  logic clear_start,
    output logic clear_busy,

    // Read
    input  logic                              read_valid,
    input  logic          [HjBucketWidth-1:0] read_bucket,
    output hj_state_row_t                     read_row,

    // Write
    input logic            write_valid,
    input hj_state_write_t write
);

  localparam int unsigned RowBits = $bits(hj_state_row_t);

  logic                                   clear_busy_q;
  logic              [ StateRowWidth-1:0] clear_row_q;
  hj_bucket_fields_t                      read_fields;
  logic              [StateFileWidth-1:0] read_file_q;
  logic              [       RowBits-1:0] file_rdata   [StateFiles];

  // Clear sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b0;
    end else if (clear_start) begin
      clear_busy_q <= 1'b1;
    end else if (clear_busy_q && (clear_row_q == StateLastRow)) begin
      clear_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_row_q <= '0;
    end else if (clear_start) begin
      clear_row_q <= '0;
    end else if (clear_busy_q) begin
      clear_row_q <= clear_row_q + 1'b1;
    end
  end

  assign clear_busy  = clear_busy_q;

  // Read file select
  assign read_fields = hj_bucket_fields_t'(read_bucket);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_file_q <= '0;
    end else if (read_valid) begin
      read_file_q <= read_fields.file;
    end
  end

  for (genvar file = 0; file < StateFiles; file++) begin : g_file
    logic                     file_re;
    logic                     file_we;
    logic [StateRowWidth-1:0] file_waddr;
    logic [      RowBits-1:0] file_wdata;

    assign file_re = read_valid && (read_fields.file == StateFileWidth'(file));
    assign file_we = clear_busy_q || (write_valid && (write.addr.file == StateFileWidth'(file)));
    assign file_waddr = clear_busy_q ? clear_row_q : write.addr.row;
    assign file_wdata = clear_busy_q ? '0 : write.row;

    fx_ram_1r1w #(
        .Depth(StateRows),
        .Width(RowBits)
    ) u_file (
        .clk  (clk),
        .re   (file_re),
        .raddr(read_fields.row),
        .rdata(file_rdata[file]),
        .we   (file_we),
        .waddr(file_waddr),
        .wdata(file_wdata)
    );
  end

  assign read_row = file_rdata[read_file_q];

  logic unused_place;
  assign unused_place = ^read_fields.place;

endmodule

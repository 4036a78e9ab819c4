// One-read one-write RAM wrapper with one cycle of read latency. Arrays of up
// to 4,096 bits are built from flops. Larger ones are tiled from the 32x46,
// 64x64 or 128x64 register file macros. A read of the address written in the
// same cycle returns the old data.
module fx_ram_1r1w #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopLimit;
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : ((Depth <= 64) ? 64 : 128);
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;
  localparam int unsigned RowSlots = (Rows > 1) ? 2 ** RowWidth : 1;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem_q[raddr];
      end
    end
  end else begin : g_macros
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[RowSlots];
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;

    assign wdata_padded = PaddedWidth'(wdata);

    if (AddrWidth >= MacroAddrWidth) begin : g_addr_full
      assign macro_raddr = raddr[MacroAddrWidth-1:0];
      assign macro_waddr = waddr[MacroAddrWidth-1:0];
    end else begin : g_addr_short
      assign macro_raddr = MacroAddrWidth'(raddr);
      assign macro_waddr = MacroAddrWidth'(waddr);
    end

    if (Rows > 1) begin : g_rows
      assign read_row  = RowWidth'(raddr >> MacroAddrWidth);
      assign write_row = RowWidth'(waddr >> MacroAddrWidth);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Output row select
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_re;
      logic row_we;
      assign row_re = re && (read_row == RowWidth'(row));
      assign row_we = we && (write_row == RowWidth'(row));
      for (genvar col = 0; col < Columns; col++) begin : g_col
        if (MacroDepth == 32) begin : g_m32
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[col*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else if (MacroDepth == 64) begin : g_m64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[col*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else begin : g_m128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[col*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end
      end
    end

    // Row numbers past the last row read zeros, so no select leaves the array
    for (genvar row = Rows; row < RowSlots; row++) begin : g_row_pad
      assign row_rdata[row] = '0;
    end

    if (Rows > 1) begin : g_row_out
      assign rdata = row_rdata[read_row_q][Width-1:0];
    end else begin : g_one_row_out
      logic unused_read_row;
      assign unused_read_row = ^{read_row_q, write_row};
      assign rdata = row_rdata[0][Width-1:0];
    end
  end

endmodule

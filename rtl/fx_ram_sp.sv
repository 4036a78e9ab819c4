// One-port RAM wrapper with one cycle of read latency. Arrays of up to 4,096
// bits are built from flops. Larger ones are tiled from the 64x256 or 256x256
// macros, with the width padded to a multiple of 256 bits. With NarrowMacros
// set, an array deeper than 64 words and at most 128 bits wide is tiled from
// the 256x32, 256x64 or 256x128 macro instead. The read data of a write cycle
// is not defined.
module fx_ram_sp #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  parameter bit NarrowMacros = 1'b0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk,
  input  logic                 ce,
  input  logic                 we,
  input  logic [AddrWidth-1:0] addr,
  input  logic [Width-1:0]     wdata,
  output logic [Width-1:0]     rdata
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopLimit;
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 256;
  localparam bit Narrow = NarrowMacros && (MacroDepth == 256) && (Width <= 128);
  localparam int unsigned MacroWidth = !Narrow ? 256 : (Width <= 32) ? 32 : (Width <= 64) ? 64 : 128;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;
  localparam int unsigned RowSlots = (Rows > 1) ? 2 ** RowWidth : 1;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= mem_q[addr];
      end
    end
  end else begin : g_macros
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[RowSlots];
    logic [RowWidth-1:0] row_sel;
    logic [RowWidth-1:0] row_sel_q;
    logic [MacroAddrWidth-1:0] macro_addr;

    assign wdata_padded = PaddedWidth'(wdata);

    if (AddrWidth >= MacroAddrWidth) begin : g_addr_full
      assign macro_addr = addr[MacroAddrWidth-1:0];
    end else begin : g_addr_short
      assign macro_addr = MacroAddrWidth'(addr);
    end

    if (Rows > 1) begin : g_row_sel
      assign row_sel = RowWidth'(addr >> MacroAddrWidth);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Output row select
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_ce;
      assign row_ce = ce && (row_sel == RowWidth'(row));
      for (genvar col = 0; col < Columns; col++) begin : g_col
        if (Narrow && (MacroWidth == 32)) begin : g_n32
          fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[col*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Narrow && (MacroWidth == 64)) begin : g_n64
          fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[col*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Narrow) begin : g_n128
          fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[col*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : g_m64
          fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[col*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : g_m256
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[col*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Row numbers past the last row read zeros, so no select leaves the array
    for (genvar row = Rows; row < RowSlots; row++) begin : g_row_pad
      assign row_rdata[row] = '0;
    end

    if (Rows > 1) begin : g_row_out
      assign rdata = row_rdata[row_sel_q][Width-1:0];
    end else begin : g_one_row_out
      logic unused_row_sel;
      assign unused_row_sel = ^row_sel_q;
      assign rdata = row_rdata[0][Width-1:0];
    end
  end

endmodule

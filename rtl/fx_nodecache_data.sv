// Node data array of the node cache, eight banks read and written together
module fx_nodecache_data
  import fx_pkg::*;
#(
    localparam int unsigned NumLines = CacheSets * CacheWays,
    localparam int unsigned LineIdxWidth = $clog2(NumLines)
) (
    input  logic                                  clk,
    input  logic [    NumBanks-1:0]               bank_ce,
    input  logic [    NumBanks-1:0]               bank_we,
    input  logic [LineIdxWidth-1:0]               line,
    input  logic [    NumBanks-1:0][BankBits-1:0] bank_wdata,
    output logic [    NumBanks-1:0][BankBits-1:0] bank_rdata
);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    fx_ram_sp #(
        .Depth(NumLines),
        .Width(BankBits)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_ce[bank]),
        .we   (bank_we[bank]),
        .addr (line),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

endmodule

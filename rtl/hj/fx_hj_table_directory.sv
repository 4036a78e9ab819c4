// Directory of the table: 4,096 bucket lines and 1,024 overflow lines of
// eight slots, one one-port bank per slot, and the link RAM that names the
// overflow line after each overflow line. A build writes one slot and at
// most one link per cycle, and a probe reads a whole line with its link.
// Read data holds until the next read.
module fx_hj_table_directory
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input logic clk,

    // Build writes
    input logic           slot_write_valid,
    input hj_slot_write_t slot_write,
    input logic           link_write_valid,
    input hj_link_write_t link_write,

    // Probe reads
    input  logic                               read_valid,
    input  hj_line_read_t                      read,
    output hj_line_slots_t                     read_slots,
    output logic           [OverflowWidth-1:0] read_link_next
);

  logic                     link_ce;
  logic [OverflowWidth-1:0] link_addr;

  // Slot banks
  for (genvar bank = 0; bank < HjSlotsPerLine; bank++) begin : g_bank
    logic                        bank_we;
    logic [HjLineIndexWidth-1:0] bank_addr;

    assign bank_we   = slot_write_valid && (slot_write.bank == SlotIndexWidth'(bank));
    assign bank_addr = bank_we ? slot_write.line : read.line;

    fx_ram_sp #(
        .Depth       (HjDirectoryLines),
        .Width       (SlotWidth),
        .NarrowMacros(1'b1)
    ) u_bank (
        .clk  (clk),
        .ce   (bank_we || read_valid),
        .we   (bank_we),
        .addr (bank_addr),
        .wdata(slot_write.slot),
        .rdata(read_slots[bank])
    );
  end

  // Links
  assign link_ce   = link_write_valid || (read_valid && read.link_read);
  assign link_addr = link_write_valid ? link_write.line : read.overflow;

  fx_ram_sp #(
      .Depth       (HjOverflowLines),
      .Width       (OverflowWidth),
      .NarrowMacros(1'b1)
  ) u_link (
      .clk  (clk),
      .ce   (link_ce),
      .we   (link_write_valid),
      .addr (link_addr),
      .wdata(link_write.next),
      .rdata(read_link_next)
  );

endmodule

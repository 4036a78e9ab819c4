// Latch releases of a finished structural change. Written levels go plainly
// and the ones above with their count-adds. A delete that cascades releases
// only the merged level and the sibling, and keeps the rest of its chain.
module fx_update_modify_release
  import fx_pkg::*;
#(
    localparam int unsigned Entries   = 10,
    localparam int unsigned KindWidth = 2
) (
    input logic                  cascade_done,
    input logic                  cascade,
    input logic [LevelWidth-1:0] level,
    input logic [ MaxHeight-1:0] written,
    input logic [ KindWidth-1:0] kind,
    input logic [   Entries-1:0] held,

    output logic [Entries-1:0] mod_slot_done_plain,
    output logic [Entries-1:0] mod_slot_done_count
);

  localparam logic [KindWidth-1:0] KindOverwrite = 2'd0;
  localparam int unsigned EntryAnchor = 0;
  localparam int unsigned EntrySibling = 9;

  logic [MaxHeight-1:0] path_mask;
  logic [  Entries-1:0] written_entries;
  logic [  Entries-1:0] above_entries;

  assign path_mask = cascade_done ? (MaxHeight'(1) << level) : written;

  always_comb begin
    written_entries = '0;
    above_entries = '0;
    written_entries[EntryAnchor] = 1'b1;
    written_entries[EntrySibling] = 1'b1;
    for (int l = 0; l < MaxHeight; l++) begin
      written_entries[1+l] = path_mask[l];
      above_entries[1+l]   = !path_mask[l];
    end
  end

  always_comb begin
    mod_slot_done_plain = '0;
    mod_slot_done_count = '0;
    if (cascade) begin
      mod_slot_done_plain = held & written_entries & ~(Entries'(1) << EntryAnchor);
    end else if (kind == KindOverwrite) begin
      mod_slot_done_plain = held;
    end else begin
      mod_slot_done_plain = held & written_entries;
      mod_slot_done_count = held & above_entries;
    end
  end

endmodule

// Node latches of the update slots. Each slot holds up to ten latches: the
// tree anchor, one per path level and one sibling. A try on a held id parks
// the slot, and a release hands the latch straight to the oldest slot parked
// on that id, including a slot whose try arrives in the same cycle. The
// release brings the released key along, read from the table when the
// release was picked, so the hand-off compares registers only.
module fx_update_latch
  import fx_pkg::*;
#(
    parameter  int unsigned Slots         = NumUpdateSlots,
    parameter  int unsigned Entries       = 10,
    parameter  int unsigned LatchKeyWidth = NodeIdWidth + 1,
    localparam int unsigned SlotWidth     = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned EntryWidth    = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                     slot_latch_try_valid,
    input  logic [    SlotWidth-1:0] slot_latch_try_slot,
    input  logic [   EntryWidth-1:0] slot_latch_try_entry,
    input  logic [LatchKeyWidth-1:0] slot_latch_try_key,
    output logic                     latch_slot_try_granted,

    input logic                     slot_latch_release_valid,
    input logic [    SlotWidth-1:0] slot_latch_release_slot,
    input logic [   EntryWidth-1:0] slot_latch_release_entry,
    input logic [LatchKeyWidth-1:0] slot_latch_release_key,

    input logic [Slots-1:0][Slots-1:0] slot_latch_older,

    output logic                 latch_slot_handoff_valid,
    output logic [SlotWidth-1:0] latch_slot_handoff_slot,

    output logic [Slots-1:0][Entries-1:0]                    latch_slot_held,
    output logic [Slots-1:0][Entries-1:0][LatchKeyWidth-1:0] latch_slot_key
);

  logic [Slots-1:0][      Entries-1:0]                    held_q;
  logic [Slots-1:0][      Entries-1:0][LatchKeyWidth-1:0] key_q;
  logic [Slots-1:0]                                       park_valid_q;
  logic [Slots-1:0][   EntryWidth-1:0]                    park_entry_q;
  logic [Slots-1:0][LatchKeyWidth-1:0]                    park_key_q;

  logic                                                   try_held;
  logic [Slots-1:0]                                       waiter;
  logic [Slots-1:0]                                       chosen;
  logic [Slots-1:0]                                       handoff;
  logic                                                   try_waits;
  logic                                                   try_handoff;
  logic                                                   try_park;

  // Try lookup
  always_comb begin
    try_held = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      for (int e = 0; e < Entries; e++) begin
        if (held_q[s][e] && (key_q[s][e] == slot_latch_try_key)) try_held = 1'b1;
      end
    end
  end

  // Waiters on the released key. A try on that key needs no lookup, because the
  // released entry is held until the end of this cycle.
  assign try_waits = slot_latch_try_valid && slot_latch_release_valid &&
      (slot_latch_try_key == slot_latch_release_key);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      waiter[s] = slot_latch_release_valid && park_valid_q[s] &&
          (park_key_q[s] == slot_latch_release_key);
    end
    if (try_waits) waiter[slot_latch_try_slot] = 1'b1;
  end

  // Oldest waiter
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      chosen[s] = waiter[s];
      for (int t = 0; t < Slots; t++) begin
        if (waiter[t] && slot_latch_older[t][s]) chosen[s] = 1'b0;
      end
      handoff[s] = chosen[s] && park_valid_q[s];
    end
  end

  assign try_handoff = try_waits && chosen[slot_latch_try_slot];
  assign latch_slot_try_granted = slot_latch_try_valid && (!try_held || try_handoff);
  assign try_park = slot_latch_try_valid && !latch_slot_try_granted;

  always_comb begin
    latch_slot_handoff_valid = 1'b0;
    latch_slot_handoff_slot  = '0;
    for (int s = 0; s < Slots; s++) begin
      if (handoff[s]) begin
        latch_slot_handoff_valid = 1'b1;
        latch_slot_handoff_slot  = SlotWidth'(s);
      end
    end
  end

  // Latch table
  //
  // A hand-off writes each slot's row at its own parked entry, so the write enables
  // come from the choice without going through an encoded slot number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      key_q  <= '0;
    end else begin
      if (slot_latch_release_valid) begin
        held_q[slot_latch_release_slot][slot_latch_release_entry] <= 1'b0;
      end
      for (int s = 0; s < Slots; s++) begin
        if (handoff[s]) begin
          held_q[s][park_entry_q[s]] <= 1'b1;
          key_q[s][park_entry_q[s]]  <= slot_latch_release_key;
        end
      end
      if (latch_slot_try_granted) begin
        held_q[slot_latch_try_slot][slot_latch_try_entry] <= 1'b1;
        key_q[slot_latch_try_slot][slot_latch_try_entry]  <= slot_latch_try_key;
      end
    end
  end

  // Parked slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= '0;
      park_entry_q <= '0;
      park_key_q   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (handoff[s]) park_valid_q[s] <= 1'b0;
      end
      if (try_park) begin
        park_valid_q[slot_latch_try_slot] <= 1'b1;
        park_entry_q[slot_latch_try_slot] <= slot_latch_try_entry;
        park_key_q[slot_latch_try_slot]   <= slot_latch_try_key;
      end
    end
  end

  assign latch_slot_held = held_q;
  assign latch_slot_key  = key_q;

endmodule

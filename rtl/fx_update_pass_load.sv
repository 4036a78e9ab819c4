// Loader of first pass paths. A slot whose context finished its first pass at
// a leaf reads that pass's levels from the search pipeline's side table, leaf
// first, one row per cycle across all slots, into its own path record. The
// slot holds its tree read back until the load is over. A pass that began at
// the root but saw a change in progress is loaded too, because its level-1
// node still serves as the name of a shared request, but it is not usable.
module fx_update_pass_load
  import fx_pkg::*;
#(
    localparam int unsigned Slots = NumUpdateSlots,
    localparam int unsigned SlotWidth = $clog2(NumUpdateSlots)
) (
    input logic clk,
    input logic rst_n,

    // Slot start and context of every slot
    input logic                                  slot_pass_start,
    input logic [ SlotWidth-1:0]                 slot_pass_start_slot,
    input logic [CtxIdWidth-1:0]                 slot_pass_start_ctx,
    input logic [     Slots-1:0][CtxIdWidth-1:0] slot_pass_ctx,
    input logic [     Slots-1:0]                 slot_pass_take,

    // Side table in the search pipeline
    input  logic           [NumContexts-1:0] search_upd_pass_valid,
    output logic                             upd_search_pass_read_valid,
    output logic           [ CtxIdWidth-1:0] upd_search_pass_read_ctx,
    output logic           [ LevelWidth-1:0] upd_search_pass_read_level,
    input  fx_pass_level_t                   search_upd_pass_level,

    // Loaded path per slot
    output logic [        Slots-1:0]                   pass_slot_loading,
    output logic [        Slots-1:0]                   pass_slot_usable,
    output logic [        Slots-1:0]                   pass_slot_rooted,
    output logic [        Slots-1:0][VersionWidth-1:0] pass_slot_version,
    output logic [        Slots-1:0][  LevelWidth-1:0] pass_slot_top,
    output logic [        Slots-1:0]                   pass_slot_write,
    output logic [   LevelWidth-1:0]                   pass_slot_write_level,
    output logic [  NodeIdWidth-1:0]                   pass_slot_write_id,
    output logic [EntryIdxWidth-1:0]                   pass_slot_write_index
);

  // Load state per slot
  logic [     Slots-1:0]                   pending_q;
  logic [     Slots-1:0]                   waiting_q;
  logic [     Slots-1:0][  LevelWidth-1:0] level_q;
  logic [     Slots-1:0]                   usable_q;
  logic [     Slots-1:0]                   rooted_q;
  logic [     Slots-1:0][VersionWidth-1:0] version_q;
  logic [     Slots-1:0][  LevelWidth-1:0] top_q;

  // Read in flight
  logic                                    read_valid_q;
  logic [ SlotWidth-1:0]                   read_slot_q;
  logic [ SlotWidth-1:0]                   pointer_q;

  logic [     Slots-1:0]                   want;
  logic                                    grant_valid;
  logic [ SlotWidth-1:0]                   grant_slot;
  logic                                    row_leaf;
  logic [LevelWidth-1:0]                   row_top;
  logic                                    row_usable;
  logic                                    row_rooted;
  logic                                    row_last;

  // Round-robin pick of one read per cycle
  assign want = pending_q & ~waiting_q;

  always_comb begin
    grant_valid = 1'b0;
    grant_slot  = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (want[SlotWidth'(pointer_q+SlotWidth'(k))]) begin
        grant_valid = 1'b1;
        grant_slot  = SlotWidth'(pointer_q + SlotWidth'(k));
      end
    end
  end

  assign upd_search_pass_read_valid = grant_valid;
  assign upd_search_pass_read_ctx = slot_pass_ctx[grant_slot];
  assign upd_search_pass_read_level = level_q[grant_slot];

  // Row returned a cycle later. The leaf row carries the pass's version, flags and top.
  assign row_leaf = level_q[read_slot_q] == '0;
  assign row_top = row_leaf ? search_upd_pass_level.top : top_q[read_slot_q];
  assign row_usable = row_leaf ? (search_upd_pass_level.rooted && !search_upd_pass_level.busy) :
      usable_q[read_slot_q];
  assign row_rooted = row_leaf ? search_upd_pass_level.rooted : rooted_q[read_slot_q];
  assign row_last = !row_rooted || (level_q[read_slot_q] == row_top);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_slot_q <= '0;
      pointer_q <= '0;
    end else begin
      read_valid_q <= grant_valid;
      if (grant_valid) begin
        read_slot_q <= grant_slot;
        pointer_q   <= grant_slot + SlotWidth'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      waiting_q <= '0;
      level_q <= '0;
      usable_q <= '0;
      rooted_q <= '0;
      version_q <= '0;
      top_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (slot_pass_start && (slot_pass_start_slot == SlotWidth'(s))) begin
          pending_q[s] <= search_upd_pass_valid[slot_pass_start_ctx];
          waiting_q[s] <= 1'b0;
          level_q[s]   <= '0;
          usable_q[s]  <= 1'b0;
          rooted_q[s]  <= 1'b0;
        end else begin
          if (grant_valid && (grant_slot == SlotWidth'(s))) begin
            waiting_q[s] <= 1'b1;
          end
          if (read_valid_q && (read_slot_q == SlotWidth'(s))) begin
            waiting_q[s] <= 1'b0;
            usable_q[s] <= row_usable;
            rooted_q[s] <= row_rooted;
            top_q[s] <= row_top;
            if (row_leaf) version_q[s] <= search_upd_pass_level.version;
            if (row_last) pending_q[s] <= 1'b0;
            else level_q[s] <= level_q[s] + LevelWidth'(1);
          end
          // A path is offered once, at the slot's first tree read
          if (slot_pass_take[s]) usable_q[s] <= 1'b0;
        end
      end
    end
  end

  // Record writes of the loaded levels
  always_comb begin
    pass_slot_write = '0;
    pass_slot_write[read_slot_q] = read_valid_q && row_rooted;
  end

  assign pass_slot_write_level = level_q[read_slot_q];
  assign pass_slot_write_id = search_upd_pass_level.id;
  assign pass_slot_write_index = search_upd_pass_level.index;

  assign pass_slot_loading = pending_q;
  assign pass_slot_usable = usable_q & ~pending_q;
  assign pass_slot_rooted = rooted_q & ~pending_q;
  assign pass_slot_version = version_q;
  assign pass_slot_top = top_q;

endmodule

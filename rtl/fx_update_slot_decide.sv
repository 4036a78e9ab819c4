// Decisions of one update slot, from its registers and the visit stage
module fx_update_slot_decide
  import fx_pkg::*;
  import fx_update_pkg::*;
#(
    localparam int unsigned Entries       = LatchEntries,
    localparam int unsigned EntryWidth    = LatchEntryWidth,
    localparam int unsigned LatchKeyWidth = NodeIdWidth + 1
) (
    // Slot registers
    input fx_update_slot_state_e                       slot_decide_state,
    input logic                  [UpdateKindWidth-1:0] slot_decide_kind,
    input logic                  [    TreeIdWidth-1:0] slot_decide_tree,
    input logic                  [    HeightWidth-1:0] slot_decide_height,
    input logic                  [     LevelWidth-1:0] slot_decide_level,
    input logic                  [    NodeIdWidth-1:0] slot_decide_next_id,
    input logic                  [    HeightWidth-1:0] slot_decide_target,
    input logic                  [    HeightWidth-1:0] slot_decide_node_held,
    input logic                  [    HeightWidth-1:0] slot_decide_limbo_held,
    input logic                  [        Entries-1:0] slot_decide_plain,
    input logic                  [        Entries-1:0] slot_decide_count,

    // Path decisions
    input logic [HeightWidth-1:0] path_decide_need,
    input logic [NodeIdWidth-1:0] path_decide_sibling_id,

    // Visit stage and structural engine
    input logic [FillWidth-1:0] visit_decide_fill_s1,
    input logic                 mod_decide_cmd_valid,

    // Reservation and edit decisions
    output logic [HeightWidth-1:0] decide_slot_goal,
    output logic [    Entries-1:0] decide_slot_above,
    output logic                   decide_slot_visit_leaf_only,
    output logic                   decide_slot_safe_visit,
    output logic                   decide_slot_edit_wait,

    // Port wants
    output logic decide_ports_want_try,
    output logic decide_ports_want_tree,
    output logic decide_ports_want_read,
    output logic decide_ports_want_reserve,
    output logic decide_ports_want_unreserve,
    output logic decide_ports_want_limbo,
    output logic decide_ports_want_limbo_return,
    output logic decide_ports_want_count,
    output logic decide_ports_want_plain,
    output logic decide_ports_want_token,
    output logic decide_ports_want_result,

    // Next release and latch try
    output logic [   EntryWidth-1:0] decide_ports_count_pick,
    output logic [   EntryWidth-1:0] decide_latch_plain_pick,
    output logic [   EntryWidth-1:0] decide_latch_try_entry,
    output logic [LatchKeyWidth-1:0] decide_latch_try_key
);

  fx_update_slot_state_e                       state;
  logic                  [UpdateKindWidth-1:0] kind;
  logic                  [    HeightWidth-1:0] height;
  logic                  [     LevelWidth-1:0] level;
  logic                  [      FillWidth-1:0] visit_fill;
  logic                  [    HeightWidth-1:0] goal;

  assign state = slot_decide_state;
  assign kind = slot_decide_kind;
  assign height = slot_decide_height;
  assign level = slot_decide_level;
  assign visit_fill = visit_decide_fill_s1;

  function automatic logic [EntryWidth-1:0] fx_lowest(input logic [Entries-1:0] mask);
    logic [EntryWidth-1:0] index;
    index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (mask[e]) index = EntryWidth'(e);
    end
    return index;
  endfunction

  assign goal = (state == SlotLeaf) ? path_decide_need : slot_decide_target;

  // Latches above the level
  always_comb begin
    decide_slot_above = '0;
    for (int l = 0; l < MaxHeight; l++) decide_slot_above[1+l] = LevelWidth'(l) > level;
  end

  // Leaf edits straight from the visit
  always_comb begin
    unique case (kind)
      UpdateOverwrite: decide_slot_visit_leaf_only = 1'b1;
      UpdateInsert: decide_slot_visit_leaf_only = visit_fill < FillWidth'(NodeEntries);
      default:
      decide_slot_visit_leaf_only = (height > HeightWidth'(1)) &&
          (visit_fill > FillWidth'(MinFill));
    endcase
  end

  assign decide_slot_edit_wait = (state == SlotEditWait) ||
      ((state == SlotReadWait) && (level == '0));

  // Safety of the visited node
  always_comb begin
    unique case (kind)
      UpdateOverwrite: decide_slot_safe_visit = 1'b1;
      UpdateInsert: decide_slot_safe_visit = visit_fill < FillWidth'(NodeEntries);
      default: begin
        if (HeightWidth'(level) + HeightWidth'(1) != height) begin
          decide_slot_safe_visit = visit_fill > FillWidth'(MinFill);
        end else if (level == '0) begin
          decide_slot_safe_visit = visit_fill >= FillWidth'(2);
        end else begin
          decide_slot_safe_visit = visit_fill > FillWidth'(2);
        end
      end
    endcase
  end

  // Wants
  always_comb begin
    decide_ports_want_try = (state == SlotAnchorTry) || (state == SlotNodeTry) ||
        (state == SlotSiblingTry) || ((state == SlotNext) && (level != '0));
    decide_ports_want_tree = (state == SlotTreeRead);
    // Leaf reads hold back while the structural engine waits for the datapath
    decide_ports_want_read = (state == SlotRead) ||
        ((state == SlotEditRead) && !mod_decide_cmd_valid);
    decide_ports_want_reserve = ((state == SlotReserve) || (state == SlotLeaf)) &&
        (goal > slot_decide_node_held);
    decide_ports_want_unreserve = (((state == SlotReserve) || (state == SlotLeaf)) &&
        (goal < slot_decide_node_held)) ||
        (((state == SlotUnreserve) || (state == SlotQuiet)) && (slot_decide_node_held != '0));
    decide_ports_want_limbo = (state == SlotLimbo);
    decide_ports_want_limbo_return = (state == SlotUnreserve) && (slot_decide_limbo_held != '0);
    decide_ports_want_count = (state == SlotRelease) && (slot_decide_count != '0);
    decide_ports_want_plain = (state == SlotRelease) && (slot_decide_plain != '0);
    decide_ports_want_token = (state == SlotModifyWait);
    decide_ports_want_result = (state == SlotResult);
  end

  assign decide_slot_goal = goal;
  assign decide_ports_count_pick = fx_lowest(slot_decide_count);
  assign decide_latch_plain_pick = fx_lowest(slot_decide_plain);

  // Latch try
  always_comb begin
    decide_latch_try_entry = EntryWidth'(LatchEntrySibling);
    decide_latch_try_key   = {1'b0, path_decide_sibling_id};
    if (state == SlotAnchorTry) begin
      decide_latch_try_entry = EntryWidth'(LatchEntryAnchor);
      decide_latch_try_key   = {1'b1, (NodeIdWidth - TreeIdWidth)'(0), slot_decide_tree};
    end else if (state == SlotNodeTry) begin
      decide_latch_try_entry = EntryWidth'(1) + EntryWidth'(level);
      decide_latch_try_key   = {1'b0, slot_decide_next_id};
    end else if (state == SlotNext) begin
      // The try of the level below, asked for one cycle early
      decide_latch_try_entry = EntryWidth'(level);
      decide_latch_try_key   = {1'b0, slot_decide_next_id};
    end
  end

endmodule

// Decisions of one update slot, from its registers and the visit stage
module fx_update_slot_decide
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    // Slot registers
    input fx_update_slot_state_e                       slot_decide_state,
    input logic                  [UpdateKindWidth-1:0] slot_decide_kind,
    input logic                  [    HeightWidth-1:0] slot_decide_height,
    input logic                  [    HeightWidth-1:0] slot_decide_node_held,
    input logic                  [    HeightWidth-1:0] slot_decide_limbo_held,
    input logic                  [    HeightWidth-1:0] slot_decide_limbo_target,
    input logic                                        slot_decide_plain,
    input logic                  [      MaxHeight-1:0] slot_decide_count,

    // Path decisions
    input logic [HeightWidth-1:0] path_decide_need,

    // Visit stage and structural engine
    input logic [FillWidth-1:0] visit_decide_fill_s1,
    input logic                 mod_decide_cmd_valid,
    input logic                 pass_decide_loading,

    // Reservation and edit decisions
    output logic [HeightWidth-1:0] decide_slot_goal,
    output logic                   decide_slot_visit_leaf_only,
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

    // Next count-add
    output logic [LevelWidth-1:0] decide_ports_count_pick
);

  fx_update_slot_state_e                       state;
  logic                  [UpdateKindWidth-1:0] kind;
  logic                  [    HeightWidth-1:0] height;
  logic                  [      FillWidth-1:0] visit_fill;
  logic                  [    HeightWidth-1:0] goal;

  assign state = slot_decide_state;
  assign kind = slot_decide_kind;
  assign height = slot_decide_height;
  assign visit_fill = visit_decide_fill_s1;

  // Exact need at the leaf, nothing before it
  assign goal = (state == SlotLeaf) ? path_decide_need : '0;

  // Leaf edits straight from the visit. A root leaf may lose a key down to fill 1.
  always_comb begin
    unique case (kind)
      UpdateOverwrite: decide_slot_visit_leaf_only = 1'b1;
      UpdateInsert: decide_slot_visit_leaf_only = visit_fill < FillWidth'(NodeEntries);
      default: begin
        decide_slot_visit_leaf_only = (height > HeightWidth'(1)) ?
            (visit_fill > FillWidth'(MinFill)) : (visit_fill >= FillWidth'(2));
      end
    endcase
  end

  assign decide_slot_edit_wait = (state == SlotEditWait);

  // Wants
  always_comb begin
    decide_ports_want_try = (state == SlotLeafTry);
    decide_ports_want_tree = (state == SlotTreeRead) && !pass_decide_loading;
    // Leaf reads hold back while the structural engine waits for the datapath
    decide_ports_want_read = (state == SlotRead) ||
        ((state == SlotEditRead) && !mod_decide_cmd_valid);
    decide_ports_want_reserve = (state == SlotLeaf) && (goal > slot_decide_node_held);
    decide_ports_want_unreserve = ((state == SlotLeaf) && (goal < slot_decide_node_held)) ||
        (((state == SlotUnreserve) || (state == SlotQuiet)) && (slot_decide_node_held != '0));
    decide_ports_want_limbo = (state == SlotLimbo) &&
        (slot_decide_limbo_target > slot_decide_limbo_held);
    decide_ports_want_limbo_return = (state == SlotUnreserve) && (slot_decide_limbo_held != '0);
    decide_ports_want_count = ((state == SlotRelease) || (state == SlotModify)) &&
        (slot_decide_count != '0);
    decide_ports_want_plain = (state == SlotRelease) && slot_decide_plain;
    decide_ports_want_token = (state == SlotModifyWait);
    decide_ports_want_result = (state == SlotResult);
  end

  // Lowest level with a count-add left
  always_comb begin
    decide_ports_count_pick = '0;
    for (int l = MaxHeight - 1; l >= 0; l--) begin
      if (slot_decide_count[l]) decide_ports_count_pick = LevelWidth'(l);
    end
  end

  assign decide_slot_goal = goal;

endmodule

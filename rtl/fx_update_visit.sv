// Check of one latched node read in pass two. It validates the node against
// the slot's tree, level and key, picks the entry on the key's path and the
// id of its sibling (the left neighbour if there is one, else the right), and
// registers the result for the slot in the cycle after the response.
module fx_update_visit
  import fx_pkg::*;
  import fx_update_pkg::*;
#(
    localparam int unsigned Slots = NumUpdateSlots,
    localparam int unsigned SlotWidth = $clog2(NumUpdateSlots)
) (
    input logic clk,
    input logic rst_n,

    input logic         cache_upd_rsp_valid,
    input fx_node_rsp_t cache_upd_rsp,

    input logic [Slots-1:0][KeyWidth-1:0]    slot_visit_key,
    input logic [Slots-1:0][TreeIdWidth-1:0] slot_visit_tree,
    input logic [Slots-1:0][LevelWidth-1:0]  slot_visit_level,

    output logic                             visit_slot_valid_s1,
    output logic         [    SlotWidth-1:0] visit_slot_slot_s1,
    output fx_node_rsp_e                     visit_slot_outcome_s1,
    output logic                             visit_slot_ok_s1,
    output logic         [    FillWidth-1:0] visit_slot_fill_s1,
    output logic         [EntryIdxWidth-1:0] visit_slot_index_s1,
    output logic         [  NodeIdWidth-1:0] visit_slot_child_s1,
    output logic         [  NodeIdWidth-1:0] visit_slot_sibling_s1,
    output logic                             visit_slot_has_left_s1
);

  logic     [    SlotWidth-1:0] slot;
  fx_node_t                     node;
  logic     [     KeyWidth-1:0] key;
  logic     [    NodeEntries:0] at_or_below;
  logic     [  NodeEntries-1:0] pick;
  logic                         low_ok;
  logic                         high_ok;
  logic                         header_ok;
  logic                         ok;
  logic     [EntryIdxWidth-1:0] index;
  logic     [  NodeIdWidth-1:0] child;
  logic     [  NodeIdWidth-1:0] left;
  logic     [  NodeIdWidth-1:0] right;
  logic     [  NodeIdWidth-1:0] sibling;
  logic                         has_left;
  logic                         is_update;
  logic                         capture;

  assign is_update = cache_upd_rsp.requester[RequesterWidth-1:SlotWidth] ==
      (RequesterWidth - SlotWidth)'(RequesterUpdateBase >> SlotWidth);
  assign slot = cache_upd_rsp.requester[SlotWidth-1:0];
  assign node = cache_upd_rsp.node;
  assign key = slot_visit_key[slot];
  assign capture = cache_upd_rsp_valid && is_update;

  // Entry compares. Entry 0 of an internal node stands for its low fence and
  // is taken without a compare, because a leftmost node may hold any key there.
  always_comb begin
    at_or_below = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      at_or_below[i] = (FillWidth'(i) < node.header.fill) &&
          !fx_update_key_below(key, node.entries[i].key);
    end
    if (node.header.level != '0) begin
      at_or_below[0] = node.header.fill != '0;
    end
  end

  always_comb begin
    for (int i = 0; i < NodeEntries; i++) pick[i] = at_or_below[i] && !at_or_below[i+1];
  end

  always_comb begin
    index = '0;
    child = '0;
    left  = '0;
    right = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      if (pick[i]) begin
        index = EntryIdxWidth'(i);
        child = node.entries[i].value[NodeIdWidth-1:0];
      end
      if (i > 0 && pick[i]) left = node.entries[i-1].value[NodeIdWidth-1:0];
      if (i + 1 < NodeEntries && pick[i]) right = node.entries[i+1].value[NodeIdWidth-1:0];
    end
    if (pick == '0) child = node.entries[0].value[NodeIdWidth-1:0];
    has_left = (index != '0);
    sibling  = has_left ? left : right;
  end

  // Header checks
  assign low_ok = node.header.flags.low_inf || !fx_update_key_below(key, node.header.low_fence);
  assign high_ok = node.header.flags.high_inf || fx_update_key_below(key, node.header.high_fence);
  assign header_ok = (node.header.tree == slot_visit_tree[slot]) &&
      (node.header.level == slot_visit_level[slot]) && !node.header.flags.dead &&
      (node.header.fill != '0) && (node.header.fill <= FillWidth'(NodeEntries));
  assign ok = low_ok && high_ok && header_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_slot_valid_s1 <= 1'b0;
    end else begin
      visit_slot_valid_s1 <= capture;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_slot_slot_s1 <= '0;
      visit_slot_outcome_s1 <= RspRetry;
      visit_slot_ok_s1 <= 1'b0;
      visit_slot_fill_s1 <= '0;
      visit_slot_index_s1 <= '0;
      visit_slot_child_s1 <= '0;
      visit_slot_sibling_s1 <= '0;
      visit_slot_has_left_s1 <= 1'b0;
    end else if (capture) begin
      visit_slot_slot_s1 <= slot;
      visit_slot_outcome_s1 <= cache_upd_rsp.outcome;
      visit_slot_ok_s1 <= ok;
      visit_slot_fill_s1 <= node.header.fill;
      visit_slot_index_s1 <= index;
      visit_slot_child_s1 <= child;
      visit_slot_sibling_s1 <= sibling;
      visit_slot_has_left_s1 <= has_left;
    end
  end

endmodule

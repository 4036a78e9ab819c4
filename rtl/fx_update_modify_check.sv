// Sibling check of one level of a borrow or merge, from the registered sibling
// and parent images, and whether a merge cascade goes on to the level above
module fx_update_modify_check
  import fx_pkg::*;
(
    input logic            [TreeIdWidth-1:0]                    tree,
    input logic            [HeightWidth-1:0]                    height,
    input logic            [ LevelWidth-1:0]                    level,
    input logic            [  MaxHeight-1:0][EntryIdxWidth-1:0] path_index,
    input logic            [  MaxHeight-1:0][    FillWidth-1:0] path_fill,
    input logic                                                 sibling_left,
    input fx_node_header_t                                      sibling,
    input fx_entry_t       [NodeEntries-1:0]                    parent_entries,

    output logic                   sibling_ok,
    output logic                   cascade_on,
    output logic [NodeIdWidth-1:0] parent_sibling_id
);

  logic [   LevelWidth-1:0] parent_level;
  logic [EntryIdxWidth-1:0] node_entry;
  logic [EntryIdxWidth-1:0] fence_entry;
  logic [EntryIdxWidth-1:0] sibling_entry;
  logic [     KeyWidth-1:0] shared_fence;
  logic                     fence_ok;
  logic                     sibling_merges;
  logic                     parent_root;
  logic                     unused_header;

  assign parent_level = level + LevelWidth'(1);
  assign node_entry = path_index[parent_level];

  // The fence that the sibling shares with the node is the parent's key between them. A node
  // with no left neighbour is entry 0, so its right sibling is entry 1.
  assign fence_entry = sibling_left ? node_entry : EntryIdxWidth'(1);
  assign sibling_entry = sibling_left ? node_entry - EntryIdxWidth'(1) : EntryIdxWidth'(1);
  assign shared_fence = parent_entries[fence_entry].key;
  assign parent_sibling_id = parent_entries[sibling_entry].value[NodeIdWidth-1:0];

  // Checks of a descent node, with the shared fence in place of the key
  assign fence_ok = sibling_left ?
      (!sibling.flags.high_inf && sibling.high_fence == shared_fence) :
      (!sibling.flags.low_inf && sibling.low_fence == shared_fence);
  assign sibling_ok = (sibling.tree == tree) && (sibling.level == level) &&
      !sibling.flags.dead && (sibling.fill != '0) &&
      (sibling.fill <= FillWidth'(NodeEntries)) && fence_ok;

  assign unused_header = ^{sibling.reserved, sibling.tree_pad, sibling.flags_pad,
      sibling.level_pad, sibling.right, sibling.count};

  // A merge takes an entry out of the parent, which then needs a sibling of its own unless it
  // is the root or keeps more than the minimum
  assign sibling_merges = sibling.fill <= FillWidth'(MinFill);
  assign parent_root = (HeightWidth'(parent_level) + HeightWidth'(1) == height);
  assign cascade_on = sibling_merges && !parent_root &&
      (path_fill[parent_level] == FillWidth'(MinFill));

endmodule

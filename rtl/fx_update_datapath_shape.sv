// Shape stage of the update datapath. The edited node is split, joined to
// its sibling for a borrow or merge, or passed on, and the parent takes the
// matching child edit. Images leave in write order with zero counts. The
// count stages fill them in, and the parent's child counts of the changed
// entries are patched in the result stage.
module fx_update_datapath_shape
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    // Edit fields were used by the edit stage
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_update_op_t                     op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              found,
    input logic            [ ValueWidth-1:0] found_value,
    input fx_entry_t       [EditEntries-1:0] edited,
    input logic            [  FillWidth-1:0] edited_fill,
    // Count and padding of the input header are rebuilt
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_node_header_t                   node_header,
    input fx_node_t                          sibling,
    input fx_node_t                          parent,
    /* verilator lint_on UNUSEDSIGNAL */

    output fx_update_image_t [UpdateImages-1:0] images,
    output fx_update_shape_t                    shape
);

  localparam int unsigned EntryBits = $bits(fx_entry_t);

  // Counts and padding of the input headers are rebuilt
  /* verilator lint_off UNUSEDSIGNAL */
  fx_node_header_t                     sibling_header;
  fx_node_header_t                     parent_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                split;
  logic                                borrow_left;
  logic                                borrow_right;
  logic                                merge_left;
  logic                                merge_right;
  logic                                borrow;
  logic                                merge;
  logic                                from_left;
  logic                                leaf;
  logic            [     KeyWidth-1:0] separator;
  fx_entry_t                           sibling_last;
  fx_entry_t       [  NodeEntries-1:0] edited_node;
  fx_entry_t       [  NodeEntries-1:0] split_left;
  fx_entry_t       [  NodeEntries-1:0] split_right;
  fx_entry_t       [  NodeEntries-1:0] sibling_rest;
  fx_entry_t       [  NodeEntries-1:0] join_head;
  fx_entry_t       [  NodeEntries-1:0] join_tail;
  fx_entry_t       [  NodeEntries-1:0] join_shifted;
  fx_entry_t       [  NodeEntries-1:0] joined;
  logic            [    FillWidth-1:0] join_head_fill;
  fx_update_edit_e                     parent_edit;
  logic            [EntryIdxWidth-1:0] parent_edit_index;
  // The spare entry of a parent edit is never used, as a full parent splits first
  /* verilator lint_off UNUSEDSIGNAL */
  fx_entry_t       [  EditEntries-1:0] parent_edited;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [    FillWidth-1:0] parent_edited_fill;
  fx_node_t                            first_node;
  fx_node_t                            parent_node;
  fx_node_t                            last_node;
  fx_node_t                            root_node;
  logic                                node_collapse;
  logic                                node_empty;
  logic                                parent_collapse;
  // A parent edit never looks up a key
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                parent_found;
  logic            [   ValueWidth-1:0] parent_found_value;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sibling_header = sibling.header;
  assign parent_header = parent.header;

  // Step decode
  assign split = op.step == StepSplit;
  assign borrow_left = op.step == StepBorrowLeft;
  assign borrow_right = op.step == StepBorrowRight;
  assign merge_left = op.step == StepMergeLeft;
  assign merge_right = op.step == StepMergeRight;
  assign borrow = borrow_left || borrow_right;
  assign merge = merge_left || merge_right;
  assign from_left = borrow_left || merge_left;
  assign leaf = node_header.level == '0;

  // Fixed slices
  always_comb begin
    edited_node  = edited[NodeEntries-1:0];
    split_left   = '0;
    split_right  = '0;
    sibling_rest = '0;
    for (int i = 0; i < int'(SplitLeftEntries); i++) begin
      split_left[i] = edited[i];
    end
    for (int i = 0; i < int'(SplitRightEntries); i++) begin
      split_right[i] = edited[SplitLeftEntries+i];
    end
    for (int i = 0; i + 1 < int'(NodeEntries); i++) begin
      sibling_rest[i] = sibling.entries[i+1];
    end
  end

  // Donor's last entry
  always_comb begin
    sibling_last = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      if (FillWidth'(i + 1) == sibling_header.fill) sibling_last = sibling.entries[i];
    end
  end

  always_comb begin
    unique case (1'b1)
      split: separator = edited[SplitLeftEntries].key;
      borrow_right: separator = sibling.entries[1].key;
      borrow_left: separator = sibling_last.key;
      default: separator = '0;
    endcase
  end

  // Join of two entry lists, the tail shifted up past the head
  always_comb begin
    join_head = edited_node;
    join_head_fill = edited_fill;
    join_tail = sibling.entries;
    if (merge_left) begin
      join_head = sibling.entries;
      join_head_fill = sibling_header.fill;
      join_tail = edited_node;
    end else if (borrow_left) begin
      join_head = '0;
      join_head[0] = sibling_last;
      join_head_fill = FillWidth'(1);
      join_tail = edited_node;
    end
  end

  assign join_shifted = join_tail << (int'(join_head_fill) * EntryBits);

  always_comb begin
    for (int i = 0; i < NodeEntries; i++) begin
      joined[i] = (FillWidth'(i) < join_head_fill) ? join_head[i] : join_shifted[i];
    end
  end

  // Parent edit
  always_comb begin
    unique case (1'b1)
      split:   parent_edit = EditChildSplit;
      borrow:  parent_edit = EditChildBorrow;
      merge:   parent_edit = EditChildMerge;
      default: parent_edit = EditChildCount;
    endcase
  end

  assign parent_edit_index = from_left ? op.parent_index - 1'b1 : op.parent_index;

  fx_update_datapath_edit u_parent_edit (
      .entries    (parent.entries),
      .fill       (parent_header.fill),
      .edit       (parent_edit),
      .key        ('0),
      .value      ('0),
      .index      (parent_edit_index),
      .index_count('0),
      .child_key  (separator),
      .child_id   (op.new_id),
      .child_count('0),
      .edited     (parent_edited),
      .edited_fill(parent_edited_fill),
      .found      (parent_found),
      .found_value(parent_found_value)
  );

  // Root checks
  assign node_collapse = op.node_root && (op.step == StepNone) && !leaf &&
      (edited_fill == FillWidth'(1));
  assign node_empty = op.node_root && (op.step == StepNone) && leaf && (edited_fill == '0);
  assign parent_collapse = op.parent_root && (op.parent_mode == ParentUpdate) &&
      (parent_edited_fill == FillWidth'(1));

  // First image: node, right half, receiver or merged left
  always_comb begin
    first_node = '0;
    unique case (op.step)
      StepSplit: begin
        first_node.entries = split_right;
        first_node.header = fx_update_header(
          separator,
          1'b0,
          node_header.high_fence,
          node_header.flags.high_inf,
          node_header.right,
          node_header.level,
          FillWidth'(SplitRightEntries),
          node_header.tree,
          1'b0
        );
      end
      StepBorrowLeft: begin
        first_node.entries = joined;
        first_node.header = fx_update_header(
          separator,
          1'b0,
          node_header.high_fence,
          node_header.flags.high_inf,
          node_header.right,
          node_header.level,
          edited_fill + 1'b1,
          node_header.tree,
          1'b0
        );
      end
      StepBorrowRight: begin
        first_node.entries = joined;
        first_node.header = fx_update_header(
          node_header.low_fence,
          node_header.flags.low_inf,
          separator,
          1'b0,
          node_header.right,
          node_header.level,
          edited_fill + 1'b1,
          node_header.tree,
          1'b0
        );
      end
      StepMergeLeft: begin
        first_node.entries = joined;
        first_node.header = fx_update_header(
          sibling_header.low_fence,
          sibling_header.flags.low_inf,
          node_header.high_fence,
          node_header.flags.high_inf,
          node_header.right,
          node_header.level,
          sibling_header.fill + edited_fill,
          node_header.tree,
          1'b0
        );
      end
      StepMergeRight: begin
        first_node.entries = joined;
        first_node.header = fx_update_header(
          node_header.low_fence,
          node_header.flags.low_inf,
          sibling_header.high_fence,
          sibling_header.flags.high_inf,
          sibling_header.right,
          node_header.level,
          edited_fill + sibling_header.fill,
          node_header.tree,
          1'b0
        );
      end
      StepNewLeaf: begin
        first_node.entries[0].key = op.key;
        first_node.entries[0].value = op.value;
        first_node.header =
            fx_update_header('0, 1'b1, '0, 1'b1, NodeNone, '0, FillWidth'(1), op.tree, 1'b0);
      end
      default: begin
        first_node.entries = edited_node;
        first_node.header = fx_update_header(
          node_header.low_fence,
          node_header.flags.low_inf,
          node_header.high_fence,
          node_header.flags.high_inf,
          node_header.right,
          node_header.level,
          edited_fill,
          node_header.tree,
          node_collapse || node_empty
        );
      end
    endcase
  end

  // Last image: left half, donor or dead right node
  always_comb begin
    last_node = '0;
    unique case (op.step)
      StepSplit: begin
        last_node.entries = split_left;
        last_node.header = fx_update_header(
          node_header.low_fence,
          node_header.flags.low_inf,
          separator,
          1'b0,
          op.new_id,
          node_header.level,
          FillWidth'(SplitLeftEntries),
          node_header.tree,
          1'b0
        );
      end
      StepBorrowLeft: begin
        last_node.entries = sibling.entries;
        last_node.header = fx_update_header(
          sibling_header.low_fence,
          sibling_header.flags.low_inf,
          separator,
          1'b0,
          sibling_header.right,
          sibling_header.level,
          sibling_header.fill - 1'b1,
          sibling_header.tree,
          1'b0
        );
      end
      StepBorrowRight: begin
        last_node.entries = sibling_rest;
        last_node.header = fx_update_header(
          separator,
          1'b0,
          sibling_header.high_fence,
          sibling_header.flags.high_inf,
          sibling_header.right,
          sibling_header.level,
          sibling_header.fill - 1'b1,
          sibling_header.tree,
          1'b0
        );
      end
      StepMergeLeft: begin
        last_node.entries = edited_node;
        last_node.header = fx_update_header(
          node_header.low_fence,
          node_header.flags.low_inf,
          node_header.high_fence,
          node_header.flags.high_inf,
          node_header.right,
          node_header.level,
          edited_fill,
          node_header.tree,
          1'b1
        );
      end
      StepMergeRight: begin
        last_node.entries = sibling.entries;
        last_node.header = fx_update_header(
          sibling_header.low_fence,
          sibling_header.flags.low_inf,
          sibling_header.high_fence,
          sibling_header.flags.high_inf,
          sibling_header.right,
          sibling_header.level,
          sibling_header.fill,
          sibling_header.tree,
          1'b1
        );
      end
      default: begin
        last_node = '0;
      end
    endcase
  end

  // Middle image: parent or new root
  always_comb begin
    root_node = '0;
    root_node.entries[0].key = node_header.flags.low_inf ? '0 : node_header.low_fence;
    root_node.entries[0].value = {CountWidth'(0), op.node_id};
    root_node.entries[1].key = separator;
    root_node.entries[1].value = {CountWidth'(0), op.new_id};
    root_node.header = fx_update_header('0, 1'b1, '0, 1'b1, NodeNone, node_header.level + 1'b1,
                                        FillWidth'(2), node_header.tree, 1'b0);

    parent_node.entries = parent_edited[NodeEntries-1:0];
    parent_node.header = fx_update_header(
      parent_header.low_fence,
      parent_header.flags.low_inf,
      parent_header.high_fence,
      parent_header.flags.high_inf,
      parent_header.right,
      parent_header.level,
      parent_edited_fill,
      parent_header.tree,
      parent_collapse
    );
    if (op.parent_mode == ParentNewRoot) parent_node = root_node;
  end

  // Images in write order
  always_comb begin
    images[ImageFirst].write = 1'b1;
    images[ImageFirst].node  = fx_update_trim(first_node);
    unique case (op.step)
      StepSplit, StepNewLeaf: images[ImageFirst].id = op.new_id;
      StepMergeLeft: images[ImageFirst].id = op.sibling_id;
      default: images[ImageFirst].id = op.node_id;
    endcase

    images[ImageParent].write = op.parent_mode != ParentNone;
    images[ImageParent].node = fx_update_trim(parent_node);
    images[ImageParent].id = (op.parent_mode == ParentNewRoot) ? op.root_id : op.parent_id;

    images[ImageLast].write = split || borrow || merge;
    images[ImageLast].node = fx_update_trim(last_node);
    images[ImageLast].id = (split || merge_left) ? op.node_id : op.sibling_id;

    // Entry 0 of a leftmost internal node stands for minus infinity and is
    // never compared. We write 0 there, because a handed-in key in that entry
    // can end up above entry 1 once a borrow moves the separator down.
    for (int k = 0; k < UpdateImages; k++) begin
      if ((images[k].node.header.level != '0) && images[k].node.header.flags.low_inf) begin
        images[k].node.entries[0].key = '0;
      end
    end
  end

  // Fields for the count and result stages
  always_comb begin
    shape.slot = op.slot;
    shape.found = found;
    shape.found_value = found_value;
    shape.separator = separator;
    shape.left_from_last = split || borrow_left;
    shape.right_valid = split || borrow;
    shape.right_from_last = borrow_right;
    shape.patch_parent = op.parent_mode != ParentNone;
    shape.patch_index = (op.parent_mode == ParentNewRoot) ? '0 : parent_edit_index;
    shape.root_collapse = node_collapse || parent_collapse;
    shape.root_empty = node_empty;
    if (node_collapse) begin
      shape.root_child = edited[0].value[NodeIdWidth-1:0];
    end else if (parent_collapse) begin
      shape.root_child = parent_edited[0].value[NodeIdWidth-1:0];
    end else begin
      shape.root_child = NodeNone;
    end
  end

endmodule

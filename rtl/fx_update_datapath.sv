// Node datapath of the structural engine. It takes one command at a time,
// registers the edited node and forms the child count sums eight entries a
// cycle, each group of entries picked in one cycle and added in the next. The
// split, borrow or merge and the parent edit are views of the edited node and
// the command, which the controller holds on the port until it takes the
// result. The node's entries and header are registered with the command, so
// the views see no path from the node response that the command carries.
module fx_update_datapath
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              ctrl_dp_cmd_valid,
    input  fx_update_cmd_t    ctrl_dp_cmd,
    output logic              dp_ctrl_cmd_ready,
    output logic              dp_ctrl_result_valid,
    output logic              dp_ctrl_result_next,
    output logic              dp_ctrl_first_final,
    output fx_update_result_t dp_ctrl_result,
    input  logic              ctrl_dp_result_ready
);

  localparam int unsigned SumLanes = 8;
  localparam int unsigned SumSteps = (EditEntries + SumLanes - 1) / SumLanes;
  localparam int unsigned StepWidth = $clog2(SumSteps + 3);
  // The lanes of step s are registered in step s and added in step s + 1,
  // because the lane choice and the nine-operand add together missed the
  // clock at the slow corner. Image totals and counts follow the last add.
  // The low half of the edited node is a whole number of lane groups, so a
  // half sum takes the groups of its own steps through its enable.
  localparam logic [StepWidth-1:0] StepLowLast = StepWidth'(SplitLeftEntries / SumLanes);
  localparam logic [StepWidth-1:0] StepSumLast = StepWidth'(SumSteps);
  localparam logic [StepWidth-1:0] StepTotals = StepWidth'(SumSteps + 1);
  localparam logic [StepWidth-1:0] StepCounts = StepWidth'(SumSteps + 2);

  logic                                                 cmd_fire;
  logic                                                 result_fire;
  logic                                                 busy_q;
  logic                                                 running_q;
  logic                                                 selecting;
  logic                                                 summing;
  logic                                                 summing_low;
  logic                                                 summing_high;
  logic             [    StepWidth-1:0]                 step_q;
  logic                                                 result_valid_q;

  // Edit of the node image
  fx_entry_t        [  EditEntries-1:0]                 edit_entries_d;
  logic             [    FillWidth-1:0]                 edit_fill_d;
  logic                                                 edit_found_d;
  logic             [   ValueWidth-1:0]                 edit_found_value_d;
  fx_entry_t        [  EditEntries-1:0]                 edit_entries_q;
  logic             [    FillWidth-1:0]                 edit_fill_q;
  logic                                                 edit_found_q;
  logic             [   ValueWidth-1:0]                 edit_found_value_q;
  fx_node_header_t                                      node_header_q;

  // Child count lanes and sums
  logic             [     SumLanes-1:0][CountWidth-1:0] lane_edited;
  logic             [     SumLanes-1:0][CountWidth-1:0] lane_sibling;
  logic             [     SumLanes-1:0][CountWidth-1:0] lane_parent;
  logic             [     SumLanes-1:0][CountWidth-1:0] lane_edited_q;
  logic             [     SumLanes-1:0][CountWidth-1:0] lane_sibling_q;
  logic             [     SumLanes-1:0][CountWidth-1:0] lane_parent_q;
  logic                                                 parent_pair;
  logic             [EntryIdxWidth-1:0]                 parent_index;
  logic             [   CountWidth-1:0]                 sum_low_q;
  logic             [   CountWidth-1:0]                 sum_high_q;
  logic             [   CountWidth-1:0]                 sum_node_q;
  logic             [   CountWidth-1:0]                 sum_sibling_q;
  logic             [   CountWidth-1:0]                 sum_parent_q;
  logic             [   CountWidth-1:0]                 sum_low_d;
  logic             [   CountWidth-1:0]                 sum_high_d;
  logic             [   CountWidth-1:0]                 sum_node_d;
  logic             [   CountWidth-1:0]                 sum_sibling_d;
  logic             [   CountWidth-1:0]                 sum_parent_d;
  logic             [   CountWidth-1:0]                 first_total_d;
  logic             [   CountWidth-1:0]                 last_total_d;
  logic             [   CountWidth-1:0]                 first_total_q;
  logic             [   CountWidth-1:0]                 last_total_q;

  // Shape views and counts
  fx_update_image_t [ UpdateImages-1:0]                 shape_images;
  fx_update_shape_t                                     shape;
  logic             [   CountWidth-1:0]                 sibling_first_count;
  logic             [   CountWidth-1:0]                 sibling_last_count;
  logic             [ UpdateImages-1:0][CountWidth-1:0] count_d;
  logic             [   CountWidth-1:0]                 left_count_d;
  logic             [   CountWidth-1:0]                 right_count_d;
  logic             [ UpdateImages-1:0][CountWidth-1:0] count_q;
  logic             [   CountWidth-1:0]                 left_count_q;
  logic             [   CountWidth-1:0]                 right_count_q;

  assign cmd_fire = ctrl_dp_cmd_valid && dp_ctrl_cmd_ready;
  assign result_fire = result_valid_q && ctrl_dp_result_ready;
  assign dp_ctrl_cmd_ready = !busy_q;

  // Edit
  fx_update_datapath_edit u_node_edit (
      .entries    (ctrl_dp_cmd.node.entries),
      .fill       (ctrl_dp_cmd.node.header.fill),
      .edit       (ctrl_dp_cmd.op.edit),
      .key        (ctrl_dp_cmd.op.key),
      .value      (ctrl_dp_cmd.op.value),
      .index      (ctrl_dp_cmd.op.index),
      .index_count(ctrl_dp_cmd.op.index_count),
      .child_key  (ctrl_dp_cmd.op.child_key),
      .child_id   (ctrl_dp_cmd.op.child_id),
      .child_count(ctrl_dp_cmd.op.child_count),
      .edited     (edit_entries_d),
      .edited_fill(edit_fill_d),
      .found      (edit_found_d),
      .found_value(edit_found_value_d)
  );

  // Loaded in every idle cycle, which keeps the command valid out of the enable
  always_ff @(posedge clk) begin
    if (!busy_q) begin
      edit_entries_q <= edit_entries_d;
      edit_fill_q <= edit_fill_d;
      edit_found_q <= edit_found_d;
      edit_found_value_q <= edit_found_value_d;
      node_header_q <= ctrl_dp_cmd.node.header;
    end
  end

  // Sequence: lanes, sums, totals, counts, then the result waits
  assign selecting = running_q && (step_q < StepSumLast);
  assign summing = running_q && (step_q != '0) && (step_q <= StepSumLast);
  assign summing_low = summing && (step_q <= StepLowLast);
  assign summing_high = summing && (step_q > StepLowLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      running_q <= 1'b0;
      step_q <= '0;
      result_valid_q <= 1'b0;
    end else begin
      if (cmd_fire) begin
        busy_q <= 1'b1;
        running_q <= 1'b1;
        step_q <= '0;
      end else if (running_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepCounts) begin
          running_q <= 1'b0;
          result_valid_q <= 1'b1;
        end
      end else if (result_fire) begin
        busy_q <= 1'b0;
        result_valid_q <= 1'b0;
      end
    end
  end

  // Eight entries of every image per cycle
  assign parent_pair = (ctrl_dp_cmd.op.step != StepNone) && (ctrl_dp_cmd.op.step != StepSplit) &&
      (ctrl_dp_cmd.op.step != StepNewLeaf);
  assign parent_index = shape.patch_index;

  fx_update_datapath_count #(
      .Lanes    (SumLanes),
      .StepWidth(StepWidth)
  ) u_count (
      .step          (step_q),
      .edited        (edit_entries_q),
      .edited_fill   (edit_fill_q),
      .sibling_fill  (ctrl_dp_cmd.sibling.header.fill),
      .sibling       (ctrl_dp_cmd.sibling.entries),
      .parent_fill   (ctrl_dp_cmd.parent.header.fill),
      .parent        (ctrl_dp_cmd.parent.entries),
      .parent_index  (parent_index),
      .parent_pair   (parent_pair),
      .edited_counts (lane_edited),
      .sibling_counts(lane_sibling),
      .parent_counts (lane_parent)
  );

  always_ff @(posedge clk) begin
    if (selecting) begin
      lane_edited_q  <= lane_edited;
      lane_sibling_q <= lane_sibling;
      lane_parent_q  <= lane_parent;
    end
  end

  // The whole node is summed next to its halves, so that a total is one add.
  // The lanes go through carry-save compressors to one prefix add per sum,
  // because the nine-operand sum as plain adds missed the clock in synthesis.
  fx_update_count_pair_t lanes_edited_pair;
  fx_update_count_pair_t lanes_sibling_pair;
  fx_update_count_pair_t lanes_parent_pair;

  always_comb begin
    lanes_edited_pair = fx_update_count_lanes(lane_edited_q);
    lanes_sibling_pair = fx_update_count_lanes(lane_sibling_q);
    lanes_parent_pair = fx_update_count_lanes(lane_parent_q);
    sum_low_d = fx_update_count_accumulate(sum_low_q, lanes_edited_pair);
    sum_high_d = fx_update_count_accumulate(sum_high_q, lanes_edited_pair);
    sum_node_d = fx_update_count_accumulate(sum_node_q, lanes_edited_pair);
    sum_sibling_d = fx_update_count_accumulate(sum_sibling_q, lanes_sibling_pair);
    sum_parent_d = fx_update_count_accumulate(sum_parent_q, lanes_parent_pair);
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      sum_low_q <= '0;
      sum_high_q <= '0;
      sum_node_q <= '0;
      sum_sibling_q <= '0;
      sum_parent_q <= '0;
    end else if (summing) begin
      if (summing_low) sum_low_q <= sum_low_d;
      if (summing_high) sum_high_q <= sum_high_d;
      sum_node_q <= sum_node_d;
      sum_sibling_q <= sum_sibling_d;
      sum_parent_q <= sum_parent_d;
    end
  end

  // Split, borrow, merge and the parent edit
  fx_update_datapath_shape u_shape (
      .op         (ctrl_dp_cmd.op),
      .found      (edit_found_q),
      .found_value(edit_found_value_q),
      .edited     (edit_entries_q),
      .edited_fill(edit_fill_q),
      .node_header(node_header_q),
      .sibling    (ctrl_dp_cmd.sibling),
      .parent     (ctrl_dp_cmd.parent),
      .images     (shape_images),
      .shape      (shape)
  );

  // Totals of the first and last image
  always_comb begin
    sibling_first_count = ctrl_dp_cmd.sibling.entries[0].value[NodeIdWidth+:CountWidth];
    sibling_last_count  = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      if (FillWidth'(i + 1) == ctrl_dp_cmd.sibling.header.fill) begin
        sibling_last_count = ctrl_dp_cmd.sibling.entries[i].value[NodeIdWidth+:CountWidth];
      end
    end

    unique case (ctrl_dp_cmd.op.step)
      StepSplit: begin
        first_total_d = sum_high_q;
        last_total_d  = sum_low_q;
      end
      StepBorrowRight: begin
        first_total_d = sum_node_q + sibling_first_count;
        last_total_d  = sum_sibling_q - sibling_first_count;
      end
      StepBorrowLeft: begin
        first_total_d = sum_node_q + sibling_last_count;
        last_total_d  = sum_sibling_q - sibling_last_count;
      end
      StepMergeRight: begin
        first_total_d = sum_node_q + sum_sibling_q;
        last_total_d  = sum_sibling_q;
      end
      StepMergeLeft: begin
        first_total_d = sum_node_q + sum_sibling_q;
        last_total_d  = sum_node_q;
      end
      default: begin
        first_total_d = sum_node_q;
        last_total_d  = '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (running_q && step_q == StepTotals) begin
      first_total_q <= first_total_d;
      last_total_q  <= last_total_d;
    end
  end

  // Leaf counts are the fill, and the parent adds the two changed entries
  always_comb begin
    count_d[ImageFirst] = (shape_images[ImageFirst].node.header.level == '0) ?
        CountWidth'(shape_images[ImageFirst].node.header.fill) : first_total_q;
    count_d[ImageLast] = (shape_images[ImageLast].node.header.level == '0) ?
        CountWidth'(shape_images[ImageLast].node.header.fill) : last_total_q;
    left_count_d = shape.left_from_last ? count_d[ImageLast] : count_d[ImageFirst];
    right_count_d = !shape.right_valid ? '0 :
        shape.right_from_last ? count_d[ImageLast] : count_d[ImageFirst];
    count_d[ImageParent] = left_count_d + right_count_d;
    if (ctrl_dp_cmd.op.parent_mode == ParentUpdate) begin
      count_d[ImageParent] = sum_parent_q + left_count_d + right_count_d;
    end
  end

  always_ff @(posedge clk) begin
    if (running_q && step_q == StepCounts) begin
      count_q <= count_d;
      left_count_q <= left_count_d;
      right_count_q <= right_count_d;
    end
  end

  // Result view
  always_comb begin
    fx_child_t child;

    child = '0;
    dp_ctrl_result.slot = shape.slot;
    dp_ctrl_result.found = shape.found;
    dp_ctrl_result.found_value = shape.found ? shape.found_value : '0;
    dp_ctrl_result.separator = shape.separator;
    dp_ctrl_result.left_count = left_count_q;
    dp_ctrl_result.right_count = right_count_q;
    dp_ctrl_result.root_collapse = shape.root_collapse;
    dp_ctrl_result.root_empty = shape.root_empty;
    dp_ctrl_result.root_child = shape.root_child;
    dp_ctrl_result.images = shape_images;
    for (int k = 0; k < UpdateImages; k++) begin
      dp_ctrl_result.images[k].node.header.count = count_q[k];
    end
    // A leaf's count is its fill, so the first image of a leaf needs no sum
    if (shape_images[ImageFirst].node.header.level == '0) begin
      dp_ctrl_result.images[ImageFirst].node.header.count =
          CountWidth'(shape_images[ImageFirst].node.header.fill);
    end

    if (shape.patch_parent) begin
      for (int i = 0; i < NodeEntries; i++) begin
        child = fx_child_t'(shape_images[ImageParent].node.entries[i].value);
        if (EntryIdxWidth'(i) == shape.patch_index) begin
          child.count = left_count_q;
        end
        if (shape.right_valid && (EntryIdxWidth'(i) == shape.patch_index + 1'b1)) begin
          child.count = right_count_q;
        end
        dp_ctrl_result.images[ImageParent].node.entries[i].value = child;
      end
    end
  end

  assign dp_ctrl_result_valid = result_valid_q;
  assign dp_ctrl_result_next  = running_q && (step_q == StepCounts);

  // The first image of a leaf is final from the cycle after the handshake, when the edited
  // node is in its register
  assign dp_ctrl_first_final  = busy_q && (shape_images[ImageFirst].node.header.level == '0);

endmodule

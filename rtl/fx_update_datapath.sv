// Node datapath of the update engine. It takes one command per cycle with
// the node, sibling and parent images, edits the node, splits or rebalances
// it, edits the parent to match and returns the new images in write order
// with counts recomputed from the entries, six cycles later. The whole
// pipeline stalls while a result waits for the controller.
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
    output fx_update_result_t dp_ctrl_result,
    input  logic              ctrl_dp_result_ready
);

  logic                                                 advance;

  // Edit stage
  fx_entry_t         [ EditEntries-1:0]                 edit_entries_d;
  logic              [   FillWidth-1:0]                 edit_fill_d;
  logic                                                 edit_found_d;
  logic              [  ValueWidth-1:0]                 edit_found_value_d;
  logic                                                 edit_valid_s1;
  fx_update_op_t                                        edit_op_s1;
  fx_entry_t         [ EditEntries-1:0]                 edit_entries_s1;
  logic              [   FillWidth-1:0]                 edit_fill_s1;
  logic                                                 edit_found_s1;
  logic              [  ValueWidth-1:0]                 edit_found_value_s1;
  fx_node_header_t                                      edit_header_s1;
  fx_node_t                                             edit_sibling_s1;
  fx_node_t                                             edit_parent_s1;

  // Shape stage
  fx_update_image_t  [UpdateImages-1:0]                 shape_images_d;
  fx_update_shape_t                                     shape_d;
  logic                                                 shape_valid_s2;
  fx_update_image_t  [UpdateImages-1:0]                 shape_images_s2;
  fx_update_shape_t                                     shape_s2;

  // Count stages
  logic                                                 sum_valid_s3;
  logic                                                 sum_valid_s4;
  logic                                                 sum_valid_s5;
  fx_update_image_t  [UpdateImages-1:0]                 sum_images_s3;
  fx_update_image_t  [UpdateImages-1:0]                 sum_images_s4;
  fx_update_image_t  [UpdateImages-1:0]                 sum_images_s5;
  fx_update_shape_t                                     sum_shape_s3;
  fx_update_shape_t                                     sum_shape_s4;
  fx_update_shape_t                                     sum_shape_s5;
  logic              [UpdateImages-1:0][CountWidth-1:0] sum_total_s5;

  // Result stage
  logic              [UpdateImages-1:0][CountWidth-1:0] result_count;
  logic              [  CountWidth-1:0]                 result_left_count;
  logic              [  CountWidth-1:0]                 result_right_count;
  fx_update_result_t                                    result_d;
  logic                                                 result_valid_q;
  fx_update_result_t                                    result_q;

  assign advance = !result_valid_q || ctrl_dp_result_ready;
  assign dp_ctrl_cmd_ready = advance;

  // Edit of the node image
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_valid_s1 <= 1'b0;
    end else if (advance) begin
      edit_valid_s1 <= ctrl_dp_cmd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && ctrl_dp_cmd_valid) begin
      edit_op_s1 <= ctrl_dp_cmd.op;
      edit_entries_s1 <= edit_entries_d;
      edit_fill_s1 <= edit_fill_d;
      edit_found_s1 <= edit_found_d;
      edit_found_value_s1 <= edit_found_value_d;
      edit_header_s1 <= ctrl_dp_cmd.node.header;
      edit_sibling_s1 <= ctrl_dp_cmd.sibling;
      edit_parent_s1 <= ctrl_dp_cmd.parent;
    end
  end

  // Split, borrow, merge and the parent edit
  fx_update_datapath_shape u_shape (
      .op         (edit_op_s1),
      .found      (edit_found_s1),
      .found_value(edit_found_value_s1),
      .edited     (edit_entries_s1),
      .edited_fill(edit_fill_s1),
      .node_header(edit_header_s1),
      .sibling    (edit_sibling_s1),
      .parent     (edit_parent_s1),
      .images     (shape_images_d),
      .shape      (shape_d)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_valid_s2 <= 1'b0;
    end else if (advance) begin
      shape_valid_s2 <= edit_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && edit_valid_s1) begin
      shape_images_s2 <= shape_images_d;
      shape_s2 <= shape_d;
    end
  end

  // Child count sums
  for (genvar k = 0; k < UpdateImages; k++) begin : g_count
    logic [NodeEntries-1:0][CountWidth-1:0] counts;

    always_comb begin
      for (int i = 0; i < NodeEntries; i++) begin
        counts[i] = shape_images_s2[k].node.entries[i].value[NodeIdWidth+:CountWidth];
      end
    end

    fx_update_datapath_count u_count (
        .clk          (clk),
        .first_enable (advance && shape_valid_s2),
        .second_enable(advance && sum_valid_s3),
        .third_enable (advance && sum_valid_s4),
        .counts       (counts),
        .total_q      (sum_total_s5[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s3 <= 1'b0;
      sum_valid_s4 <= 1'b0;
      sum_valid_s5 <= 1'b0;
    end else if (advance) begin
      sum_valid_s3 <= shape_valid_s2;
      sum_valid_s4 <= sum_valid_s3;
      sum_valid_s5 <= sum_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && shape_valid_s2) begin
      sum_images_s3 <= shape_images_s2;
      sum_shape_s3  <= shape_s2;
    end
    if (advance && sum_valid_s3) begin
      sum_images_s4 <= sum_images_s3;
      sum_shape_s4  <= sum_shape_s3;
    end
    if (advance && sum_valid_s4) begin
      sum_images_s5 <= sum_images_s4;
      sum_shape_s5  <= sum_shape_s4;
    end
  end

  // Leaf counts are the fill
  always_comb begin
    for (int k = 0; k < UpdateImages; k++) begin
      if (sum_images_s5[k].node.header.level == '0) begin
        result_count[k] = CountWidth'(sum_images_s5[k].node.header.fill);
      end else begin
        result_count[k] = sum_total_s5[k];
      end
    end
  end

  assign result_left_count = sum_shape_s5.left_from_last ? result_count[ImageLast] :
      result_count[ImageFirst];
  assign result_right_count = !sum_shape_s5.right_valid ? '0 :
      sum_shape_s5.right_from_last ? result_count[ImageLast] : result_count[ImageFirst];

  // Counts into the images and the parent's changed entries
  always_comb begin
    fx_child_t child;

    child = '0;
    result_d.slot = sum_shape_s5.slot;
    result_d.found = sum_shape_s5.found;
    result_d.found_value = sum_shape_s5.found ? sum_shape_s5.found_value : '0;
    result_d.separator = sum_shape_s5.separator;
    result_d.left_count = result_left_count;
    result_d.right_count = result_right_count;
    result_d.root_collapse = sum_shape_s5.root_collapse;
    result_d.root_empty = sum_shape_s5.root_empty;
    result_d.root_child = sum_shape_s5.root_child;
    result_d.images = sum_images_s5;
    for (int k = 0; k < UpdateImages; k++) begin
      result_d.images[k].node.header.count = result_count[k];
    end

    if (sum_shape_s5.patch_parent) begin
      result_d.images[ImageParent].node.header.count = sum_total_s5[ImageParent] +
          result_left_count + result_right_count;
      for (int i = 0; i < NodeEntries; i++) begin
        child = fx_child_t'(sum_images_s5[ImageParent].node.entries[i].value);
        if (EntryIdxWidth'(i) == sum_shape_s5.patch_index) begin
          child.count = result_left_count;
        end
        if (sum_shape_s5.right_valid && (EntryIdxWidth'(i) == sum_shape_s5.patch_index + 1'b1)) begin
          child.count = result_right_count;
        end
        result_d.images[ImageParent].node.entries[i].value = child;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (advance) begin
      result_valid_q <= sum_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && sum_valid_s5) begin
      result_q <= result_d;
    end
  end

  assign dp_ctrl_result_valid = result_valid_q;
  assign dp_ctrl_result = result_q;

endmodule

// Assertions of the update datapath, attached with bind
module fx_update_datapath_checker
  import fx_pkg::*;
  import fx_update_pkg::*;
#(
    parameter int unsigned SumLanes = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                              ctrl_dp_cmd_valid,
    input fx_update_cmd_t                    ctrl_dp_cmd,
    input logic                              dp_ctrl_cmd_ready,
    input logic                              dp_ctrl_result_valid,
    input logic                              dp_ctrl_result_next,
    input logic                              dp_ctrl_first_final,
    input fx_update_result_t                 dp_ctrl_result,
    input logic                              ctrl_dp_result_ready,
    input logic                              busy,
    input logic                              edit_valid_q,
    input logic              [FillWidth-1:0] edit_fill_q
);

  localparam int unsigned InFlightWidth = 2;

  fx_update_op_t                     held_op;
  fx_node_t                          held_sibling;
  fx_node_t                          held_parent;
  logic                              cmd_fire;
  logic                              result_fire;
  logic                              leaf_edit;
  logic                              child_edit;
  logic                              borrow;
  logic                              merge;
  logic                              from_left;
  logic          [    FillWidth-1:0] sibling_fill;
  logic          [    FillWidth-1:0] parent_fill;
  logic          [InFlightWidth-1:0] in_flight_q;

  // The command stays on the port while it is in flight, but for the node's entries
  assign held_op = ctrl_dp_cmd.op;
  assign held_sibling = ctrl_dp_cmd.sibling;
  assign held_parent = ctrl_dp_cmd.parent;
  assign cmd_fire = ctrl_dp_cmd_valid && dp_ctrl_cmd_ready;
  assign result_fire = dp_ctrl_result_valid && ctrl_dp_result_ready;
  assign leaf_edit = (ctrl_dp_cmd.op.edit == EditLeafPut) || (ctrl_dp_cmd.op.edit == EditLeafRemove);
  assign child_edit = (ctrl_dp_cmd.op.edit == EditChildCount) ||
      (ctrl_dp_cmd.op.edit == EditChildSplit) || (ctrl_dp_cmd.op.edit == EditChildBorrow) ||
      (ctrl_dp_cmd.op.edit == EditChildMerge);
  assign borrow = (held_op.step == StepBorrowLeft) || (held_op.step == StepBorrowRight);
  assign merge = (held_op.step == StepMergeLeft) || (held_op.step == StepMergeRight);
  assign from_left = (held_op.step == StepBorrowLeft) || (held_op.step == StepMergeLeft);
  assign sibling_fill = held_sibling.header.fill;
  assign parent_fill = held_parent.header.fill;

  // Each half sum takes whole lane groups through its enable
  initial begin
    low_half_lanes_a : assert (SplitLeftEntries % SumLanes == 0);
  end

  // Commands in the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (cmd_fire != result_fire) begin
      in_flight_q <= cmd_fire ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  // Handshakes
  cmd_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_dp_cmd_valid |-> !$isunknown(
      ctrl_dp_cmd
  ));

  result_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_result_valid |-> !$isunknown(
      dp_ctrl_result
  ));

  result_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_result_valid &&
                   !ctrl_dp_result_ready |=> dp_ctrl_result_valid && $stable(
      dp_ctrl_result
  ));

  // The result follows its announcement, and a first image announced final is the one the
  // result shows
  result_next_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_ctrl_result_next |=> dp_ctrl_result_valid && !$past(
      dp_ctrl_result_valid
  ));

  result_announced_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dp_ctrl_result_valid
  ) |-> $past(
      dp_ctrl_result_next
  ));

  first_final_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_first_final && !result_fire |=>
                   dp_ctrl_first_final && $stable(
      dp_ctrl_result.images[ImageFirst]
  ));

  first_final_leaf_a :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_first_final |->
                   busy && (dp_ctrl_result.images[ImageFirst].node.header.level == '0));

  ready_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_cmd_ready == (in_flight_q == '0));

  in_flight_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= InFlightWidth'(1));

  busy_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (in_flight_q != '0));

  cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_fire || busy) && !result_fire |=> $stable(
      {ctrl_dp_cmd.op, ctrl_dp_cmd.node.header, ctrl_dp_cmd.sibling, ctrl_dp_cmd.parent}
  ));

  result_has_cmd_a :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_result_valid |-> in_flight_q != '0);

  // Commands the datapath is defined for
  edit_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_dp_cmd_valid &&
                   (ctrl_dp_cmd.op.step != StepNewLeaf) |->
                   (!leaf_edit || (ctrl_dp_cmd.node.header.level == '0)) &&
                   (!child_edit || (ctrl_dp_cmd.node.header.level != '0)));

  split_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q &&
                   (held_op.step == StepSplit) |-> edit_fill_q == FillWidth'(EditEntries));

  new_root_after_split_a :
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q &&
                   (held_op.parent_mode == ParentNewRoot) |-> held_op.step == StepSplit);

  borrow_donor_a :
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q && borrow |->
                   (sibling_fill > FillWidth'(MinFill)) && (edit_fill_q < FillWidth'(NodeEntries)));

  merge_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q && merge |->
                   (edit_fill_q + sibling_fill) <= FillWidth'(NodeEntries));

  parent_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q &&
                   (held_op.step == StepSplit) && (held_op.parent_mode == ParentUpdate) |->
                   parent_fill < FillWidth'(NodeEntries));

  parent_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q && (borrow || merge) |->
                   (held_op.parent_mode == ParentUpdate) &&
                   (from_left ? (held_op.parent_index != '0) :
                    (FillWidth'(held_op.parent_index) + 1'b1 < parent_fill)));

  // Written images
  for (genvar k = 0; k < UpdateImages; k++) begin : g_image
    image_fill_a :
    assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_result_valid &&
                     dp_ctrl_result.images[k].write |->
                     dp_ctrl_result.images[k].node.header.fill <= FillWidth'(NodeEntries));

    image_id_a :
    assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_result_valid &&
                     dp_ctrl_result.images[k].write |-> dp_ctrl_result.images[k].id != NodeNone);
  end

  first_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_result_valid |->
                   dp_ctrl_result.images[ImageFirst].write);

endmodule

bind fx_update_datapath fx_update_datapath_checker #(
    .SumLanes(SumLanes)
) u_fx_update_datapath_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_dp_cmd_valid   (ctrl_dp_cmd_valid),
    .ctrl_dp_cmd         (ctrl_dp_cmd),
    .dp_ctrl_cmd_ready   (dp_ctrl_cmd_ready),
    .dp_ctrl_result_valid(dp_ctrl_result_valid),
    .dp_ctrl_result_next (dp_ctrl_result_next),
    .dp_ctrl_first_final (dp_ctrl_first_final),
    .dp_ctrl_result      (dp_ctrl_result),
    .ctrl_dp_result_ready(ctrl_dp_result_ready),
    .busy                (busy_q),
    .edit_valid_q        (running_q && (step_q == '0)),
    .edit_fill_q         (edit_fill_q)
);

// Tree table changes of the structural engine: the change window around the
// writes, and the new root at its place in the write order. The change leaves
// a register, so the node cache applies it one cycle after the step that
// makes it, and the engine's next write or end step is never earlier.
module fx_update_modify_tree
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              begin_change,
    input logic                              end_change,
    input logic                              root_slot,
    input logic            [            1:0] position,
    input fx_update_root_e                   plan_root,
    input logic                              root_collapse,
    input logic                              root_empty,
    input logic            [NodeIdWidth-1:0] root_child,
    input logic            [TreeIdWidth-1:0] tree,
    input logic            [HeightWidth-1:0] height,
    input logic            [NodeIdWidth-1:0] root_id,
    input logic            [NodeIdWidth-1:0] new_id,

    output logic            upd_cache_tree_update_valid,
    output fx_tree_update_t upd_cache_tree_update
);

  fx_update_root_e root_now;
  logic            change_valid;
  fx_tree_update_t change;

  // A root split goes in before the left node, a collapse before the old
  // root's image, an emptied root before the leaf and a new leaf after it
  always_comb begin
    root_now = RootNone;
    unique case (plan_root)
      RootSplit: root_now = (position == 2'd2) ? RootSplit : RootNone;
      RootCollapse: root_now = (position == 2'd1 && root_collapse) ? RootCollapse : RootNone;
      RootEmpty: root_now = (position == 2'd0 && root_empty) ? RootEmpty : RootNone;
      RootNewLeaf: root_now = (position == 2'd3) ? RootNewLeaf : RootNone;
      default: root_now = RootNone;
    endcase
  end

  always_comb begin
    change_valid = 1'b0;
    change = '0;
    change.tree = tree;
    if (begin_change) begin
      change_valid = 1'b1;
      change.begin_change = 1'b1;
    end else if (end_change) begin
      change_valid = 1'b1;
      change.end_change = 1'b1;
    end else if (root_slot && root_now != RootNone) begin
      change_valid = 1'b1;
      change.set_root = 1'b1;
      unique case (root_now)
        RootSplit: begin
          change.root   = root_id;
          change.height = height + HeightWidth'(1);
        end
        RootCollapse: begin
          change.root   = root_child;
          change.height = height - HeightWidth'(1);
        end
        RootEmpty: begin
          change.root   = NodeNone;
          change.height = '0;
        end
        default: begin
          change.root   = new_id;
          change.height = HeightWidth'(1);
        end
      endcase
    end
  end

  // Port register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_cache_tree_update_valid <= 1'b0;
      upd_cache_tree_update <= '0;
    end else begin
      upd_cache_tree_update_valid <= change_valid;
      if (change_valid) upd_cache_tree_update <= change;
    end
  end

endmodule

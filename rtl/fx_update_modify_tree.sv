// Tree table changes of the structural engine: the change window around the
// writes, and the new root at its place in the write order
module fx_update_modify_tree
  import fx_pkg::*;
  import fx_update_pkg::*;
(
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
    upd_cache_tree_update_valid = 1'b0;
    upd_cache_tree_update = '0;
    upd_cache_tree_update.tree = tree;
    if (begin_change) begin
      upd_cache_tree_update_valid = 1'b1;
      upd_cache_tree_update.begin_change = 1'b1;
    end else if (end_change) begin
      upd_cache_tree_update_valid = 1'b1;
      upd_cache_tree_update.end_change = 1'b1;
    end else if (root_slot && root_now != RootNone) begin
      upd_cache_tree_update_valid = 1'b1;
      upd_cache_tree_update.set_root = 1'b1;
      unique case (root_now)
        RootSplit: begin
          upd_cache_tree_update.root   = root_id;
          upd_cache_tree_update.height = height + HeightWidth'(1);
        end
        RootCollapse: begin
          upd_cache_tree_update.root   = root_child;
          upd_cache_tree_update.height = height - HeightWidth'(1);
        end
        RootEmpty: begin
          upd_cache_tree_update.root   = NodeNone;
          upd_cache_tree_update.height = '0;
        end
        default: begin
          upd_cache_tree_update.root   = new_id;
          upd_cache_tree_update.height = HeightWidth'(1);
        end
      endcase
    end
  end

endmodule

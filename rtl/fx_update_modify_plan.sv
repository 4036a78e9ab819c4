// Plan of one structural step from the slot's latched path and the level the
// engine works on
module fx_update_modify_plan
  import fx_pkg::*;
  import fx_update_pkg::*;
#(
    localparam int unsigned KindWidth = 2
) (
    input logic [  KindWidth-1:0]                slot_mod_kind,
    input logic [HeightWidth-1:0]                slot_mod_height,
    input logic [  MaxHeight-1:0][FillWidth-1:0] slot_mod_path_fill,
    input logic [ LevelWidth-1:0]                level,
    input logic                                  down,
    input logic [  MaxHeight-1:0]                written,

    output fx_update_plan_t plan
);

  localparam logic [KindWidth-1:0] KindOverwrite = 2'd0;
  localparam logic [KindWidth-1:0] KindInsert = 2'd1;

  logic [LevelWidth-1:0] root_level;
  logic                  at_root;
  logic [LevelWidth-1:0] parent_level;
  logic                  node_full;
  logic                  parent_full;
  logic [ MaxHeight-1:0] up_to_level;
  logic [ MaxHeight-1:0] up_to_parent;

  // Levels
  assign root_level = LevelWidth'(slot_mod_height - HeightWidth'(1));
  assign at_root = (level == root_level);
  assign parent_level = level + LevelWidth'(1);
  assign node_full = slot_mod_path_fill[level] == FillWidth'(NodeEntries);
  assign parent_full = slot_mod_path_fill[parent_level] == FillWidth'(NodeEntries);

  always_comb begin
    for (int l = 0; l < MaxHeight; l++) begin
      up_to_level[l]  = (LevelWidth'(l) <= level);
      up_to_parent[l] = (LevelWidth'(l) <= level) || (LevelWidth'(l) == parent_level);
    end
  end

  // Step plan
  always_comb begin
    plan.edit = EditNone;
    plan.step = StepNone;
    plan.parent = ParentNone;
    plan.node_root = 1'b0;
    plan.parent_root = 1'b0;
    plan.write_mask = 3'b001;
    plan.root = RootNone;
    plan.after = AfterFinish;
    plan.structural = 1'b0;
    plan.record = 1'b0;
    plan.rebalance = 1'b0;
    plan.reads = 3'b001;
    plan.allocs = 2'd0;
    plan.written = up_to_level;

    unique case (slot_mod_kind)
      KindOverwrite: begin
        plan.edit = EditLeafPut;
      end

      KindInsert: begin
        plan.edit = (level == '0) ? EditLeafPut : EditChildSplit;
        if (slot_mod_height == '0) begin
          plan.edit = EditNone;
          plan.step = StepNewLeaf;
          plan.root = RootNewLeaf;
          plan.structural = 1'b1;
          plan.reads = 3'b000;
          plan.allocs = 2'd1;
          plan.written = '0;
        end else if (down) begin
          plan.step = StepSplit;
          plan.write_mask = 3'b100;
          plan.structural = 1'b1;
          plan.after = (level == '0) ? AfterFinish : AfterDown;
          plan.written = written;
        end else if (!node_full) begin
          plan.structural = (level != '0);
          plan.after = (level == '0) ? AfterFinish : AfterDown;
        end else if (at_root) begin
          plan.step = StepSplit;
          plan.parent = ParentNewRoot;
          plan.write_mask = 3'b111;
          plan.root = RootSplit;
          plan.structural = 1'b1;
          plan.allocs = 2'd2;
          plan.after = (level == '0) ? AfterFinish : AfterDown;
        end else if (!parent_full) begin
          plan.step = StepSplit;
          plan.parent = ParentUpdate;
          plan.write_mask = 3'b111;
          plan.structural = 1'b1;
          plan.reads = 3'b101;
          plan.allocs = 2'd1;
          plan.after = (level == '0) ? AfterFinish : AfterDown;
          plan.written = up_to_parent;
        end else begin
          plan.step = StepSplit;
          plan.structural = 1'b1;
          plan.record = 1'b1;
          plan.allocs = 2'd1;
          plan.after = AfterUp;
        end
      end

      default: begin
        plan.edit = (level == '0) ? EditLeafRemove : EditNone;
        if (at_root) begin
          plan.node_root = 1'b1;
          plan.root = RootEmpty;
          plan.structural = slot_mod_path_fill[level] == FillWidth'(1);
        end else if (level == '0 && slot_mod_path_fill[0] > FillWidth'(MinFill)) begin
          plan.structural = 1'b0;
        end else begin
          plan.rebalance = 1'b1;
          plan.parent = ParentUpdate;
          plan.parent_root = (parent_level == root_level);
          plan.write_mask = 3'b111;
          plan.root = RootCollapse;
          plan.structural = 1'b1;
          plan.reads = 3'b111;
          plan.written = up_to_parent;
          plan.after = (!plan.parent_root &&
              slot_mod_path_fill[parent_level] == FillWidth'(MinFill)) ? AfterCascade : AfterFinish;
        end
      end
    endcase
  end

endmodule

// Path record of one update slot and the decisions that read it
module fx_update_slot_path
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot registers
    input logic [UpdateKindWidth-1:0] slot_path_kind,
    input logic [    HeightWidth-1:0] slot_path_height,
    input logic [     LevelWidth-1:0] slot_path_level,
    input logic [     LevelWidth-1:0] slot_path_work_level,
    input logic [    NodeIdWidth-1:0] slot_path_next_id,
    input logic                       slot_path_record,

    // Visit stage
    input logic [    FillWidth-1:0] visit_path_fill_s1,
    input logic [EntryIdxWidth-1:0] visit_path_index_s1,
    input logic [  NodeIdWidth-1:0] visit_path_sibling_s1,
    input logic                     visit_path_has_left_s1,

    // Levels of the first pass
    input logic                     pass_path_write,
    input logic [   LevelWidth-1:0] pass_path_write_level,
    input logic [  NodeIdWidth-1:0] pass_path_write_id,
    input logic [EntryIdxWidth-1:0] pass_path_write_index,

    // Record
    output logic [MaxHeight-1:0][  NodeIdWidth-1:0] path_slot_id,
    output logic [MaxHeight-1:0][EntryIdxWidth-1:0] path_slot_index,
    output logic [MaxHeight-1:0][    FillWidth-1:0] path_slot_fill,

    // Decisions
    output logic [HeightWidth-1:0] path_slot_need,
    output logic [NodeIdWidth-1:0] path_slot_sibling_id,
    output logic                   path_slot_sibling_left,
    output logic                   path_slot_leaf_only
);

  logic [      MaxHeight-1:0][  NodeIdWidth-1:0] id_q;
  logic [      MaxHeight-1:0][EntryIdxWidth-1:0] index_q;
  logic [      MaxHeight-1:0][    FillWidth-1:0] fill_q;
  logic [      MaxHeight-1:0][  NodeIdWidth-1:0] sibling_q;
  logic [      MaxHeight-1:0]                    has_left_q;

  logic [    HeightWidth-1:0]                    height;
  logic [UpdateKindWidth-1:0]                    kind;
  logic [     LevelWidth-1:0]                    parent_level;

  assign height = slot_path_height;
  assign kind   = slot_path_kind;

  // Record of each level's visit, reset so that the datapath never sees unknown ids of
  // unused levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q <= '0;
      index_q <= '0;
      fill_q <= '0;
      sibling_q <= '0;
      has_left_q <= '0;
    end else if (slot_path_record) begin
      id_q[slot_path_level] <= slot_path_next_id;
      index_q[slot_path_level] <= visit_path_index_s1;
      fill_q[slot_path_level] <= visit_path_fill_s1;
      sibling_q[slot_path_level] <= visit_path_sibling_s1;
      has_left_q[slot_path_level] <= visit_path_has_left_s1;
    end else if (pass_path_write) begin
      id_q[pass_path_write_level] <= pass_path_write_id;
      index_q[pass_path_write_level] <= pass_path_write_index;
    end
  end

  assign path_slot_id = id_q;
  assign path_slot_index = index_q;
  assign path_slot_fill = fill_q;

  // Exact node need at the leaf: one per full level from the leaf up, one more at the root
  always_comb begin
    path_slot_need = '0;
    if (kind == UpdateInsert) begin
      if (height == '0) begin
        path_slot_need = HeightWidth'(1);
      end else begin
        for (int l = MaxHeight - 1; l >= 0; l--) begin
          if (HeightWidth'(l) < height) begin
            if (fill_q[l] == FillWidth'(NodeEntries))
              path_slot_need = path_slot_need + HeightWidth'(1);
            else path_slot_need = '0;
          end
        end
        if (path_slot_need == height) path_slot_need = path_slot_need + HeightWidth'(1);
      end
    end
  end

  // Sibling of the working level, taken from its parent's visit
  assign parent_level = slot_path_work_level + LevelWidth'(1);
  assign path_slot_sibling_left = has_left_q[parent_level];
  assign path_slot_sibling_id = sibling_q[parent_level];

  // Edits that stay inside a non-root leaf, or a root leaf that keeps a key
  always_comb begin
    unique case (kind)
      UpdateOverwrite: path_slot_leaf_only = height != '0;
      UpdateInsert: path_slot_leaf_only = (height != '0) && (fill_q[0] < FillWidth'(NodeEntries));
      default: begin
        path_slot_leaf_only = (height > HeightWidth'(1)) ? (fill_q[0] > FillWidth'(MinFill)) :
            (height == HeightWidth'(1)) && (fill_q[0] >= FillWidth'(2));
      end
    endcase
  end

endmodule

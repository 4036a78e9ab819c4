// Entry edit of one node image. A leaf put or remove finds its place with
// 30 key compares, and a child edit works on the entry at index and the one
// after it. The compares form a run of ones from entry 0, so each output
// entry is a three-way choice between its own entry, its left neighbour and
// the new entry. The output has one spare entry for an insert into a full
// node, which the split that follows uses.
module fx_update_datapath_edit
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    input fx_entry_t       [  NodeEntries-1:0] entries,
    input logic            [    FillWidth-1:0] fill,
    input fx_update_edit_e                     edit,
    input logic            [     KeyWidth-1:0] key,
    input logic            [   ValueWidth-1:0] value,
    input logic            [EntryIdxWidth-1:0] index,
    input logic            [   CountWidth-1:0] index_count,
    input logic            [     KeyWidth-1:0] child_key,
    input logic            [  NodeIdWidth-1:0] child_id,
    input logic            [   CountWidth-1:0] child_count,

    output fx_entry_t [EditEntries-1:0] edited,
    output logic      [  FillWidth-1:0] edited_fill,
    output logic                        found,
    output logic      [ ValueWidth-1:0] found_value
);

  logic                        leaf_edit;
  logic                        child_edit;
  logic                        grow;
  logic                        shrink;
  logic      [NodeEntries-1:0] used;
  logic      [NodeEntries-1:0] below;
  logic      [NodeEntries-1:0] equal;
  logic      [NodeEntries-1:0] through_index;
  logic      [NodeEntries-1:0] low;
  fx_entry_t                   new_entry;
  fx_child_t                   new_child;

  // Compares
  always_comb begin
    for (int i = 0; i < NodeEntries; i++) begin
      used[i] = FillWidth'(i) < fill;
      below[i] = used[i] && fx_update_key_below(entries[i].key, key);
      equal[i] = used[i] && (entries[i].key == key);
      through_index[i] = EntryIdxWidth'(i) <= index;
    end
  end

  assign leaf_edit = (edit == EditLeafPut) || (edit == EditLeafRemove);
  assign child_edit = (edit == EditChildCount) || (edit == EditChildSplit) ||
      (edit == EditChildBorrow) || (edit == EditChildMerge);
  assign found = leaf_edit && (|equal);
  assign grow = ((edit == EditLeafPut) && !found) || (edit == EditChildSplit);
  assign shrink = ((edit == EditLeafRemove) && found) || (edit == EditChildMerge);
  assign low = leaf_edit ? below : through_index;

  always_comb begin
    found_value = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      if (equal[i]) found_value = found_value | entries[i].value;
    end
  end

  // New entry
  assign new_child.count = child_count;
  assign new_child.id = child_id;
  assign new_entry.key = leaf_edit ? key : child_key;
  assign new_entry.value = leaf_edit ? value : new_child;

  assign edited_fill = fill + FillWidth'(grow) - FillWidth'(shrink);

  // Shift and patch per entry
  for (genvar i = 0; i < EditEntries; i++) begin : g_entry
    fx_entry_t current;
    fx_entry_t previous;
    fx_entry_t following;
    fx_child_t child;
    logic      keep;
    logic      hit;
    logic      first;

    if (i < NodeEntries) begin : g_current
      assign current = entries[i];
      assign keep = low[i];
      assign hit = equal[i];
    end else begin : g_spare
      assign current = '0;
      assign keep = 1'b0;
      assign hit = 1'b0;
    end

    if (i == 0) begin : g_head
      assign previous = '0;
      assign first = !keep;
    end else begin : g_body
      assign previous = entries[i-1];
      assign first = !keep && low[i-1];
    end

    if (i + 1 < NodeEntries) begin : g_next
      assign following = entries[i+1];
    end else begin : g_tail
      assign following = '0;
    end

    always_comb begin
      if (grow) begin
        edited[i] = keep ? current : (first ? new_entry : previous);
      end else if (shrink) begin
        edited[i] = keep ? current : following;
      end else begin
        edited[i] = current;
      end

      // Overwrite in place
      if ((edit == EditLeafPut) && hit) begin
        edited[i].value = value;
      end

      // Child counts at index and index + 1
      child = fx_child_t'(edited[i].value);
      if (child_edit && (EntryIdxWidth'(i) == index)) begin
        child.count = index_count;
      end
      if ((edit == EditChildBorrow) && (EntryIdxWidth'(i) == index + 1'b1)) begin
        child.count   = child_count;
        edited[i].key = child_key;
      end
      if (child_edit) edited[i].value = child;
    end
  end

endmodule

// Leaf buffers of one input stream. A stream holds the leaf being consumed
// and one leaf fetched ahead, and presents the next entry in a head register
// so the merge compares registered keys. The first leaf of a scan is
// trimmed to the keys at or above the lower key in two steps, a parallel
// compare and then a one-hot select of the first remaining entry. A read
// error shows only once every leaf delivered before it has been consumed.
// A leaf's entries are written when it arrives and its checked fill a cycle
// later, and only then does the leaf count as held.
module fx_scanset_stream
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                start_valid,
    input logic [KeyWidth-1:0] start_key,

    input logic                             leaf_data_valid,
    // The fill comes separately on leaf_fill
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_scanset_leaf_t                 leaf,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             leaf_valid,
    input logic             [FillWidth-1:0] leaf_fill,
    input logic                             leaf_skip,
    input logic                             fetch_done,
    input logic                             fetch_error,

    input  logic      pop,
    output logic      head_valid,
    output fx_entry_t head_q,
    output logic      ended,
    output logic      failed,
    output logic      room
);

  // Current and next leaf
  fx_scanset_leaf_t                     current_q;
  logic                                 current_valid_q;
  logic             [EntryIdxWidth-1:0] index_q;
  fx_scanset_leaf_t                     ahead_q;
  logic                                 ahead_valid_q;
  logic             [     KeyWidth-1:0] key_q;
  logic                                 arrival_ahead_q;

  // Trim of the first leaf
  logic                                 trim_compare_q;
  logic                                 trim_select_q;
  logic             [  NodeEntries-1:0] trim_below_q;

  logic                                 advance_more;
  logic             [EntryIdxWidth-1:0] index_next;
  logic                                 load_ahead;
  logic                                 load_arrival;
  logic                                 store_ahead;
  logic             [  NodeEntries-1:0] trim_first;
  logic                                 trim_found;
  fx_entry_t                            trim_head;
  logic             [EntryIdxWidth-1:0] trim_index;

  assign head_valid   = current_valid_q && !trim_compare_q && !trim_select_q;
  assign index_next   = index_q + EntryIdxWidth'(1);
  assign advance_more = FillWidth'(index_next) < current_q.fill;
  assign load_arrival = leaf_valid && !arrival_ahead_q;
  assign store_ahead  = leaf_valid && arrival_ahead_q;
  assign load_ahead   = !current_valid_q && ahead_valid_q;
  assign room         = !ahead_valid_q;
  assign ended        = fetch_done && !current_valid_q && !ahead_valid_q;
  assign failed       = fetch_error && !current_valid_q && !ahead_valid_q;

  // Entry after the head, none past the last entry
  fx_entry_t next_head;

  always_comb begin
    next_head = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      if (index_next == EntryIdxWidth'(i)) begin
        next_head = current_q.entries[i];
      end
    end
  end

  // First entry at or above the lower key
  always_comb begin
    logic [NodeEntries:0] below;
    below = {trim_below_q, 1'b1};
    trim_head = '0;
    trim_index = '0;
    for (int i = 0; i < NodeEntries; i++) begin
      trim_first[i] = below[i] && !below[i+1] && (FillWidth'(i) < current_q.fill);
      if (trim_first[i]) begin
        trim_head  = trim_head | current_q.entries[i];
        trim_index = trim_index | EntryIdxWidth'(i);
      end
    end
    trim_found = |trim_first;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      ahead_valid_q   <= 1'b0;
      trim_compare_q  <= 1'b0;
      trim_select_q   <= 1'b0;
      arrival_ahead_q <= 1'b0;
    end else if (start_valid) begin
      current_valid_q <= 1'b0;
      ahead_valid_q   <= 1'b0;
      trim_compare_q  <= 1'b0;
      trim_select_q   <= 1'b0;
    end else begin
      trim_compare_q <= load_arrival && leaf_skip;

      // No other leaf is held ahead or in flight when one arrives, so it
      // goes to the current register exactly when that one is empty
      if (leaf_data_valid) begin
        arrival_ahead_q <= current_valid_q;
      end
      trim_select_q <= trim_compare_q;
      if (load_arrival) begin
        current_valid_q <= leaf_fill != '0;
      end else if (load_ahead) begin
        current_valid_q <= ahead_q.fill != '0;
      end else if (trim_select_q) begin
        current_valid_q <= trim_found;
      end else if (pop && head_valid) begin
        current_valid_q <= advance_more;
      end
      if (store_ahead) begin
        ahead_valid_q <= 1'b1;
      end else if (load_ahead) begin
        ahead_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      key_q <= start_key;
    end

    if (leaf_data_valid && !current_valid_q) begin
      current_q.entries <= leaf.entries;
    end else if (load_ahead) begin
      current_q.entries <= ahead_q.entries;
    end
    if (load_arrival) begin
      current_q.fill <= leaf_fill;
    end else if (load_ahead) begin
      current_q.fill <= ahead_q.fill;
    end
    if (leaf_data_valid && current_valid_q) begin
      ahead_q.entries <= leaf.entries;
    end
    if (store_ahead) begin
      ahead_q.fill <= leaf_fill;
    end
    if (trim_compare_q) begin
      for (int i = 0; i < NodeEntries; i++) begin
        trim_below_q[i] <= fx_scanset_key_below(current_q.entries[i].key, key_q);
      end
    end
  end

  // Head register
  always_ff @(posedge clk) begin
    if (load_arrival) begin
      head_q  <= current_q.entries[0];
      index_q <= '0;
    end else if (load_ahead) begin
      head_q  <= ahead_q.entries[0];
      index_q <= '0;
    end else if (trim_select_q) begin
      head_q  <= trim_head;
      index_q <= trim_index;
    end else if (pop && head_valid && advance_more) begin
      head_q  <= next_head;
      index_q <= index_next;
    end
  end

endmodule

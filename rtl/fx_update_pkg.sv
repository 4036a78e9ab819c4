// Slot codes of the update engine, and command and result records of its datapath
package fx_update_pkg;
  import fx_pkg::*;

  localparam int unsigned UpdateImages = 3;
  localparam int unsigned SlotIdWidth = 3;
  localparam int unsigned EditEntries = NodeEntries + 1;
  localparam int unsigned SplitLeftEntries = 16;
  localparam int unsigned SplitRightEntries = EditEntries - SplitLeftEntries;

  // Kind of an update op in its slot
  localparam int unsigned UpdateKindWidth = 2;
  localparam logic [UpdateKindWidth-1:0] UpdateOverwrite = 2'd0;
  localparam logic [UpdateKindWidth-1:0] UpdateInsert = 2'd1;
  localparam logic [UpdateKindWidth-1:0] UpdateDelete = 2'd2;

  // Leaf latch of a slot, the only node latch
  localparam int unsigned LeafLatches = 1;

  // Failed node checks of one second pass, up to and including the give-up
  localparam int unsigned RestartCountWidth = $clog2(RestartLimit + 1);

  // Limbo entries a structural delete reserves beyond the tree height
  localparam int unsigned LimboSpare = 1;

  typedef enum logic [4:0] {
    SlotFree,
    SlotLatchAsk,
    SlotTreeRead,
    SlotTreeWait,
    SlotRead,
    SlotReadWait,
    SlotMissWait,
    SlotLeafTry,
    SlotLeafWait,
    SlotEditRead,
    SlotEditWait,
    SlotEditMiss,
    SlotEditRun,
    SlotLeaf,
    SlotQuiet,
    SlotLimbo,
    SlotModifyWait,
    SlotModify,
    SlotRelease,
    SlotUnreserve,
    SlotResult,
    SlotHalt
  } fx_update_slot_state_e;

  // Write order positions of the result images
  localparam int unsigned ImageFirst = 0;
  localparam int unsigned ImageParent = 1;
  localparam int unsigned ImageLast = 2;

  // Entry edit of the node image
  typedef enum logic [2:0] {
    EditNone = 3'd0,
    EditLeafPut = 3'd1,
    EditLeafRemove = 3'd2,
    EditChildCount = 3'd3,
    EditChildSplit = 3'd4,
    EditChildBorrow = 3'd5,
    EditChildMerge = 3'd6
  } fx_update_edit_e;

  // Structure step after the edit
  typedef enum logic [2:0] {
    StepNone = 3'd0,
    StepSplit = 3'd1,
    StepBorrowLeft = 3'd2,
    StepBorrowRight = 3'd3,
    StepMergeLeft = 3'd4,
    StepMergeRight = 3'd5,
    StepNewLeaf = 3'd6
  } fx_update_step_e;

  // What happens to the parent image
  typedef enum logic [1:0] {
    ParentNone = 2'd0,
    ParentUpdate = 2'd1,
    ParentNewRoot = 2'd2
  } fx_update_parent_e;

  typedef struct packed {
    logic [SlotIdWidth-1:0]   slot;
    fx_update_edit_e          edit;
    fx_update_step_e          step;
    fx_update_parent_e        parent_mode;
    logic                     node_root;
    logic                     parent_root;
    logic [TreeIdWidth-1:0]   tree;
    logic [KeyWidth-1:0]      key;
    logic [ValueWidth-1:0]    value;
    logic [EntryIdxWidth-1:0] index;
    logic [CountWidth-1:0]    index_count;
    logic [KeyWidth-1:0]      child_key;
    logic [NodeIdWidth-1:0]   child_id;
    logic [CountWidth-1:0]    child_count;
    logic [EntryIdxWidth-1:0] parent_index;
    logic [NodeIdWidth-1:0]   node_id;
    logic [NodeIdWidth-1:0]   sibling_id;
    logic [NodeIdWidth-1:0]   parent_id;
    logic [NodeIdWidth-1:0]   new_id;
    logic [NodeIdWidth-1:0]   root_id;
  } fx_update_op_t;

  typedef struct packed {
    fx_update_op_t op;
    fx_node_t      parent;
    fx_node_t      sibling;
    fx_node_t      node;
  } fx_update_cmd_t;

  typedef struct packed {
    logic                   write;
    logic [NodeIdWidth-1:0] id;
    fx_node_t               node;
  } fx_update_image_t;

  typedef struct packed {
    logic [SlotIdWidth-1:0]              slot;
    logic                                found;
    logic [ValueWidth-1:0]               found_value;
    logic [KeyWidth-1:0]                 separator;
    logic [CountWidth-1:0]               left_count;
    logic [CountWidth-1:0]               right_count;
    logic                                root_collapse;
    logic                                root_empty;
    logic [NodeIdWidth-1:0]              root_child;
    fx_update_image_t [UpdateImages-1:0] images;
  } fx_update_result_t;

  // Shape stage fields that travel beside the images
  typedef struct packed {
    logic [SlotIdWidth-1:0]   slot;
    logic                     found;
    logic [ValueWidth-1:0]    found_value;
    logic [KeyWidth-1:0]      separator;
    logic                     left_from_last;
    logic                     right_valid;
    logic                     right_from_last;
    logic                     patch_parent;
    logic [EntryIdxWidth-1:0] patch_index;
    logic                     root_collapse;
    logic                     root_empty;
    logic [NodeIdWidth-1:0]   root_child;
  } fx_update_shape_t;

  // Header of a rebuilt image, count filled in later
  function automatic fx_node_header_t fx_update_header(
      input logic [KeyWidth-1:0] low_fence, input logic low_inf,
      input logic [KeyWidth-1:0] high_fence, input logic high_inf,
      input logic [NodeIdWidth-1:0] right, input logic [LevelWidth-1:0] level,
      input logic [FillWidth-1:0] fill, input logic [TreeIdWidth-1:0] tree, input logic dead);
    fx_node_header_t header;
    header = '0;
    header.low_fence = low_fence;
    header.high_fence = high_fence;
    header.right = right;
    header.level = level;
    header.fill = fill;
    header.flags.low_inf = low_inf;
    header.flags.high_inf = high_inf;
    header.flags.dead = dead;
    header.tree = tree;
    return header;
  endfunction

  // Entries at or past the fill read as zero in every image we build
  function automatic fx_node_t fx_update_trim(input fx_node_t node);
    fx_node_t trimmed;
    trimmed = node;
    for (int i = 0; i < NodeEntries; i++) begin
      if (FillWidth'(i) >= node.header.fill) trimmed.entries[i] = '0;
    end
    return trimmed;
  endfunction

  // Key order, a < b. Written as a tree of bit groups because synthesis builds a
  // plain compare as a carry chain, and on the node response of the visit and
  // edit units that chain took most of the cycle after the response's budget.
  function automatic logic fx_update_key_below(input logic [KeyWidth-1:0] a,
                                               input logic [KeyWidth-1:0] b);
    logic [KeyWidth-1:0] less;
    logic [KeyWidth-1:0] same;
    less = ~a & b;
    same = ~(a ^ b);
    for (int span = 1; span < KeyWidth; span = span * 2) begin
      for (int i = 0; i + span < KeyWidth; i = i + 2 * span) begin
        less[i] = less[i+span] || (same[i+span] && less[i]);
        same[i] = same[i+span] && same[i];
      end
    end
    return less[0];
  endfunction

  // Tree table change of a structural step, and what the engine does after it
  typedef enum logic [2:0] {
    RootNone = 3'd0,
    RootSplit = 3'd1,
    RootCollapse = 3'd2,
    RootEmpty = 3'd3,
    RootNewLeaf = 3'd4
  } fx_update_root_e;

  typedef enum logic [1:0] {
    AfterFinish = 2'd0,
    AfterUp = 2'd1,
    AfterDown = 2'd2,
    AfterCascade = 2'd3
  } fx_update_after_e;

  // Plan of one structural step
  typedef struct packed {
    fx_update_edit_e      edit;
    fx_update_step_e      step;
    fx_update_parent_e    parent;
    logic                 node_root;
    logic                 parent_root;
    logic [2:0]           write_mask;
    fx_update_root_e      root;
    fx_update_after_e     after;
    logic                 structural;
    logic                 record;
    logic                 rebalance;
    logic [2:0]           reads;
    logic [1:0]           allocs;
    logic [MaxHeight-1:0] written;
  } fx_update_plan_t;

  // Carry-save step of three counts, carry shifted into place
  typedef struct packed {
    logic [CountWidth-1:0] sum;
    logic [CountWidth-1:0] carry;
  } fx_update_count_pair_t;

  function automatic fx_update_count_pair_t fx_update_count_compress(
      input logic [CountWidth-1:0] first, input logic [CountWidth-1:0] second,
      input logic [CountWidth-1:0] third);
    fx_update_count_pair_t pair;
    logic [CountWidth-2:0] majority;
    pair.sum = first ^ second ^ third;
    majority = (first[CountWidth-2:0] & second[CountWidth-2:0]) |
        (first[CountWidth-2:0] & third[CountWidth-2:0]) |
        (second[CountWidth-2:0] & third[CountWidth-2:0]);
    pair.carry = {majority, 1'b0};
    return pair;
  endfunction

  // Two-operand count sum as a Kogge-Stone prefix tree, because synthesis may
  // build the plain operator as a ripple chain
  function automatic logic [CountWidth-1:0] fx_update_count_add(input logic [CountWidth-1:0] first,
                                                                input logic [CountWidth-1:0] second);
    logic [CountWidth-1:0] generate_bits;
    logic [CountWidth-1:0] propagate_bits;
    logic [CountWidth-1:0] half_sum;
    half_sum = first ^ second;
    generate_bits = first & second;
    propagate_bits = half_sum;
    for (int span = 1; span < CountWidth; span = span * 2) begin
      logic [CountWidth-1:0] generate_next;
      logic [CountWidth-1:0] propagate_next;
      for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
        if (bit_index >= span) begin
          generate_next[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end else begin
          generate_next[bit_index]  = generate_bits[bit_index];
          propagate_next[bit_index] = propagate_bits[bit_index];
        end
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return half_sum ^ {generate_bits[CountWidth-2:0], 1'b0};
  endfunction

  // Eight counts to a carry-save pair in four compressor levels
  function automatic fx_update_count_pair_t fx_update_count_lanes(
      input logic [7:0][CountWidth-1:0] lanes);
    fx_update_count_pair_t first, second, third, fourth, fifth, sixth;
    first = fx_update_count_compress(lanes[0], lanes[1], lanes[2]);
    second = fx_update_count_compress(lanes[3], lanes[4], lanes[5]);
    third = fx_update_count_compress(first.sum, first.carry, second.sum);
    fourth = fx_update_count_compress(second.carry, lanes[6], lanes[7]);
    fifth = fx_update_count_compress(third.sum, third.carry, fourth.sum);
    sixth = fx_update_count_compress(fifth.sum, fifth.carry, fourth.carry);
    return sixth;
  endfunction

  // A running sum plus a carry-save pair
  function automatic logic [CountWidth-1:0] fx_update_count_accumulate(
      input logic [CountWidth-1:0] total, input fx_update_count_pair_t pair);
    fx_update_count_pair_t step;
    step = fx_update_count_compress(total, pair.sum, pair.carry);
    return fx_update_count_add(step.sum, step.carry);
  endfunction

endpackage

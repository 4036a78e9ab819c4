// Records passed between the stages of the search pipeline
package fx_search_pkg;
  import fx_pkg::*;

  localparam int unsigned SelectGroups = 6;
  localparam int unsigned GroupEntries = NodeEntries / SelectGroups;
  localparam int unsigned CachePipeDepth = 4;

  // How a node access picks its entry
  typedef enum logic [1:0] {
    ModeKey = 2'd0,
    ModeFirst = 2'd1,
    ModeLast = 2'd2,
    ModeHeader = 2'd3
  } fx_search_mode_e;

  // Context states
  typedef enum logic [2:0] {
    CtxFree = 3'd0,
    CtxTreeRead = 3'd1,
    CtxRestart = 3'd2,
    CtxReady = 3'd3,
    CtxIssued = 3'd4,
    CtxParked = 3'd5,
    CtxAccumulate = 3'd6,
    CtxDone = 3'd7
  } fx_search_ctx_state_e;

  // What a finished node access does to its context
  typedef enum logic [2:0] {
    ActDescend = 3'd0,
    ActRight   = 3'd1,
    ActRestart = 3'd2,
    ActResult  = 3'd3,
    ActCount   = 3'd4
  } fx_search_action_e;

  // Failed node checks of one pass, counted up to the restart limit
  localparam int unsigned CheckWidth = $clog2(RestartLimit);

  // Context fields of a node access that come from the context registers
  typedef struct packed {
    logic [CtxIdWidth-1:0] ctx;
    fx_search_mode_e mode;
    logic [TreeIdWidth-1:0] tree;
    logic [LevelWidth-1:0] level;
    logic [NodeIdWidth-1:0] id;
    logic lower;
    logic [CheckWidth-1:0] checks;
    logic alt_valid;
    logic [NodeIdWidth-1:0] alt_id;
    logic [LevelWidth-1:0] alt_level;
  } fx_search_access_t;

  // Command fields, kept in register files and read by context
  typedef struct packed {
    logic [7:0] opcode;
    logic [KeyWidth-1:0] op_key;
    logic [KeyWidth-1:0] upper_key;
  } fx_search_command_t;

  // Context fields that travel with a node access past the cache
  typedef struct packed {
    logic [CtxIdWidth-1:0] ctx;
    logic [7:0] opcode;
    fx_search_mode_e mode;
    logic [TreeIdWidth-1:0] tree;
    logic [LevelWidth-1:0] level;
    logic [NodeIdWidth-1:0] id;
    logic [KeyWidth-1:0] key;
    logic [KeyWidth-1:0] op_key;
    logic [CheckWidth-1:0] checks;
    logic alt_valid;
    logic [NodeIdWidth-1:0] alt_id;
    logic [LevelWidth-1:0] alt_level;
  } fx_search_issue_t;

  // Compare stage
  typedef struct packed {
    fx_search_issue_t issue;
    logic [NodeEntries-1:0] take;
    logic [NodeEntries-1:0] used;
    logic found;
    logic header_ok;
    logic beyond;
    logic [NodeIdWidth-1:0] right;
    logic [CountWidth-1:0] count;
    fx_path_level_t seen;
    fx_entry_t [NodeEntries-1:0] entries;
  } fx_search_compared_t;

  // First select stage, one partial result per group of entries
  typedef struct packed {
    fx_search_issue_t issue;
    logic any;
    logic found;
    logic header_ok;
    logic beyond;
    logic [NodeIdWidth-1:0] right;
    logic [CountWidth-1:0] count;
    fx_path_level_t seen;
    fx_entry_t [SelectGroups-1:0] pick;
    fx_entry_t [SelectGroups-1:0] next;
    logic [SelectGroups-1:0] next_used;
    logic [SelectGroups-1:0][NodeIdWidth-1:0] left;
    logic [SelectGroups-1:0][EntryIdxWidth-1:0] index;
    logic [SelectGroups-1:0][CountWidth-1:0] rank;
  } fx_search_partial_t;

  // Context update from the second select stage
  typedef struct packed {
    logic [CtxIdWidth-1:0] ctx;
    fx_search_action_e action;
    logic [NodeIdWidth-1:0] id;
    logic [LevelWidth-1:0] level;
    fx_search_mode_e mode;
    logic alt_write;
    logic [NodeIdWidth-1:0] alt_id;
    logic [LevelWidth-1:0] alt_level;
    logic path_write;
    logic [1:0] path_level;
    fx_path_level_t seen;
    logic path_publish;
    logic pass_write;
    logic [LevelWidth-1:0] pass_level;
    logic [NodeIdWidth-1:0] pass_id;
    logic [EntryIdxWidth-1:0] pass_index;
    logic [CheckWidth-1:0] checks_next;
    logic fault;
    logic tally;
    fx_status_e status;
    logic [KeyWidth-1:0] key;
    logic [ValueWidth-1:0] value;
    logic [CountWidth-1:0] amount;
  } fx_search_update_t;

  // Per-context registers
  typedef struct packed {
    logic [TreeIdWidth-1:0] tree;
    fx_search_mode_e mode;
    logic [NodeIdWidth-1:0] id;
    logic [LevelWidth-1:0] level;
    logic alt_valid;
    logic [NodeIdWidth-1:0] alt_id;
    logic [LevelWidth-1:0] alt_level;
    logic lower_pending;
    logic lower;
    logic [CountWidth-1:0] total;
    logic [CheckWidth-1:0] checks;
    logic [VersionWidth-1:0] start_version;
    logic start_busy;
    logic rooted;
    logic [LevelWidth-1:0] top;
    logic [PathLevels-1:0] visited;
    fx_status_e status;
    logic [KeyWidth-1:0] result_key;
    logic [ValueWidth-1:0] result_value;
  } fx_search_context_t;

  typedef logic [CountWidth-1:0] fx_count_t;

  // Carry-save step of three counts, carry already shifted into place
  typedef struct packed {
    fx_count_t sum;
    fx_count_t carry;
  } fx_count_pair_t;

  function automatic fx_count_pair_t fx_count_compress(
      input fx_count_t first, input fx_count_t second, input fx_count_t third);
    fx_count_pair_t pair;
    logic [CountWidth-2:0] majority;
    pair.sum = first ^ second ^ third;
    majority = (first[CountWidth-2:0] & second[CountWidth-2:0]) |
        (first[CountWidth-2:0] & third[CountWidth-2:0]) |
        (second[CountWidth-2:0] & third[CountWidth-2:0]);
    pair.carry = {majority, 1'b0};
    return pair;
  endfunction

  // Two-operand count sum as a Kogge-Stone prefix tree. Synthesis builds the
  // plain operator as a ripple chain, which is too slow behind a compressor.
  function automatic fx_count_t fx_count_add(input fx_count_t first, input fx_count_t second);
    fx_count_t generate_bits;
    fx_count_t propagate_bits;
    fx_count_t half_sum;
    half_sum = first ^ second;
    generate_bits = first & second;
    propagate_bits = half_sum;
    for (int span = 1; span < CountWidth; span = span * 2) begin
      fx_count_t generate_next;
      fx_count_t propagate_next;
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

  // Key minus one with a prefix OR of the bits below each bit, in log steps.
  // Synthesis builds the plain operator as a ripple chain, which leaves the
  // stage after the command register file too little of the cycle.
  function automatic logic [KeyWidth-1:0] fx_key_decrement(input logic [KeyWidth-1:0] key);
    logic [KeyWidth-1:0] any_below;
    any_below = {key[KeyWidth-2:0], 1'b0};
    for (int span = 1; span < KeyWidth; span = span * 2) begin
      logic [KeyWidth-1:0] any_next;
      for (int bit_index = 0; bit_index < KeyWidth; bit_index++) begin
        if (bit_index >= span) begin
          any_next[bit_index] = any_below[bit_index] | any_below[bit_index-span];
        end else begin
          any_next[bit_index] = any_below[bit_index];
        end
      end
      any_below = any_next;
    end
    return key ^ ~any_below;
  endfunction

  // Key order as a tree of less and equal flags over ever wider bit groups.
  // Synthesis builds the plain operator as a ripple chain through all 64
  // bits, which leaves no room behind the node and tree table ports.
  function automatic logic fx_key_less(input logic [KeyWidth-1:0] first,
                                       input logic [KeyWidth-1:0] second);
    logic [KeyWidth-1:0] less_bits;
    logic [KeyWidth-1:0] equal_bits;
    less_bits  = ~first & second;
    equal_bits = ~(first ^ second);
    for (int span = 1; span < KeyWidth; span = span * 2) begin
      for (int low = 0; low + span < KeyWidth; low = low + 2 * span) begin
        less_bits[low]  = less_bits[low+span] | (equal_bits[low+span] & less_bits[low]);
        equal_bits[low] = equal_bits[low+span] & equal_bits[low];
      end
    end
    return less_bits[0];
  endfunction

endpackage

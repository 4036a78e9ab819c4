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

  // Context fields that travel with a node access
  typedef struct packed {
    logic [CtxIdWidth-1:0] ctx;
    logic [7:0] opcode;
    fx_search_mode_e mode;
    logic [TreeIdWidth-1:0] tree;
    logic [LevelWidth-1:0] level;
    logic [NodeIdWidth-1:0] id;
    logic [KeyWidth-1:0] key;
    logic [KeyWidth-1:0] op_key;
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
    logic tally;
    fx_status_e status;
    logic [KeyWidth-1:0] key;
    logic [ValueWidth-1:0] value;
    logic [CountWidth-1:0] amount;
  } fx_search_update_t;

  // Per-context registers
  typedef struct packed {
    logic [7:0] opcode;
    logic [TreeIdWidth-1:0] tree;
    logic [KeyWidth-1:0] op_key;
    logic [KeyWidth-1:0] upper_key;
    logic [KeyWidth-1:0] key;
    fx_search_mode_e mode;
    logic [NodeIdWidth-1:0] id;
    logic [LevelWidth-1:0] level;
    logic [NodeIdWidth-1:0] root;
    logic [LevelWidth-1:0] root_level;
    logic alt_valid;
    logic [NodeIdWidth-1:0] alt_id;
    logic [LevelWidth-1:0] alt_level;
    logic lower_pending;
    logic lower;
    logic [CountWidth-1:0] total;
    logic [VersionWidth-1:0] start_version;
    logic start_busy;
    fx_path_level_t [PathLevels-1:0] path;
    fx_status_e status;
    logic [KeyWidth-1:0] result_key;
    logic [ValueWidth-1:0] result_value;
  } fx_search_context_t;

endpackage

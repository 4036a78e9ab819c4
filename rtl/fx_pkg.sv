// Shared sizes, memory formats and inter-unit records of Forssa-IDX
package fx_pkg;

  // Engine sizes
  localparam int unsigned KeyWidth = 64;
  localparam int unsigned ValueWidth = 64;
  localparam int unsigned NodeIdWidth = 32;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned NumTrees = 64;
  localparam int unsigned TreeIdWidth = 6;
  localparam int unsigned NumRings = 8;
  localparam int unsigned RingIdWidth = 3;
  localparam int unsigned NumContexts = 32;
  localparam int unsigned CtxIdWidth = 5;
  localparam int unsigned NumResultRegs = 4;
  localparam int unsigned ResultIdxWidth = 2;
  localparam int unsigned TagWidth = 16;
  localparam int unsigned CsnWidth = 32;
  localparam int unsigned VersionWidth = 16;
  localparam int unsigned MaxHeight = 8;
  localparam int unsigned HeightWidth = 4;
  localparam int unsigned LevelWidth = 3;
  localparam int unsigned NumUpdateSlots = 8;
  // Nodes an INSERT can take, a split on every level and a new root
  localparam int unsigned EarmarkNodes = MaxHeight + 1;
  // Free-node figure of the memory unit for the dispatcher, saturated
  localparam int unsigned PoolFreeWidth = 9;
  localparam int unsigned BusyWidth = 4;
  // Failed node checks in one descent pass before the command gives up
  localparam int unsigned RestartLimit = 64;

  // Node format
  localparam int unsigned NodeEntries = 30;
  localparam int unsigned MinFill = 15;
  localparam int unsigned EntryIdxWidth = 5;
  localparam int unsigned FillWidth = 8;
  localparam int unsigned NodeBytes = 512;
  localparam int unsigned NodeBits = 4096;
  localparam int unsigned NodeAddrShift = 9;
  localparam logic [NodeIdWidth-1:0] NodeNone = '1;

  // Node cache geometry
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankIdxWidth = 3;
  localparam int unsigned BankBits = 512;
  localparam int unsigned CacheSets = 64;
  localparam int unsigned SetIdxWidth = 6;
  localparam int unsigned CacheWays = 8;
  localparam int unsigned WayIdxWidth = 3;
  localparam int unsigned MaxPinnedWays = 4;
  localparam int unsigned NumMshrs = 32;
  localparam int unsigned MshrIdxWidth = 5;
  localparam int unsigned PathLevels = 3;

  // Requesters of node accesses: contexts, then update slots, then scan and set engine
  localparam int unsigned NumRequesters = 64;
  localparam int unsigned RequesterWidth = 6;
  localparam int unsigned RequesterUpdateBase = 32;
  localparam int unsigned RequesterScansetBase = 48;
  // Second read of the structural engine, issued beside its slot's own
  localparam int unsigned RequesterModify = RequesterUpdateBase + NumUpdateSlots;

  // Front end
  localparam int unsigned DescPoolEntries = 32;
  localparam int unsigned DescPoolIdxWidth = 5;
  localparam int unsigned DescPerRingMax = 16;
  localparam int unsigned DescPerRingReserved = 2;
  localparam int unsigned DescBits = 512;
  localparam int unsigned CplBits = 256;
  localparam int unsigned RingSizeLog2Min = 1;
  localparam int unsigned RingSizeLog2Max = 12;
  localparam int unsigned RingPtrWidth = 13;

  // Ports
  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = 32;
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned LiteAddrWidth = 12;
  localparam int unsigned LiteDataWidth = 32;
  localparam int unsigned BeatsPerNode = 16;
  localparam int unsigned BeatsPerDesc = 2;

  // AXI4 IDs
  localparam logic [AxiIdWidth-1:0] AxiIdNodeBase = 6'd0;
  localparam logic [AxiIdWidth-1:0] AxiIdFetchBase = 6'd32;
  localparam logic [AxiIdWidth-1:0] AxiIdCplBase = 6'd40;
  localparam logic [AxiIdWidth-1:0] AxiIdFreeList = 6'd48;
  localparam logic [AxiIdWidth-1:0] AxiIdScanOut = 6'd49;
  localparam logic [AxiIdWidth-1:0] AxiIdNodeWriteBase = 6'd56;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // Opcodes
  typedef enum logic [7:0] {
    OpSearch = 8'h01,
    OpInsert = 8'h02,
    OpDelete = 8'h03,
    OpPred = 8'h04,
    OpSucc = 8'h05,
    OpMin = 8'h06,
    OpMax = 8'h07,
    OpCount = 8'h08,
    OpScan = 8'h09,
    OpUnion = 8'h0a,
    OpIntersect = 8'h0b,
    OpDifference = 8'h0c
  } fx_opcode_e;

  // Completion status
  typedef enum logic [3:0] {
    StatusOk = 4'd0,
    StatusNotFound = 4'd1,
    StatusNoSpace = 4'd2,
    StatusInvalid = 4'd3,
    StatusOutputNotEmpty = 4'd4,
    StatusMemError = 4'd5
  } fx_status_e;

  // Hazard classes per named tree
  typedef enum logic [2:0] {
    ClassNone = 3'd0,
    ClassPointRead = 3'd1,
    ClassPointWrite = 3'd2,
    ClassTreeRead = 3'd3,
    ClassTreeWrite = 3'd4
  } fx_class_e;

  // Node header, byte 0 in the low bits
  typedef struct packed {
    logic dead;
    logic high_inf;
    logic low_inf;
  } fx_node_flags_t;

  typedef struct packed {
    logic [31:0] reserved;
    logic [1:0] tree_pad;
    logic [TreeIdWidth-1:0] tree;
    logic [4:0] flags_pad;
    fx_node_flags_t flags;
    logic [FillWidth-1:0] fill;
    logic [4:0] level_pad;
    logic [LevelWidth-1:0] level;
    logic [NodeIdWidth-1:0] right;
    logic [CountWidth-1:0] count;
    logic [KeyWidth-1:0] high_fence;
    logic [KeyWidth-1:0] low_fence;
  } fx_node_header_t;

  // Leaf entries carry a value, internal entries a child id and the child's count
  typedef struct packed {
    logic [ValueWidth-1:0] value;
    logic [KeyWidth-1:0] key;
  } fx_entry_t;

  typedef struct packed {
    logic [CountWidth-1:0] count;
    logic [NodeIdWidth-1:0] id;
  } fx_child_t;

  typedef struct packed {
    fx_entry_t [NodeEntries-1:0] entries;
    fx_node_header_t header;
  } fx_node_t;

  // Descriptor, byte 0 in the low bits
  typedef struct packed {
    logic [8:0] reserved;
    logic [6:0] width;
    logic [5:0] dst_offset;
    logic [5:0] src_offset;
    logic value_half;
    logic [ResultIdxWidth-1:0] src_index;
    logic enable;
  } fx_compose_t;

  typedef struct packed {
    logic [4:0] reserved;
    logic [ResultIdxWidth-1:0] result_index;
    logic result_write;
  } fx_desc_flags_t;

  typedef struct packed {
    fx_compose_t [3:0] compose;
    logic [31:0] reserved1;
    logic [31:0] max_count;
    logic [7:0] reserved0;
    logic [7:0] tree_out;
    logic [7:0] tree_b;
    logic [7:0] tree_a;
    fx_desc_flags_t flags;
    logic [7:0] opcode;
    logic [TagWidth-1:0] tag;
    logic [63:0] out_addr;
    logic [ValueWidth-1:0] value;
    logic [KeyWidth-1:0] upper_key;
    logic [KeyWidth-1:0] key;
  } fx_desc_t;

  // Completion entry, byte 0 in the low bits
  typedef struct packed {
    logic [CsnWidth-1:0] csn_out;
    logic [CsnWidth-1:0] csn_b;
    logic [CsnWidth-1:0] csn_a;
    logic phase;
    logic [1:0] reserved;
    logic replaced;
    fx_status_e status;
    logic [7:0] opcode;
    logic [TagWidth-1:0] tag;
    logic [ValueWidth-1:0] value;
    logic [KeyWidth-1:0] key;
  } fx_cpl_t;

  // Decoded op, front end to dispatcher
  typedef struct packed {
    logic [RingIdWidth-1:0] ring;
    logic [TagWidth-1:0] tag;
    logic [7:0] opcode;
    logic invalid;
    logic [TreeIdWidth-1:0] tree_a;
    logic [TreeIdWidth-1:0] tree_b;
    logic [TreeIdWidth-1:0] tree_out;
    logic [KeyWidth-1:0] key;
    logic [KeyWidth-1:0] upper_key;
    logic [ValueWidth-1:0] value;
    logic [AxiAddrWidth-1:0] out_addr;
    logic [31:0] max_count;
    logic result_write;
    logic [ResultIdxWidth-1:0] result_index;
  } fx_op_t;

  // Retired op, dispatcher to front end, in ring order
  typedef struct packed {
    logic [RingIdWidth-1:0] ring;
    logic [TagWidth-1:0] tag;
    logic [7:0] opcode;
    fx_status_e status;
    logic replaced;
    logic [KeyWidth-1:0] key;
    logic [ValueWidth-1:0] value;
    logic [CsnWidth-1:0] csn_a;
    logic [CsnWidth-1:0] csn_b;
    logic [CsnWidth-1:0] csn_out;
    logic result_write;
    logic [ResultIdxWidth-1:0] result_index;
  } fx_retire_t;

  // Ready op, dispatcher to an engine
  typedef struct packed {
    logic [CtxIdWidth-1:0] ctx;
    logic [7:0] opcode;
    logic [TreeIdWidth-1:0] tree_a;
    logic [TreeIdWidth-1:0] tree_b;
    logic [TreeIdWidth-1:0] tree_out;
    logic [KeyWidth-1:0] key;
    logic [KeyWidth-1:0] upper_key;
    logic [ValueWidth-1:0] value;
    logic [AxiAddrWidth-1:0] out_addr;
    logic [31:0] max_count;
  } fx_start_t;

  // INSERT or DELETE after its first pass, dispatcher to update engine
  typedef struct packed {
    fx_start_t op;
    logic found;
    logic [ValueWidth-1:0] old_value;
  } fx_upd_start_t;

  // One level of a first pass on an INSERT or DELETE, kept by context and level
  // for the update engine. The structure version, change flag, root start and
  // top level are those of the pass.
  typedef struct packed {
    logic [VersionWidth-1:0] version;
    logic busy;
    logic rooted;
    logic [LevelWidth-1:0] top;
    logic [NodeIdWidth-1:0] id;
    logic [EntryIdxWidth-1:0] index;
  } fx_pass_level_t;

  // Finished op, engine to dispatcher
  typedef struct packed {
    logic [CtxIdWidth-1:0] ctx;
    fx_status_e status;
    logic changed;
    logic replaced;
    logic [KeyWidth-1:0] key;
    logic [ValueWidth-1:0] value;
  } fx_result_t;

  // Tree table entry
  typedef struct packed {
    logic [NodeIdWidth-1:0] root;
    logic [HeightWidth-1:0] height;
    logic [VersionWidth-1:0] version;
    logic [BusyWidth-1:0] busy;
    logic pin;
  } fx_tree_entry_t;

  // Tree table fields that registers write
  typedef struct packed {
    logic [NodeIdWidth-1:0] root;
    logic [HeightWidth-1:0] height;
    logic pin;
  } fx_tree_write_t;

  // One cached level of a tree's last path
  typedef struct packed {
    logic valid;
    logic [NodeIdWidth-1:0] id;
    logic low_inf;
    logic high_inf;
    logic [KeyWidth-1:0] low_fence;
    logic [KeyWidth-1:0] high_fence;
  } fx_path_level_t;

  // Path cache entry, level 0 is the leaf
  typedef struct packed {
    logic [VersionWidth-1:0] version;
    fx_path_level_t [PathLevels-1:0] levels;
  } fx_path_entry_t;

  // Path written back by a finished descent
  typedef struct packed {
    logic [TreeIdWidth-1:0] tree;
    logic [VersionWidth-1:0] start_version;
    logic start_busy;
    fx_path_level_t [PathLevels-1:0] levels;
  } fx_path_write_t;

  // Tree table change by the update engine
  typedef struct packed {
    logic [TreeIdWidth-1:0] tree;
    logic set_root;
    logic [NodeIdWidth-1:0] root;
    logic [HeightWidth-1:0] height;
    logic begin_change;
    logic end_change;
  } fx_tree_update_t;

  // Tree table and path cache read result
  typedef struct packed {
    fx_tree_entry_t tree;
    fx_path_entry_t path;
  } fx_tree_read_t;

  // Node access into the cache pipeline
  typedef enum logic [1:0] {
    AccessRead = 2'd0,
    AccessLatchedRead = 2'd1
  } fx_access_e;

  typedef struct packed {
    logic [RequesterWidth-1:0] requester;
    fx_access_e kind;
    logic [NodeIdWidth-1:0] id;
  } fx_node_req_t;

  typedef enum logic [1:0] {
    RspHit = 2'd0,
    RspParked = 2'd1,
    RspRetry = 2'd2
  } fx_node_rsp_e;

  typedef struct packed {
    logic [RequesterWidth-1:0] requester;
    fx_node_rsp_e outcome;
    fx_node_t node;
  } fx_node_rsp_t;

  // Replay of requesters parked on a finished fill
  typedef struct packed {
    logic error;
    logic [NumRequesters-1:0] mask;
  } fx_wake_t;

  // Count-add, header count and one entry's child count of a resident node
  typedef struct packed {
    logic [NodeIdWidth-1:0] id;
    logic [EntryIdxWidth-1:0] entry;
    logic [CountWidth-1:0] delta;
  } fx_count_add_t;

  // Whole-node write into the cache
  typedef struct packed {
    logic [NodeIdWidth-1:0] id;
    fx_node_t node;
  } fx_node_write_t;

  // Node cache to memory unit
  typedef struct packed {
    logic [MshrIdxWidth-1:0] mshr;
    logic [NodeIdWidth-1:0] id;
  } fx_miss_t;

  typedef struct packed {
    logic [MshrIdxWidth-1:0] mshr;
    logic [BankIdxWidth-1:0] bank;
    logic last;
    logic error;
    logic [BankBits-1:0] data;
  } fx_fill_t;

  typedef struct packed {
    logic [NodeIdWidth-1:0] id;
    fx_node_t node;
  } fx_writeback_t;

  // Front end and memory unit
  typedef struct packed {
    logic [RingIdWidth-1:0] ring;
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0] len;
  } fx_fetch_req_t;

  typedef struct packed {
    logic [RingIdWidth-1:0] ring;
    logic last;
    logic error;
    logic [AxiDataWidth-1:0] data;
  } fx_fetch_beat_t;

  typedef struct packed {
    logic [RingIdWidth-1:0] ring;
    logic [AxiAddrWidth-1:0] addr;
    logic [CplBits-1:0] data;
  } fx_cpl_write_t;

  typedef struct packed {
    logic [RingIdWidth-1:0] ring;
    logic error;
  } fx_cpl_done_t;

  // Scan output beat, scan engine to memory unit
  typedef struct packed {
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiStrbWidth-1:0] strb;
    logic [AxiDataWidth-1:0] data;
  } fx_scan_write_t;

  // Configuration registers that other units read
  typedef struct packed {
    logic [AxiAddrWidth-1:0] pool_base;
    logic [NodeIdWidth-1:0] pool_size;
    logic [AxiAddrWidth-1:0] free_list_base;
  } fx_cfg_t;

  // Allocator state readable through registers
  typedef struct packed {
    logic [NodeIdWidth-1:0] bump;
    logic [NodeIdWidth-1:0] available;
    logic [NodeIdWidth-1:0] stack_depth;
    logic [6:0] limbo_count;
  } fx_alloc_status_t;

  // Fatal causes
  typedef struct packed {
    logic modify_read_error;
    logic cpl_write_error;
    logic node_write_error;
  } fx_fatal_t;

  // Hazard class of each tree an op names
  function automatic fx_class_e fx_class_a(input logic [7:0] opcode);
    unique case (opcode)
      OpSearch: fx_class_a = ClassPointRead;
      OpInsert, OpDelete: fx_class_a = ClassPointWrite;
      OpPred, OpSucc, OpMin, OpMax, OpCount, OpScan: fx_class_a = ClassTreeRead;
      OpUnion, OpIntersect, OpDifference: fx_class_a = ClassTreeRead;
      default: fx_class_a = ClassNone;
    endcase
  endfunction

  function automatic logic fx_is_set_op(input logic [7:0] opcode);
    fx_is_set_op = (opcode == OpUnion) || (opcode == OpIntersect) || (opcode == OpDifference);
  endfunction

  function automatic logic fx_is_search_op(input logic [7:0] opcode);
    fx_is_search_op = (opcode == OpSearch) || (opcode == OpPred) || (opcode == OpSucc) ||
        (opcode == OpMin) || (opcode == OpMax) || (opcode == OpCount);
  endfunction

  function automatic logic [AxiAddrWidth-1:0] fx_node_addr(input logic [AxiAddrWidth-1:0] base,
                                                           input logic [NodeIdWidth-1:0] id);
    fx_node_addr = base + {7'd0, id, 9'd0};
  endfunction

endpackage

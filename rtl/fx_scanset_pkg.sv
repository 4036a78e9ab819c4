// Records and sizes of the scan and set engine
package fx_scanset_pkg;
  import fx_pkg::*;

  // Stream 0 reads tree_a, stream 1 reads tree_b
  localparam int unsigned NumStreams = 2;
  localparam int unsigned StreamWidth = 1;

  // Build state of the internal levels, one row of entries per level
  localparam int unsigned BuildRowEntries = 32;
  localparam int unsigned BuildRamDepth = MaxHeight * BuildRowEntries;
  localparam int unsigned BuildRamAddrWidth = $clog2(BuildRamDepth);
  localparam int unsigned BuildEntryWidth = KeyWidth + ValueWidth;

  // Node count per level from the leaves up, one more than the levels
  localparam int unsigned PlanLevels = MaxHeight + 1;
  localparam int unsigned PhaseWidth = 5;

  // Half of a 32-byte output beat holds one key-value pair
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatAddrShift = 5;

  // How the two heads are combined
  typedef enum logic [1:0] {
    MergeScan = 2'd0,
    MergeUnion = 2'd1,
    MergeIntersect = 2'd2,
    MergeDifference = 2'd3
  } fx_scanset_merge_e;

  // Node reader state of one stream
  typedef enum logic [2:0] {
    FetchIdle   = 3'd0,
    FetchWant   = 3'd1,
    FetchIssued = 3'd2,
    FetchSelect = 3'd3,
    FetchParked = 3'd4,
    FetchChain  = 3'd5,
    FetchDone   = 3'd6,
    FetchCheck  = 3'd7
  } fx_scanset_fetch_e;

  // Entries of one leaf as a stream keeps them
  typedef struct packed {
    logic [FillWidth-1:0] fill;
    fx_entry_t [NodeEntries-1:0] entries;
  } fx_scanset_leaf_t;

  // Output builder state
  typedef enum logic [2:0] {
    BuildIdle = 3'd0,
    BuildRun = 3'd1,
    BuildPending = 3'd2,
    BuildOpenAlloc = 3'd3,
    BuildCloseAlloc = 3'd4,
    BuildCloseRead = 3'd5,
    BuildCloseWrite = 3'd6,
    BuildDone = 3'd7
  } fx_scanset_build_e;

  // Engine control state
  typedef enum logic [3:0] {
    CtlIdle = 4'd0,
    CtlTreeRead = 4'd1,
    CtlTreeWait = 4'd2,
    CtlScan = 4'd3,
    CtlScanDrain = 4'd4,
    CtlCount = 4'd5,
    CtlCountDrain = 4'd6,
    CtlPlan = 4'd7,
    CtlReserve = 4'd8,
    CtlBuild = 4'd9,
    CtlFinish = 4'd10,
    CtlNodeIdle = 4'd11,
    CtlPublish = 4'd12,
    CtlAbort = 4'd13,
    CtlResult = 4'd14,
    CtlCheck = 4'd15
  } fx_scanset_ctl_e;

  // Key order, a < b, as a tree of bit groups. Synthesis builds a plain
  // compare as a carry chain, which is too slow in the stream's trim and on
  // the node response of the fetch.
  function automatic logic fx_scanset_key_below(input logic [KeyWidth-1:0] a,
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

  // Node count plus one, from a prefix AND of the bits below each bit. Written
  // out because synthesis folds the enable of a plain increment into its
  // carry chain, which put the allocator's ready in front of 32 bits of it.
  function automatic logic [NodeIdWidth-1:0] fx_scanset_increment(
      input logic [NodeIdWidth-1:0] count);
    logic [NodeIdWidth-1:0] all_below;
    all_below = {count[NodeIdWidth-2:0], 1'b1};
    for (int span = 1; span < NodeIdWidth; span = span * 2) begin
      logic [NodeIdWidth-1:0] all_next;
      for (int i = 0; i < NodeIdWidth; i++) begin
        all_next[i] = (i >= span) ? (all_below[i] && all_below[i-span]) : all_below[i];
      end
      all_below = all_next;
    end
    return count ^ all_below;
  endfunction

endpackage

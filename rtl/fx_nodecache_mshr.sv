// Miss slots of the node cache. A slot holds the missing node id, the way
// that the fill goes to, the requesters parked on it and the tree and level
// from the fill's header word. The id compare is a 32-entry CAM in flops.
module fx_nodecache_mshr
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup by node id and the first free slot
    input  logic [ NodeIdWidth-1:0] lookup_id,
    output logic                    lookup_hit,
    output logic [MshrIdxWidth-1:0] lookup_idx,
    output logic                    free_valid,
    output logic [MshrIdxWidth-1:0] free_idx,

    // Slot contents
    output logic [NumMshrs-1:0][  NodeIdWidth-1:0] slot_id,
    output logic [NumMshrs-1:0][  WayIdxWidth-1:0] slot_way,
    output logic [NumMshrs-1:0][NumRequesters-1:0] slot_waiters,
    output logic [NumMshrs-1:0][  TreeIdWidth-1:0] slot_tree,
    output logic [NumMshrs-1:0][   LevelWidth-1:0] slot_level,

    // Changes from the tag compare stage, at most one of each per cycle
    input logic                      alloc_valid,
    input logic [  MshrIdxWidth-1:0] alloc_idx,
    input logic [   NodeIdWidth-1:0] alloc_id,
    input logic [   WayIdxWidth-1:0] alloc_way,
    input logic [ NumRequesters-1:0] alloc_waiters,
    input logic                      merge_valid,
    input logic [  MshrIdxWidth-1:0] merge_idx,
    input logic [RequesterWidth-1:0] merge_requester,
    input logic                      attr_valid,
    input logic [  MshrIdxWidth-1:0] attr_idx,
    input logic [   TreeIdWidth-1:0] attr_tree,
    input logic [    LevelWidth-1:0] attr_level,
    input logic                      release_valid,
    input logic [  MshrIdxWidth-1:0] release_idx
);

  logic [NumMshrs-1:0] valid_q;
  logic [NumMshrs-1:0][NodeIdWidth-1:0] id_q;
  logic [NumMshrs-1:0][WayIdxWidth-1:0] way_q;
  logic [NumMshrs-1:0][NumRequesters-1:0] waiters_q;
  logic [NumMshrs-1:0][TreeIdWidth-1:0] tree_q;
  logic [NumMshrs-1:0][LevelWidth-1:0] level_q;
  logic [NumMshrs-1:0] match;

  assign slot_id = id_q;
  assign slot_way = way_q;
  assign slot_waiters = waiters_q;
  assign slot_tree = tree_q;
  assign slot_level = level_q;

  // Id CAM and free slot pick
  always_comb begin
    lookup_idx = '0;
    free_valid = 1'b0;
    free_idx   = '0;
    for (int slot = 0; slot < NumMshrs; slot++) begin
      match[slot] = valid_q[slot] && (id_q[slot] == lookup_id);
      if (match[slot]) begin
        lookup_idx = MshrIdxWidth'(slot);
      end
    end
    for (int slot = NumMshrs - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        free_valid = 1'b1;
        free_idx   = MshrIdxWidth'(slot);
      end
    end
  end

  assign lookup_hit = |match;

  for (genvar slot = 0; slot < NumMshrs; slot++) begin : g_slot
    logic alloc_here;
    logic merge_here;
    logic attr_here;
    logic release_here;

    assign alloc_here = alloc_valid && (alloc_idx == MshrIdxWidth'(slot));
    assign merge_here = merge_valid && (merge_idx == MshrIdxWidth'(slot));
    assign attr_here = attr_valid && (attr_idx == MshrIdxWidth'(slot));
    assign release_here = release_valid && (release_idx == MshrIdxWidth'(slot));

    // Slot state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[slot]   <= 1'b0;
        waiters_q[slot] <= '0;
      end else begin
        if (alloc_here || release_here) begin
          valid_q[slot] <= alloc_here;
        end
        if (alloc_here) begin
          waiters_q[slot] <= alloc_waiters;
        end else if (merge_here) begin
          waiters_q[slot] <= waiters_q[slot] | (NumRequesters'(1) << merge_requester);
        end
      end
    end

    // Slot payload
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        id_q[slot]  <= alloc_id;
        way_q[slot] <= alloc_way;
      end
    end

    always_ff @(posedge clk) begin
      if (attr_here) begin
        tree_q[slot]  <= attr_tree;
        level_q[slot] <= attr_level;
      end
    end
  end

endmodule

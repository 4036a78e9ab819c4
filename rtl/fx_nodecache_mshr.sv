// Miss slots of the node cache. A slot holds the missing node id, the way
// that the fill goes to, the requesters parked on it and the tree and level
// from the fill's header word. The id compare is a 32-entry CAM in flops.
// The CAM compares the ids that stage 0 may grant, the node request and the
// held count-add, node write or invalidation, and registers the matches of
// the granted one for the tag compare stage. An allocation or merge is registered and
// written one cycle after the tag compare stage decides it, and the lookup,
// the free slot and the waiters of that cycle include the pending change.
module fx_nodecache_mshr
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup by node id and the first free slot
    input  logic                    lookup_read_s0,
    input  logic [ NodeIdWidth-1:0] lookup_read_id_s0,
    input  logic [ NodeIdWidth-1:0] lookup_held_id_s0,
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
    input logic [  MshrIdxWidth-1:0] release_idx,

    // Allocation being written, for the miss queue
    output logic                    alloc_apply,
    output logic [MshrIdxWidth-1:0] alloc_apply_idx
);

  typedef struct packed {
    logic alloc;
    logic [MshrIdxWidth-1:0] alloc_idx;
    logic [MshrIdxWidth-1:0] merge_idx;
    logic [NodeIdWidth-1:0] id;
    logic [WayIdxWidth-1:0] way;
    logic [NumRequesters-1:0] alloc_waiters;
    logic [NumRequesters-1:0] merge_waiters;
  } slot_change_t;

  logic [NumMshrs-1:0] valid_q;
  logic [NumMshrs-1:0][NodeIdWidth-1:0] id_q;
  logic [NumMshrs-1:0][WayIdxWidth-1:0] way_q;
  logic [NumMshrs-1:0][NumRequesters-1:0] waiters_q;
  logic [NumMshrs-1:0][TreeIdWidth-1:0] tree_q;
  logic [NumMshrs-1:0][LevelWidth-1:0] level_q;
  logic change_valid_q;
  slot_change_t change_q;
  logic change_match;
  logic [NumMshrs-1:0] taken;
  logic [NumMshrs-1:0] read_match_s0;
  logic [NumMshrs-1:0] held_match_s0;
  logic [NumMshrs-1:0] match_q;
  logic same_id_q;

  assign slot_id  = id_q;
  assign slot_way = way_q;

  // Slot change, written in the next cycle. The payload is taken every
  // cycle, because the decision is late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_valid_q <= 1'b0;
    end else begin
      change_valid_q <= alloc_valid || merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    change_q.alloc <= alloc_valid;
    change_q.alloc_idx <= alloc_idx;
    change_q.merge_idx <= merge_idx;
    change_q.id <= alloc_id;
    change_q.way <= alloc_way;
    change_q.alloc_waiters <= alloc_waiters;
    change_q.merge_waiters <= NumRequesters'(1) << merge_requester;
  end

  assign alloc_apply = change_valid_q && change_q.alloc;
  assign alloc_apply_idx = change_q.alloc_idx;

  // Waiters with a pending merge included, for the wake of a last fill word
  always_comb begin
    slot_waiters = waiters_q;
    if (change_valid_q && !change_q.alloc) begin
      slot_waiters[change_q.merge_idx] = waiters_q[change_q.merge_idx] | change_q.merge_waiters;
    end
  end
  assign slot_tree  = tree_q;
  assign slot_level = level_q;

  // Id CAMs of stage 0. A slot written at this edge counts, a slot released
  // at it does not, and an allocation decided at it is caught by the id
  // compare with the current tag compare slot.
  for (genvar slot = 0; slot < NumMshrs; slot++) begin : g_match
    logic open;
    logic pending;

    assign open = valid_q[slot] && !(release_valid && (release_idx == MshrIdxWidth'(slot)));
    assign pending = alloc_apply && (change_q.alloc_idx == MshrIdxWidth'(slot));
    assign read_match_s0[slot] = (open && (id_q[slot] == lookup_read_id_s0)) ||
        (pending && (change_q.id == lookup_read_id_s0));
    assign held_match_s0[slot] = (open && (id_q[slot] == lookup_held_id_s0)) ||
        (pending && (change_q.id == lookup_held_id_s0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q   <= '0;
      same_id_q <= 1'b0;
    end else begin
      match_q <= lookup_read_s0 ? read_match_s0 : held_match_s0;
      same_id_q <= lookup_read_s0 ? (lookup_read_id_s0 == lookup_id) :
          (lookup_held_id_s0 == lookup_id);
    end
  end

  // Lookup of the tag compare stage, and free slot pick
  assign change_match = alloc_apply && same_id_q;
  assign taken = valid_q | (alloc_apply ? (NumMshrs'(1) << change_q.alloc_idx) : '0);

  always_comb begin
    lookup_idx = change_q.alloc_idx;
    free_valid = 1'b0;
    free_idx   = '0;
    for (int slot = 0; slot < NumMshrs; slot++) begin
      if (match_q[slot] && !change_match) begin
        lookup_idx = MshrIdxWidth'(slot);
      end
    end
    for (int slot = NumMshrs - 1; slot >= 0; slot--) begin
      if (!taken[slot]) begin
        free_valid = 1'b1;
        free_idx   = MshrIdxWidth'(slot);
      end
    end
  end

  assign lookup_hit = (|match_q) || change_match;

  for (genvar slot = 0; slot < NumMshrs; slot++) begin : g_slot
    logic alloc_here;
    logic merge_here;
    logic attr_here;
    logic release_here;

    assign alloc_here = alloc_apply && (change_q.alloc_idx == MshrIdxWidth'(slot));
    assign merge_here = change_valid_q && !change_q.alloc &&
        (change_q.merge_idx == MshrIdxWidth'(slot));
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
          waiters_q[slot] <= change_q.alloc_waiters;
        end else if (merge_here) begin
          waiters_q[slot] <= waiters_q[slot] | change_q.merge_waiters;
        end
      end
    end

    // Slot payload
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        id_q[slot]  <= change_q.id;
        way_q[slot] <= change_q.way;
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

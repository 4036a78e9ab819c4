// Limbo of freed nodes. A freed id waits here with the set of contexts that
// were in a traversal pass of the same tree when it was freed, since no other
// context can reach the node, and each context bit clears
// when that context's pass ends. Once the set is empty we ask the cache to
// drop the line, and once that is done and no write-back of the id is left in
// the buffer, the id goes onto the free stack. One id leaves per cycle.
// A limbo reserve is decided in the cycle it arrives and answered from a
// register in the next one. Reserves and unreserves reach the counters a cycle
// later, and the decisions use the counters plus those changes.
module fx_memory_limbo
  import fx_pkg::*;
#(
    localparam int unsigned Entries = 64,
    localparam int unsigned EntryWidth = $clog2(Entries),
    // POOL_SIZE is at most 2^26, so a freed id fits in 26 bits
    localparam int unsigned StoredIdWidth = 26,
    localparam int unsigned OccupancyWidth = $clog2(Entries + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Frees and reservations from the update engine
    input  logic                      upd_mem_free_valid,
    // Ids above the pool limit never reach limbo, the checker asserts it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   NodeIdWidth-1:0] upd_mem_free_id,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      mem_upd_free_ready,
    input  logic [   NumContexts-1:0] search_mem_pass_active,
    input  logic [   NumContexts-1:0][TreeIdWidth-1:0] search_mem_pass_tree,
    input  logic [   TreeIdWidth-1:0] upd_mem_free_tree,
    input  logic                      upd_mem_limbo_reserve_valid,
    input  logic [OccupancyWidth-1:0] upd_mem_limbo_reserve_count,
    output logic                      mem_upd_limbo_reserve_ok,
    input  logic                      upd_mem_limbo_unreserve_valid,
    input  logic [OccupancyWidth-1:0] upd_mem_limbo_unreserve_count,
    // Line invalidation in the cache, through the shared request port
    output logic                      limbo_inval_valid,
    output logic [   NodeIdWidth-1:0] limbo_inval_id,
    input  logic                      inval_limbo_ready,
    // Pending write-backs of the id being released
    output logic [   NodeIdWidth-1:0] limbo_wbuf_id,
    input  logic                      wbuf_limbo_pending,
    input  logic                      cache_mem_wb_valid,
    input  logic [   NodeIdWidth-1:0] cache_mem_wb_id,
    input  logic                      wbuf_limbo_done,
    // Free stack
    output logic                      limbo_stack_push_valid,
    output logic [   NodeIdWidth-1:0] limbo_stack_push_id,
    input  logic                      stack_limbo_push_ready,
    // Status
    output logic [OccupancyWidth-1:0] limbo_count,
    output logic                      limbo_empty
);

  // Entry state
  logic [Entries-1:0] entry_valid_q;
  logic [Entries-1:0] entry_sent_q;
  logic [Entries-1:0] entry_clean_q;
  logic [Entries-1:0] entry_parked_q;
  logic [NumContexts-1:0] entry_mask_q[Entries];
  logic [StoredIdWidth-1:0] entry_id_q[Entries];
  logic [Entries-1:0] entry_quiet;
  logic [NumContexts-1:0] free_readers;

  // Contexts in a pass of the freed node's tree
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      free_readers[c] = search_mem_pass_active[c] && (search_mem_pass_tree[c] == upd_mem_free_tree);
    end
  end

  // Counters
  logic [OccupancyWidth-1:0] occupancy_q;
  logic [OccupancyWidth-1:0] reserved_q;
  logic [OccupancyWidth-1:0] room_q;
  logic occupancy_en;
  logic reserved_en;
  logic room_en;
  logic [OccupancyWidth-1:0] reserve_amount;
  logic [OccupancyWidth-1:0] unreserve_amount;
  logic reserve_take;
  logic reserve_ok_q;

  // Reservation changes of the last cycle
  logic [OccupancyWidth-1:0] reserve_amount_q;
  logic [OccupancyWidth-1:0] unreserve_amount_q;
  logic change_pending_q;
  logic change_en;
  logic [OccupancyWidth-1:0] reserved;
  logic [OccupancyWidth-1:0] room;

  // Free
  logic free_take;
  logic free_any;
  logic [EntryWidth-1:0] free_entry;

  // Invalidation
  logic inval_valid_q;
  logic [EntryWidth-1:0] inval_entry_q;
  logic [NodeIdWidth-1:0] inval_id_q;
  logic inval_take;
  logic inval_load;
  logic inval_any;
  logic [EntryWidth-1:0] inval_pick;
  logic [Entries-1:0] inval_ready;

  // Release
  logic check_valid_q;
  logic [EntryWidth-1:0] check_entry_q;
  logic [NodeIdWidth-1:0] check_id_q;
  logic check_blocked;
  logic check_release;
  logic check_park;
  logic check_load;
  logic check_en;
  logic check_any;
  logic [EntryWidth-1:0] check_pick;
  logic [Entries-1:0] check_ready;
  logic [Entries-1:0] check_hold;

  // Free takes the lowest empty entry
  always_comb begin
    free_entry = '0;
    free_any   = 1'b0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        free_entry = EntryWidth'(entry);
        free_any   = 1'b1;
      end
    end
  end

  // Every free spends a reservation, and reservations never exceed the empty entries
  assign mem_upd_free_ready = (reserved != '0) && free_any;
  assign free_take = upd_mem_free_valid && mem_upd_free_ready;

  // Reservations against the empty entries
  assign reserve_take = upd_mem_limbo_reserve_valid && (upd_mem_limbo_reserve_count <= room);
  assign reserve_amount = reserve_take ? upd_mem_limbo_reserve_count : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_ok_q <= 1'b0;
    end else begin
      reserve_ok_q <= reserve_take;
    end
  end

  assign mem_upd_limbo_reserve_ok = reserve_ok_q;
  assign unreserve_amount = upd_mem_limbo_unreserve_valid ? upd_mem_limbo_unreserve_count : '0;

  // The granted amounts are registered and reach the counters in the next cycle. Until then
  // the reserved count and the room are the registers corrected by the pending amounts.
  assign change_en = upd_mem_limbo_reserve_valid || upd_mem_limbo_unreserve_valid ||
      change_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_amount_q   <= '0;
      unreserve_amount_q <= '0;
      change_pending_q   <= 1'b0;
    end else if (change_en) begin
      reserve_amount_q   <= reserve_amount;
      unreserve_amount_q <= unreserve_amount;
      change_pending_q   <= reserve_take || upd_mem_limbo_unreserve_valid;
    end
  end

  assign reserved = reserved_q + reserve_amount_q - unreserve_amount_q;
  assign room = room_q - reserve_amount_q + unreserve_amount_q;

  // Invalidation candidates, one register in front of the cache
  for (genvar entry = 0; entry < Entries; entry++) begin : g_ready
    assign entry_quiet[entry] = (entry_mask_q[entry] == '0);
    assign inval_ready[entry] = entry_valid_q[entry] && entry_quiet[entry] && !entry_sent_q[entry];
    assign check_hold[entry] = check_valid_q && (check_entry_q == EntryWidth'(entry));
    assign check_ready[entry] = entry_valid_q[entry] && entry_clean_q[entry] &&
        !entry_parked_q[entry] && !check_hold[entry];
  end

  always_comb begin
    inval_pick = '0;
    inval_any  = 1'b0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (inval_ready[entry]) begin
        inval_pick = EntryWidth'(entry);
        inval_any  = 1'b1;
      end
    end
  end

  assign inval_take = inval_valid_q && inval_limbo_ready;
  assign inval_load = inval_any && (!inval_valid_q || inval_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_valid_q <= 1'b0;
    end else if (!inval_valid_q || inval_take) begin
      inval_valid_q <= inval_any;
    end
  end

  always_ff @(posedge clk) begin
    if (inval_load) begin
      inval_entry_q <= inval_pick;
      inval_id_q <= NodeIdWidth'(entry_id_q[inval_pick]);
    end
  end

  assign limbo_inval_valid = inval_valid_q;
  assign limbo_inval_id = inval_id_q;

  // Release candidates, checked against the write-back buffer one cycle later
  always_comb begin
    check_pick = '0;
    check_any  = 1'b0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (check_ready[entry]) begin
        check_pick = EntryWidth'(entry);
        check_any  = 1'b1;
      end
    end
  end

  assign limbo_wbuf_id = check_id_q;
  assign check_blocked = wbuf_limbo_pending || (cache_mem_wb_valid && (cache_mem_wb_id == check_id_q));
  assign limbo_stack_push_valid = check_valid_q && !check_blocked;
  assign limbo_stack_push_id = check_id_q;
  assign check_release = limbo_stack_push_valid && stack_limbo_push_ready;
  assign check_park = check_valid_q && check_blocked;
  assign check_en = !check_valid_q || check_release || check_park;
  assign check_load = check_en && check_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else if (check_en) begin
      check_valid_q <= check_any;
    end
  end

  always_ff @(posedge clk) begin
    if (check_load) begin
      check_entry_q <= check_pick;
      check_id_q <= NodeIdWidth'(entry_id_q[check_pick]);
    end
  end

  // Entries
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic alloc_here;
    logic release_here;
    logic sent_here;
    logic clean_here;
    logic park_here;
    logic valid_en;
    logic sent_en;
    logic clean_en;
    logic parked_en;
    logic mask_en;

    assign alloc_here = free_take && (free_entry == EntryWidth'(entry));
    assign release_here = check_release && (check_entry_q == EntryWidth'(entry));
    assign sent_here = inval_load && (inval_pick == EntryWidth'(entry));
    assign clean_here = inval_take && (inval_entry_q == EntryWidth'(entry));
    assign park_here = check_park && (check_entry_q == EntryWidth'(entry));

    assign valid_en = alloc_here || release_here;
    assign sent_en = alloc_here || sent_here;
    assign clean_en = alloc_here || clean_here;
    assign parked_en = alloc_here || park_here || wbuf_limbo_done;
    assign mask_en = alloc_here || entry_valid_q[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (valid_en) begin
        entry_valid_q[entry] <= alloc_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_sent_q[entry] <= 1'b0;
      end else if (sent_en) begin
        entry_sent_q[entry] <= !alloc_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_clean_q[entry] <= 1'b0;
      end else if (clean_en) begin
        entry_clean_q[entry] <= !alloc_here;
      end
    end

    // A write response in the same cycle as the park may have been the last one, so it wins
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_parked_q[entry] <= 1'b0;
      end else if (parked_en) begin
        entry_parked_q[entry] <= park_here && !wbuf_limbo_done;
      end
    end

    // Context set, bits fall with the end of each pass
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_mask_q[entry] <= '0;
      end else if (mask_en) begin
        entry_mask_q[entry] <= alloc_here ? free_readers :
            entry_mask_q[entry] & search_mem_pass_active;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        entry_id_q[entry] <= upd_mem_free_id[StoredIdWidth-1:0];
      end
    end
  end

  // Occupancy and reservations
  assign occupancy_en = free_take ^ check_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (occupancy_en) begin
      occupancy_q <= free_take ? occupancy_q + OccupancyWidth'(1) : occupancy_q - OccupancyWidth'(1);
    end
  end

  assign reserved_en = change_pending_q || free_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (reserved_en) begin
      reserved_q <= reserved - OccupancyWidth'(free_take);
    end
  end

  // Room is empty entries less reservations
  assign room_en = change_pending_q || check_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= OccupancyWidth'(Entries);
    end else if (room_en) begin
      room_q <= room + OccupancyWidth'(check_release);
    end
  end

  assign limbo_count = occupancy_q;
  assign limbo_empty = (occupancy_q == '0);

endmodule

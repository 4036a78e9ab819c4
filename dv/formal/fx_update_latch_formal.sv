// Formal harness of the update engine's latch table at a reduced size
module fx_update_latch_formal
  import fx_pkg::*;
#(
    parameter  int unsigned Slots         = 3,
    parameter  int unsigned Entries       = 2,
    parameter  int unsigned LatchKeyWidth = NodeIdWidth + 1,
    localparam int unsigned SlotWidth     = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned EntryWidth    = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic                     clk,
    input logic                     try_valid,
    input logic [    SlotWidth-1:0] try_slot,
    input logic [   EntryWidth-1:0] try_entry,
    input logic [LatchKeyWidth-1:0] try_key,
    input logic                     release_valid,
    input logic [    SlotWidth-1:0] release_slot,
    input logic [   EntryWidth-1:0] release_entry,
    input logic                     start_valid,
    input logic [    SlotWidth-1:0] start_slot,
    input logic                     end_valid,
    input logic [    SlotWidth-1:0] end_slot
);

  typedef logic [LatchKeyWidth-1:0] latch_key_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic try_granted;
  logic handoff_valid;
  logic [SlotWidth-1:0] handoff_slot;
  logic [Slots-1:0][Entries-1:0] held;
  logic [Slots-1:0][Slots-1:0] older_q;
  logic [Slots-1:0][Entries-1:0][LatchKeyWidth-1:0] table_key;
  latch_key_t release_key;

  fx_update_latch #(
      .Slots        (Slots),
      .Entries      (Entries),
      .LatchKeyWidth(LatchKeyWidth)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_latch_try_valid    (try_valid),
      .slot_latch_try_slot     (try_slot),
      .slot_latch_try_entry    (try_entry),
      .slot_latch_try_key      (try_key),
      .latch_slot_try_granted  (try_granted),
      .slot_latch_release_valid(release_valid),
      .slot_latch_release_slot (release_slot),
      .slot_latch_release_entry(release_entry),
      .slot_latch_release_key  (release_key),
      .slot_latch_older        (older_q),
      .latch_slot_handoff_valid(handoff_valid),
      .latch_slot_handoff_slot (handoff_slot),
      .latch_slot_held         (held),
      .latch_slot_key          (table_key)
  );

  // Slots in use and their age order, kept as the update engine keeps them
  logic [Slots-1:0] busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= '0;
      older_q <= '0;
    end else begin
      if (end_valid) begin
        busy_q[end_slot] <= 1'b0;
      end
      if (start_valid) begin
        busy_q[start_slot] <= 1'b1;
        for (int s = 0; s < Slots; s++) begin
          older_q[start_slot][s] <= 1'b0;
          older_q[s][start_slot] <= busy_q[s];
        end
      end
    end
  end

  // Latches and parked slots as the ports report them
  logic [Slots-1:0][Entries-1:0] model_held_q;
  latch_key_t [Slots-1:0][Entries-1:0] model_key_q;
  logic [Slots-1:0] parked_q;
  latch_key_t [Slots-1:0] park_key_q;
  logic [Slots-1:0][EntryWidth-1:0] park_entry_q;
  assign release_key = model_key_q[release_slot][release_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_held_q <= '0;
      parked_q <= '0;
    end else begin
      if (release_valid) begin
        model_held_q[release_slot][release_entry] <= 1'b0;
      end
      if (handoff_valid) begin
        model_held_q[handoff_slot][park_entry_q[handoff_slot]] <= 1'b1;
        model_key_q[handoff_slot][park_entry_q[handoff_slot]] <= park_key_q[handoff_slot];
        parked_q[handoff_slot] <= 1'b0;
      end
      if (try_valid && try_granted) begin
        model_held_q[try_slot][try_entry] <= 1'b1;
        model_key_q[try_slot][try_entry]  <= try_key;
      end
      if (try_valid && !try_granted) begin
        parked_q[try_slot] <= 1'b1;
        park_key_q[try_slot] <= try_key;
        park_entry_q[try_slot] <= try_entry;
      end
    end
  end

  // Port rules of the slots
  logic end_slot_active;

  assign end_slot_active = (try_valid && (try_slot == end_slot)) ||
      (release_valid && (release_slot == end_slot));

  always_comb begin
    if (rst_n) begin
      if (try_valid) begin
        assume (32'(try_slot) < Slots && 32'(try_entry) < Entries);
        assume (busy_q[try_slot] && !parked_q[try_slot] && !held[try_slot][try_entry]);
      end
      if (release_valid) begin
        assume (32'(release_slot) < Slots && 32'(release_entry) < Entries);
        assume (held[release_slot][release_entry]);
      end
      if (start_valid) begin
        assume (32'(start_slot) < Slots && !busy_q[start_slot]);
      end
      if (end_valid) begin
        assume (32'(end_slot) < Slots && busy_q[end_slot] && !parked_q[end_slot]);
        assume (held[end_slot] == '0 && !end_slot_active);
        assume (!(start_valid && (start_slot == end_slot)));
      end
    end
  end

  // Waiters on the released latch and on the tried key
  logic try_key_held;
  logic try_waits;
  logic [Slots-1:0] parked_waiter;
  logic [Slots-1:0] waiter;

  always_comb begin
    try_key_held = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      for (int e = 0; e < Entries; e++) begin
        if (model_held_q[s][e] && (model_key_q[s][e] == try_key)) begin
          try_key_held = 1'b1;
        end
      end
    end
    try_waits = try_valid && try_key_held && release_valid && (try_key == release_key);
    for (int s = 0; s < Slots; s++) begin
      parked_waiter[s] = release_valid && parked_q[s] && (park_key_q[s] == release_key);
      waiter[s] = parked_waiter[s] || (try_waits && (try_slot == SlotWidth'(s)));
    end
  end

  // Whether a waiter is older than the given slot
  function automatic logic older_waiter(input logic [Slots-1:0] waiters,
                                        input logic [SlotWidth-1:0] slot);
    logic found;
    found = 1'b0;
    for (int t = 0; t < Slots; t++) begin
      if (waiters[t] && older_q[t][slot]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Properties
  always_comb begin
    if (rst_n) begin
      held_agrees : assert (held == model_held_q);
      park_agrees : assert (u_dut.park_valid_q == parked_q);

      // A free key is granted at once, a held one only through a hand-off
      if (try_valid && !try_key_held) begin
        free_granted : assert (try_granted);
      end
      if (try_valid && try_key_held && try_granted) begin
        try_handoff_legal : assert (try_waits);
        try_handoff_oldest : assert (!older_waiter(waiter, try_slot));
      end

      // A release goes to the oldest slot parked on its key, if one waits
      if (handoff_valid) begin
        handoff_legal : assert (32'(handoff_slot) < Slots && parked_waiter[handoff_slot]);
        handoff_oldest : assert (!older_waiter(waiter, handoff_slot));
        handoff_alone : assert (!(try_valid && try_granted && try_key_held));
      end
      if (parked_waiter != '0) begin
        handed_on : assert (handoff_valid || (try_granted && try_waits));
      end
    end
  end

  // The age order is a strict total order of the busy slots, parked slots
  // are busy, and only busy slots hold latches
  for (genvar s = 0; s < Slots; s++) begin : g_order
    logic total;
    logic transitive;

    always_comb begin
      total = 1'b1;
      transitive = 1'b1;
      for (int t = 0; t < Slots; t++) begin
        if (busy_q[s] && busy_q[t] && (t != s) && (older_q[s][t] == older_q[t][s])) begin
          total = 1'b0;
        end
        for (int u = 0; u < Slots; u++) begin
          if (busy_q[s] && busy_q[t] && busy_q[u] && older_q[s][t] && older_q[t][u] &&
              !older_q[s][u]) begin
            transitive = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        order_irreflexive : assert (!older_q[s][s]);
        order_total : assert (total);
        order_transitive : assert (transitive);
        slot_state : assert ((!parked_q[s] || busy_q[s]) && (busy_q[s] || (held[s] == '0)));
      end
    end
  end

  // Reachability of the hand-off cases
  always_comb begin
    if (rst_n) begin
      handoff_reached : cover (handoff_valid);
      handoff_with_rival : cover (handoff_valid && ($countones(waiter) > 1));
      try_handoff_reached : cover (try_valid && try_granted && try_key_held);
    end
  end

  // No key is held twice, and no slot stays parked on a key nobody holds
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic park_key_held;

    always_comb begin
      park_key_held = 1'b0;
      for (int t = 0; t < Slots; t++) begin
        for (int f = 0; f < Entries; f++) begin
          if (model_held_q[t][f] && (model_key_q[t][f] == park_key_q[s])) begin
            park_key_held = 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n && parked_q[s]) begin
        park_entry_range : assert (32'(park_entry_q[s]) < Entries);
        park_on_held : assert (park_key_held);
        park_entry_free : assert (!model_held_q[s][park_entry_q[s]]);
        park_key_agrees :
        assert (u_dut.park_key_q[s] == park_key_q[s] && u_dut.park_entry_q[s] == park_entry_q[s]);
      end
    end

    for (genvar e = 0; e < Entries; e++) begin : g_entry
      logic key_shared;

      always_comb begin
        key_shared = 1'b0;
        for (int t = 0; t < Slots; t++) begin
          for (int f = 0; f < Entries; f++) begin
            if (((t != s) || (f != e)) && model_held_q[t][f] &&
                (model_key_q[t][f] == model_key_q[s][e])) begin
              key_shared = 1'b1;
            end
          end
        end
      end

      always_comb begin
        if (rst_n && model_held_q[s][e]) begin
          key_agrees : assert (table_key[s][e] == model_key_q[s][e]);
          exclusive : assert (!key_shared);
        end
      end
    end
  end

endmodule

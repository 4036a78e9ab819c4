// Free stack of node ids. Stack position p lives in the free-list region at
// FREE_LIST_BASE + 4 * p, and while it is on chip in slot p mod 128, so the
// on-chip part is a window of 128 slots over the top of the stack. Above 96
// ids on chip we spill the lowest 32 in one burst, and below 32 we refill the
// 32 below the window once every spill has its write response. A flush spills
// the whole window.
module fx_memory_stack
  import fx_pkg::*;
#(
    localparam int unsigned Slots = 128,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned OnChipWidth = SlotWidth + 1,
    localparam int unsigned GroupIds = 32,
    localparam int unsigned Groups = Slots / GroupIds,
    localparam int unsigned GroupWidth = $clog2(Groups),
    localparam int unsigned GroupCountWidth = $clog2(GroupIds + 1),
    localparam int unsigned PairIds = 2 * AxiDataWidth / NodeIdWidth,
    localparam int unsigned PairIdxWidth = $clog2(Slots / PairIds),
    localparam int unsigned PairOffsetWidth = $clog2(PairIds),
    localparam int unsigned RowIds = AxiDataWidth / NodeIdWidth,
    localparam int unsigned RowIdxWidth = $clog2(Slots / RowIds)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [AxiAddrWidth-1:0] cfg_free_list_base,
    // Register write of the depth, and flush
    input  logic                    fe_mem_stack_write_valid,
    input  logic [ NodeIdWidth-1:0] fe_mem_stack_write,
    input  logic                    fe_mem_flush_start,
    output logic                    mem_fe_flush_busy,
    input  logic                    limbo_empty,
    // Pushes from limbo, pops to the allocator
    input  logic                    limbo_stack_push_valid,
    input  logic [ NodeIdWidth-1:0] limbo_stack_push_id,
    output logic                    stack_limbo_push_ready,
    output logic                    stack_alloc_pop_ready,
    output logic [ NodeIdWidth-1:0] stack_alloc_pop_id,
    input  logic                    alloc_stack_pop,
    output logic                    stack_push,
    output logic [ NodeIdWidth-1:0] stack_depth,
    // Refill reads
    output logic                    stack_read_refill_valid,
    output logic [AxiAddrWidth-1:0] stack_read_refill_addr,
    input  logic                    read_stack_refill_ready,
    input  logic                    read_stack_beat_valid,
    input  logic [AxiDataWidth-1:0] read_stack_beat_data,
    // Spill writes
    output logic                    stack_write_spill_valid,
    output logic [AxiAddrWidth-1:0] stack_write_spill_addr,
    output logic [  GroupWidth-1:0] stack_write_spill_group,
    input  logic                    write_stack_spill_ready,
    input  logic                    write_stack_row_valid,
    input  logic [PairIdxWidth-1:0] write_stack_row,
    output logic [    BankBits-1:0] stack_write_row_data,
    input  logic                    write_stack_done_valid,
    output logic                    stack_idle
);

  localparam int unsigned SpillAbove = 96;
  localparam int unsigned RefillBelow = 32;
  localparam int unsigned OpenWidth = 3;
  localparam int unsigned UsageWidth = OnChipWidth + 2;
  localparam int unsigned BeatIdxWidth = RowIdxWidth - GroupWidth;

  // Slots and counters
  logic [NodeIdWidth-1:0] slot_q[Slots];
  logic [OnChipWidth-1:0] on_chip_q;
  logic [SlotWidth-1:0] top_q;
  logic [NodeIdWidth-1:0] spilled_q;
  logic [NodeIdWidth-1:0] depth_q;
  logic [OpenWidth-1:0] unread_q;
  logic [OpenWidth-1:0] spill_open_q;
  logic [GroupCountWidth-1:0] refill_count_q;
  logic [GroupWidth-1:0] refill_group_q;
  logic [BeatIdxWidth-1:0] refill_beat_q;
  logic flush_q;
  logic spilled_moved_q;
  logic [AxiAddrWidth-1:0] spill_addr_q;
  logic [AxiAddrWidth-1:0] refill_addr_q;
  logic [NodeIdWidth-1:0] spilled_less_one;
  logic [GroupCountWidth-2:0] unused_spilled_offset;

  // Control
  logic [UsageWidth-1:0] usage;
  logic aligned;
  logic pop;
  logic push;
  logic [SlotWidth-1:0] pop_slot;
  logic [SlotWidth-1:0] push_slot;
  logic spill_want;
  logic spill_take;
  logic [GroupCountWidth-1:0] spill_count;
  logic refill_want;
  logic refill_take;
  logic [GroupCountWidth-1:0] refill_size;
  logic refill_room;
  logic refill_land;
  logic row_read_done;
  logic flush_done;
  logic on_chip_en;
  logic top_en;
  logic spilled_en;
  logic depth_en;
  logic unread_en;
  logic spill_open_en;
  logic refill_count_en;
  logic flush_en;

  // Slots in use: ids on chip, groups not yet read out for a spill, and a refill in flight
  assign usage = UsageWidth'(on_chip_q) + UsageWidth'({unread_q, 5'd0}) +
      UsageWidth'(refill_count_q);
  assign aligned = (spilled_q[GroupCountWidth-2:0] == '0);

  // Pushes and pops at the top
  assign stack_limbo_push_ready = (usage < UsageWidth'(Slots)) && !fe_mem_stack_write_valid;
  assign push = limbo_stack_push_valid && stack_limbo_push_ready;
  assign stack_alloc_pop_ready = (on_chip_q != '0) && !flush_q && !fe_mem_stack_write_valid;
  assign pop = alloc_stack_pop && stack_alloc_pop_ready;
  assign pop_slot = top_q - SlotWidth'(1);
  assign push_slot = pop ? pop_slot : top_q;
  assign stack_alloc_pop_id = slot_q[pop_slot];
  assign stack_push = push;

  // Spill the lowest group; in a flush the last partial group goes once limbo is empty
  always_comb begin
    if (flush_q) begin
      spill_want = (on_chip_q >= OnChipWidth'(GroupIds)) || ((on_chip_q != '0) && limbo_empty);
    end else begin
      spill_want = (on_chip_q > OnChipWidth'(SpillAbove));
    end
  end

  assign spill_count = (on_chip_q >= OnChipWidth'(GroupIds)) ? GroupCountWidth'(GroupIds) :
      GroupCountWidth'(on_chip_q);
  assign stack_write_spill_valid = spill_want && aligned && (refill_count_q == '0) &&
      (unread_q == '0) && (spill_open_q != '1) && !spilled_moved_q;
  assign stack_write_spill_addr = spill_addr_q;
  assign stack_write_spill_group = spilled_q[SlotWidth-1:GroupCountWidth-1];
  assign spill_take = stack_write_spill_valid && write_stack_spill_ready;

  // Refill the group below the window, a partial one first when the depth is not aligned
  assign spilled_less_one = spilled_q - NodeIdWidth'(1);
  assign unused_spilled_offset = spilled_less_one[GroupCountWidth-2:0];
  assign refill_size = aligned ? GroupCountWidth'(GroupIds) :
      {1'b0, spilled_q[GroupCountWidth-2:0]};
  assign refill_room = (usage + UsageWidth'(refill_size)) <= UsageWidth'(Slots);

  always_comb begin
    if (flush_q) begin
      refill_want = !aligned && (on_chip_q != '0);
    end else begin
      refill_want = !aligned || (on_chip_q < OnChipWidth'(RefillBelow));
    end
  end

  // Waiting for every spill response covers the spill of the same lines, the most recent one
  assign stack_read_refill_valid = refill_want && (spilled_q != '0) && refill_room &&
      (refill_count_q == '0) && (spill_open_q == '0) && !spilled_moved_q;
  assign stack_read_refill_addr = refill_addr_q;
  assign refill_take = stack_read_refill_valid && read_stack_refill_ready;

  // Region addresses, rebuilt in the cycle after the depth moves
  logic [AxiAddrWidth-1:0] spill_addr;
  logic [AxiAddrWidth-1:0] refill_addr;

  fx_memory_sum #(
      .Width(AxiAddrWidth),
      .Count(2)
  ) u_spill_addr (
      .operand('{AxiAddrWidth'({spilled_q, 2'd0}), cfg_free_list_base}),
      .sum    (spill_addr)
  );

  fx_memory_sum #(
      .Width(AxiAddrWidth),
      .Count(2)
  ) u_refill_addr (
      .operand(
      '{
          AxiAddrWidth'({spilled_less_one[NodeIdWidth-1:GroupCountWidth-1], 7'd0}),
          cfg_free_list_base
      }
      ),
      .sum(refill_addr)
  );

  always_ff @(posedge clk) begin
    spill_addr_q  <= spill_addr;
    refill_addr_q <= refill_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spilled_moved_q <= 1'b1;
    end else begin
      spilled_moved_q <= spill_take || refill_take || fe_mem_stack_write_valid;
    end
  end

  // Refill beats land in their group, only ids below the old depth
  assign refill_land = read_stack_beat_valid && (refill_beat_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_beat_q <= '0;
    end else if (read_stack_beat_valid) begin
      refill_beat_q <= refill_beat_q + BeatIdxWidth'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (refill_take) begin
      refill_group_q <= spilled_less_one[SlotWidth-1:GroupCountWidth-1];
    end
  end

  assign refill_count_en = refill_take || refill_land;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_count_q <= '0;
    end else if (refill_count_en) begin
      refill_count_q <= refill_take ? refill_size : '0;
    end
  end

  // Slot writes
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    localparam int unsigned Offset = slot % GroupIds;
    logic refill_here;
    logic push_here;

    assign refill_here = read_stack_beat_valid &&
        (refill_group_q == GroupWidth'(slot / GroupIds)) &&
        (refill_beat_q == BeatIdxWidth'(Offset / RowIds)) &&
        (GroupCountWidth'(Offset) < refill_count_q);
    assign push_here = push && (push_slot == SlotWidth'(slot));

    always_ff @(posedge clk) begin
      if (refill_here) begin
        slot_q[slot] <= read_stack_beat_data[(slot%RowIds)*NodeIdWidth+:NodeIdWidth];
      end else if (push_here) begin
        slot_q[slot] <= limbo_stack_push_id;
      end
    end
  end

  // Spill rows, two beats per read, one cycle after the request. Only the
  // row number is registered. The slots of a group whose rows are unread
  // cannot take a push or a refill, so they still hold the ids a cycle later.
  logic [PairIdxWidth-1:0] row_read_q;

  always_ff @(posedge clk) begin
    if (write_stack_row_valid) begin
      row_read_q <= write_stack_row;
    end
  end

  always_comb begin
    for (int index = 0; index < PairIds; index++) begin
      stack_write_row_data[index*NodeIdWidth+:NodeIdWidth] = slot_q[{
        row_read_q, PairOffsetWidth'(index)
      }];
    end
  end

  assign row_read_done = write_stack_row_valid && write_stack_row[0];

  // Counters
  assign on_chip_en = fe_mem_stack_write_valid || push || pop || spill_take || refill_land;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_chip_q <= '0;
    end else if (on_chip_en) begin
      if (fe_mem_stack_write_valid) begin
        on_chip_q <= '0;
      end else begin
        on_chip_q <= on_chip_q + OnChipWidth'(push) - OnChipWidth'(pop) -
            (spill_take ? OnChipWidth'(spill_count) : '0) +
            (refill_land ? OnChipWidth'(refill_count_q) : '0);
      end
    end
  end

  assign top_en = fe_mem_stack_write_valid || (push ^ pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_q <= '0;
    end else if (top_en) begin
      if (fe_mem_stack_write_valid) begin
        top_q <= fe_mem_stack_write[SlotWidth-1:0];
      end else begin
        top_q <= push ? top_q + SlotWidth'(1) : pop_slot;
      end
    end
  end

  assign spilled_en = fe_mem_stack_write_valid || spill_take || refill_take;

  // Both moves of the depth are summed ahead of the late spill handshake
  logic [NodeIdWidth-1:0] spilled_up;
  logic [NodeIdWidth-1:0] spilled_down;

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(2)
  ) u_spilled_up (
      .operand('{spilled_q, NodeIdWidth'(spill_count)}),
      .sum    (spilled_up)
  );

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(3)
  ) u_spilled_down (
      .operand('{spilled_q, NodeIdWidth'(1), ~NodeIdWidth'(refill_size)}),
      .sum    (spilled_down)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spilled_q <= '0;
    end else if (spilled_en) begin
      if (fe_mem_stack_write_valid) begin
        spilled_q <= fe_mem_stack_write;
      end else if (spill_take) begin
        spilled_q <= spilled_up;
      end else begin
        spilled_q <= spilled_down;
      end
    end
  end

  assign depth_en = fe_mem_stack_write_valid || (push ^ pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
    end else if (depth_en) begin
      if (fe_mem_stack_write_valid) begin
        depth_q <= fe_mem_stack_write;
      end else begin
        depth_q <= push ? depth_q + NodeIdWidth'(1) : depth_q - NodeIdWidth'(1);
      end
    end
  end

  assign unread_en = spill_take || row_read_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q <= '0;
    end else if (unread_en) begin
      unread_q <= unread_q + OpenWidth'(spill_take) - OpenWidth'(row_read_done);
    end
  end

  assign spill_open_en = spill_take || write_stack_done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_open_q <= '0;
    end else if (spill_open_en) begin
      spill_open_q <= spill_open_q + OpenWidth'(spill_take) - OpenWidth'(write_stack_done_valid);
    end
  end

  // Flush, busy until the window is empty and the last spill has its response
  assign flush_done = flush_q && limbo_empty && (on_chip_q == '0) && (unread_q == '0) &&
      (spill_open_q == '0) && (refill_count_q == '0);
  assign flush_en = fe_mem_flush_start || flush_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else if (flush_en) begin
      flush_q <= fe_mem_flush_start;
    end
  end

  assign mem_fe_flush_busy = flush_q;
  assign stack_depth = depth_q;
  assign stack_idle = !flush_q && (refill_count_q == '0) && (unread_q == '0) &&
      (spill_open_q == '0) && !(refill_want && (spilled_q != '0)) && !spill_want;

endmodule

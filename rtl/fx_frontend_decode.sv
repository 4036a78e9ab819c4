// Decode and key composition. In the select stage one ring is chosen round
// robin among those whose next descriptor has a completion slot and reads no
// result register still owed by an older command of the ring, and the pool
// is read. In the compose stage the key is built from the pool data and the
// result registers, and the command goes into a three-entry queue to the
// dispatcher. Composition fields are copied into flops as descriptors arrive
// so that only the final merge waits for the pool read.
module fx_frontend_decode
  import fx_pkg::*;
#(
    localparam int unsigned EntryWidth = DescPoolIdxWidth,
    localparam int unsigned OwedWidth  = CtxIdWidth + 2,
    localparam int unsigned ResultBits = KeyWidth + ValueWidth
) (
    input logic clk,
    input logic rst_n,

    input logic csr_ctrl_enable,
    input logic csr_fatal,
    input logic csr_flush_busy,

    // Ring heads
    input  logic [      NumRings-1:0] fetch_head_valid,
    input  logic [    EntryWidth-1:0] fetch_head_entry       [NumRings],
    input  logic [ NumResultRegs-1:0] fetch_head_read_mask   [NumRings],
    input  logic [      NumRings-1:0] fetch_head_result_write,
    input  logic [ResultIdxWidth-1:0] fetch_head_result_index[NumRings],
    output logic                      decode_pop_valid,
    output logic [   RingIdWidth-1:0] decode_pop_ring,

    // Pool data
    input logic                              fetch_pool_write_busy,
    input logic           [AxiDataWidth-1:0] fetch_pool_beat0,
    input logic           [AxiDataWidth-1:0] fetch_pool_beat1,
    input logic                              fetch_desc_write_valid,
    input logic           [  EntryWidth-1:0] fetch_desc_write_entry,
    input fx_fetch_beat_t                    mem_fe_fetch_beat,

    // Completion slots and result registers
    input logic [  NumRings-1:0] cpl_cq_credit,
    input logic [ResultBits-1:0] cpl_result_reg[NumRings][NumResultRegs],

    // Retirement
    input logic                      retire_fire,
    input logic [   RingIdWidth-1:0] retire_ring,
    input logic                      retire_result_write,
    input logic [ResultIdxWidth-1:0] retire_result_index,

    // Dispatcher
    output logic   fe_disp_op_valid,
    output fx_op_t fe_disp_op,
    input  logic   disp_fe_op_ready,

    output logic decode_busy
);

  localparam int unsigned QueueDepth = 3;
  localparam int unsigned QueueCountWidth = 2;
  localparam int unsigned ComposeFields = 4;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned EndWidth = 7;

  // Composition field with the shift folded into one rotation
  typedef struct packed {
    logic                      enable;
    logic [ResultIdxWidth-1:0] src_index;
    logic                      value_half;
    logic [ShiftWidth-1:0]     rotate;
    logic [ShiftWidth-1:0]     low;
    logic [EndWidth-1:0]       high;
  } compose_field_t;

  typedef struct packed {
    logic                               bad;
    compose_field_t [ComposeFields-1:0] fields;
  } compose_entry_t;

  // Commands of this build
  function automatic logic opcode_in_build(input logic [7:0] opcode);
    unique case (opcode)
      OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount: opcode_in_build = 1'b1;
      OpInsert, OpDelete: opcode_in_build = 1'b1;
      OpScan, OpUnion, OpIntersect, OpDifference: opcode_in_build = 1'b1;
      default: opcode_in_build = 1'b0;
    endcase
  endfunction

  function automatic logic trees_valid(input logic [7:0] opcode, input logic [7:0] tree_a,
                                       input logic [7:0] tree_b, input logic [7:0] tree_out);
    if (fx_is_set_op(opcode)) begin
      trees_valid = (tree_a < 8'(NumTrees)) && (tree_b < 8'(NumTrees)) &&
          (tree_out < 8'(NumTrees)) && (tree_out != tree_a) && (tree_out != tree_b);
    end else begin
      trees_valid = tree_a < 8'(NumTrees);
    end
  endfunction

  function automatic logic [RingIdWidth-1:0] round_robin(input logic [NumRings-1:0] request,
                                                         input logic [RingIdWidth-1:0] start);
    round_robin = start;
    for (int offset = NumRings - 1; offset >= 0; offset--) begin
      if (request[RingIdWidth'(start+RingIdWidth'(offset))]) begin
        round_robin = RingIdWidth'(start + RingIdWidth'(offset));
      end
    end
  endfunction

  // Composition fields of arriving descriptors
  fx_desc_t       write_desc;
  compose_entry_t write_compose;
  compose_entry_t compose_q     [DescPoolEntries];

  assign write_desc = fx_desc_t'({mem_fe_fetch_beat.data, mem_fe_fetch_beat.data});

  always_comb begin
    write_compose.bad = 1'b0;
    for (int field = 0; field < ComposeFields; field++) begin
      logic [EndWidth:0] src_end;
      logic [EndWidth:0] dst_end;
      src_end = (EndWidth + 1)'(write_desc.compose[field].src_offset) + (EndWidth + 1)'(write_desc.compose[field].width);
      dst_end = (EndWidth + 1)'(write_desc.compose[field].dst_offset) + (EndWidth + 1)'(write_desc.compose[field].width);
      write_compose.fields[field].enable = write_desc.compose[field].enable;
      write_compose.fields[field].src_index = write_desc.compose[field].src_index;
      write_compose.fields[field].value_half = write_desc.compose[field].value_half;
      write_compose.fields[field].rotate = write_desc.compose[field].src_offset - write_desc.compose[field].dst_offset;
      write_compose.fields[field].low = write_desc.compose[field].dst_offset;
      write_compose.fields[field].high = EndWidth'(dst_end);
      if (write_desc.compose[field].enable && ((write_desc.compose[field].width == '0) || (write_desc.compose[field].width > 7'(KeyWidth)) ||
                         (src_end > (EndWidth + 1)'(KeyWidth)) ||
                         (dst_end > (EndWidth + 1)'(KeyWidth)))) begin
        write_compose.bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < DescPoolEntries; entry++) begin
        compose_q[entry] <= '0;
      end
    end else if (fetch_desc_write_valid) begin
      compose_q[fetch_desc_write_entry] <= write_compose;
    end
  end

  // Owed result registers per ring
  logic           [      OwedWidth-1:0] owed_q          [NumRings] [NumResultRegs];
  logic           [  NumResultRegs-1:0] owed_any        [NumRings];

  // Select stage
  logic           [       NumRings-1:0] eligible;
  logic           [    RingIdWidth-1:0] select_rr_q;
  logic           [    RingIdWidth-1:0] select_ring;
  logic                                 select_go;
  logic                                 select_fire;
  logic           [QueueCountWidth-1:0] queue_count_q;
  logic                                 compose_valid_q;
  logic           [    RingIdWidth-1:0] compose_ring_q;
  compose_entry_t                       compose_entry_q;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_eligible
    for (genvar index = 0; index < NumResultRegs; index++) begin : g_owed
      assign owed_any[ring][index] = owed_q[ring][index] != '0;
    end
    assign eligible[ring] = fetch_head_valid[ring] && cpl_cq_credit[ring] &&
        !(|(fetch_head_read_mask[ring] & owed_any[ring]));
  end

  // No command starts while a flush runs. The free stack refuses pops until
  // limbo is empty, so an insert started in a flush could wait on a node
  // that a delete started in the same flush holds in limbo. The flush starts
  // only while idle, so nothing is in the queue behind this gate.
  assign select_go = csr_ctrl_enable && !csr_fatal && !csr_flush_busy && !fetch_pool_write_busy &&
      ((QueueCountWidth + 1)'(queue_count_q) + (QueueCountWidth + 1)'(compose_valid_q) <
       (QueueCountWidth + 1)'(QueueDepth));
  assign select_ring = round_robin(eligible, select_rr_q);
  assign select_fire = select_go && (|eligible);
  assign decode_pop_valid = select_fire;
  assign decode_pop_ring = select_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_rr_q <= '0;
    end else if (select_fire) begin
      select_rr_q <= select_ring + RingIdWidth'(1);
    end
  end

  // Owed counts rise at select, so a younger command in the same pipeline
  // already sees an older writer that has not reached the dispatcher.
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_owed_ring
    for (genvar index = 0; index < NumResultRegs; index++) begin : g_owed_reg
      logic owed_up;
      logic owed_down;
      assign owed_up = select_fire && (select_ring == RingIdWidth'(ring)) &&
          fetch_head_result_write[ring] &&
          (fetch_head_result_index[ring] == ResultIdxWidth'(index));
      assign owed_down = retire_fire && retire_result_write &&
          (retire_ring == RingIdWidth'(ring)) && (retire_result_index == ResultIdxWidth'(index));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q[ring][index] <= '0;
        end else if (owed_up != owed_down) begin
          owed_q[ring][index] <= owed_up ? (owed_q[ring][index] + OwedWidth'(1)) :
              (owed_q[ring][index] - OwedWidth'(1));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compose_valid_q <= 1'b0;
    end else begin
      compose_valid_q <= select_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compose_ring_q  <= '0;
      compose_entry_q <= '0;
    end else if (select_fire) begin
      compose_ring_q  <= select_ring;
      compose_entry_q <= compose_q[fetch_head_entry[select_ring]];
    end
  end

  // Compose stage
  fx_desc_t                desc;
  logic     [KeyWidth-1:0] composed_key;
  fx_op_t                  compose_op;

  assign desc = fx_desc_t'({fetch_pool_beat1, fetch_pool_beat0});

  always_comb begin
    composed_key = desc.key;
    for (int field = 0; field < ComposeFields; field++) begin
      compose_field_t    current;
      logic [ResultBits-1:0] source_reg;
      logic [KeyWidth-1:0] source;
      logic [KeyWidth-1:0] placed;
      logic [KeyWidth-1:0] window;
      current = compose_entry_q.fields[field];
      source_reg = cpl_result_reg[compose_ring_q][current.src_index];
      source = current.value_half ? source_reg[ResultBits-1:KeyWidth] : source_reg[KeyWidth-1:0];
      placed = KeyWidth'({source, source} >> current.rotate);
      window = ({KeyWidth{1'b1}} << current.low) & ~({KeyWidth{1'b1}} << current.high);
      if (current.enable) begin
        composed_key = (composed_key & ~window) | (placed & window);
      end
    end
  end

  always_comb begin
    compose_op.ring = compose_ring_q;
    compose_op.tag = desc.tag;
    compose_op.opcode = desc.opcode;
    compose_op.invalid = !opcode_in_build(desc.opcode) ||
        !trees_valid(desc.opcode, desc.tree_a, desc.tree_b, desc.tree_out) || compose_entry_q.bad;
    compose_op.tree_a = desc.tree_a[TreeIdWidth-1:0];
    compose_op.tree_b = desc.tree_b[TreeIdWidth-1:0];
    compose_op.tree_out = desc.tree_out[TreeIdWidth-1:0];
    compose_op.key = composed_key;
    compose_op.upper_key = desc.upper_key;
    compose_op.value = desc.value;
    compose_op.out_addr = desc.out_addr[AxiAddrWidth-1:0];
    compose_op.max_count = desc.max_count;
    compose_op.result_write = desc.flags.result_write;
    compose_op.result_index = desc.flags.result_index;
  end

  // Queue to the dispatcher. Its pointers are one-hot, so that an index
  // can never reach past the three entries.
  fx_op_t                  queue_q          [QueueDepth];
  logic   [QueueDepth-1:0] queue_write_q;
  logic   [QueueDepth-1:0] queue_read_q;
  logic                    queue_push;
  logic                    queue_pop;
  logic   [QueueDepth-1:0] queue_write_slot;

  function automatic logic [QueueDepth-1:0] queue_next(input logic [QueueDepth-1:0] pointer);
    queue_next = {pointer[QueueDepth-2:0], pointer[QueueDepth-1]};
  endfunction

  assign queue_push = compose_valid_q;
  assign queue_pop = fe_disp_op_valid && disp_fe_op_ready;
  assign queue_write_slot = queue_push ? queue_write_q : '0;

  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_q[slot] <= '0;
      end else if (queue_write_slot[slot]) begin
        queue_q[slot] <= compose_op;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= QueueDepth'(1);
    end else if (queue_push) begin
      queue_write_q <= queue_next(queue_write_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q <= QueueDepth'(1);
    end else if (queue_pop) begin
      queue_read_q <= queue_next(queue_read_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (queue_push != queue_pop) begin
      queue_count_q <= queue_push ? (queue_count_q + QueueCountWidth'(1)) :
          (queue_count_q - QueueCountWidth'(1));
    end
  end

  // Head of the queue
  logic [$bits(fx_op_t)-1:0] queue_head;

  always_comb begin
    queue_head = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      queue_head = queue_head | ({$bits(fx_op_t) {queue_read_q[slot]}} & queue_q[slot]);
    end
  end

  assign fe_disp_op_valid = queue_count_q != '0;
  assign fe_disp_op = fx_op_t'(queue_head);
  assign decode_busy = compose_valid_q || (queue_count_q != '0);

  logic unused_desc;
  assign unused_desc = ^{write_desc.compose[0].reserved, write_desc.compose[1].reserved,
                         write_desc.compose[2].reserved, write_desc.compose[3].reserved,
                         desc.out_addr[63:AxiAddrWidth], desc.reserved0, desc.reserved1,
                         desc.flags.reserved, desc.compose, write_desc.key, write_desc.upper_key,
                         write_desc.value, write_desc.out_addr, write_desc.tag, write_desc.opcode,
                         write_desc.flags, write_desc.tree_a, write_desc.tree_b,
                         write_desc.tree_out, write_desc.reserved0, write_desc.max_count,
                         write_desc.reserved1, mem_fe_fetch_beat.ring, mem_fe_fetch_beat.last,
                         mem_fe_fetch_beat.error};

endmodule

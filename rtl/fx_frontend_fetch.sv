// Descriptor fetch and the shared descriptor pool. Fetches reserve pool
// entries when they are issued and several may be outstanding per ring, so a
// ring keeps fetching ahead of decode. Each arriving descriptor takes a free
// entry and joins its ring's order queue, and it becomes visible to decode
// when the last beat of its fetch has arrived without error. A restart pulse
// gives back every entry the ring holds and empties its order queue.
module fx_frontend_fetch
  import fx_pkg::*;
#(
    localparam int unsigned RingIdxWidth = RingSizeLog2Max,
    localparam int unsigned SqBaseWidth = AxiAddrWidth - 6,
    localparam int unsigned EntryWidth = DescPoolIdxWidth,
    localparam int unsigned EntryCountWidth = $clog2(DescPerRingMax + 1),
    localparam int unsigned QueuePtrWidth = $clog2(DescPerRingMax) + 1,
    localparam int unsigned BeatCountWidth = $clog2(DescPerRingMax * BeatsPerDesc + 1)
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic                    csr_ctrl_enable,
    input logic                    csr_fatal,
    input logic [    NumRings-1:0] csr_ring_enable,
    input logic [    NumRings-1:0] csr_ring_restart,
    input logic [    NumRings-1:0] csr_ring_size_ok,
    input logic [ SqBaseWidth-1:0] csr_sq_base     [NumRings],
    input logic [             3:0] csr_sq_log2     [NumRings],
    input logic [RingIdxWidth-1:0] csr_sq_tail     [NumRings],

    // Memory unit
    output logic           fe_mem_fetch_valid,
    output fx_fetch_req_t  fe_mem_fetch,
    input  logic           mem_fe_fetch_ready,
    input  logic           mem_fe_fetch_beat_valid,
    input  fx_fetch_beat_t mem_fe_fetch_beat,

    // Ring state
    output logic [   RingIdxWidth-1:0] fetch_sq_head   [NumRings],
    output logic [       NumRings-1:0] fetch_error,
    output logic [       NumRings-1:0] fetch_error_set,
    output logic [EntryCountWidth-1:0] fetch_ring_count[NumRings],
    output logic [       NumRings-1:0] fetch_ring_busy,
    output logic                       fetch_busy,

    // Ring heads for decode
    output logic [      NumRings-1:0] fetch_head_valid,
    output logic [    EntryWidth-1:0] fetch_head_entry       [NumRings],
    output logic [ NumResultRegs-1:0] fetch_head_read_mask   [NumRings],
    output logic [      NumRings-1:0] fetch_head_result_write,
    output logic [ResultIdxWidth-1:0] fetch_head_result_index[NumRings],
    input  logic                      decode_pop_valid,
    input  logic [   RingIdWidth-1:0] decode_pop_ring,

    // Pool data
    output logic                    fetch_pool_write_busy,
    output logic [AxiDataWidth-1:0] fetch_pool_beat0,
    output logic [AxiDataWidth-1:0] fetch_pool_beat1,
    output logic                    fetch_desc_write_valid,
    output logic [  EntryWidth-1:0] fetch_desc_write_entry
);

  localparam int unsigned MaxBurstDescs = DescPerRingMax;
  localparam int unsigned PageDescs = 64;
  localparam int unsigned SharedEntries = DescPoolEntries - NumRings * DescPerRingReserved;
  localparam int unsigned SharedWidth = $clog2(SharedEntries + 1);
  localparam int unsigned RamDepth = 64;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);

  // Per-ring fetch state
  logic          [   RingIdxWidth-1:0] fetch_ptr_q         [NumRings];
  logic          [   RingIdxWidth-1:0] sq_head_q           [NumRings];
  logic          [EntryCountWidth-1:0] count_q             [NumRings];
  logic          [EntryCountWidth-1:0] outstanding_q       [NumRings];
  logic          [ BeatCountWidth-1:0] beats_pending_q     [NumRings];
  logic          [       NumRings-1:0] fetch_error_q;
  logic          [       NumRings-1:0] drop_q;
  logic          [       NumRings-1:0] beat_second_q;
  logic          [     EntryWidth-1:0] current_entry_q     [NumRings];
  logic          [DescPoolEntries-1:0] uncommitted_q       [NumRings];

  // Per-ring order queues of pool entries
  logic          [     EntryWidth-1:0] queue_entry_q       [NumRings] [DescPerRingMax];
  logic          [  NumResultRegs-1:0] queue_read_mask_q   [NumRings] [DescPerRingMax];
  logic                                queue_result_write_q[NumRings] [DescPerRingMax];
  logic          [ ResultIdxWidth-1:0] queue_result_index_q[NumRings] [DescPerRingMax];
  logic          [  QueuePtrWidth-1:0] queue_write_q       [NumRings];
  logic          [  QueuePtrWidth-1:0] queue_commit_q      [NumRings];
  logic          [  QueuePtrWidth-1:0] queue_read_q        [NumRings];
  logic          [     EntryWidth-1:0] head_entry_q        [NumRings];
  logic          [  NumResultRegs-1:0] head_read_mask_q    [NumRings];
  logic          [       NumRings-1:0] head_result_write_q;
  logic          [ ResultIdxWidth-1:0] head_result_index_q [NumRings];

  // Pool
  logic          [DescPoolEntries-1:0] free_q;
  logic          [     EntryWidth-1:0] free_entry;
  logic          [    SharedWidth-1:0] shared_used_q;

  // Fetch issue
  logic          [       NumRings-1:0] candidate_q;
  logic          [EntryCountWidth-1:0] candidate_len_q     [NumRings];
  logic          [    SqBaseWidth-1:0] candidate_addr_q    [NumRings];
  logic          [    RingIdWidth-1:0] issue_rr_q;
  logic                                issue_valid_q;
  logic          [    RingIdWidth-1:0] issue_ring_q;
  logic          [EntryCountWidth-1:0] issue_len_q;
  logic          [    SqBaseWidth-1:0] issue_addr_q;
  logic                                request_valid_q;
  fx_fetch_req_t                       request_q;

  logic          [       NumRings-1:0] issue_request;
  logic                                issue_fire;
  logic          [    RingIdWidth-1:0] issue_ring;

  // Beat decode
  fx_desc_t                            beat_desc;
  logic          [    RingIdWidth-1:0] beat_ring;
  logic                                beat_take;
  logic                                beat_error;
  logic                                beat_first;
  logic                                beat_second;
  logic                                beat_commit;
  logic          [  NumResultRegs-1:0] beat_read_mask;

  // Pop
  logic          [     EntryWidth-1:0] pop_entry;

  // Entries given back by an error or a restart
  logic          [DescPoolEntries-1:0] release_mask;

  function automatic logic [RingIdWidth-1:0] round_robin(input logic [NumRings-1:0] request,
                                                         input logic [RingIdWidth-1:0] start);
    round_robin = start;
    for (int offset = NumRings - 1; offset >= 0; offset--) begin
      if (request[RingIdWidth'(start+RingIdWidth'(offset))]) begin
        round_robin = RingIdWidth'(start + RingIdWidth'(offset));
      end
    end
  endfunction

  function automatic logic [EntryCountWidth-1:0] saturate(input logic [RingIdxWidth:0] value);
    saturate = (value > (RingIdxWidth + 1)'(MaxBurstDescs)) ? EntryCountWidth'(MaxBurstDescs) :
        EntryCountWidth'(value);
  endfunction

  function automatic logic [EntryCountWidth-1:0] minimum(input logic [EntryCountWidth-1:0] left,
                                                         input logic [EntryCountWidth-1:0] right);
    minimum = (left < right) ? left : right;
  endfunction

  // Incoming beats. A beat in the cycle of its ring's restart belongs to a
  // fetch issued before it and is dropped like every later beat of that fetch.
  assign beat_desc = fx_desc_t'({mem_fe_fetch_beat.data, mem_fe_fetch_beat.data});
  assign beat_ring = mem_fe_fetch_beat.ring;
  assign beat_take = mem_fe_fetch_beat_valid && !drop_q[beat_ring] && !csr_ring_restart[beat_ring];
  assign beat_error = beat_take && mem_fe_fetch_beat.error;
  assign beat_first = beat_take && !mem_fe_fetch_beat.error && !beat_second_q[beat_ring];
  assign beat_second = beat_take && !mem_fe_fetch_beat.error && beat_second_q[beat_ring];
  assign beat_commit = beat_second && mem_fe_fetch_beat.last;

  always_comb begin
    beat_read_mask = '0;
    for (int field = 0; field < 4; field++) begin
      if (beat_desc.compose[field].enable) begin
        beat_read_mask[beat_desc.compose[field].src_index] = 1'b1;
      end
    end
  end

  // First free entry
  always_comb begin
    free_entry = '0;
    for (int entry = DescPoolEntries - 1; entry >= 0; entry--) begin
      if (free_q[entry]) begin
        free_entry = EntryWidth'(entry);
      end
    end
  end

  assign pop_entry = head_entry_q[decode_pop_ring];

  // Ring of each taken entry
  logic [RingIdWidth-1:0] owner_q[DescPoolEntries];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < DescPoolEntries; entry++) begin
        owner_q[entry] <= '0;
      end
    end else if (beat_first) begin
      owner_q[free_entry] <= beat_ring;
    end
  end

  // An error gives back the entries of the failed burst. A restart gives back
  // every entry of the ring, committed or not, so that no descriptor fetched
  // before it reaches decode.
  always_comb begin
    release_mask = beat_error ? uncommitted_q[beat_ring] : '0;
    for (int entry = 0; entry < DescPoolEntries; entry++) begin
      if (!free_q[entry] && csr_ring_restart[owner_q[entry]]) begin
        release_mask[entry] = 1'b1;
      end
    end
  end

  // Free map
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else if (beat_first || (|release_mask) || decode_pop_valid) begin
      free_q <= (free_q & ~((beat_first ? DescPoolEntries'(1) : '0) << free_entry)) |
          (decode_pop_valid ? (DescPoolEntries'(1) << pop_entry) : '0) | release_mask;
    end
  end

  // Shared part of the pool in use, one cycle behind the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_used_q <= '0;
    end else begin
      logic [SharedWidth:0] sum;
      sum = '0;
      for (int ring = 0; ring < NumRings; ring++) begin
        if (count_q[ring] > EntryCountWidth'(DescPerRingReserved)) begin
          sum = sum + (SharedWidth + 1)'(count_q[ring] - EntryCountWidth'(DescPerRingReserved));
        end
      end
      shared_used_q <= SharedWidth'(sum);
    end
  end

  // Candidate bursts, one cycle ahead of the issue choice
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_candidate
    logic [     RingIdxWidth:0] ring_slots;
    logic [   RingIdxWidth-1:0] ring_mask;
    logic [   RingIdxWidth-1:0] posted;
    logic [     RingIdxWidth:0] to_wrap;
    logic [                5:0] page_slot;
    logic [     RingIdxWidth:0] to_page;
    logic [EntryCountWidth-1:0] ring_room;
    logic [      SharedWidth:0] pool_room;
    logic [EntryCountWidth-1:0] length;
    logic [    SqBaseWidth-1:0] address;
    logic                       allowed;

    assign ring_slots = (RingIdxWidth + 1)'(1) << csr_sq_log2[ring];
    assign ring_mask = RingIdxWidth'(ring_slots - (RingIdxWidth + 1)'(1));
    assign posted = (csr_sq_tail[ring] - fetch_ptr_q[ring]) & ring_mask;
    assign to_wrap = ring_slots - (RingIdxWidth + 1)'(fetch_ptr_q[ring]);
    assign page_slot = csr_sq_base[ring][5:0] + fetch_ptr_q[ring][5:0];
    assign to_page = (RingIdxWidth + 1)'(PageDescs) - (RingIdxWidth + 1)'(page_slot);
    assign ring_room = EntryCountWidth'(DescPerRingMax) - count_q[ring];
    assign pool_room = (SharedWidth + 1)'(SharedEntries - shared_used_q) +
        ((count_q[ring] < EntryCountWidth'(DescPerRingReserved)) ?
         (SharedWidth + 1)'(EntryCountWidth'(DescPerRingReserved) - count_q[ring]) : '0);
    assign length = minimum(
        minimum(
            saturate((RingIdxWidth + 1)'(posted)), saturate(to_wrap)
        ),
        minimum(
            minimum(saturate(to_page), ring_room), saturate((RingIdxWidth + 1)'(pool_room)))
    );
    assign address = csr_sq_base[ring] + SqBaseWidth'(fetch_ptr_q[ring]);
    assign allowed = csr_ring_enable[ring] && csr_ring_size_ok[ring] && !fetch_error_q[ring] &&
        !drop_q[ring] && !csr_ring_restart[ring];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        candidate_q[ring] <= 1'b0;
        candidate_len_q[ring] <= '0;
        candidate_addr_q[ring] <= '0;
      end else begin
        candidate_q[ring] <= allowed && (length != '0);
        candidate_len_q[ring] <= length;
        candidate_addr_q[ring] <= address;
      end
    end

    assign issue_request[ring] = candidate_q[ring] && allowed;
  end

  // Issue choice. A new burst waits until the previous one has left, so the
  // candidates it uses were computed after the last issue took effect. The
  // burst address is summed with the candidate and only moves through
  // registers from here, because the base select and the add no longer fit
  // in the request cycle.
  assign issue_fire = csr_ctrl_enable && !csr_fatal && !issue_valid_q && !request_valid_q &&
      (|issue_request);
  assign issue_ring = round_robin(issue_request, issue_rr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_rr_q   <= '0;
      issue_ring_q <= '0;
      issue_len_q  <= '0;
      issue_addr_q <= '0;
    end else if (issue_fire) begin
      issue_rr_q   <= issue_ring + RingIdWidth'(1);
      issue_ring_q <= issue_ring;
      issue_len_q  <= candidate_len_q[issue_ring];
      issue_addr_q <= candidate_addr_q[issue_ring];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_fire;
    end
  end

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (issue_valid_q || mem_fe_fetch_ready) begin
      request_valid_q <= issue_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else if (issue_valid_q) begin
      request_q.ring <= issue_ring_q;
      request_q.addr <= {issue_addr_q, 6'd0};
      request_q.len  <= AxiLenWidth'({issue_len_q, 1'b0} - 1);
    end
  end

  assign fe_mem_fetch_valid = request_valid_q;
  assign fe_mem_fetch = request_q;

  // Per-ring state
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic                       issue_here;
    logic                       restart_here;
    logic                       abandon_here;
    logic                       pop_here;
    logic                       beat_here;
    logic                       error_here;
    logic                       first_here;
    logic                       second_here;
    logic                       commit_here;
    logic [EntryCountWidth-1:0] committed;
    logic [   RingIdxWidth-1:0] ring_mask;
    logic [     RingIdxWidth:0] ring_slots_now;
    logic [ BeatCountWidth-1:0] beats_next;

    assign issue_here = issue_fire && (issue_ring == RingIdWidth'(ring));
    assign restart_here = csr_ring_restart[ring];
    assign abandon_here = error_here || restart_here;
    assign pop_here = decode_pop_valid && (decode_pop_ring == RingIdWidth'(ring));
    assign beat_here = mem_fe_fetch_beat_valid && (beat_ring == RingIdWidth'(ring));
    assign error_here = beat_error && (beat_ring == RingIdWidth'(ring));
    assign first_here = beat_first && (beat_ring == RingIdWidth'(ring));
    assign second_here = beat_second && (beat_ring == RingIdWidth'(ring));
    assign commit_here = beat_commit && (beat_ring == RingIdWidth'(ring));
    assign committed = EntryCountWidth'(queue_write_q[ring] + QueuePtrWidth'(1) - queue_commit_q[ring]);
    assign ring_slots_now = (RingIdxWidth + 1)'(1) << csr_sq_log2[ring];
    assign ring_mask = RingIdxWidth'(ring_slots_now - (RingIdxWidth + 1)'(1));
    assign beats_next = beats_pending_q[ring] +
        (issue_here ? BeatCountWidth'({candidate_len_q[ring], 1'b0}) : '0) -
        (beat_here ? BeatCountWidth'(1) : '0);

    // Fetch pointer, head and error
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_ptr_q[ring] <= '0;
      end else if (csr_ring_restart[ring]) begin
        fetch_ptr_q[ring] <= '0;
      end else if (issue_here) begin
        fetch_ptr_q[ring] <= (fetch_ptr_q[ring] + RingIdxWidth'(candidate_len_q[ring])) & ring_mask;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sq_head_q[ring] <= '0;
      end else if (csr_ring_restart[ring]) begin
        sq_head_q[ring] <= '0;
      end else if (commit_here) begin
        sq_head_q[ring] <= (sq_head_q[ring] + RingIdxWidth'(committed)) & ring_mask;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_error_q[ring] <= 1'b0;
      end else if (csr_ring_restart[ring] || error_here) begin
        fetch_error_q[ring] <= error_here;
      end
    end

    // After an error or a restart, every beat still owed to this ring is
    // dropped, and the ring issues again only once they have all arrived.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_q[ring] <= 1'b0;
        beats_pending_q[ring] <= '0;
      end else if (issue_here || beat_here || restart_here) begin
        drop_q[ring] <= (drop_q[ring] || abandon_here) && (beats_next != '0);
        beats_pending_q[ring] <= beats_next;
      end
    end

    // Entries held by the ring, fetched or reserved for fetches in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[ring] <= '0;
        outstanding_q[ring] <= '0;
      end else if (restart_here) begin
        count_q[ring] <= '0;
        outstanding_q[ring] <= '0;
      end else if (error_here) begin
        count_q[ring] <= count_q[ring] - outstanding_q[ring] - EntryCountWidth'(pop_here);
        outstanding_q[ring] <= '0;
      end else if (issue_here || pop_here || commit_here) begin
        count_q[ring] <= count_q[ring] + (issue_here ? candidate_len_q[ring] : '0) -
            EntryCountWidth'(pop_here);
        outstanding_q[ring] <= outstanding_q[ring] + (issue_here ? candidate_len_q[ring] : '0) -
            (commit_here ? committed : '0);
      end
    end

    // Descriptor assembly
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_second_q[ring]   <= 1'b0;
        current_entry_q[ring] <= '0;
      end else if (first_here || second_here || abandon_here) begin
        beat_second_q[ring] <= first_here;
        if (first_here) begin
          current_entry_q[ring] <= free_entry;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        uncommitted_q[ring] <= '0;
      end else if (first_here || commit_here || abandon_here) begin
        uncommitted_q[ring] <= (commit_here || abandon_here) ? '0 :
            (uncommitted_q[ring] | (DescPoolEntries'(1) << free_entry));
      end
    end

    // Order queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int slot = 0; slot < DescPerRingMax; slot++) begin
          queue_entry_q[ring][slot] <= '0;
          queue_read_mask_q[ring][slot] <= '0;
          queue_result_write_q[ring][slot] <= 1'b0;
          queue_result_index_q[ring][slot] <= '0;
        end
      end else if (second_here) begin
        queue_entry_q[ring][queue_write_q[ring][QueuePtrWidth-2:0]] <= current_entry_q[ring];
        queue_read_mask_q[ring][queue_write_q[ring][QueuePtrWidth-2:0]] <= beat_read_mask;
        queue_result_write_q[ring][queue_write_q[ring][QueuePtrWidth-2:0]] <=
            beat_desc.flags.result_write;
        queue_result_index_q[ring][queue_write_q[ring][QueuePtrWidth-2:0]] <=
            beat_desc.flags.result_index;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_write_q[ring] <= '0;
      end else if (restart_here) begin
        queue_write_q[ring] <= '0;
      end else if (error_here) begin
        queue_write_q[ring] <= queue_commit_q[ring];
      end else if (second_here) begin
        queue_write_q[ring] <= queue_write_q[ring] + QueuePtrWidth'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_commit_q[ring] <= '0;
      end else if (restart_here) begin
        queue_commit_q[ring] <= '0;
      end else if (commit_here) begin
        queue_commit_q[ring] <= queue_write_q[ring] + QueuePtrWidth'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_read_q[ring] <= '0;
      end else if (restart_here) begin
        queue_read_q[ring] <= '0;
      end else if (pop_here) begin
        queue_read_q[ring] <= queue_read_q[ring] + QueuePtrWidth'(1);
      end
    end

    // Head registers, so that the pop frees its entry through one index and
    // decode sees the head's fields without a queue read in front of its ring
    // choice. An entry written into the slot that becomes the head is taken
    // directly.
    logic [QueuePtrWidth-2:0] head_slot_next;
    logic                     head_from_beat;

    assign head_slot_next = queue_read_q[ring][QueuePtrWidth-2:0] + (QueuePtrWidth - 1)'(pop_here);
    assign head_from_beat = second_here &&
        (queue_write_q[ring][QueuePtrWidth-2:0] == head_slot_next);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_entry_q[ring] <= '0;
        head_read_mask_q[ring] <= '0;
        head_result_write_q[ring] <= 1'b0;
        head_result_index_q[ring] <= '0;
      end else if (pop_here || second_here) begin
        if (head_from_beat) begin
          head_entry_q[ring] <= current_entry_q[ring];
          head_read_mask_q[ring] <= beat_read_mask;
          head_result_write_q[ring] <= beat_desc.flags.result_write;
          head_result_index_q[ring] <= beat_desc.flags.result_index;
        end else begin
          head_entry_q[ring] <= queue_entry_q[ring][head_slot_next];
          head_read_mask_q[ring] <= queue_read_mask_q[ring][head_slot_next];
          head_result_write_q[ring] <= queue_result_write_q[ring][head_slot_next];
          head_result_index_q[ring] <= queue_result_index_q[ring][head_slot_next];
        end
      end
    end

    // The head is hidden in the cycle of a restart pulse, because the queue
    // behind it is emptied at that edge.
    assign fetch_head_valid[ring] = (queue_read_q[ring] != queue_commit_q[ring]) && !restart_here;
    assign fetch_head_entry[ring] = head_entry_q[ring];
    assign fetch_head_read_mask[ring] = head_read_mask_q[ring];
    assign fetch_head_result_write[ring] = head_result_write_q[ring];
    assign fetch_head_result_index[ring] = head_result_index_q[ring];

    assign fetch_sq_head[ring] = sq_head_q[ring];
    assign fetch_ring_count[ring] = count_q[ring];
    assign fetch_ring_busy[ring] = (count_q[ring] != '0) || (beats_pending_q[ring] != '0);
    assign fetch_error_set[ring] = error_here;
  end

  assign fetch_error = fetch_error_q;
  assign fetch_busy  = (|fetch_ring_busy) || issue_valid_q || request_valid_q;

  // Pool storage, beat 0 and beat 1 of an entry side by side so that decode
  // reads a whole descriptor in one cycle. Decode reads only in cycles
  // without an arriving beat.
  logic                    ram0_ce;
  logic                    ram1_ce;
  logic [RamAddrWidth-1:0] ram0_addr;
  logic [RamAddrWidth-1:0] ram1_addr;

  assign ram0_ce   = beat_first || decode_pop_valid;
  assign ram1_ce   = beat_second || decode_pop_valid;
  assign ram0_addr = RamAddrWidth'(beat_first ? free_entry : pop_entry);
  assign ram1_addr = RamAddrWidth'(beat_second ? current_entry_q[beat_ring] : pop_entry);

  fx_ram_sp #(
      .Depth(RamDepth),
      .Width(AxiDataWidth)
  ) u_pool_beat0 (
      .clk  (clk),
      .ce   (ram0_ce),
      .we   (beat_first),
      .addr (ram0_addr),
      .wdata(mem_fe_fetch_beat.data),
      .rdata(fetch_pool_beat0)
  );

  fx_ram_sp #(
      .Depth(RamDepth),
      .Width(AxiDataWidth)
  ) u_pool_beat1 (
      .clk  (clk),
      .ce   (ram1_ce),
      .we   (beat_second),
      .addr (ram1_addr),
      .wdata(mem_fe_fetch_beat.data),
      .rdata(fetch_pool_beat1)
  );

  assign fetch_pool_write_busy  = mem_fe_fetch_beat_valid;
  assign fetch_desc_write_valid = beat_second;
  assign fetch_desc_write_entry = current_entry_q[beat_ring];

  logic unused_beat;
  assign unused_beat = ^{beat_desc.key, beat_desc.upper_key, beat_desc.value, beat_desc.out_addr,
                         beat_desc.tag, beat_desc.opcode, beat_desc.tree_a, beat_desc.tree_b,
                         beat_desc.tree_out, beat_desc.reserved0, beat_desc.max_count,
                         beat_desc.reserved1, beat_desc.flags.reserved};

endmodule

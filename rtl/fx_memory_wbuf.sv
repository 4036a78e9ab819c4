// Write-back buffer of four nodes. A dirty node from the cache or a node of a
// set operation is copied into the buffer RAM one 64-byte row per cycle
// straight from its port, which holds it until the handshake that follows the
// last row, and is then queued for its AXI write in arrival order. A node
// write waits for the write response of any older entry with the same id, and
// the newest entry of an id serves cache misses until its own response
// arrives. A set-engine node also queues its id for a cache invalidation, and
// a write-back of a queued id is taken and dropped.
module fx_memory_wbuf
  import fx_pkg::*;
#(
    parameter int unsigned Entries = 4,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned RowWidth = $clog2(NumBanks),
    localparam int unsigned RamAddrWidth = EntryWidth + RowWidth,
    localparam int unsigned OccupancyWidth = $clog2(Entries + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic          [  AxiAddrWidth-1:0] cfg_pool_base,
    // Write-backs from the cache
    input  logic                               cache_mem_wb_valid,
    input  fx_writeback_t                      cache_mem_wb,
    output logic                               mem_cache_wb_ready,
    // Node writes of set operations
    input  logic                               scan_mem_node_valid,
    input  fx_writeback_t                      scan_mem_node,
    output logic                               mem_scan_node_ready,
    output logic                               wbuf_scan_idle,
    // Invalidations of set-engine ids
    output logic                               wbuf_inval_push_valid,
    output logic          [   NodeIdWidth-1:0] wbuf_inval_push_id,
    input  logic                               inval_wbuf_room,
    input  logic                               inval_wbuf_wb_match,
    // Match of an incoming miss
    input  logic          [   NodeIdWidth-1:0] miss_id,
    output logic                               wbuf_read_match_valid,
    output logic          [    EntryWidth-1:0] wbuf_read_match_entry,
    // Write-backs of an id leaving limbo
    input  logic          [   NodeIdWidth-1:0] limbo_wbuf_id,
    output logic                               wbuf_limbo_pending,
    // Forwarding
    input  logic                               read_wbuf_forward_valid,
    input  logic          [    EntryWidth-1:0] read_wbuf_forward_entry,
    input  logic          [  MshrIdxWidth-1:0] read_wbuf_forward_mshr,
    output logic                               wbuf_read_forward_ready,
    output logic                               wbuf_read_word_valid,
    output fx_fill_t                           wbuf_read_word,
    input  logic                               read_wbuf_word_ready,
    // Node writes
    output logic                               wbuf_write_issue_valid,
    output logic          [    EntryWidth-1:0] wbuf_write_issue_entry,
    output logic          [  AxiAddrWidth-1:0] wbuf_write_issue_addr,
    input  logic                               write_wbuf_issue_ready,
    input  logic                               write_wbuf_row_valid,
    input  logic          [  RamAddrWidth-1:0] write_wbuf_row,
    output logic          [      BankBits-1:0] wbuf_write_row_data,
    input  logic                               write_wbuf_done_valid,
    input  logic          [    EntryWidth-1:0] write_wbuf_done_entry,
    output logic          [OccupancyWidth-1:0] wbuf_occupancy,
    output logic                               wbuf_idle
);

  // Addressed as the full macro depth, the upper half stays unused
  localparam int unsigned BufferDepth = 2 * Entries * NumBanks;

  // Entry state
  logic [Entries-1:0] entry_valid_q;
  logic [Entries-1:0] entry_newest_q;
  logic [Entries-1:0] entry_filled_q;
  logic [Entries-1:0] entry_done_q;
  logic [Entries-1:0] entry_scan_q;
  logic [NodeIdWidth-1:0] entry_id_q[Entries];
  logic [AxiAddrWidth-1:0] entry_addr_q[Entries];
  logic [AxiAddrWidth-1:0] wb_addr;
  logic [Entries-1:0] entry_blocker_q[Entries];
  logic [Entries-1:0] entry_same_wb;
  logic [Entries-1:0] entry_same_miss;
  logic [Entries-1:0] entry_same_limbo;
  logic [Entries-1:0] entry_held;
  logic [Entries-1:0] entry_release;
  logic [Entries-1:0] done_vector;
  logic [EntryWidth-1:0] alloc_entry;
  logic alloc_any;
  logic take_scan;
  logic wb_take;
  fx_writeback_t wb_in;
  logic prefer_scan_q;
  logic cache_wanted;
  logic cache_copied;
  logic scan_wanted;
  logic wb_drop_q;

  // Copy from the port
  logic copy_busy_q;
  logic copy_scan_q;
  logic copy_filled_q;
  logic [EntryWidth-1:0] copy_entry_q;
  logic [RowWidth-1:0] copy_row_q;
  logic [BankBits-1:0] copy_data;
  logic copy_start;
  logic copy_start_scan;
  logic copy_go;
  logic copy_end;
  logic copy_busy_en;

  // Issue queue
  logic issue_push;
  logic issue_pop;
  logic issue_empty;
  logic [EntryWidth-1:0] issue_head;
  logic [OccupancyWidth-1:0] issue_count;

  // Forward engine
  logic forward_busy_q;
  logic [EntryWidth-1:0] forward_entry_q;
  logic [MshrIdxWidth-1:0] forward_mshr_q;
  logic [BankIdxWidth-1:0] forward_bank_q;
  logic forward_wait_q;
  logic forward_word_valid_q;
  logic [BankBits-1:0] forward_word_q;
  logic forward_take;
  logic forward_read;
  logic forward_word_take;
  logic forward_busy_en;
  logic forward_word_valid_en;

  // Buffer RAM
  logic ram_ce;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [BankBits-1:0] ram_rdata;

  // Allocation of the lowest free entry
  always_comb begin
    alloc_entry = '0;
    alloc_any   = 1'b0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        alloc_entry = EntryWidth'(entry);
        alloc_any   = 1'b1;
      end
    end
  end

  // Cache and scan engine alternate when both wait. The copy picks a port and
  // an entry, and the handshake comes once every row is in the RAM. A set-engine
  // node needs room in the invalidation queue, which only its own take fills.
  assign cache_wanted = cache_mem_wb_valid && !inval_wbuf_wb_match && !wb_drop_q;
  assign scan_wanted = scan_mem_node_valid && inval_wbuf_room;
  assign copy_start = !copy_busy_q && alloc_any && (cache_wanted || scan_wanted);
  assign copy_start_scan = scan_wanted && (!cache_wanted || prefer_scan_q);
  assign cache_copied = copy_busy_q && copy_filled_q && !copy_scan_q;
  assign mem_cache_wb_ready = cache_copied || wb_drop_q;
  assign mem_scan_node_ready = copy_busy_q && copy_filled_q && copy_scan_q;
  assign take_scan = scan_mem_node_valid && mem_scan_node_ready;
  assign wb_take = (cache_mem_wb_valid && cache_copied) || take_scan;
  assign wb_in = copy_scan_q ? scan_mem_node : cache_mem_wb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_scan_q <= 1'b0;
    end else if (wb_take) begin
      prefer_scan_q <= !take_scan;
    end
  end

  // A cached copy of an id that the set engine has written is dead, so its
  // write-back is answered a cycle later and never reaches memory. The id
  // stays queued until the cache has dropped the line, and the cache holds
  // that invalidation back while this write-back is pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_drop_q <= 1'b0;
    end else begin
      wb_drop_q <= cache_mem_wb_valid && inval_wbuf_wb_match && !wb_drop_q;
    end
  end

  assign wbuf_inval_push_valid = take_scan;
  assign wbuf_inval_push_id = scan_mem_node.id;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_compare
    assign entry_same_wb[entry] = entry_valid_q[entry] && (entry_id_q[entry] == wb_in.id);
    assign entry_same_miss[entry] = entry_valid_q[entry] && entry_newest_q[entry] &&
        !entry_done_q[entry] && (entry_id_q[entry] == miss_id);
    assign entry_same_limbo[entry] = entry_valid_q[entry] && !entry_done_q[entry] &&
        (entry_id_q[entry] == limbo_wbuf_id);
  end

  assign wbuf_limbo_pending = (entry_same_limbo != '0);

  // Miss match, a write-back taken in the same cycle counts as older
  always_comb begin
    wbuf_read_match_valid = 1'b0;
    wbuf_read_match_entry = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_same_miss[entry]) begin
        wbuf_read_match_valid = 1'b1;
        wbuf_read_match_entry = EntryWidth'(entry);
      end
    end
    if (wb_take && (wb_in.id == miss_id)) begin
      wbuf_read_match_valid = 1'b1;
      wbuf_read_match_entry = copy_entry_q;
    end
  end

  assign done_vector = write_wbuf_done_valid ? (Entries'(1) << write_wbuf_done_entry) : '0;

  // An entry whose write has its response stays while a forward still reads it
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic alloc_here;
    logic done_here;
    logic valid_en;
    logic newest_en;
    logic filled_en;
    logic done_en;
    logic blocker_en;

    assign entry_held[entry] =
        (read_wbuf_forward_valid && (read_wbuf_forward_entry == EntryWidth'(entry))) ||
        (forward_busy_q && (forward_entry_q == EntryWidth'(entry)));
    assign entry_release[entry] = entry_valid_q[entry] && entry_done_q[entry] && !entry_held[entry];
    assign alloc_here = wb_take && (copy_entry_q == EntryWidth'(entry));
    assign done_here = write_wbuf_done_valid && (write_wbuf_done_entry == EntryWidth'(entry));

    assign valid_en = alloc_here || entry_release[entry];
    assign newest_en = alloc_here || (wb_take && entry_same_wb[entry]);
    assign filled_en = alloc_here;
    assign done_en = alloc_here || done_here;
    assign blocker_en = alloc_here || write_wbuf_done_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (valid_en) begin
        entry_valid_q[entry] <= alloc_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_newest_q[entry] <= 1'b0;
      end else if (newest_en) begin
        entry_newest_q[entry] <= alloc_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_filled_q[entry] <= 1'b0;
      end else if (filled_en) begin
        entry_filled_q[entry] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_done_q[entry] <= 1'b0;
      end else if (done_en) begin
        entry_done_q[entry] <= !alloc_here;
      end
    end

    // Older writes of the same id that must be answered first
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_blocker_q[entry] <= '0;
      end else if (blocker_en) begin
        if (alloc_here) begin
          entry_blocker_q[entry] <= entry_same_wb & ~entry_done_q & ~done_vector;
        end else begin
          entry_blocker_q[entry] <= entry_blocker_q[entry] & ~done_vector;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_scan_q[entry] <= 1'b0;
      end else if (alloc_here) begin
        entry_scan_q[entry] <= take_scan;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        entry_id_q[entry]   <= wb_in.id;
        entry_addr_q[entry] <= wb_addr;
      end
    end
  end

  // Byte address of the node, kept with the entry for the issue
  fx_memory_sum #(
      .Width(AxiAddrWidth),
      .Count(2)
  ) u_wb_addr (
      .operand('{cfg_pool_base, AxiAddrWidth'({wb_in.id, 9'd0})}),
      .sum    (wb_addr)
  );

  // Copy state. The entry stays free until the handshake, so nothing else
  // can claim it meanwhile.
  assign copy_busy_en = copy_start || wb_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_q <= 1'b0;
    end else if (copy_busy_en) begin
      copy_busy_q <= copy_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_filled_q <= 1'b0;
    end else if (copy_end || wb_take) begin
      copy_filled_q <= copy_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_row_q <= '0;
    end else if (copy_go) begin
      copy_row_q <= copy_row_q + RowWidth'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (copy_start) begin
      copy_entry_q <= alloc_entry;
      copy_scan_q  <= copy_start_scan;
    end
  end

  // Row of the held node
  always_comb begin
    copy_data = '0;
    for (int row = 0; row < NumBanks; row++) begin
      if (copy_row_q == RowWidth'(row)) begin
        copy_data = wb_in.node[row*BankBits+:BankBits];
      end
    end
  end

  // One RAM access per cycle: node write rows, then copies, then forwards
  assign copy_go = copy_busy_q && !copy_filled_q && !write_wbuf_row_valid;
  assign copy_end = copy_go && (copy_row_q == '1);
  assign forward_read = forward_busy_q && entry_filled_q[forward_entry_q] && !forward_wait_q &&
      !forward_word_valid_q && !write_wbuf_row_valid && !copy_go;

  assign ram_ce = write_wbuf_row_valid || copy_go || forward_read;
  assign ram_we = copy_go;

  always_comb begin
    if (write_wbuf_row_valid) begin
      ram_addr = write_wbuf_row;
    end else if (copy_go) begin
      ram_addr = {copy_entry_q, copy_row_q};
    end else begin
      ram_addr = {forward_entry_q, forward_bank_q};
    end
  end

  fx_ram_sp #(
      .Depth(BufferDepth),
      .Width(BankBits)
  ) u_buffer (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr ({1'b0, ram_addr}),
      .wdata(copy_data),
      .rdata(ram_rdata)
  );

  assign wbuf_write_row_data = ram_rdata;

  // Issue queue in arrival order
  assign issue_push = wb_take;
  assign wbuf_write_issue_valid = !issue_empty && entry_filled_q[issue_head] &&
      (entry_blocker_q[issue_head] == '0);
  assign wbuf_write_issue_entry = issue_head;
  assign wbuf_write_issue_addr = entry_addr_q[issue_head];
  assign issue_pop = wbuf_write_issue_valid && write_wbuf_issue_ready;

  fx_memory_fifo #(
      .Width(EntryWidth),
      .Depth(Entries)
  ) u_issue_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_push),
      .push_data(copy_entry_q),
      .pop      (issue_pop),
      .head_data(issue_head),
      .empty    (issue_empty),
      .count    (issue_count)
  );

  // Forward engine, one miss at a time
  assign wbuf_read_forward_ready = !forward_busy_q;
  assign forward_take = read_wbuf_forward_valid && wbuf_read_forward_ready;
  assign forward_word_take = forward_word_valid_q && read_wbuf_word_ready;
  assign forward_busy_en = forward_take ||
      (forward_word_take && (forward_bank_q == BankIdxWidth'(NumBanks - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_busy_q <= 1'b0;
    end else if (forward_busy_en) begin
      forward_busy_q <= forward_take;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_take) begin
      forward_entry_q <= read_wbuf_forward_entry;
      forward_mshr_q  <= read_wbuf_forward_mshr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_bank_q <= '0;
    end else if (forward_word_take) begin
      forward_bank_q <= forward_bank_q + BankIdxWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_wait_q <= 1'b0;
    end else begin
      forward_wait_q <= forward_read;
    end
  end

  assign forward_word_valid_en = forward_wait_q || forward_word_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_word_valid_q <= 1'b0;
    end else if (forward_word_valid_en) begin
      forward_word_valid_q <= forward_wait_q;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_wait_q) begin
      forward_word_q <= ram_rdata;
    end
  end

  assign wbuf_read_word_valid = forward_word_valid_q;
  assign wbuf_read_word.mshr  = forward_mshr_q;
  assign wbuf_read_word.bank  = forward_bank_q;
  assign wbuf_read_word.last  = (forward_bank_q == BankIdxWidth'(NumBanks - 1));
  assign wbuf_read_word.error = 1'b0;
  assign wbuf_read_word.data  = forward_word_q;

  // Occupancy and idle
  always_comb begin
    wbuf_occupancy = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      wbuf_occupancy = wbuf_occupancy + OccupancyWidth'(entry_valid_q[entry]);
    end
  end

  assign wbuf_scan_idle = ((entry_valid_q & entry_scan_q & ~entry_done_q) == '0);

  assign wbuf_idle = (entry_valid_q == '0) && !copy_busy_q && (issue_count == '0) &&
      !forward_busy_q;

endmodule

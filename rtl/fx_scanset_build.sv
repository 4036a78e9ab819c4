// Right-edge builder of a set operation's output tree. Merged keys fill the
// open leaf in the node register, and every node is closed when the entry
// that starts its right neighbour arrives, because that entry is the node's
// high fence. A closed node takes its right neighbour's id from the
// allocator, is written out, and becomes a pending entry of its parent
// level. The entries of the open internal nodes sit in a RAM row per level
// and are copied into the node register when their node closes.
module fx_scanset_build
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                   start_valid,
    input logic [TreeIdWidth-1:0]                 start_tree,
    input logic [HeightWidth-1:0]                 start_height,
    input logic [ PlanLevels-1:0][CountWidth-1:0] start_items,
    input logic                                   finish,
    input logic                                   abort,

    input  logic      in_valid,
    input  fx_entry_t in_entry,
    output logic      in_ready,

    output logic          scan_mem_node_valid,
    output fx_writeback_t scan_mem_node,
    input  logic          mem_scan_node_ready,

    output logic                   scan_mem_alloc_valid,
    input  logic                   mem_scan_alloc_ready,
    input  logic [NodeIdWidth-1:0] mem_scan_alloc_id,

    output logic                   build_done,
    output logic                   build_quiet,
    output logic [NodeIdWidth-1:0] build_root_q,
    output logic [NodeIdWidth-1:0] build_alloc_count_q
);

  localparam logic [KeyWidth-1:0] KeyMax = '1;

  fx_scanset_build_e                         state_q;
  fx_scanset_build_e                         state_d;
  logic              [      TreeIdWidth-1:0] tree_q;
  logic              [      HeightWidth-1:0] height_q;

  // Level state
  logic              [        MaxHeight-1:0] open_q;
  logic              [        MaxHeight-1:0] has_id_q;
  logic              [        MaxHeight-1:0] first_q;
  logic              [        MaxHeight-1:0] low_inf_q;
  logic              [      NodeIdWidth-1:0] id_q          [MaxHeight];
  logic              [    EntryIdxWidth-1:0] fill_q        [MaxHeight];
  logic              [    EntryIdxWidth-1:0] size_q        [MaxHeight];
  logic              [       CountWidth-1:0] remaining_q   [MaxHeight];
  logic              [       CountWidth-1:0] count_q       [MaxHeight];
  logic              [         KeyWidth-1:0] low_q         [MaxHeight];
  logic              [        MaxHeight-1:0] pend_valid_q;
  fx_entry_t                                 pend_q        [MaxHeight];

  // Node being closed
  logic              [       LevelWidth-1:0] close_level_q;
  logic                                      close_inf_q;
  logic              [         KeyWidth-1:0] close_key_q;
  logic              [      NodeIdWidth-1:0] right_q;
  logic                                      flushing_q;
  logic              [       LevelWidth-1:0] flush_level_q;
  fx_entry_t         [      NodeEntries-1:0] entries_q;

  // Copy of an internal node's entries
  logic              [    EntryIdxWidth-1:0] read_index_q;
  logic                                      read_valid_q;
  logic              [    EntryIdxWidth-1:0] read_slot_q;
  logic                                      read_issue;

  // Level RAM
  logic                                      ram_ce;
  logic                                      ram_we;
  logic              [BuildRamAddrWidth-1:0] ram_addr;
  logic              [  BuildEntryWidth-1:0] ram_wdata;
  logic              [  BuildEntryWidth-1:0] ram_rdata;

  fx_ram_sp #(
      .Depth(BuildRamDepth),
      .Width(BuildEntryWidth)
  ) u_level_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Highest level with a pending entry
  logic                  pend_any;
  logic [LevelWidth-1:0] pend_level;

  always_comb begin
    pend_any   = |pend_valid_q;
    pend_level = '0;
    for (int l = 0; l < MaxHeight; l++) begin
      if (pend_valid_q[l]) begin
        pend_level = LevelWidth'(l);
      end
    end
  end

  // Decisions
  logic                          fast_add;
  logic                          pend_full;
  logic                          pend_open;
  logic      [EntryIdxWidth-1:0] pend_size;
  logic      [EntryIdxWidth-1:0] add_index;
  logic      [   LevelWidth-1:0] close_level;
  logic                          close_more;
  logic                          alloc_fire;
  logic                          node_fire;
  logic                          flush_more;
  fx_entry_t                     pend_entry;
  fx_entry_t                     close_entry;

  assign in_ready = (state_q == BuildRun) && !abort;
  assign fast_add = in_valid && open_q[0] && (fill_q[0] != size_q[0]);
  assign pend_entry = pend_q[pend_level];
  assign pend_full = open_q[pend_level] && (fill_q[pend_level] == size_q[pend_level]);
  assign pend_open = !open_q[pend_level];
  assign add_index = pend_open ? '0 : fill_q[pend_level];
  assign close_level = close_level_q;
  assign close_more = remaining_q[close_level] != '0;
  assign alloc_fire = scan_mem_alloc_valid && mem_scan_alloc_ready;
  assign node_fire = scan_mem_node_valid && mem_scan_node_ready;
  assign flush_more = HeightWidth'(flush_level_q) + HeightWidth'(1) < height_q;
  assign read_issue = (state_q == BuildCloseRead) && (read_index_q != fill_q[close_level]);

  // Fill of a new node: 30, except that the last two share what is left
  always_comb begin
    logic [CountWidth-1:0] left;
    left = remaining_q[pend_level];
    if (left <= CountWidth'(NodeEntries)) begin
      pend_size = EntryIdxWidth'(left);
    end else if (left <= CountWidth'(2 * NodeEntries)) begin
      pend_size = EntryIdxWidth'((left + CountWidth'(1)) >> 1);
    end else begin
      pend_size = EntryIdxWidth'(NodeEntries);
    end
  end

  // Parent entry of the node being closed
  always_comb begin
    close_entry.key   = low_inf_q[close_level] ? '0 : low_q[close_level];
    close_entry.value = {count_q[close_level], id_q[close_level]};
  end

  // Level RAM port: entries are added while pending, copied while closing
  always_comb begin
    ram_we    = (state_q == BuildPending) && pend_any && !pend_full && !(pend_open &&
        !has_id_q[pend_level]) && (pend_level != '0);
    ram_ce = ram_we || read_issue;
    ram_addr = ram_we ? {pend_level, add_index} : {close_level, read_index_q};
    ram_wdata = pend_entry;
  end

  // State sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      BuildRun: begin
        if (abort) begin
          state_d = BuildIdle;
        end else if (in_valid && !fast_add) begin
          state_d = BuildPending;
        end else if (!in_valid && finish) begin
          state_d = BuildCloseAlloc;
        end
      end
      BuildPending: begin
        if (!pend_any) begin
          if (!flushing_q) begin
            state_d = BuildRun;
          end else if (flush_more) begin
            state_d = BuildCloseAlloc;
          end else begin
            state_d = BuildDone;
          end
        end else if (pend_full) begin
          state_d = BuildCloseAlloc;
        end else if (pend_open && !has_id_q[pend_level]) begin
          state_d = BuildOpenAlloc;
        end
      end
      BuildOpenAlloc: begin
        if (alloc_fire) begin
          state_d = BuildPending;
        end
      end
      BuildCloseAlloc: begin
        if (!close_more || alloc_fire) begin
          state_d = (close_level == '0) ? BuildCloseWrite : BuildCloseRead;
        end
      end
      BuildCloseRead: begin
        if (!read_issue && !read_valid_q) begin
          state_d = BuildCloseWrite;
        end
      end
      BuildCloseWrite: begin
        if (node_fire) begin
          state_d = BuildPending;
        end
      end
      BuildDone: begin
        if (abort) begin
          state_d = BuildIdle;
        end
      end
      default: begin
      end
    endcase
    if (start_valid) begin
      state_d = BuildRun;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BuildIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // Level state updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q              <= '0;
      has_id_q            <= '0;
      first_q             <= '0;
      pend_valid_q        <= '0;
      flushing_q          <= 1'b0;
      read_valid_q        <= 1'b0;
      build_alloc_count_q <= '0;
    end else if (start_valid) begin
      open_q              <= '0;
      has_id_q            <= '0;
      first_q             <= '1;
      pend_valid_q        <= '0;
      flushing_q          <= 1'b0;
      read_valid_q        <= 1'b0;
      build_alloc_count_q <= '0;
    end else begin
      read_valid_q <= read_issue;
      if (alloc_fire) begin
        build_alloc_count_q <= fx_scanset_increment(build_alloc_count_q);
      end
      unique case (state_q)
        BuildRun: begin
          if (in_valid && !fast_add && !abort) begin
            pend_valid_q[0] <= 1'b1;
          end else if (!in_valid && finish && !abort) begin
            flushing_q <= 1'b1;
          end
        end
        BuildPending: begin
          if (pend_any && !pend_full && !(pend_open && !has_id_q[pend_level])) begin
            pend_valid_q[pend_level] <= 1'b0;
            open_q[pend_level] <= 1'b1;
            first_q[pend_level] <= 1'b0;
          end
        end
        BuildOpenAlloc: begin
          if (alloc_fire) begin
            has_id_q[pend_level] <= 1'b1;
          end
        end
        BuildCloseWrite: begin
          if (node_fire) begin
            open_q[close_level]   <= 1'b0;
            has_id_q[close_level] <= close_more;
            if (HeightWidth'(close_level) + HeightWidth'(1) < height_q) begin
              pend_valid_q[close_level+LevelWidth'(1)] <= 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      tree_q   <= start_tree;
      height_q <= start_height;
      for (int l = 0; l < MaxHeight; l++) begin
        remaining_q[l] <= (HeightWidth'(l) < start_height) ? start_items[l] : '0;
      end
    end

    // Leaf entries straight into the node register
    if ((state_q == BuildRun) && fast_add && !abort) begin
      entries_q[fill_q[0]] <= in_entry;
      fill_q[0] <= fill_q[0] + EntryIdxWidth'(1);
      count_q[0] <= count_q[0] + CountWidth'(1);
    end
    if ((state_q == BuildRun) && in_valid && !fast_add && !abort) begin
      pend_q[0] <= in_entry;
    end
    if ((state_q == BuildRun) && !in_valid && finish && !abort) begin
      close_level_q <= '0;
      close_inf_q   <= 1'b1;
      close_key_q   <= KeyMax;
      flush_level_q <= '0;
    end

    if (state_q == BuildPending) begin
      if (!pend_any) begin
        if (flushing_q && flush_more) begin
          close_level_q <= flush_level_q + LevelWidth'(1);
          close_inf_q   <= 1'b1;
          close_key_q   <= KeyMax;
          flush_level_q <= flush_level_q + LevelWidth'(1);
        end
      end else if (pend_full) begin
        close_level_q <= pend_level;
        close_inf_q   <= 1'b0;
        close_key_q   <= pend_entry.key;
      end else if (!(pend_open && !has_id_q[pend_level])) begin
        // Open a node, then add the entry
        if (pend_open) begin
          size_q[pend_level] <= pend_size;
          remaining_q[pend_level] <= remaining_q[pend_level] - CountWidth'(pend_size);
          low_q[pend_level] <= pend_entry.key;
          low_inf_q[pend_level] <= first_q[pend_level];
          if (pend_level == '0) begin
            entries_q <= '0;
          end
        end
        if (pend_level == '0) begin
          entries_q[add_index] <= pend_entry;
          count_q[0] <= (pend_open ? '0 : count_q[0]) + CountWidth'(1);
        end else begin
          count_q[pend_level] <= (pend_open ? '0 : count_q[pend_level]) +
              pend_entry.value[ValueWidth-1:NodeIdWidth];
        end
        fill_q[pend_level] <= add_index + EntryIdxWidth'(1);
      end
    end

    if ((state_q == BuildOpenAlloc) && alloc_fire) begin
      id_q[pend_level] <= mem_scan_alloc_id;
    end

    if (state_q == BuildCloseAlloc) begin
      right_q <= close_more ? mem_scan_alloc_id : NodeNone;
      read_index_q <= '0;
      if (close_level != '0) begin
        entries_q <= '0;
      end
    end

    if (read_issue) begin
      read_index_q <= read_index_q + EntryIdxWidth'(1);
    end
    read_slot_q <= read_index_q;
    if (read_valid_q) begin
      entries_q[read_slot_q] <= ram_rdata;
    end

    if ((state_q == BuildCloseWrite) && node_fire) begin
      id_q[close_level] <= right_q;
      if (HeightWidth'(close_level) + HeightWidth'(1) < height_q) begin
        pend_q[close_level+LevelWidth'(1)] <= close_entry;
      end
      if (HeightWidth'(close_level) + HeightWidth'(1) == height_q) begin
        build_root_q <= id_q[close_level];
      end
    end
  end

  // Node write, header from the level state
  always_comb begin
    fx_node_header_t header;
    header = '0;
    header.low_fence = close_entry.key;
    header.high_fence = close_key_q;
    header.count = count_q[close_level];
    header.right = right_q;
    header.level = close_level;
    header.fill = FillWidth'(fill_q[close_level]);
    header.flags.low_inf = low_inf_q[close_level];
    header.flags.high_inf = close_inf_q;
    header.tree = tree_q;
    scan_mem_node.id = id_q[close_level];
    scan_mem_node.node.header = header;
    scan_mem_node.node.entries = entries_q;
  end

  assign scan_mem_node_valid = state_q == BuildCloseWrite;
  assign scan_mem_alloc_valid = (state_q == BuildOpenAlloc) ||
      ((state_q == BuildCloseAlloc) && close_more);
  assign build_done = state_q == BuildDone;
  assign build_quiet = (state_q == BuildRun) || (state_q == BuildIdle) || (state_q == BuildDone);

endmodule

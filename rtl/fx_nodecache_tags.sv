// Tags, line state, node attributes and pseudo-LRU of the node cache. The
// tag, tree and level of the eight ways of a set form one row of a register
// file, read in stage 0, and the state bits are flops. The tag compare stage
// is the only writer. Its row update is registered and written a cycle later,
// and the read of a set sees the update waiting in that register and the one
// written in the cycle of its own RAM read through two bypasses. A line stays
// young for two ticks of a shared age counter after its install, so its
// waiters can reach it before the next miss in the set may evict it.
module fx_nodecache_tags
  import fx_pkg::*;
#(
    parameter int unsigned YoungTickCycles = 8,
    localparam int unsigned TagBits = NodeIdWidth - SetIdxWidth,
    localparam int unsigned PlruBits = CacheWays - 1,
    localparam int unsigned TickWidth = (YoungTickCycles > 1) ? $clog2(YoungTickCycles) : 1
) (
    input logic clk,
    input logic rst_n,

    // Set of the slot granted in stage 0, for the row RAM
    input logic                   lookup_valid,
    input logic [SetIdxWidth-1:0] lookup_set,

    // Set of the tag compare stage
    input  logic [SetIdxWidth-1:0]                  read_set,
    input  logic [  CacheSets-1:0]                  read_select,
    input  logic                                    read_same_set,
    output logic [  CacheWays-1:0]                  read_valid,
    output logic [  CacheWays-1:0]                  read_filling,
    output logic [  CacheWays-1:0]                  read_dirty,
    output logic [  CacheWays-1:0]                  read_pinned,
    output logic [  CacheWays-1:0]                  read_young,
    output logic [  CacheWays-1:0][    TagBits-1:0] read_tag,
    output logic [  CacheWays-1:0][TreeIdWidth-1:0] read_tree,
    output logic [  CacheWays-1:0][ LevelWidth-1:0] read_level,
    output logic [   PlruBits-1:0]                  read_plru,

    // Dirty ways of the set that the flush walk is at
    input  logic [SetIdxWidth-1:0] flush_set,
    output logic [  CacheWays-1:0] flush_dirty,

    // Row update of read_set
    input logic                   write_valid,
    input logic [  CacheWays-1:0] write_line_valid,
    input logic [  CacheWays-1:0] write_filling,
    input logic [  CacheWays-1:0] write_dirty,
    input logic [  CacheWays-1:0] write_pinned,
    input logic [   PlruBits-1:0] write_plru,
    input logic [  CacheWays-1:0] write_young_set,
    input logic [  CacheWays-1:0] write_young_clear,
    input logic                   tag_write_valid,
    input logic [WayIdxWidth-1:0] tag_write_way,
    input logic [    TagBits-1:0] tag_write_tag,
    input logic                   attr_write_valid,
    input logic [WayIdxWidth-1:0] attr_write_way,
    input logic [TreeIdWidth-1:0] attr_write_tree,
    input logic [ LevelWidth-1:0] attr_write_level
);

  localparam int unsigned RowBits = CacheWays * (TagBits + TreeIdWidth + LevelWidth);

  // Tag, tree and level of every way of a set
  typedef struct packed {
    logic [CacheWays-1:0][TagBits-1:0] tag;
    logic [CacheWays-1:0][TreeIdWidth-1:0] tree;
    logic [CacheWays-1:0][LevelWidth-1:0] level;
  } way_row_t;

  typedef struct packed {
    logic [SetIdxWidth-1:0] set;
    logic [CacheWays-1:0] line_valid;
    logic [CacheWays-1:0] filling;
    logic [CacheWays-1:0] dirty;
    logic [CacheWays-1:0] pinned;
    logic [PlruBits-1:0] plru;
    logic [CacheWays-1:0] young_set;
    logic [CacheWays-1:0] young_clear;
    way_row_t ways;
  } row_update_t;

  logic [CacheWays-1:0] valid_q[CacheSets];
  logic [CacheWays-1:0] filling_q[CacheSets];
  logic [CacheWays-1:0] dirty_q[CacheSets];
  logic [CacheWays-1:0] pinned_q[CacheSets];
  logic [PlruBits-1:0] plru_q[CacheSets];
  logic [CacheWays-1:0] young_q[CacheSets];
  logic [CacheWays-1:0] aging_q[CacheSets];
  logic [TickWidth-1:0] tick_count_q;
  logic tick;
  logic update_valid_q;
  row_update_t update_q;
  logic written_same_set_q;
  way_row_t written_ways_q;
  way_row_t ram_ways;
  way_row_t read_ways;
  way_row_t next_ways;
  logic read_bypass;
  logic flush_bypass;

  // Row update, written in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= write_valid;
    end
  end

  // The payload is taken every cycle, because write_valid is late and would
  // otherwise enable every flop of it
  always_ff @(posedge clk) begin
    update_q.set <= read_set;
    update_q.line_valid <= write_line_valid;
    update_q.filling <= write_filling;
    update_q.dirty <= write_dirty;
    update_q.pinned <= write_pinned;
    update_q.plru <= write_plru;
    update_q.young_set <= write_young_set;
    update_q.young_clear <= write_young_clear;
    update_q.ways <= next_ways;
  end

  // Ways of the set with this cycle's tag and attribute writes applied
  always_comb begin
    next_ways = read_ways;
    for (int way = 0; way < CacheWays; way++) begin
      if (tag_write_valid && (tag_write_way == WayIdxWidth'(way))) begin
        next_ways.tag[way] = tag_write_tag;
      end
      if (attr_write_valid && (attr_write_way == WayIdxWidth'(way))) begin
        next_ways.tree[way]  = attr_write_tree;
        next_ways.level[way] = attr_write_level;
      end
    end
  end

  // Row RAM, read for the slot in stage 0 and written with the update. The
  // read does not see the row written in its own cycle, so that row is kept
  // one more cycle for the bypass.
  fx_ram_1r1w #(
      .Depth(CacheSets),
      .Width(RowBits)
  ) u_ram (
      .clk  (clk),
      .re   (lookup_valid),
      .raddr(lookup_set),
      .rdata(ram_ways),
      .we   (update_valid_q),
      .waddr(update_q.set),
      .wdata(update_q.ways)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_same_set_q <= 1'b0;
    end else begin
      written_same_set_q <= update_valid_q && (update_q.set == lookup_set);
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_q) begin
      written_ways_q <= update_q.ways;
    end
  end

  // Set read with the pending update bypassed in
  assign read_bypass  = update_valid_q && read_same_set;
  assign flush_bypass = update_valid_q && (update_q.set == flush_set);

  // The set is read through its one-hot select as an AND-OR
  always_comb begin
    read_valid = '0;
    read_filling = '0;
    read_dirty = '0;
    read_pinned = '0;
    read_young = '0;
    read_plru = '0;
    for (int set = 0; set < CacheSets; set++) begin
      if (read_select[set]) begin
        read_valid = read_valid | valid_q[set];
        read_filling = read_filling | filling_q[set];
        read_dirty = read_dirty | dirty_q[set];
        read_pinned = read_pinned | pinned_q[set];
        read_young = read_young | young_q[set];
        read_plru = read_plru | plru_q[set];
      end
    end
    if (read_bypass) begin
      read_valid = update_q.line_valid;
      read_filling = update_q.filling;
      read_dirty = update_q.dirty;
      read_pinned = update_q.pinned;
      read_young = (read_young | update_q.young_set) & ~update_q.young_clear;
      read_plru = update_q.plru;
    end
  end

  // Newest row first: the pending update, then the row written during the read
  always_comb begin
    if (read_bypass) begin
      read_ways = update_q.ways;
    end else if (written_same_set_q) begin
      read_ways = written_ways_q;
    end else begin
      read_ways = ram_ways;
    end
  end

  assign read_tag = read_ways.tag;
  assign read_tree = read_ways.tree;
  assign read_level = read_ways.level;

  assign flush_dirty = flush_bypass ? update_q.dirty : dirty_q[flush_set];

  // Age tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= (tick_count_q == TickWidth'(YoungTickCycles - 1)) ? '0 : tick_count_q + 1'b1;
    end
  end

  assign tick = (tick_count_q == '0);

  for (genvar set = 0; set < CacheSets; set++) begin : g_set
    logic row_enable;
    logic [CacheWays-1:0] young_set;
    logic [CacheWays-1:0] young_keep;

    assign row_enable = update_valid_q && (update_q.set == SetIdxWidth'(set));

    // A young line turns aging at the first tick and old at the second. The
    // install is written a cycle late, so a tick in that cycle already ages it.
    assign young_set = row_enable ? update_q.young_set : '0;
    assign young_keep = (young_q[set] | young_set) & ~(row_enable ? update_q.young_clear : '0) &
        ~(tick ? aging_q[set] : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        young_q[set] <= '0;
        aging_q[set] <= '0;
      end else if (tick || row_enable) begin
        young_q[set] <= young_keep;
        aging_q[set] <= young_keep & ((aging_q[set] & ~young_set) | (tick ? '1 : '0));
      end
    end

    // Line state and replacement order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[set] <= '0;
        filling_q[set] <= '0;
        dirty_q[set] <= '0;
        pinned_q[set] <= '0;
        plru_q[set] <= '0;
      end else if (row_enable) begin
        valid_q[set] <= update_q.line_valid;
        filling_q[set] <= update_q.filling;
        dirty_q[set] <= update_q.dirty;
        pinned_q[set] <= update_q.pinned;
        plru_q[set] <= update_q.plru;
      end
    end
  end

endmodule

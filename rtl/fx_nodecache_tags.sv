// Tags, line state, node attributes and pseudo-LRU of the node cache. Every
// field is a flop so that the tag compare stage reads and writes one set in
// the same cycle. Only that stage writes, which makes it the single ordering
// point for hits, misses and installs. A line stays young for two ticks of a
// shared age counter after its install, so its waiters can reach it before
// the next miss in the set may evict it.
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

    // Set of the tag compare stage
    input  logic [SetIdxWidth-1:0]                  read_set,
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

  logic [CacheWays-1:0] valid_q[CacheSets];
  logic [CacheWays-1:0] filling_q[CacheSets];
  logic [CacheWays-1:0] dirty_q[CacheSets];
  logic [CacheWays-1:0] pinned_q[CacheSets];
  logic [PlruBits-1:0] plru_q[CacheSets];
  logic [CacheWays-1:0] young_q[CacheSets];
  logic [CacheWays-1:0] aging_q[CacheSets];
  logic [TickWidth-1:0] tick_count_q;
  logic tick;
  logic [CacheWays-1:0][TagBits-1:0] tag_q[CacheSets];
  logic [CacheWays-1:0][TreeIdWidth-1:0] tree_q[CacheSets];
  logic [CacheWays-1:0][LevelWidth-1:0] level_q[CacheSets];

  assign read_valid = valid_q[read_set];
  assign read_filling = filling_q[read_set];
  assign read_dirty = dirty_q[read_set];
  assign read_pinned = pinned_q[read_set];
  assign read_young = young_q[read_set];
  assign read_plru = plru_q[read_set];
  assign read_tag = tag_q[read_set];
  assign read_tree = tree_q[read_set];
  assign read_level = level_q[read_set];
  assign flush_dirty = dirty_q[flush_set];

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
    logic [CacheWays-1:0] young_next;

    assign row_enable = write_valid && (read_set == SetIdxWidth'(set));

    // A young line turns aging at the first tick and old at the second
    assign young_set = row_enable ? write_young_set : '0;
    assign young_keep = young_q[set] & ~(row_enable ? write_young_clear : '0) &
        ~(tick ? aging_q[set] : '0);
    assign young_next = young_set | young_keep;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        young_q[set] <= '0;
        aging_q[set] <= '0;
      end else if (tick || row_enable) begin
        young_q[set] <= young_next;
        aging_q[set] <= young_keep & (aging_q[set] | (tick ? '1 : '0)) & ~young_set;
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
        valid_q[set] <= write_line_valid;
        filling_q[set] <= write_filling;
        dirty_q[set] <= write_dirty;
        pinned_q[set] <= write_pinned;
        plru_q[set] <= write_plru;
      end
    end

    // Tags and attributes, guarded by the valid bits
    for (genvar way = 0; way < CacheWays; way++) begin : g_way
      always_ff @(posedge clk) begin
        if (row_enable && tag_write_valid && (tag_write_way == WayIdxWidth'(way))) begin
          tag_q[set][way] <= tag_write_tag;
        end
      end

      always_ff @(posedge clk) begin
        if (row_enable && attr_write_valid && (attr_write_way == WayIdxWidth'(way))) begin
          tree_q[set][way]  <= attr_write_tree;
          level_q[set][way] <= attr_write_level;
        end
      end
    end
  end

endmodule

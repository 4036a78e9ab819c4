// Path write-back of a finished point lookup. Every node a pass visits in the
// lowest three levels is kept in a register file per level, and the levels it
// did not visit are read again from the path cache. The leaf result reads the
// tree table and path cache two cycles later, through the port register, and
// the register files one cycle before the entry arrives. The merged path
// goes to the cache five cycles after the leaf result.
module fx_search_publish
  import fx_pkg::*;
  import fx_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              update_valid,
    // Only the path fields of the update are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_search_update_t update,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [ TreeIdWidth-1:0] publish_tree,
    input logic [VersionWidth-1:0] publish_start_version,
    input logic                    publish_start_busy,
    input logic [  PathLevels-1:0] publish_visited,

    output logic                            publish_read_valid,
    output logic          [TreeIdWidth-1:0] publish_read_tree,
    input  fx_tree_read_t                   tree_read,

    output logic           path_write_valid,
    output fx_path_write_t path_write
);

  // The read index leaves a register, and the cache answers two cycles later
  localparam int unsigned CacheReadDelay = 2;
  localparam int unsigned TreeReadDelay = CacheReadDelay + 1;
  localparam int unsigned LevelBits = $bits(fx_path_level_t);

  typedef struct packed {
    logic [TreeIdWidth-1:0] tree;
    logic [VersionWidth-1:0] start_version;
    logic start_busy;
    logic [PathLevels-1:0] visited;
  } fx_search_publish_t;

  // Leaf result, then the tree read in flight
  logic                                 load;
  logic               [TreeReadDelay:0] valid_q;
  logic               [ CtxIdWidth-1:0] ctx_q   [  TreeReadDelay];
  fx_search_publish_t                   meta_q  [TreeReadDelay+1];
  fx_search_publish_t                   meta_d;

  // The cache drops a path write that meets a tree read, so a leaf whose read
  // would fall in the cycle of the previous write-back publishes nothing
  assign load = update_valid && update.path_publish && !valid_q[CacheReadDelay];

  // The leaf level is written in the same cycle
  always_comb begin
    meta_d.tree          = publish_tree;
    meta_d.start_version = publish_start_version;
    meta_d.start_busy    = publish_start_busy;
    meta_d.visited       = publish_visited;
    if (update.path_write) begin
      meta_d.visited[update.path_level] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TreeReadDelay-1:0], load};
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      ctx_q[0]  <= update.ctx;
      meta_q[0] <= meta_d;
    end
    for (int s = 1; s <= TreeReadDelay; s++) begin
      if (valid_q[s-1]) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
    for (int s = 1; s < TreeReadDelay; s++) begin
      if (valid_q[s-1]) begin
        ctx_q[s] <= ctx_q[s-1];
      end
    end
  end

  assign publish_read_valid = valid_q[0];
  assign publish_read_tree  = meta_q[0].tree;

  // Visited levels, one register file per level
  fx_path_level_t level_rdata[PathLevels];

  for (genvar l = 0; l < PathLevels; l++) begin : g_level
    logic level_we;

    assign level_we = update_valid && update.path_write && (update.path_level == 2'(l));

    fx_ram_1r1w #(
        .Depth(NumContexts),
        .Width(LevelBits)
    ) u_level_ram (
        .clk  (clk),
        .re   (valid_q[TreeReadDelay-1]),
        .raddr(ctx_q[TreeReadDelay-1]),
        .rdata(level_rdata[l]),
        .we   (level_we),
        .waddr(update.ctx),
        .wdata(update.seen)
    );
  end

  // Merge with the cached levels of the same structure version
  logic               path_valid_q;
  fx_path_write_t     path_q;
  fx_path_write_t     path_d;
  logic               cached_ok;
  fx_search_publish_t meta_last;

  assign meta_last = meta_q[TreeReadDelay];
  assign cached_ok = tree_read.path.version == tree_read.tree.version;

  always_comb begin
    path_d.tree          = meta_last.tree;
    path_d.start_version = meta_last.start_version;
    path_d.start_busy    = meta_last.start_busy;
    for (int l = 0; l < PathLevels; l++) begin
      if (meta_last.visited[l]) begin
        path_d.levels[l] = level_rdata[l];
      end else if (cached_ok) begin
        path_d.levels[l] = tree_read.path.levels[l];
      end else begin
        path_d.levels[l] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_valid_q <= 1'b0;
    end else begin
      path_valid_q <= valid_q[TreeReadDelay];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[TreeReadDelay]) begin
      path_q <= path_d;
    end
  end

  assign path_write_valid = path_valid_q;
  assign path_write       = path_q;

endmodule

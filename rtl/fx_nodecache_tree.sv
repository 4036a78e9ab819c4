// Tree table and path cache. The table is in flops and has a read port each
// for the search, update and scan engines. Path entries sit in a one-port RAM
// with a valid bit per tree in flops, so a clear only drops the valid bit and
// can never be lost to a busy port. A path store that meets a search read in
// the same cycle is dropped, because it is only a hint, and the update and
// scan reads get the path only when the search engine leaves the RAM idle.
module fx_nodecache_tree
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                              search_cache_tree_read_valid,
    input  logic            [TreeIdWidth-1:0] search_cache_tree_read_tree,
    output fx_tree_read_t                     cache_search_tree_read,
    input  logic                              search_cache_path_write_valid,
    input  fx_path_write_t                    search_cache_path_write,
    input  logic                              upd_cache_tree_read_valid,
    input  logic            [TreeIdWidth-1:0] upd_cache_tree_read_tree,
    output fx_tree_read_t                     cache_upd_tree_read,
    input  logic                              scan_cache_tree_read_valid,
    input  logic            [TreeIdWidth-1:0] scan_cache_tree_read_tree,
    output fx_tree_read_t                     cache_scan_tree_read,
    input  logic                              upd_cache_tree_update_valid,
    input  fx_tree_update_t                   upd_cache_tree_update,
    input  logic                              scan_cache_tree_update_valid,
    input  fx_tree_update_t                   scan_cache_tree_update,
    input  logic                              fe_cache_tree_write_valid,
    input  logic            [TreeIdWidth-1:0] fe_cache_tree_sel,
    input  fx_tree_write_t                    fe_cache_tree_write,
    output fx_tree_entry_t                    cache_fe_tree_read,

    // Pin rule inputs of the line state
    output logic [NumTrees-1:0]                  tree_pin,
    output logic [NumTrees-1:0][HeightWidth-1:0] tree_height
);

  localparam int unsigned PathBits = $bits(fx_path_entry_t);

  fx_tree_entry_t table_q[NumTrees];
  logic [NumTrees-1:0] path_valid_q;
  logic read_valid_q;
  logic [TreeIdWidth-1:0] read_tree_q;
  logic [TreeIdWidth-1:0] fe_sel_q;
  fx_tree_read_t read_result_q;
  logic upd_read_valid_q;
  logic [TreeIdWidth-1:0] upd_read_tree_q;
  logic upd_read_path_q;
  fx_tree_read_t upd_result_q;
  logic scan_read_valid_q;
  logic [TreeIdWidth-1:0] scan_read_tree_q;
  logic scan_read_path_q;
  fx_tree_read_t scan_result_q;

  logic path_store;
  logic search_path_idle;
  logic upd_path_read;
  logic scan_path_read;
  logic path_ram_write;
  logic path_ram_ce;
  logic [TreeIdWidth-1:0] path_ram_addr;
  fx_path_entry_t path_ram_wdata;
  fx_path_entry_t path_ram_rdata;

  for (genvar tree = 0; tree < NumTrees; tree++) begin : g_pin
    assign tree_pin[tree] = table_q[tree].pin;
    assign tree_height[tree] = table_q[tree].height;
  end

  // Path store check
  assign path_store = search_cache_path_write_valid &&
      (table_q[search_cache_path_write.tree].version == search_cache_path_write.start_version) &&
      !search_cache_path_write.start_busy && (table_q[search_cache_path_write.tree].busy == '0);
  assign path_ram_write = path_store && !search_cache_tree_read_valid;

  // The update and scan engines do not use the path, so they read it only
  // when the search engine neither reads nor offers a path in the cycle
  assign search_path_idle = !search_cache_tree_read_valid && !search_cache_path_write_valid;
  assign upd_path_read = search_path_idle && upd_cache_tree_read_valid;
  assign scan_path_read = search_path_idle && !upd_cache_tree_read_valid &&
      scan_cache_tree_read_valid;

  assign path_ram_ce = search_cache_tree_read_valid || path_ram_write || upd_path_read ||
      scan_path_read;
  always_comb begin
    if (search_cache_tree_read_valid) begin
      path_ram_addr = search_cache_tree_read_tree;
    end else if (upd_path_read) begin
      path_ram_addr = upd_cache_tree_read_tree;
    end else if (scan_path_read) begin
      path_ram_addr = scan_cache_tree_read_tree;
    end else begin
      path_ram_addr = search_cache_path_write.tree;
    end
  end
  assign path_ram_wdata.version = search_cache_path_write.start_version;
  assign path_ram_wdata.levels  = search_cache_path_write.levels;

  fx_ram_sp #(
      .Depth(NumTrees),
      .Width(PathBits)
  ) u_path_ram (
      .clk  (clk),
      .ce   (path_ram_ce),
      .we   (path_ram_write),
      .addr (path_ram_addr),
      .wdata(path_ram_wdata),
      .rdata(path_ram_rdata)
  );

  // Table entries and path valid bits
  for (genvar tree = 0; tree < NumTrees; tree++) begin : g_tree
    logic update_here;
    logic publish_here;
    logic change_here;
    logic write_here;
    logic clear_here;
    // The tree field of the chosen change is already decoded
    /* verilator lint_off UNUSEDSIGNAL */
    fx_tree_update_t change;
    /* verilator lint_on UNUSEDSIGNAL */
    fx_tree_entry_t entry_next;

    // The dispatcher never lets both engines change one tree in a cycle
    assign update_here = upd_cache_tree_update_valid &&
        (upd_cache_tree_update.tree == TreeIdWidth'(tree));
    assign publish_here = scan_cache_tree_update_valid &&
        (scan_cache_tree_update.tree == TreeIdWidth'(tree));
    assign change_here = update_here || publish_here;
    assign change = publish_here ? scan_cache_tree_update : upd_cache_tree_update;
    assign write_here = fe_cache_tree_write_valid && (fe_cache_tree_sel == TreeIdWidth'(tree));
    assign clear_here = (change_here && change.begin_change) || write_here;

    always_comb begin
      entry_next = table_q[tree];
      if (change_here) begin
        if (change.set_root) begin
          entry_next.root   = change.root;
          entry_next.height = change.height;
        end
        entry_next.version = entry_next.version + VersionWidth'(change.begin_change);
        entry_next.busy = entry_next.busy + BusyWidth'(change.begin_change) -
            BusyWidth'(change.end_change);
      end
      if (write_here) begin
        entry_next.root = fe_cache_tree_write.root;
        entry_next.height = fe_cache_tree_write.height;
        entry_next.pin = fe_cache_tree_write.pin;
        entry_next.version = entry_next.version + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q[tree] <= '{root: NodeNone, height: '0, version: '0, busy: '0, pin: 1'b1};
      end else if (change_here || write_here) begin
        table_q[tree] <= entry_next;
      end
    end

    // A clear wins over a store in the same cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        path_valid_q[tree] <= 1'b0;
      end else if (clear_here) begin
        path_valid_q[tree] <= 1'b0;
      end else if (path_ram_write && (search_cache_path_write.tree == TreeIdWidth'(tree))) begin
        path_valid_q[tree] <= 1'b1;
      end
    end
  end

  // Tree read, two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_tree_q  <= '0;
    end else begin
      read_valid_q <= search_cache_tree_read_valid;
      if (search_cache_tree_read_valid) begin
        read_tree_q <= search_cache_tree_read_tree;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_result_q <= '0;
    end else if (read_valid_q) begin
      read_result_q.tree <= table_q[read_tree_q];
      read_result_q.path <= path_valid_q[read_tree_q] ? path_ram_rdata : '0;
    end
  end

  assign cache_search_tree_read = read_result_q;

  // Update and scan reads, two cycles, the path only if the RAM was theirs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_read_valid_q  <= 1'b0;
      upd_read_tree_q   <= '0;
      upd_read_path_q   <= 1'b0;
      scan_read_valid_q <= 1'b0;
      scan_read_tree_q  <= '0;
      scan_read_path_q  <= 1'b0;
    end else begin
      upd_read_valid_q  <= upd_cache_tree_read_valid;
      scan_read_valid_q <= scan_cache_tree_read_valid;
      if (upd_cache_tree_read_valid) begin
        upd_read_tree_q <= upd_cache_tree_read_tree;
        upd_read_path_q <= upd_path_read;
      end
      if (scan_cache_tree_read_valid) begin
        scan_read_tree_q <= scan_cache_tree_read_tree;
        scan_read_path_q <= scan_path_read;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_result_q <= '0;
    end else if (upd_read_valid_q) begin
      upd_result_q.tree <= table_q[upd_read_tree_q];
      upd_result_q.path <= (upd_read_path_q && path_valid_q[upd_read_tree_q]) ? path_ram_rdata : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_result_q <= '0;
    end else if (scan_read_valid_q) begin
      scan_result_q.tree <= table_q[scan_read_tree_q];
      scan_result_q.path <= (scan_read_path_q && path_valid_q[scan_read_tree_q]) ?
          path_ram_rdata : '0;
    end
  end

  assign cache_upd_tree_read  = upd_result_q;
  assign cache_scan_tree_read = scan_result_q;

  // Register view of the selected tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_sel_q <= '0;
    end else begin
      fe_sel_q <= fe_cache_tree_sel;
    end
  end

  assign cache_fe_tree_read = table_q[fe_sel_q];

endmodule

// Tree table and path cache. The table is in flops. Path entries sit in a
// one-port RAM with a valid bit per tree in flops, so a clear only drops the
// valid bit and can never be lost to a busy port. A path store that meets a
// tree read in the same cycle is dropped, because it is only a hint.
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
    input  logic                              upd_cache_tree_update_valid,
    input  fx_tree_update_t                   upd_cache_tree_update,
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

  logic path_store;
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
  assign path_ram_ce = search_cache_tree_read_valid || path_ram_write;
  assign path_ram_addr = search_cache_tree_read_valid ? search_cache_tree_read_tree :
      search_cache_path_write.tree;
  assign path_ram_wdata.version = search_cache_path_write.start_version;
  assign path_ram_wdata.levels = search_cache_path_write.levels;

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
    logic write_here;
    logic clear_here;
    fx_tree_entry_t entry_next;

    assign update_here = upd_cache_tree_update_valid &&
        (upd_cache_tree_update.tree == TreeIdWidth'(tree));
    assign write_here = fe_cache_tree_write_valid && (fe_cache_tree_sel == TreeIdWidth'(tree));
    assign clear_here = (update_here && upd_cache_tree_update.begin_change) || write_here;

    always_comb begin
      entry_next = table_q[tree];
      if (update_here) begin
        if (upd_cache_tree_update.set_root) begin
          entry_next.root   = upd_cache_tree_update.root;
          entry_next.height = upd_cache_tree_update.height;
        end
        entry_next.version = entry_next.version + VersionWidth'(upd_cache_tree_update.begin_change);
        entry_next.busy = entry_next.busy + BusyWidth'(upd_cache_tree_update.begin_change) -
            BusyWidth'(upd_cache_tree_update.end_change);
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
      end else if (update_here || write_here) begin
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

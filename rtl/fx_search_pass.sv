// Levels of the first pass of every INSERT and DELETE, kept for the update engine
module fx_search_pass
  import fx_pkg::*;
  import fx_search_pkg::*;
#(
    localparam int unsigned Rows = NumContexts * MaxHeight,
    localparam int unsigned RowWidth = $clog2(Rows),
    localparam int unsigned RowBits = $bits(fx_pass_level_t)
) (
    input logic clk,
    input logic rst_n,

    // Pass start and select stage
    input logic                                 start_fire,
    input logic              [  CtxIdWidth-1:0] start_ctx,
    input logic                                 update_valid,
    // Only the context and level fields of the select result are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_search_update_t                    update,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [VersionWidth-1:0] pass_start_version,
    input logic                                 pass_start_busy,
    input logic                                 pass_rooted,
    input logic              [  LevelWidth-1:0] pass_top,

    // Update engine
    output logic           [NumContexts-1:0] search_upd_pass_valid,
    input  logic                             upd_search_pass_read_valid,
    input  logic           [ CtxIdWidth-1:0] upd_search_pass_read_ctx,
    input  logic           [ LevelWidth-1:0] upd_search_pass_read_level,
    output fx_pass_level_t                   search_upd_pass_level
);

  logic                          write;
  logic           [RowWidth-1:0] write_row;
  fx_pass_level_t                write_level;
  logic                          leaf_done;

  assign write = update_valid && update.pass_write;
  assign write_row = {update.ctx, update.pass_level};
  assign leaf_done = write && (update.pass_level == '0);

  assign write_level.version = pass_start_version;
  assign write_level.busy = pass_start_busy;
  assign write_level.rooted = pass_rooted;
  assign write_level.top = pass_top;
  assign write_level.id = update.pass_id;
  assign write_level.index = update.pass_index;

  fx_ram_1r1w #(
      .Depth(Rows),
      .Width(RowBits)
  ) u_level_ram (
      .clk  (clk),
      .re   (upd_search_pass_read_valid),
      .raddr({upd_search_pass_read_ctx, upd_search_pass_read_level}),
      .rdata(search_upd_pass_level),
      .we   (write),
      .waddr(write_row),
      .wdata(write_level)
  );

  // A context's levels are complete once its leaf is written. Rows are not
  // reset, so the update engine reads none of a context without this flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_upd_pass_valid <= '0;
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (start_fire && (start_ctx == CtxIdWidth'(c))) begin
          search_upd_pass_valid[c] <= 1'b0;
        end else if (leaf_done && (update.ctx == CtxIdWidth'(c))) begin
          search_upd_pass_valid[c] <= 1'b1;
        end
      end
    end
  end

endmodule

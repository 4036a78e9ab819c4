// Result RAMs of the dispatcher, one per engine because all three can answer
// in one cycle. Retirement reads the three when it selects a context and
// takes the entry of the engine that finished it.
module fx_dispatch_result
  import fx_pkg::*;
  import fx_dispatch_pkg::*;
#(
    parameter  int unsigned Contexts = NumContexts,
    localparam int unsigned CtxWidth = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            search_disp_result_valid,
    input  fx_result_t                      search_disp_result,
    input  logic                            upd_disp_result_valid,
    input  fx_result_t                      upd_disp_result,
    input  logic                            scan_disp_result_valid,
    input  fx_result_t                      scan_disp_result,
    input  logic             [Contexts-1:0] ctx_scan,
    input  logic             [Contexts-1:0] ctx_upd_run,
    input  logic                            result_read,
    input  logic             [CtxWidth-1:0] result_read_ctx,
    output fx_result_entry_t                retire_result
);

  typedef logic [CtxWidth-1:0] ctx_id_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fx_result_entry_t entry_of(input fx_result_t result);
    return
    '{
        status: result.status,
        changed: result.changed,
        replaced: result.replaced,
        key: result.key,
        value: result.value
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  ctx_id_t search_result_ctx;
  ctx_id_t upd_result_ctx;
  ctx_id_t scan_result_ctx;
  logic result_from_scan_q;
  logic result_from_upd_q;

  assign search_result_ctx = CtxWidth'(search_disp_result.ctx);
  assign upd_result_ctx = CtxWidth'(upd_disp_result.ctx);
  assign scan_result_ctx = CtxWidth'(scan_disp_result.ctx);

  fx_result_entry_t search_result_rdata;
  fx_result_entry_t upd_result_rdata;
  fx_result_entry_t scan_result_rdata;

  fx_ram_1r1w #(
      .Depth(Contexts),
      .Width($bits(fx_result_entry_t))
  ) u_search_result (
      .clk  (clk),
      .re   (result_read),
      .raddr(result_read_ctx),
      .rdata(search_result_rdata),
      .we   (search_disp_result_valid),
      .waddr(search_result_ctx),
      .wdata(entry_of(search_disp_result))
  );

  fx_ram_1r1w #(
      .Depth(Contexts),
      .Width($bits(fx_result_entry_t))
  ) u_upd_result (
      .clk  (clk),
      .re   (result_read),
      .raddr(result_read_ctx),
      .rdata(upd_result_rdata),
      .we   (upd_disp_result_valid),
      .waddr(upd_result_ctx),
      .wdata(entry_of(upd_disp_result))
  );

  fx_ram_1r1w #(
      .Depth(Contexts),
      .Width($bits(fx_result_entry_t))
  ) u_scan_result (
      .clk  (clk),
      .re   (result_read),
      .raddr(result_read_ctx),
      .rdata(scan_result_rdata),
      .we   (scan_disp_result_valid),
      .waddr(scan_result_ctx),
      .wdata(entry_of(scan_disp_result))
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_from_scan_q <= 1'b0;
      result_from_upd_q  <= 1'b0;
    end else if (result_read) begin
      result_from_scan_q <= ctx_scan[result_read_ctx];
      result_from_upd_q  <= ctx_upd_run[result_read_ctx];
    end
  end

  always_comb begin
    if (result_from_scan_q) begin
      retire_result = scan_result_rdata;
    end else if (result_from_upd_q) begin
      retire_result = upd_result_rdata;
    end else begin
      retire_result = search_result_rdata;
    end
  end

endmodule

// Bound assertions of the dispatcher
module fx_dispatch_checker
  import fx_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fe_disp_op_valid,
    input fx_op_t                       fe_disp_op,
    input logic                         disp_fe_op_ready,
    input logic                         disp_fe_retire_valid,
    input fx_retire_t                   disp_fe_retire,
    input logic                         fe_disp_retire_ready,
    input logic                         fe_disp_halt,
    input logic                         disp_fe_idle,
    input logic                         disp_search_start_valid,
    input fx_start_t                    disp_search_start,
    input logic                         search_disp_start_ready,
    input logic                         search_disp_result_valid,
    input fx_result_t                   search_disp_result,
    input logic                         disp_search_result_ready,
    input logic       [NumContexts-1:0] ctx_valid_q,
    input logic       [NumContexts-1:0] ctx_hold_q,
    input logic       [NumContexts-1:0] ctx_started_q,
    input logic       [NumContexts-1:0] ctx_done_q,
    input logic       [NumContexts-1:0] row_q                   [NumContexts],
    input logic       [ CtxIdWidth-1:0] alloc_ctx_s0,
    input logic       [ CtxIdWidth-1:0] out_ctx_q,
    input logic                         sel_valid_q,
    input logic                         out_valid_q,
    input logic       [   CtxIdWidth:0] ring_count_q            [   NumRings]
);

  logic op_fire;
  logic start_fire;
  logic result_fire;
  logic retire_fire;
  int unsigned listed;

  assign op_fire = fe_disp_op_valid && disp_fe_op_ready;
  assign start_fire = disp_search_start_valid && search_disp_start_ready;
  assign result_fire = search_disp_result_valid && disp_search_result_ready;
  assign retire_fire = disp_fe_retire_valid && fe_disp_retire_ready;

  always_comb begin
    listed = 32'(sel_valid_q) + 32'(out_valid_q);
    for (int r = 0; r < NumRings; r++) begin
      listed += 32'(ring_count_q[r]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  a_start_stable :
  assert property (disp_search_start_valid && !search_disp_start_ready |=>
                   disp_search_start_valid && $stable(
      disp_search_start
  ));
  a_retire_stable :
  assert property (disp_fe_retire_valid && !fe_disp_retire_ready |=>
                   disp_fe_retire_valid && $stable(
      disp_fe_retire
  ));
  a_controls_known :
  assert property (!$isunknown(
      {disp_fe_op_ready, disp_fe_retire_valid, disp_search_start_valid, disp_fe_idle}
  ));
  a_halt_blocks_ops :
  assert property (fe_disp_halt |-> !disp_fe_op_ready);
  a_full_blocks_ops :
  assert property ((&ctx_valid_q) |-> !disp_fe_op_ready);

  // Context lifetime
  a_alloc_free :
  assert property (op_fire |-> !ctx_valid_q[alloc_ctx_s0]);
  a_start_once :
  assert property (start_fire |->
                   ctx_valid_q[disp_search_start.ctx] && !ctx_started_q[disp_search_start.ctx]);
  a_result_owed :
  assert property (result_fire |->
                   ctx_started_q[search_disp_result.ctx] && !ctx_done_q[search_disp_result.ctx]);
  a_free_once :
  assert property (retire_fire |-> ctx_valid_q[out_ctx_q] && ctx_done_q[out_ctx_q]);
  a_hold_in_use :
  assert property ((ctx_hold_q & ~ctx_valid_q) == '0);
  a_ring_lists :
  assert property (listed == 32'($countones(ctx_valid_q)));
  a_idle :
  assert property (disp_fe_idle == (ctx_valid_q == '0));

  // No row bit names a context without hazards, so every wait can be woken
  for (genvar i = 0; i < NumContexts; i++) begin : g_row
    a_row_names_holder :
    assert property ((row_q[i] & ~ctx_hold_q) == '0);
    a_row_in_use :
    assert property ((row_q[i] != '0) |-> ctx_valid_q[i] && !ctx_started_q[i]);
  end

endmodule

bind fx_dispatch fx_dispatch_checker u_fx_dispatch_checker (.*);

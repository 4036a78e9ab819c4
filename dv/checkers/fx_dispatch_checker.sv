// Bound assertions of the dispatcher
module fx_dispatch_checker
  import fx_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fe_disp_op_valid,
    input fx_op_t                          fe_disp_op,
    input logic                            disp_fe_op_ready,
    input logic                            disp_fe_retire_valid,
    input fx_retire_t                      disp_fe_retire,
    input logic                            fe_disp_retire_ready,
    input logic                            fe_disp_halt,
    input logic                            disp_fe_idle,
    input logic                            disp_search_start_valid,
    input fx_start_t                       disp_search_start,
    input logic                            search_disp_start_ready,
    input logic                            search_disp_result_valid,
    input fx_result_t                      search_disp_result,
    input logic                            disp_search_result_ready,
    input logic                            disp_upd_start_valid,
    input fx_upd_start_t                   disp_upd_start,
    input logic                            upd_disp_start_ready,
    input logic                            upd_disp_result_valid,
    input fx_result_t                      upd_disp_result,
    input logic                            disp_upd_result_ready,
    input logic                            disp_scan_start_valid,
    input fx_start_t                       disp_scan_start,
    input logic                            scan_disp_start_ready,
    input logic                            scan_disp_result_valid,
    input fx_result_t                      scan_disp_result,
    input logic                            disp_scan_result_ready,
    input logic          [NumContexts-1:0] ctx_valid_q,
    input logic          [NumContexts-1:0] ctx_hold_q,
    input logic          [NumContexts-1:0] ctx_started_q,
    input logic          [NumContexts-1:0] ctx_upd_wait_q,
    input logic          [NumContexts-1:0] ctx_upd_run_q,
    input logic          [NumContexts-1:0] ctx_done_q,
    input logic          [NumContexts-1:0] ctx_scan_q,
    input logic          [NumContexts-1:0] ctx_writer_q,
    input logic          [NumContexts-1:0] ctx_delete_q,
    input logic          [NumContexts-1:0] row_q                   [NumContexts],
    input logic          [ CtxIdWidth-1:0] alloc_ctx_s0,
    input logic          [ CtxIdWidth-1:0] release_ctx_s3,
    input logic                            retire_sel_valid,
    input logic          [   CtxIdWidth:0] retire_ring_count       [   NumRings]
);

  logic op_fire;
  logic search_start_fire;
  logic search_result_fire;
  logic upd_start_fire;
  logic upd_result_fire;
  logic scan_start_fire;
  logic scan_result_fire;
  logic retire_fire;
  logic [CtxIdWidth-1:0] search_result_ctx;
  int unsigned listed;

  assign op_fire = fe_disp_op_valid && disp_fe_op_ready;
  assign search_start_fire = disp_search_start_valid && search_disp_start_ready;
  assign search_result_fire = search_disp_result_valid && disp_search_result_ready;
  assign upd_start_fire = disp_upd_start_valid && upd_disp_start_ready;
  assign upd_result_fire = upd_disp_result_valid && disp_upd_result_ready;
  assign scan_start_fire = disp_scan_start_valid && scan_disp_start_ready;
  assign scan_result_fire = scan_disp_result_valid && disp_scan_result_ready;
  assign retire_fire = disp_fe_retire_valid && fe_disp_retire_ready;
  assign search_result_ctx = search_disp_result.ctx;

  always_comb begin
    listed = 32'(retire_sel_valid) + 32'(disp_fe_retire_valid);
    for (int r = 0; r < NumRings; r++) begin
      listed += 32'(retire_ring_count[r]);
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
  a_upd_start_stable :
  assert property (disp_upd_start_valid && !upd_disp_start_ready |=>
                   disp_upd_start_valid && $stable(
      disp_upd_start
  ));
  a_scan_start_stable :
  assert property (disp_scan_start_valid && !scan_disp_start_ready |=>
                   disp_scan_start_valid && $stable(
      disp_scan_start
  ));
  a_retire_stable :
  assert property (disp_fe_retire_valid && !fe_disp_retire_ready |=>
                   disp_fe_retire_valid && $stable(
      disp_fe_retire
  ));
  a_controls_known :
  assert property (!$isunknown(
      {
        disp_fe_op_ready,
        disp_fe_retire_valid,
        disp_search_start_valid,
        disp_upd_start_valid,
        disp_scan_start_valid,
        disp_search_result_ready,
        disp_upd_result_ready,
        disp_scan_result_ready,
        disp_fe_idle
      }
  ));
  a_halt_blocks_ops :
  assert property (fe_disp_halt |-> !disp_fe_op_ready);
  a_full_blocks_ops :
  assert property ((&ctx_valid_q) |-> !disp_fe_op_ready);

  // Routing by opcode
  a_search_route :
  assert property (disp_search_start_valid |-> fx_is_search_op(
      disp_search_start.opcode
  ) || (disp_search_start.opcode inside {OpInsert, OpDelete}));
  a_scan_route :
  assert property (disp_scan_start_valid |-> (disp_scan_start.opcode == OpScan) || fx_is_set_op(
      disp_scan_start.opcode
  ));
  a_upd_route :
  assert property (disp_upd_start_valid |->
                   (disp_upd_start.op.opcode inside {OpInsert, OpDelete}) &&
                   ((disp_upd_start.op.opcode == OpInsert) || disp_upd_start.found));

  // Context lifetime
  a_alloc_free :
  assert property (op_fire |-> !ctx_valid_q[alloc_ctx_s0]);
  a_start_once :
  assert property (search_start_fire |->
                   ctx_valid_q[disp_search_start.ctx] && !ctx_started_q[disp_search_start.ctx] &&
                   !ctx_scan_q[disp_search_start.ctx]);
  a_scan_start_once :
  assert property (scan_start_fire |->
                   ctx_valid_q[disp_scan_start.ctx] && !ctx_started_q[disp_scan_start.ctx] &&
                   ctx_scan_q[disp_scan_start.ctx]);
  a_upd_start_once :
  assert property (upd_start_fire |->
                   ctx_upd_wait_q[disp_upd_start.op.ctx] && ctx_writer_q[disp_upd_start.op.ctx] &&
                   !ctx_upd_run_q[disp_upd_start.op.ctx] && !ctx_done_q[disp_upd_start.op.ctx]);
  a_result_owed :
  assert property (search_result_fire |->
                   ctx_started_q[search_result_ctx] && !ctx_done_q[search_result_ctx] &&
                   !ctx_scan_q[search_result_ctx] && !ctx_upd_wait_q[search_result_ctx] &&
                   !ctx_upd_run_q[search_result_ctx]);
  a_upd_result_owed :
  assert property (upd_result_fire |->
                   ctx_upd_run_q[upd_disp_result.ctx] && !ctx_done_q[upd_disp_result.ctx]);
  a_scan_result_owed :
  assert property (scan_result_fire |->
                   ctx_started_q[scan_disp_result.ctx] && ctx_scan_q[scan_disp_result.ctx] &&
                   !ctx_done_q[scan_disp_result.ctx]);
  a_free_once :
  assert property (retire_fire |-> ctx_valid_q[release_ctx_s3] && ctx_done_q[release_ctx_s3]);
  a_hold_in_use :
  assert property ((ctx_hold_q & ~ctx_valid_q) == '0);
  a_pass_flags :
  assert property (((ctx_upd_wait_q & (ctx_upd_run_q | ctx_done_q | ~ctx_writer_q)) == '0) &&
                   ((ctx_upd_run_q & ~ctx_started_q) == '0));
  a_ring_lists :
  assert property (listed == 32'($countones(ctx_valid_q)));
  a_idle :
  assert property (disp_fe_idle == (ctx_valid_q == '0));

  // A DELETE of an absent key finishes with its lookup
  a_delete_absent_done :
  assert property (search_result_fire && ctx_delete_q[search_result_ctx] &&
                   (search_disp_result.status == StatusNotFound) |=>
                   ctx_done_q[$past(
      search_result_ctx
  )] && !ctx_upd_wait_q[$past(
      search_result_ctx
  )]);

  // No row bit names a context without hazards, so every wait can be woken
  for (genvar i = 0; i < NumContexts; i++) begin : g_row
    a_row_names_holder :
    assert property ((row_q[i] & ~ctx_hold_q) == '0);
    a_row_in_use :
    assert property ((row_q[i] != '0) |-> ctx_valid_q[i] && !ctx_started_q[i]);
  end

endmodule

bind fx_dispatch fx_dispatch_checker u_fx_dispatch_checker (.*);

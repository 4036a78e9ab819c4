// Bound assertions of the dispatcher
module fx_dispatch_checker
  import fx_pkg::*;
  import fx_order_pkg::*;
#(
    parameter  int unsigned Contexts      = NumContexts,
    parameter  int unsigned Rings         = NumRings,
    localparam int unsigned CtxWidth      = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned MarkNeedWidth = $clog2(EarmarkNodes * (Contexts + 1) + 1)
) (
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
    input logic                         disp_upd_start_valid,
    input fx_upd_start_t                disp_upd_start,
    input logic                         upd_disp_start_ready,
    input logic                         upd_disp_result_valid,
    input fx_result_t                   upd_disp_result,
    input logic                         disp_upd_result_ready,
    input logic                         disp_scan_start_valid,
    input fx_start_t                    disp_scan_start,
    input logic                         scan_disp_start_ready,
    input logic                         scan_disp_result_valid,
    input fx_result_t                   scan_disp_result,
    input logic                         disp_scan_result_ready,
    input logic     [PoolFreeWidth-1:0] mem_disp_pool_free,
    input logic                         mem_disp_pool_quiet,
    input logic                         scan_offer_read,
    input logic          [CtxWidth-1:0] scan_offer_ctx_next,
    input logic          [Contexts-1:0] ctx_valid_q,
    input logic          [Contexts-1:0] ctx_hold_q,
    input logic          [Contexts-1:0] ctx_started_q,
    input logic          [Contexts-1:0] ctx_upd_wait_q,
    input logic          [Contexts-1:0] ctx_upd_run_q,
    input logic          [Contexts-1:0] ctx_done_q,
    input logic          [Contexts-1:0] ctx_scan_q,
    input logic          [Contexts-1:0] ctx_writer_q,
    input logic          [Contexts-1:0] ctx_delete_q,
    input logic          [Contexts-1:0] ctx_gate_q,
    input logic          [Contexts-1:0] ctx_mark_q,
    input logic          [Contexts-1:0] ctx_alone_q,
    input logic          [  CtxWidth:0] mark_count_q,
    input logic     [MarkNeedWidth-1:0] mark_need_q,
    input logic          [Contexts-1:0] row_q                   [Contexts],
    input logic          [Contexts-1:0] older                   [Contexts],
    input fx_dispatch_pkg::fx_hazard_t  hazard_table_q          [Contexts],
    input logic          [CtxWidth-1:0] alloc_ctx_s0,
    input logic          [CtxWidth-1:0] release_ctx_s3,
    input logic                         retire_sel_valid,
    input logic          [  CtxWidth:0] retire_ring_count       [   Rings],
    input logic                         scan_offer_valid,
    input fx_start_t                    scan_offer,
    input logic                         scan_stage_ready,
    input logic          [Contexts-1:0] scan_start_onehot,
    input logic                         scan_out_valid_q,
    input fx_start_t                    scan_out_q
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
    for (int r = 0; r < Rings; r++) begin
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

  // Scan output register. The checker counts the offers taken and keeps the
  // record of the last one, so a lost, repeated or reordered start shows up
  // as a count other than the port's valid or a record that differs.
  logic scan_take;
  fx_start_t scan_taken_q;
  logic [1:0] scan_taken_count_q;
  logic [Contexts-1:0] scan_sent_q;

  assign scan_take = scan_offer_valid && scan_stage_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_taken_count_q <= '0;
      scan_sent_q <= '0;
    end else begin
      scan_taken_count_q <= scan_taken_count_q + 2'(scan_take) - 2'(scan_start_fire);
      scan_sent_q <= (scan_sent_q | (scan_start_fire ? (Contexts'(1) << disp_scan_start.ctx) : '0)) &
          ~(retire_fire ? (Contexts'(1) << release_ctx_s3) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (scan_take) begin
      scan_taken_q <= scan_offer;
    end
  end

  a_scan_port_flops :
  assert property ((disp_scan_start_valid == scan_out_valid_q) && (disp_scan_start === scan_out_q));
  a_scan_take_free :
  assert property (scan_stage_ready == (!scan_out_valid_q || scan_disp_start_ready));
  a_scan_onehot_take :
  assert property (scan_start_onehot == (scan_take ? (Contexts'(1) << scan_offer.ctx) : '0));
  a_scan_take_next :
  assert property (scan_take |=> disp_scan_start_valid && (disp_scan_start == $past(scan_offer)));
  a_scan_taken_count :
  assert property (scan_taken_count_q == 2'(disp_scan_start_valid));
  a_scan_in_order :
  assert property (scan_start_fire |-> disp_scan_start == scan_taken_q);
  a_scan_staged_kept :
  assert property (scan_out_valid_q |-> ctx_valid_q[disp_scan_start.ctx] &&
                   ctx_started_q[disp_scan_start.ctx] && !ctx_done_q[disp_scan_start.ctx]);

  // Context lifetime
  a_alloc_free :
  assert property (op_fire |-> !ctx_valid_q[alloc_ctx_s0]);
  a_start_once :
  assert property (search_start_fire |->
                   ctx_valid_q[disp_search_start.ctx] && !ctx_started_q[disp_search_start.ctx] &&
                   !ctx_scan_q[disp_search_start.ctx]);
  a_scan_take_once :
  assert property (scan_offer_valid && scan_stage_ready |->
                   ctx_valid_q[scan_offer.ctx] && !ctx_started_q[scan_offer.ctx] &&
                   ctx_scan_q[scan_offer.ctx]);
  a_scan_start_once :
  assert property (scan_start_fire |->
                   ctx_valid_q[disp_scan_start.ctx] && ctx_started_q[disp_scan_start.ctx] &&
                   ctx_scan_q[disp_scan_start.ctx] && !ctx_done_q[disp_scan_start.ctx] &&
                   !scan_sent_q[CtxWidth'(disp_scan_start.ctx)]);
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

  // Contexts in use, kept from the handshakes, and the conflicting older ops
  // that each one waits for by the conflict rule of the interface
  // specification. The dispatcher's own compare is not used here.
  logic [Contexts-1:0] in_use_q;
  logic [Contexts-1:0] alloc_onehot;
  logic [Contexts-1:0] release_onehot;
  logic [Contexts-1:0] waits_on_q[Contexts];
  logic [Contexts-1:0] waits_on_accept;
  access_t access_q[Contexts];
  logic [TagWidth-1:0] tag_q[Contexts];
  logic [RingIdWidth-1:0] ring_q[Contexts];
  int unsigned ring_seq_q[Contexts];
  int unsigned ring_accepted_q[Rings];
  int unsigned ring_retired_q[Rings];

  assign alloc_onehot   = op_fire ? (Contexts'(1) << alloc_ctx_s0) : '0;
  assign release_onehot = retire_fire ? (Contexts'(1) << release_ctx_s3) : '0;

  always_comb begin
    for (int j = 0; j < Contexts; j++) begin
      waits_on_accept[j] = in_use_q[j] && !release_onehot[j] &&
          accesses_conflict(access_q[j], access_of(fe_disp_op));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
      for (int i = 0; i < Contexts; i++) begin
        waits_on_q[i] <= '0;
      end
    end else begin
      in_use_q <= (in_use_q | alloc_onehot) & ~release_onehot;
      for (int i = 0; i < Contexts; i++) begin
        if (alloc_onehot[i]) begin
          waits_on_q[i] <= waits_on_accept;
        end else begin
          waits_on_q[i] <= waits_on_q[i] & ~release_onehot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire) begin
      access_q[alloc_ctx_s0] <= access_of(fe_disp_op);
      tag_q[alloc_ctx_s0] <= fe_disp_op.tag;
    end
  end

  // Ring order, as a sequence number per ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < Rings; r++) begin
        ring_accepted_q[r] <= 0;
        ring_retired_q[r]  <= 0;
      end
    end else begin
      if (op_fire) begin
        ring_accepted_q[fe_disp_op.ring] <= ring_accepted_q[fe_disp_op.ring] + 1;
      end
      if (retire_fire) begin
        ring_retired_q[disp_fe_retire.ring] <= ring_retired_q[disp_fe_retire.ring] + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire) begin
      ring_q[alloc_ctx_s0] <= fe_disp_op.ring;
      ring_seq_q[alloc_ctx_s0] <= ring_accepted_q[fe_disp_op.ring];
    end
  end

  // A conflicting op never starts before every older conflicting op retired
  a_order_search :
  assert property (search_start_fire |-> waits_on_q[CtxWidth'(disp_search_start.ctx)] == '0);
  a_order_scan :
  assert property (scan_start_fire |-> waits_on_q[CtxWidth'(disp_scan_start.ctx)] == '0);
  a_order_upd :
  assert property (upd_start_fire |-> waits_on_q[CtxWidth'(disp_upd_start.op.ctx)] == '0);

  // Each context is allocated only while free and freed once per allocation
  a_alloc_not_in_use :
  assert property (op_fire |-> !in_use_q[alloc_ctx_s0]);
  a_free_in_use :
  assert property (retire_fire |-> in_use_q[release_ctx_s3]);
  a_flags_in_use :
  assert property (ctx_valid_q == in_use_q);

  // Pool order. INSERTs and set operations consume nodes and DELETEs free
  // them. A consumer is scarce when it is a set operation or when an older
  // set operation is in use in the cycle after its accept. A scarce consumer
  // waits for every older pool user, and every pool user waits for each
  // older scarce consumer.
  logic [Contexts-1:0] pool_user_q;
  logic [Contexts-1:0] consumer_q;
  logic [Contexts-1:0] set_user_q;
  logic [Contexts-1:0] insert_q;
  logic [Contexts-1:0] delete_q;
  logic [Contexts-1:0] scarce_q;
  logic [Contexts-1:0] pool_waits_q[Contexts];
  logic [Contexts-1:0] ahead_q[Contexts];
  logic compare_valid_q;
  logic [CtxWidth-1:0] compare_ctx_q;
  logic [Contexts-1:0] compare_onehot;
  logic [Contexts-1:0] older_in_use;
  logic compare_scarce;

  assign compare_onehot = compare_valid_q ? (Contexts'(1) << compare_ctx_q) : '0;
  assign older_in_use = in_use_q & ~compare_onehot;
  assign compare_scarce = consumer_q[compare_ctx_q] &&
      (set_user_q[compare_ctx_q] || ((older_in_use & set_user_q) != '0));

  always_ff @(posedge clk) begin
    if (op_fire) begin
      pool_user_q[alloc_ctx_s0] <= !fe_disp_op.invalid &&
          (fe_disp_op.opcode inside {OpInsert, OpDelete, OpUnion, OpIntersect, OpDifference});
      consumer_q[alloc_ctx_s0] <= !fe_disp_op.invalid &&
          (fe_disp_op.opcode inside {OpInsert, OpUnion, OpIntersect, OpDifference});
      set_user_q[alloc_ctx_s0] <= !fe_disp_op.invalid && fx_is_set_op(fe_disp_op.opcode);
      insert_q[alloc_ctx_s0] <= !fe_disp_op.invalid && (fe_disp_op.opcode == OpInsert);
      delete_q[alloc_ctx_s0] <= !fe_disp_op.invalid && (fe_disp_op.opcode == OpDelete);
    end
    if (compare_valid_q) begin
      scarce_q[compare_ctx_q] <= compare_scarce;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      compare_ctx_q <= '0;
      for (int i = 0; i < Contexts; i++) begin
        pool_waits_q[i] <= '0;
        ahead_q[i] <= '0;
      end
    end else begin
      compare_valid_q <= op_fire;
      if (op_fire) begin
        compare_ctx_q <= alloc_ctx_s0;
      end
      for (int i = 0; i < Contexts; i++) begin
        if (compare_onehot[i]) begin
          pool_waits_q[i] <= (pool_user_q[i] ? (older_in_use & pool_user_q &
              (compare_scarce ? '1 : scarce_q)) : '0) & ~release_onehot;
        end else begin
          pool_waits_q[i] <= pool_waits_q[i] & ~release_onehot;
        end
        ahead_q[i] <= alloc_onehot[i] ? (in_use_q & ~release_onehot) :
            (ahead_q[i] & ~release_onehot);
      end
    end
  end

  // A set operation is offered to the scan engine only with the pool quiet
  a_set_quiet :
  assert property (scan_offer_read && set_user_q[scan_offer_ctx_next] |-> mem_disp_pool_quiet);

  a_pool_order_search :
  assert property (search_start_fire |-> pool_waits_q[CtxWidth'(disp_search_start.ctx)] == '0);
  a_pool_order_scan :
  assert property (scan_start_fire |-> pool_waits_q[CtxWidth'(disp_scan_start.ctx)] == '0);

  // Pool gate. An INSERT or DELETE that is not scarce enters the gate at its
  // compare, and its second pass starts only after a let-go. The rule is
  // checked at each change of the gate, earmark and alone flags, from the
  // state of the cycle before. A context that retires in a cycle counts as
  // retired for a let-go in that cycle, since both take effect at one edge.
  logic [Contexts-1:0] upd_result_onehot;
  logic [Contexts-1:0] unretired;
  logic [Contexts-1:0] gate_entry;
  logic [Contexts-1:0] older_gated;
  logic [Contexts-1:0] older_scarce;
  logic [Contexts-1:0] older_pool_user;
  logic [Contexts-1:0] may_let_go;
  logic [CtxWidth-1:0] upd_start_ctx;
  int unsigned marks_held;
  logic earmark_fits;
  logic alone_held;

  assign upd_result_onehot = upd_result_fire ? (Contexts'(1) << upd_disp_result.ctx) : '0;
  assign unretired = in_use_q & ~release_onehot;
  assign gate_entry = (compare_valid_q && pool_user_q[compare_ctx_q] && !compare_scarce) ?
      compare_onehot : '0;
  assign upd_start_ctx = CtxWidth'(disp_upd_start.op.ctx);
  assign marks_held = 32'($countones(ctx_mark_q));
  assign earmark_fits = 32'(mem_disp_pool_free) >= EarmarkNodes * (marks_held + 1);
  assign alone_held = (ctx_alone_q & unretired) != '0;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      older_gated[i] = (ctx_gate_q & ahead_q[i]) != '0;
      older_scarce[i] = (scarce_q & unretired & ahead_q[i]) != '0;
      older_pool_user[i] = (pool_user_q & unretired & ahead_q[i]) != '0;
      may_let_go[i] = ctx_gate_q[i] && !release_onehot[i] && !older_gated[i] &&
          ((scarce_q & in_use_q & ahead_q[i]) == '0) && ((ctx_alone_q & in_use_q) == '0) &&
          (delete_q[i] || earmark_fits || ((pool_user_q & in_use_q & ahead_q[i]) == '0));
    end
  end

  logic [Contexts-1:0] gate_last_q;
  logic [Contexts-1:0] mark_last_q;
  logic [Contexts-1:0] alone_last_q;
  logic [Contexts-1:0] release_last_q;
  logic [Contexts-1:0] upd_result_last_q;
  logic [Contexts-1:0] gate_entry_last_q;
  logic [Contexts-1:0] older_gated_last_q;
  logic [Contexts-1:0] older_scarce_last_q;
  logic [Contexts-1:0] older_pool_user_last_q;
  logic [Contexts-1:0] may_let_go_last_q;
  logic earmark_fits_last_q;
  logic alone_held_last_q;
  logic [Contexts-1:0] let_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_last_q <= '0;
      mark_last_q <= '0;
      alone_last_q <= '0;
      release_last_q <= '0;
      upd_result_last_q <= '0;
      gate_entry_last_q <= '0;
      older_gated_last_q <= '0;
      older_scarce_last_q <= '0;
      older_pool_user_last_q <= '0;
      may_let_go_last_q <= '0;
      earmark_fits_last_q <= 1'b0;
      alone_held_last_q <= 1'b0;
    end else begin
      gate_last_q <= ctx_gate_q;
      mark_last_q <= ctx_mark_q;
      alone_last_q <= ctx_alone_q;
      release_last_q <= release_onehot;
      upd_result_last_q <= upd_result_onehot;
      gate_entry_last_q <= gate_entry;
      older_gated_last_q <= older_gated;
      older_scarce_last_q <= older_scarce;
      older_pool_user_last_q <= older_pool_user;
      may_let_go_last_q <= may_let_go;
      earmark_fits_last_q <= earmark_fits;
      alone_held_last_q <= alone_held;
    end
  end

  // A gate that opens without a retirement is a let-go of the last cycle
  assign let_go = gate_last_q & ~ctx_gate_q & ~release_last_q;

  a_gate_entry :
  assert property ((ctx_gate_q & ~gate_last_q) == gate_entry_last_q);
  a_gate_in_use :
  assert property (((ctx_gate_q | ctx_mark_q | ctx_alone_q) & ~in_use_q) == '0);
  a_gate_blocks_update :
  assert property (upd_start_fire |-> !ctx_gate_q[upd_start_ctx]);

  // Let-go of the oldest gated op, one a cycle, never past an older scarce
  // op or beside an op that runs alone
  a_let_go_one :
  assert property ($countones(let_go) <= 1);
  a_let_go_oldest :
  assert property ((let_go & older_gated_last_q) == '0);
  a_let_go_after_scarce :
  assert property ((let_go & older_scarce_last_q) == '0);
  a_let_go_not_beside_alone :
  assert property ((let_go == '0) || !alone_held_last_q);

  // An INSERT is let go with an earmark when the free count covers nine
  // nodes for it and for each earmark held, and otherwise alone once every
  // older pool user has retired. A DELETE takes neither. An earmark ends at
  // the update result or at retirement, and the alone flag at retirement.
  a_mark_rule :
  assert property (ctx_mark_q == ((mark_last_q & ~upd_result_last_q & ~release_last_q) |
                                  (earmark_fits_last_q ? (let_go & insert_q) : '0)));
  a_alone_rule :
  assert property (ctx_alone_q == ((alone_last_q & ~release_last_q) |
                                   (earmark_fits_last_q ? '0 : (let_go & insert_q))));
  a_alone_serial :
  assert property (earmark_fits_last_q || ((let_go & insert_q & older_pool_user_last_q) == '0));
  a_alone_start_serial :
  assert property (upd_start_fire && ctx_alone_q[upd_start_ctx] |->
                   !older_pool_user[upd_start_ctx]);
  a_insert_start_let_go :
  assert property (upd_start_fire && insert_q[upd_start_ctx] |->
                   scarce_q[upd_start_ctx] || ctx_mark_q[upd_start_ctx] ||
                   ctx_alone_q[upd_start_ctx]);

  // Count of the earmarks held, and the free count that the next earmark needs
  a_mark_count :
  assert property (32'(mark_count_q) == marks_held);
  a_mark_need :
  assert property (32'(mark_need_q) == EarmarkNodes * (marks_held + 1));

  // The oldest gated op is let go as soon as the rule allows
  a_let_go_prompt :
  assert property ((may_let_go_last_q & ~let_go) == '0);

  // Retirement in ring order, with the record of the op that retires
  a_retire_ring_order :
  assert property (retire_fire |-> disp_fe_retire.ring == ring_q[release_ctx_s3] &&
                   ring_seq_q[release_ctx_s3] == ring_retired_q[disp_fe_retire.ring]);
  a_retire_tag :
  assert property (retire_fire |-> disp_fe_retire.tag == tag_q[release_ctx_s3]);

  // Entries in use have the shape of an accepted op: one class on tree_a, or
  // the reads and the write of a set operation
  function automatic logic hazard_legal(input fx_dispatch_pkg::fx_hazard_t hazard);
    return ((hazard.class_b == ClassNone) && (hazard.class_out == ClassNone) &&
            (hazard.class_a inside {ClassNone, ClassPointRead, ClassPointWrite, ClassTreeRead})) ||
        ((hazard.class_a == ClassTreeRead) && (hazard.class_b == ClassTreeRead) &&
         (hazard.class_out == ClassTreeWrite));
  endfunction

  for (genvar i = 0; i < Contexts; i++) begin : g_shape
    a_hazard_shape :
    assert property (ctx_valid_q[i] |-> hazard_legal(hazard_table_q[i]));
  end

  // No row bit names a context without hazards, so every wait can be woken,
  // and a row names only older contexts, so the oldest holder never waits
  for (genvar i = 0; i < Contexts; i++) begin : g_row
    a_row_names_holder :
    assert property ((row_q[i] & ~ctx_hold_q) == '0);
    a_row_older :
    assert property ((row_q[i] & ~older[i]) == '0);
    a_row_in_use :
    assert property ((row_q[i] != '0) |-> ctx_valid_q[i] && !ctx_started_q[i]);
  end

endmodule

bind fx_dispatch fx_dispatch_checker #(
    .Contexts(Contexts),
    .Rings   (Rings)
) u_fx_dispatch_checker (.*);

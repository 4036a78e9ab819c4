// Formal harness of the dispatcher at a reduced size
module fx_dispatch_formal
  import fx_pkg::*;
  import fx_order_pkg::*;
#(
    parameter  int unsigned Contexts   = 4,
    parameter  int unsigned Rings      = 2,
    parameter  int unsigned KeyValues  = 4,
    localparam int unsigned CtxWidth   = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned RingWidth  = (Rings > 1) ? $clog2(Rings) : 1,
    localparam int unsigned CountWidth = CtxWidth + 1
) (
    input logic                         clk,
    input logic                         fe_disp_op_valid,
    input fx_op_t                       fe_disp_op,
    input logic                         fe_disp_retire_ready,
    input logic                         fe_disp_halt,
    input logic       [TreeIdWidth-1:0] fe_disp_csn_tree,
    input logic                         search_disp_start_ready,
    input logic                         search_disp_result_valid,
    input fx_result_t                   search_disp_result,
    input logic                         upd_disp_start_ready,
    input logic                         upd_disp_result_valid,
    input fx_result_t                   upd_disp_result,
    input logic                         scan_disp_start_ready,
    input logic                         scan_disp_result_valid,
    input fx_result_t                   scan_disp_result,
    input logic     [PoolFreeWidth-1:0] mem_disp_pool_free,
    input logic                         mem_disp_pool_quiet,
    input logic                         pick_older,
    input logic                         pick_younger
);

  typedef logic [Contexts-1:0] ctx_mask_t;
  typedef logic [CtxWidth-1:0] ctx_id_t;
  typedef logic [CountWidth-1:0] count_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic disp_fe_op_ready;
  logic disp_fe_retire_valid;
  fx_retire_t disp_fe_retire;
  logic disp_fe_idle;
  logic [CsnWidth-1:0] disp_fe_csn;
  logic disp_search_start_valid;
  fx_start_t disp_search_start;
  logic disp_search_result_ready;
  logic disp_upd_start_valid;
  fx_upd_start_t disp_upd_start;
  logic disp_upd_result_ready;
  logic disp_scan_start_valid;
  fx_start_t disp_scan_start;
  logic disp_scan_result_ready;

  fx_dispatch #(
      .Contexts(Contexts),
      .Rings   (Rings)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .fe_disp_op_valid        (fe_disp_op_valid),
      .fe_disp_op              (fe_disp_op),
      .disp_fe_op_ready        (disp_fe_op_ready),
      .disp_fe_retire_valid    (disp_fe_retire_valid),
      .disp_fe_retire          (disp_fe_retire),
      .fe_disp_retire_ready    (fe_disp_retire_ready),
      .fe_disp_halt            (fe_disp_halt),
      .disp_fe_idle            (disp_fe_idle),
      .fe_disp_csn_tree        (fe_disp_csn_tree),
      .disp_fe_csn             (disp_fe_csn),
      .disp_search_start_valid (disp_search_start_valid),
      .disp_search_start       (disp_search_start),
      .search_disp_start_ready (search_disp_start_ready),
      .search_disp_result_valid(search_disp_result_valid),
      .search_disp_result      (search_disp_result),
      .disp_search_result_ready(disp_search_result_ready),
      .disp_upd_start_valid    (disp_upd_start_valid),
      .disp_upd_start          (disp_upd_start),
      .upd_disp_start_ready    (upd_disp_start_ready),
      .upd_disp_result_valid   (upd_disp_result_valid),
      .upd_disp_result         (upd_disp_result),
      .disp_upd_result_ready   (disp_upd_result_ready),
      .disp_scan_start_valid   (disp_scan_start_valid),
      .disp_scan_start         (disp_scan_start),
      .scan_disp_start_ready   (scan_disp_start_ready),
      .scan_disp_result_valid  (scan_disp_result_valid),
      .scan_disp_result        (scan_disp_result),
      .disp_scan_result_ready  (disp_scan_result_ready),
      .mem_disp_pool_free      (mem_disp_pool_free),
      .mem_disp_pool_quiet     (mem_disp_pool_quiet)
  );

  // Handshakes
  logic accept;
  logic search_start_fire;
  logic upd_start_fire;
  logic scan_start_fire;
  logic retire_fire;
  ctx_id_t alloc_ctx;
  ctx_id_t release_ctx;
  ctx_mask_t alloc_onehot;
  ctx_mask_t release_onehot;
  ctx_mask_t search_start_onehot;
  ctx_mask_t upd_start_onehot;
  ctx_mask_t scan_start_onehot;
  ctx_mask_t search_result_onehot;
  ctx_mask_t upd_result_onehot;
  ctx_mask_t scan_result_onehot;

  assign accept = fe_disp_op_valid && disp_fe_op_ready;
  assign search_start_fire = disp_search_start_valid && search_disp_start_ready;
  assign upd_start_fire = disp_upd_start_valid && upd_disp_start_ready;
  assign scan_start_fire = disp_scan_start_valid && scan_disp_start_ready;
  assign retire_fire = disp_fe_retire_valid && fe_disp_retire_ready;

  // The context that an accepted op takes and the one that a retirement frees
  assign alloc_ctx = u_dut.alloc_ctx_s0;
  assign release_ctx = u_dut.release_ctx_s3;

  assign alloc_onehot = accept ? (ctx_mask_t'(1) << alloc_ctx) : '0;
  assign release_onehot = retire_fire ? (ctx_mask_t'(1) << release_ctx) : '0;
  assign search_start_onehot = search_start_fire ? (ctx_mask_t'(1) << disp_search_start.ctx) : '0;
  assign upd_start_onehot = upd_start_fire ? (ctx_mask_t'(1) << disp_upd_start.op.ctx) : '0;
  assign scan_start_onehot = scan_start_fire ? (ctx_mask_t'(1) << disp_scan_start.ctx) : '0;
  assign search_result_onehot = search_disp_result_valid ?
      (ctx_mask_t'(1) << search_disp_result.ctx) : '0;
  assign upd_result_onehot = upd_disp_result_valid ? (ctx_mask_t'(1) << upd_disp_result.ctx) : '0;
  assign scan_result_onehot = scan_disp_result_valid ?
      (ctx_mask_t'(1) << scan_disp_result.ctx) : '0;

  // Results owed by each engine, from the start handshakes
  ctx_mask_t search_owed_q;
  ctx_mask_t upd_owed_q;
  ctx_mask_t scan_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_owed_q <= '0;
      upd_owed_q <= '0;
      scan_owed_q <= '0;
    end else begin
      search_owed_q <= (search_owed_q | search_start_onehot) & ~search_result_onehot;
      upd_owed_q <= (upd_owed_q | upd_start_onehot) & ~upd_result_onehot;
      scan_owed_q <= (scan_owed_q | scan_start_onehot) & ~scan_result_onehot;
    end
  end

  // Port rules of the environment. Keys and tags are narrowed to a few
  // values, which loses no behaviour because they are only compared and copied.
  always_comb begin
    if (rst_n) begin
      assume (fe_disp_op.ring < RingIdWidth'(Rings));
      assume (fe_disp_op.key < KeyWidth'(KeyValues));
      assume (fe_disp_op.tag < TagWidth'(2));
      if (search_disp_result_valid) begin
        assume (search_disp_result.ctx < CtxIdWidth'(Contexts));
        assume (search_owed_q[CtxWidth'(search_disp_result.ctx)]);
      end
      if (upd_disp_result_valid) begin
        assume (upd_disp_result.ctx < CtxIdWidth'(Contexts));
        assume (upd_owed_q[CtxWidth'(upd_disp_result.ctx)]);
      end
      if (scan_disp_result_valid) begin
        assume (scan_disp_result.ctx < CtxIdWidth'(Contexts));
        assume (scan_owed_q[CtxWidth'(scan_disp_result.ctx)]);
      end
    end
  end

  // Contexts in use, from the accept and retire handshakes
  ctx_mask_t in_use_q;
  count_t ring_in_flight_q[Rings];
  count_t retire_ring_in_flight;
  logic [RingIdWidth-1:0] retire_ring;

  assign retire_ring = disp_fe_retire.ring;
  assign retire_ring_in_flight = ring_in_flight_q[retire_ring[RingWidth-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
      for (int r = 0; r < Rings; r++) begin
        ring_in_flight_q[r] <= '0;
      end
    end else begin
      in_use_q <= (in_use_q | alloc_onehot) & ~release_onehot;
      for (int r = 0; r < Rings; r++) begin
        if ((accept && (fe_disp_op.ring == RingIdWidth'(r))) !=
            (retire_fire && (retire_ring == RingIdWidth'(r)))) begin
          ring_in_flight_q[r] <= (accept && (fe_disp_op.ring == RingIdWidth'(r))) ?
              (ring_in_flight_q[r] + 1'b1) : (ring_in_flight_q[r] - 1'b1);
        end
      end
    end
  end

  // Two tracked ops, an older and a younger one chosen freely at their accepts
  logic older_valid_q;
  ctx_id_t older_ctx_q;
  access_t older_access_q;
  logic [RingIdWidth-1:0] older_ring_q;
  logic [TagWidth-1:0] older_tag_q;
  count_t older_ahead_q;
  logic younger_valid_q;
  ctx_id_t younger_ctx_q;
  logic younger_conflict_q;
  access_t younger_access_q;
  logic older_retires;
  logic younger_retires;
  logic ring_retires_ahead;

  assign older_retires = older_valid_q && retire_fire && (release_ctx == older_ctx_q);
  assign younger_retires = younger_valid_q && retire_fire && (release_ctx == younger_ctx_q);
  assign ring_retires_ahead = older_valid_q && retire_fire && (retire_ring == older_ring_q) &&
      !older_retires;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_valid_q <= 1'b0;
      older_ctx_q <= '0;
      older_ahead_q <= '0;
      younger_valid_q <= 1'b0;
      younger_ctx_q <= '0;
      younger_conflict_q <= 1'b0;
    end else begin
      if (accept && pick_older && !older_valid_q && !younger_valid_q) begin
        older_valid_q <= 1'b1;
        older_ctx_q <= alloc_ctx;
        older_access_q <= access_of(fe_disp_op);
        older_ring_q <= fe_disp_op.ring;
        older_tag_q <= fe_disp_op.tag;
        older_ahead_q <= ring_in_flight_q[fe_disp_op.ring[RingWidth-1:0]] -
            ((retire_fire && (retire_ring == fe_disp_op.ring)) ? count_t'(1) : count_t'(0));
      end else if (older_retires) begin
        older_valid_q <= 1'b0;
      end else if (ring_retires_ahead) begin
        older_ahead_q <= older_ahead_q - 1'b1;
      end
      if (accept && pick_younger && older_valid_q && !older_retires && !younger_valid_q) begin
        younger_valid_q <= 1'b1;
        younger_ctx_q <= alloc_ctx;
        younger_conflict_q <= accesses_conflict(older_access_q, access_of(fe_disp_op));
        younger_access_q <= access_of(fe_disp_op);
      end else if (younger_retires) begin
        younger_valid_q <= 1'b0;
      end
    end
  end

  // Pool order of the two tracked ops. INSERTs and set operations consume
  // nodes and DELETEs free them. A consumer is scarce when it is a set
  // operation or when a set operation is in use in the cycle after its
  // accept. Two pool users wait for each other when either is scarce.
  ctx_mask_t set_in_use_q;
  logic older_pool_q;
  logic older_consumer_q;
  logic older_set_q;
  logic older_scarce_q;
  logic younger_pool_q;
  logic younger_consumer_q;
  logic younger_set_q;
  logic younger_scarce_q;
  logic older_compare_q;
  logic younger_compare_q;
  logic younger_compared_q;
  logic accept_pool;
  logic accept_consumer;
  logic accept_set;
  logic younger_pool_conflict;

  function automatic logic scarce_now(input logic consumer, input logic set_op,
                                      input ctx_id_t ctx);
    return consumer && (set_op || ((set_in_use_q & ~(ctx_mask_t'(1) << ctx)) != '0));
  endfunction

  assign accept_set = !fe_disp_op.invalid && fx_is_set_op(fe_disp_op.opcode);
  assign accept_consumer = accept_set || (!fe_disp_op.invalid && (fe_disp_op.opcode == OpInsert));
  assign accept_pool = accept_consumer || (!fe_disp_op.invalid && (fe_disp_op.opcode == OpDelete));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_in_use_q <= '0;
      older_compare_q <= 1'b0;
      younger_compare_q <= 1'b0;
      younger_compared_q <= 1'b0;
    end else begin
      set_in_use_q <= (set_in_use_q | (accept_set ? alloc_onehot : '0)) & ~release_onehot;
      older_compare_q <= accept && pick_older && !older_valid_q && !younger_valid_q;
      younger_compare_q <= accept && pick_younger && older_valid_q && !older_retires &&
          !younger_valid_q;
      if (younger_compare_q) begin
        younger_compared_q <= 1'b1;
      end else if (accept && pick_younger && older_valid_q && !older_retires && !younger_valid_q) begin
        younger_compared_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && pick_older && !older_valid_q && !younger_valid_q) begin
      older_pool_q <= accept_pool;
      older_consumer_q <= accept_consumer;
      older_set_q <= accept_set;
    end
    if (accept && pick_younger && older_valid_q && !older_retires && !younger_valid_q) begin
      younger_pool_q <= accept_pool;
      younger_consumer_q <= accept_consumer;
      younger_set_q <= accept_set;
    end
    if (older_compare_q) begin
      older_scarce_q <= scarce_now(older_consumer_q, older_set_q, older_ctx_q);
    end
    if (younger_compare_q) begin
      younger_scarce_q <= scarce_now(younger_consumer_q, younger_set_q, younger_ctx_q);
    end
  end

  assign younger_pool_conflict = younger_valid_q && younger_compared_q && older_valid_q &&
      older_pool_q && younger_pool_q && (older_scarce_q || younger_scarce_q);

  // Pool gate of every context. An INSERT or DELETE that is not scarce
  // enters the gate at its compare and may start its second pass only once
  // the dispatcher lets it go. The harness keeps the kind, age and
  // scarceness of each context from the ports, and checks each change of the
  // gate, earmark and alone flags against the rule one cycle later.
  ctx_mask_t insert_q;
  ctx_mask_t delete_q;
  ctx_mask_t pool_user_q;
  ctx_mask_t scarce_q;
  ctx_mask_t ahead_q[Contexts];
  logic compare_valid_q;
  ctx_id_t compare_ctx_q;
  ctx_mask_t compare_onehot;
  logic compare_scarce;
  ctx_mask_t gate_entry;
  ctx_mask_t gate_flags;
  ctx_mask_t mark_flags;
  ctx_mask_t alone_flags;
  ctx_mask_t upd_result_fire_onehot;
  ctx_mask_t unretired;
  int unsigned marks_held;
  logic earmark_fits;
  logic alone_held;
  ctx_mask_t older_gated;
  ctx_mask_t older_scarce;
  ctx_mask_t older_pool_user;
  ctx_mask_t may_let_go;

  assign gate_flags = u_dut.ctx_gate_q;
  assign mark_flags = u_dut.ctx_mark_q;
  assign alone_flags = u_dut.ctx_alone_q;
  assign upd_result_fire_onehot = disp_upd_result_ready ? upd_result_onehot : '0;
  assign compare_onehot = compare_valid_q ? (ctx_mask_t'(1) << compare_ctx_q) : '0;
  assign compare_scarce = compare_valid_q && (set_in_use_q[compare_ctx_q] ||
      (insert_q[compare_ctx_q] && ((set_in_use_q & ~compare_onehot) != '0)));
  assign gate_entry = (compare_valid_q && pool_user_q[compare_ctx_q] && !compare_scarce) ?
      compare_onehot : '0;

  // A context that retires in a cycle counts as retired for a let-go in
  // that cycle, because the let-go takes effect at the same clock edge.
  assign unretired = in_use_q & ~release_onehot;
  assign marks_held = 32'($countones(mark_flags));
  assign earmark_fits = 32'(mem_disp_pool_free) >= EarmarkNodes * (marks_held + 1);
  assign alone_held = (alone_flags & unretired) != '0;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      older_gated[i] = (gate_flags & ahead_q[i]) != '0;
      older_scarce[i] = (scarce_q & unretired & ahead_q[i]) != '0;
      older_pool_user[i] = (pool_user_q & unretired & ahead_q[i]) != '0;
      may_let_go[i] = gate_flags[i] && !release_onehot[i] && !older_gated[i] &&
          ((scarce_q & in_use_q & ahead_q[i]) == '0) && ((alone_flags & in_use_q) == '0) &&
          (delete_q[i] || earmark_fits || ((pool_user_q & in_use_q & ahead_q[i]) == '0));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_q <= '0;
      delete_q <= '0;
      pool_user_q <= '0;
      scarce_q <= '0;
      compare_valid_q <= 1'b0;
      compare_ctx_q <= '0;
      for (int i = 0; i < Contexts; i++) begin
        ahead_q[i] <= '0;
      end
    end else begin
      compare_valid_q <= accept;
      if (accept) begin
        compare_ctx_q <= alloc_ctx;
        insert_q[alloc_ctx] <= !fe_disp_op.invalid && (fe_disp_op.opcode == OpInsert);
        delete_q[alloc_ctx] <= !fe_disp_op.invalid && (fe_disp_op.opcode == OpDelete);
        pool_user_q[alloc_ctx] <= accept_pool;
      end
      if (compare_valid_q) begin
        scarce_q[compare_ctx_q] <= compare_scarce;
      end
      for (int i = 0; i < Contexts; i++) begin
        ahead_q[i] <= alloc_onehot[i] ? unretired : (ahead_q[i] & ~release_onehot);
      end
    end
  end

  // State of the last cycle
  ctx_mask_t gate_last_q;
  ctx_mask_t mark_last_q;
  ctx_mask_t alone_last_q;
  ctx_mask_t release_last_q;
  ctx_mask_t upd_result_last_q;
  ctx_mask_t gate_entry_last_q;
  ctx_mask_t older_gated_last_q;
  ctx_mask_t older_scarce_last_q;
  ctx_mask_t older_pool_user_last_q;
  ctx_mask_t may_let_go_last_q;
  logic earmark_fits_last_q;
  logic alone_held_last_q;
  ctx_mask_t let_go;

  always_ff @(posedge clk) begin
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
      gate_last_q <= gate_flags;
      mark_last_q <= mark_flags;
      alone_last_q <= alone_flags;
      release_last_q <= release_onehot;
      upd_result_last_q <= upd_result_fire_onehot;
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
  assign let_go = gate_last_q & ~gate_flags & ~release_last_q;

  // Properties
  logic younger_starts;

  assign younger_starts = younger_valid_q &&
      (search_start_onehot[younger_ctx_q] || scan_start_onehot[younger_ctx_q] ||
       u_dut.scan_start_onehot[younger_ctx_q] || upd_start_onehot[younger_ctx_q]);

  always_comb begin
    if (rst_n) begin
      // A conflicting younger op waits for the older one to retire
      if (younger_valid_q && younger_conflict_q && older_valid_q) begin
        order : assert (!younger_starts);
      end

      // So does a younger pool user when either of the two is scarce, and a
      // set operation is offered to the scan engine only with the pool quiet
      if (younger_pool_conflict) begin
        pool_order : assert (!younger_starts);
      end
      if (u_dut.scan_offer_read && set_in_use_q[u_dut.scan_offer_ctx_next]) begin
        set_quiet : assert (mem_disp_pool_quiet);
      end

      // The pool gate. Every INSERT or DELETE that is not scarce enters it at
      // its compare, and no gated op starts its second pass.
      gate_entry_rule : assert ((gate_flags & ~gate_last_q) == gate_entry_last_q);
      gate_flags_in_use : assert (((gate_flags | mark_flags | alone_flags) & ~in_use_q) == '0);
      if (upd_start_fire) begin
        gate_blocks_update : assert (!gate_flags[disp_upd_start.op.ctx]);
      end

      // Let-go of the oldest gated op, one a cycle, never past an older
      // scarce op or beside an op that runs alone
      let_go_one : assert ($countones(let_go) <= 1);
      let_go_oldest : assert ((let_go & older_gated_last_q) == '0);
      let_go_after_scarce : assert ((let_go & older_scarce_last_q) == '0);
      let_go_not_beside_alone : assert ((let_go == '0) || !alone_held_last_q);

      // An INSERT is let go with an earmark when the free count of that cycle
      // covers nine nodes for it and for every earmark held, and otherwise
      // alone, only once every older pool user has retired. A DELETE takes
      // neither. Earmarks end at the update result or at retirement.
      mark_rule :
      assert (mark_flags == ((mark_last_q & ~upd_result_last_q & ~release_last_q) |
                             (earmark_fits_last_q ? (let_go & insert_q) : '0)));
      alone_rule :
      assert (alone_flags == ((alone_last_q & ~release_last_q) |
                              (earmark_fits_last_q ? '0 : (let_go & insert_q))));
      alone_serial :
      assert (earmark_fits_last_q || ((let_go & older_pool_user_last_q) & insert_q) == '0);
      if (upd_start_fire && alone_flags[disp_upd_start.op.ctx]) begin
        alone_start_serial : assert (!older_pool_user[disp_upd_start.op.ctx]);
      end

      // Count of the earmarks held, and the free count that the next one needs
      mark_count : assert (32'(u_dut.mark_count_q) == marks_held);
      mark_need : assert (32'(u_dut.mark_need_q) == EarmarkNodes * (marks_held + 1));

      // The oldest gated op is let go as soon as the rule allows
      let_go_prompt : assert ((may_let_go_last_q & ~let_go) == '0);

      // Each context is freed exactly once per allocation
      if (accept) begin
        alloc_free : assert (!in_use_q[alloc_ctx]);
      end
      if (retire_fire) begin
        free_in_use : assert (in_use_q[release_ctx]);
      end
      flags_in_use : assert (u_dut.ctx_valid_q == in_use_q);
      if (in_use_q == '1) begin
        full_blocks : assert (!disp_fe_op_ready);
      end

      // Starts only of contexts in use
      if (disp_search_start_valid) begin
        search_start_range : assert (disp_search_start.ctx < CtxIdWidth'(Contexts));
      end
      if (disp_scan_start_valid) begin
        scan_start_range : assert (disp_scan_start.ctx < CtxIdWidth'(Contexts));
      end
      if (disp_upd_start_valid) begin
        upd_start_range : assert (disp_upd_start.op.ctx < CtxIdWidth'(Contexts));
      end
      if (search_start_fire || scan_start_fire || upd_start_fire) begin
        start_in_use :
        assert (((search_start_onehot | scan_start_onehot | upd_start_onehot) & ~in_use_q) == '0);
      end

      // Retirement in ring order, with the record of the op that retires
      if (retire_fire) begin
        retire_counted : assert (retire_ring < RingIdWidth'(Rings) && retire_ring_in_flight != '0);
      end
      if (ring_retires_ahead) begin
        retire_behind : assert (older_ahead_q != '0);
      end
      if (older_retires) begin
        retire_order : assert (older_ahead_q == '0);
        retire_record :
        assert ((retire_ring == older_ring_q) && (disp_fe_retire.tag == older_tag_q));
      end
    end
  end

  // Reachability of the ordering cases
  always_comb begin
    if (rst_n) begin
      conflict_tracked : cover (younger_valid_q && younger_conflict_q && older_retires);
      conflict_started :
      cover (younger_valid_q && younger_conflict_q && !older_valid_q && younger_starts);
      all_in_use : cover (in_use_q == '1 && retire_fire);
      pool_tracked : cover (younger_pool_conflict && !younger_conflict_q && older_retires);
      let_go_marked : cover ((let_go & insert_q & mark_flags) != '0 && marks_held > 1);
      let_go_alone : cover ((let_go & alone_flags) != '0 && $countones(in_use_q) > 1);
      let_go_delete : cover ((let_go & delete_q) != '0 && (gate_flags != '0));
      insert_waits :
      cover (!earmark_fits_last_q && !alone_held_last_q &&
             ((gate_last_q & gate_flags & insert_q & ~release_last_q & ~older_gated_last_q &
               ~older_scarce_last_q & older_pool_user_last_q) != '0));
      marked_update : cover (upd_start_fire && mark_flags[disp_upd_start.op.ctx]);
      alone_update : cover (upd_start_fire && alone_flags[disp_upd_start.op.ctx]);
    end
  end

  // Helper invariants for the induction. They tie the harness's records to
  // the dispatcher's state and are proved like every other assertion.
  function automatic fx_class_e class_of(input use_e access_use);
    case (access_use)
      UsePointRead: return ClassPointRead;
      UsePointWrite: return ClassPointWrite;
      UseTreeRead: return ClassTreeRead;
      UseTreeWrite: return ClassTreeWrite;
      default: return ClassNone;
    endcase
  endfunction

  function automatic logic entry_matches(input access_t access, input ctx_id_t ctx);
    fx_dispatch_pkg::fx_hazard_t hazard;
    hazard = u_dut.hazard_table_q[ctx];
    return (u_dut.key_table_q[ctx] == access.key) && (hazard.tree_a == access.tree_a) &&
        (hazard.tree_b == access.tree_b) && (hazard.tree_out == access.tree_out) &&
        (hazard.class_a == class_of(
        access.use_a
    )) && (hazard.class_b == class_of(
        access.use_b
    )) && (hazard.class_out == class_of(
        access.use_out
    ));
  endfunction

  // Shapes that accepted ops can have: no class, one class on tree_a, or
  // the set operation's reads of tree_a and tree_b and write of tree_out
  function automatic logic access_legal(input access_t access);
    return ((access.use_b == UseNone) && (access.use_out == UseNone) &&
            (access.use_a inside {UseNone, UsePointRead, UsePointWrite, UseTreeRead})) ||
        ((access.use_a == UseTreeRead) && (access.use_b == UseTreeRead) &&
         (access.use_out == UseTreeWrite));
  endfunction

  function automatic logic hazard_legal(input fx_dispatch_pkg::fx_hazard_t hazard);
    return ((hazard.class_b == ClassNone) && (hazard.class_out == ClassNone) &&
            (hazard.class_a inside {ClassNone, ClassPointRead, ClassPointWrite, ClassTreeRead})) ||
        ((hazard.class_a == ClassTreeRead) && (hazard.class_b == ClassTreeRead) &&
         (hazard.class_out == ClassTreeWrite));
  endfunction

  logic hazards_legal;

  always_comb begin
    hazards_legal = 1'b1;
    for (int i = 0; i < Contexts; i++) begin
      if (u_dut.ctx_valid_q[i] && !hazard_legal(u_dut.hazard_table_q[i])) begin
        hazards_legal = 1'b0;
      end
    end
  end

  ctx_mask_t s1_onehot;
  ctx_mask_t s2_onehot;
  ctx_mask_t valid_flags;
  ctx_mask_t hold_flags;
  ctx_mask_t started_flags;
  ctx_mask_t done_flags;
  ctx_mask_t scan_flags;
  ctx_mask_t upd_wait_flags;
  ctx_mask_t upd_run_flags;
  logic younger_waiting;

  assign valid_flags = u_dut.ctx_valid_q;
  assign hold_flags = u_dut.ctx_hold_q;
  assign started_flags = u_dut.ctx_started_q;
  assign done_flags = u_dut.ctx_done_q;
  assign scan_flags = u_dut.ctx_scan_q;
  assign upd_wait_flags = u_dut.ctx_upd_wait_q;
  assign upd_run_flags = u_dut.ctx_upd_run_q;

  // Context whose scan start waits in the scan output register
  ctx_mask_t scan_staged;

  assign scan_staged =
      u_dut.scan_out_valid_q ? (ctx_mask_t'(1) << CtxWidth'(u_dut.scan_out_q.ctx)) : '0;
  assign s1_onehot = u_dut.s1_valid_q ? (ctx_mask_t'(1) << u_dut.s1_ctx_q) : '0;
  assign s2_onehot = u_dut.s2_valid_q ? (ctx_mask_t'(1) << u_dut.s2_ctx_q) : '0;

  // The op that an offer names is ready, or enters the row write stage ready
  function automatic logic offer_ready(input ctx_id_t ctx);
    return (hold_flags[ctx] && (u_dut.row_q[ctx] == '0)) ||
        (s2_onehot[ctx] && !u_dut.s2_invalid_q && ((u_dut.s2_conflict_q & hold_flags) == '0));
  endfunction

  assign younger_waiting = younger_valid_q && younger_conflict_q && older_valid_q;

  // The age matrix is a strict total order of the contexts in use
  logic age_order;

  always_comb begin
    age_order = 1'b1;
    for (int i = 0; i < Contexts; i++) begin
      if (u_dut.older[i][i]) begin
        age_order = 1'b0;
      end
      for (int j = 0; j < Contexts; j++) begin
        if ((i != j) && valid_flags[i] && valid_flags[j] &&
            (u_dut.older[i][j] == u_dut.older[j][i])) begin
          age_order = 1'b0;
        end
        for (int k = 0; k < Contexts; k++) begin
          if (valid_flags[i] && valid_flags[j] && valid_flags[k] && u_dut.older[i][j] &&
              u_dut.older[j][k] && !u_dut.older[i][k]) begin
            age_order = 1'b0;
          end
        end
      end
      if (s1_onehot[i] && ((valid_flags & ~s1_onehot & ~u_dut.older[i]) != '0)) begin
        age_order = 1'b0;
      end
      if (s2_onehot[i] && ((valid_flags & ~s1_onehot & ~s2_onehot & ~u_dut.older[i]) != '0)) begin
        age_order = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      owed_search :
      assert (search_owed_q ==
                            (started_flags & ~done_flags & ~scan_flags & ~upd_wait_flags &
                             ~upd_run_flags));
      owed_scan : assert (scan_owed_q == (started_flags & scan_flags & ~done_flags & ~scan_staged));
      scan_stage_flags :
      assert ((scan_staged & ~(valid_flags & started_flags & scan_flags & ~done_flags)) == '0);
      owed_upd : assert (upd_owed_q == (upd_run_flags & ~done_flags));
      flags_valid :
      assert (((hold_flags | started_flags | done_flags | upd_wait_flags |
                              upd_run_flags | s1_onehot | s2_onehot) & ~valid_flags) == '0);
      pipeline_fresh :
      assert (((s1_onehot | s2_onehot) & (hold_flags | started_flags | done_flags)) == '0);
      pipeline_distinct : assert ((s1_onehot & s2_onehot) == '0);
      idle_is_invalid :
      assert (((valid_flags & ~hold_flags & ~s1_onehot & ~s2_onehot) &
                                 ~(started_flags & done_flags)) == '0);
      started_holds : assert ((started_flags & ~hold_flags & ~done_flags) == '0);
      age_matrix : assert (age_order);
      route_flags :
      assert (((u_dut.ctx_scan_q & u_dut.ctx_writer_q) == '0) &&
                            (((upd_wait_flags | upd_run_flags) & ~u_dut.ctx_writer_q) == '0));
      done_started : assert ((done_flags & ~started_flags) == '0);
      if (u_dut.u_retire.sel_valid_q) begin
        sel_done : assert (done_flags[u_dut.u_retire.sel_ctx_q]);
      end
      if (u_dut.u_retire.out_valid_q) begin
        out_done :
        assert (done_flags[u_dut.u_retire.out_ctx_q] &&
                           !(u_dut.u_retire.sel_valid_q &&
                             (u_dut.u_retire.sel_ctx_q == u_dut.u_retire.out_ctx_q)));
      end
      upd_flags :
      assert (((upd_wait_flags & (upd_run_flags | done_flags)) == '0) &&
                          ((upd_wait_flags | upd_run_flags) & ~(started_flags & hold_flags)) == '0);
      if (u_dut.s1_valid_q) begin
        s1_copy :
        assert (u_dut.s1_hazard_q == u_dut.hazard_table_q[u_dut.s1_ctx_q] &&
                          u_dut.s1_key_q == u_dut.key_table_q[u_dut.s1_ctx_q] &&
                          u_dut.s1_scan_q == scan_flags[u_dut.s1_ctx_q]);
      end
      if (u_dut.s2_valid_q) begin
        s2_invalid :
        assert (u_dut.s2_invalid_q == (u_dut.hazard_table_q[u_dut.s2_ctx_q].class_a == ClassNone));
      end
      if (u_dut.u_search_start.offer_valid_q) begin
        search_offer :
        assert (valid_flags[u_dut.u_search_start.offer_ctx_q] &&
                               !started_flags[u_dut.u_search_start.offer_ctx_q] &&
                               !scan_flags[u_dut.u_search_start.offer_ctx_q] &&
                               offer_ready(
            u_dut.u_search_start.offer_ctx_q
        ));
      end
      if (u_dut.u_scan_start.offer_valid_q) begin
        scan_offer :
        assert (valid_flags[u_dut.u_scan_start.offer_ctx_q] &&
                             !started_flags[u_dut.u_scan_start.offer_ctx_q] &&
                             scan_flags[u_dut.u_scan_start.offer_ctx_q] &&
                             offer_ready(
            u_dut.u_scan_start.offer_ctx_q
        ));
      end
      if (u_dut.u_upd_start.offer_valid_q) begin
        upd_offer : assert (upd_wait_flags[u_dut.u_upd_start.offer_ctx_q]);
      end

      // Entries of the contexts in use have the shapes of accepted ops
      hazard_shape : assert (hazards_legal);

      // Tracked ops
      if (older_valid_q) begin
        older_shape : assert (access_legal(older_access_q));
      end
      if (younger_valid_q) begin
        younger_shape : assert (access_legal(younger_access_q));
      end
      if (older_valid_q) begin
        older_entry : assert (in_use_q[older_ctx_q] && entry_matches(older_access_q, older_ctx_q));
      end
      if (younger_valid_q) begin
        younger_entry :
        assert (in_use_q[younger_ctx_q] && entry_matches(younger_access_q, younger_ctx_q));
      end
      if (younger_valid_q && older_valid_q) begin
        tracked_distinct :
        assert (younger_ctx_q != older_ctx_q && younger_conflict_q == accesses_conflict(
            older_access_q, younger_access_q
        ));
      end
      if (younger_waiting) begin
        younger_blocked :
        assert (!started_flags[younger_ctx_q] &&
            ((s1_onehot[younger_ctx_q] && (hold_flags[older_ctx_q] || s2_onehot[older_ctx_q])) ||
             (s2_onehot[younger_ctx_q] && u_dut.s2_conflict_q[older_ctx_q] &&
              hold_flags[older_ctx_q]) ||
             (hold_flags[younger_ctx_q] && u_dut.row_q[younger_ctx_q][older_ctx_q])));
      end
    end
  end

  // Ring lists, walked from each head
  ctx_id_t list_entry[Rings][Contexts];
  ctx_mask_t listed;
  int unsigned listed_count;
  logic lists_ok;
  count_t older_position;
  logic older_listed;
  logic sel_valid;
  logic out_valid;
  ctx_id_t sel_ctx;
  ctx_id_t out_ctx;
  logic [RingIdWidth-1:0] sel_ring;
  logic [RingIdWidth-1:0] out_ring;

  assign sel_valid = u_dut.u_retire.sel_valid_q;
  assign out_valid = u_dut.u_retire.out_valid_q;
  assign sel_ctx   = u_dut.u_retire.sel_ctx_q;
  assign out_ctx   = u_dut.u_retire.out_ctx_q;
  assign sel_ring  = u_dut.info_table_q[sel_ctx].ring;
  assign out_ring  = u_dut.info_table_q[out_ctx].ring;

  always_comb begin
    listed = '0;
    listed_count = 32'(sel_valid) + 32'(out_valid);
    lists_ok = 1'b1;
    older_listed = 1'b0;
    older_position = '0;
    if (sel_valid) begin
      listed[sel_ctx] = 1'b1;
    end
    if (out_valid) begin
      listed[out_ctx] = 1'b1;
    end
    for (int r = 0; r < Rings; r++) begin
      list_entry[r][0] = u_dut.u_retire.ring_head_q[r];
      for (int k = 1; k < Contexts; k++) begin
        list_entry[r][k] = u_dut.u_retire.ring_next_q[list_entry[r][k-1]];
      end
      listed_count += 32'(u_dut.u_retire.ring_count_q[r]);
      if (32'(u_dut.u_retire.ring_count_q[r]) > Contexts) begin
        lists_ok = 1'b0;
      end
      if (ring_in_flight_q[r] != u_dut.u_retire.ring_count_q[r] +
          count_t'(sel_valid && (sel_ring == RingIdWidth'(r))) +
          count_t'(out_valid && (out_ring == RingIdWidth'(r)))) begin
        lists_ok = 1'b0;
      end
      for (int k = 0; k < Contexts; k++) begin
        if (k < 32'(u_dut.u_retire.ring_count_q[r])) begin
          listed[list_entry[r][k]] = 1'b1;
          if (u_dut.info_table_q[list_entry[r][k]].ring != RingIdWidth'(r)) begin
            lists_ok = 1'b0;
          end
          if (older_valid_q && (list_entry[r][k] == older_ctx_q)) begin
            older_listed = 1'b1;
            older_position = count_t'(k) +
                count_t'(sel_valid && (sel_ring == RingIdWidth'(r))) +
                count_t'(out_valid && (out_ring == RingIdWidth'(r)));
          end
          if ((k + 1 == 32'(u_dut.u_retire.ring_count_q[r])) &&
              (list_entry[r][k] != u_dut.u_retire.ring_tail_q[r])) begin
            lists_ok = 1'b0;
          end
        end
      end
    end
    for (int i = 0; i < Contexts; i++) begin
      if (valid_flags[i] && (u_dut.info_table_q[i].ring >= RingIdWidth'(Rings))) begin
        lists_ok = 1'b0;
      end
    end
    if (older_valid_q && sel_valid && (sel_ctx == older_ctx_q)) begin
      older_listed   = 1'b1;
      older_position = count_t'(out_valid && (out_ring == older_ring_q));
    end
    if (older_valid_q && out_valid && (out_ctx == older_ctx_q)) begin
      older_listed   = 1'b1;
      older_position = '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      ring_lists :
      assert (lists_ok && (listed == valid_flags) && (listed_count == 32'($countones(
          valid_flags
      ))));
      if (out_valid) begin
        out_record :
        assert (disp_fe_retire.ring == out_ring &&
                             disp_fe_retire.tag == u_dut.info_table_q[out_ctx].tag);
      end
      if (older_valid_q) begin
        older_info :
        assert (u_dut.info_table_q[older_ctx_q].ring == older_ring_q &&
                             u_dut.info_table_q[older_ctx_q].tag == older_tag_q &&
                             older_listed && (older_position == older_ahead_q));
      end
    end
  end

  // Dependency rows name only older contexts that hold hazards
  for (genvar i = 0; i < Contexts; i++) begin : g_row
    always_comb begin
      if (rst_n) begin
        row_in_use : assert ((u_dut.row_q[i] & ~in_use_q) == '0);
        row_holder : assert ((u_dut.row_q[i] & ~u_dut.ctx_hold_q) == '0);
        row_older : assert ((u_dut.row_q[i] & ~u_dut.older[i]) == '0);
      end
    end
  end

endmodule

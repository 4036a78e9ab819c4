// Dispatcher and ordering tracker. Each decoded op takes a free context, is
// compared against the hazards of every context in flight, and writes its row
// of the dependency matrix a cycle later. Ops whose rows are empty start
// oldest first on the search or the scan port, and an INSERT or DELETE goes
// on to the update port after its lookup in the search pipeline. The start
// ports choose from the next state of the contexts because their op data
// comes from RAMs a cycle after the read, and the scan port registers its
// record once more before the port. Results retire in ring order through
// fx_dispatch_retire, which assigns commit sequence numbers and releases the
// context's hazards. INSERTs, DELETEs and set operations wait for one another
// around every set operation, and the second passes of the other INSERTs and
// DELETEs go through the pool gate of fx_dispatch_pool, so that the node pool
// is handed out in retirement order.
module fx_dispatch
  import fx_pkg::*;
  import fx_dispatch_pkg::*;
#(
    parameter  int unsigned Contexts  = NumContexts,
    parameter  int unsigned Rings     = NumRings,
    localparam int unsigned CtxWidth  = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned RingWidth = (Rings > 1) ? $clog2(Rings) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              fe_disp_op_valid,
    input  fx_op_t                            fe_disp_op,
    output logic                              disp_fe_op_ready,
    output logic                              disp_fe_retire_valid,
    output fx_retire_t                        disp_fe_retire,
    input  logic                              fe_disp_retire_ready,
    input  logic                              fe_disp_halt,
    output logic                              disp_fe_idle,
    input  logic          [  TreeIdWidth-1:0] fe_disp_csn_tree,
    output logic          [     CsnWidth-1:0] disp_fe_csn,
    output logic                              disp_search_start_valid,
    output fx_start_t                         disp_search_start,
    input  logic                              search_disp_start_ready,
    input  logic                              search_disp_result_valid,
    input  fx_result_t                        search_disp_result,
    output logic                              disp_search_result_ready,
    output logic                              disp_upd_start_valid,
    output fx_upd_start_t                     disp_upd_start,
    input  logic                              upd_disp_start_ready,
    input  logic                              upd_disp_result_valid,
    input  fx_result_t                        upd_disp_result,
    output logic                              disp_upd_result_ready,
    output logic                              disp_scan_start_valid,
    output fx_start_t                         disp_scan_start,
    input  logic                              scan_disp_start_ready,
    input  logic                              scan_disp_result_valid,
    input  fx_result_t                        scan_disp_result,
    output logic                              disp_scan_result_ready,
    input  logic          [PoolFreeWidth-1:0] mem_disp_pool_free,
    input  logic                              mem_disp_pool_quiet
);

  localparam int unsigned RingCountWidth = CtxWidth + 1;
  localparam int unsigned MarkNeedWidth = $clog2(EarmarkNodes * (Contexts + 1) + 1);

  typedef logic [Contexts-1:0] ctx_mask_t;
  typedef logic [CtxWidth-1:0] ctx_id_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fx_start_t start_of(input fx_op_info_t info, input fx_hazard_t hazard,
                                         input logic [KeyWidth-1:0] key, input fx_op_data_t data,
                                         input ctx_id_t ctx);
    fx_start_t start;
    start.ctx = CtxIdWidth'(ctx);
    start.opcode = info.opcode;
    start.tree_a = hazard.tree_a;
    start.tree_b = hazard.tree_b;
    start.tree_out = hazard.tree_out;
    start.key = key;
    start.upper_key = data.upper_key;
    start.value = data.value;
    start.out_addr = data.out_addr;
    start.max_count = data.max_count;
    return start;
  endfunction

  function automatic fx_op_info_t info_of(input fx_op_t op);
    return
    '{
        ring: op.ring,
        tag: op.tag,
        opcode: op.opcode,
        result_write: op.result_write,
        result_index: op.result_index
    }
    ;
  endfunction

  function automatic fx_op_data_t data_of(input fx_op_t op);
    return
    '{upper_key: op.upper_key, value: op.value, out_addr: op.out_addr, max_count: op.max_count}
    ;
  endfunction

  function automatic ctx_id_t lowest_set(input ctx_mask_t mask);
    ctx_id_t index;
    index = '0;
    for (int i = Contexts - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = CtxWidth'(i);
      end
    end
    return index;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Context state
  ctx_mask_t ctx_valid_q;
  ctx_mask_t ctx_hold_q;
  ctx_mask_t ctx_started_q;
  ctx_mask_t ctx_upd_wait_q;
  ctx_mask_t ctx_upd_run_q;
  ctx_mask_t ctx_done_q;
  ctx_mask_t ctx_scan_q;
  ctx_mask_t ctx_writer_q;
  ctx_mask_t ctx_delete_q;
  ctx_mask_t ctx_pool_q;
  ctx_mask_t ctx_set_q;
  ctx_mask_t ctx_scarce_q;
  ctx_mask_t ctx_gate_q;
  ctx_mask_t older[Contexts];
  ctx_mask_t row_q[Contexts];
  fx_op_info_t info_table_q[Contexts];
  logic [KeyWidth-1:0] key_table_q[Contexts];
  fx_hazard_t hazard_table_q[Contexts];

  // Dispatch pipeline
  logic s1_valid_q;
  ctx_id_t s1_ctx_q;
  logic s1_scan_q;
  fx_hazard_t s1_hazard_q;
  logic [KeyWidth-1:0] s1_key_q;
  logic s1_consumer_q;
  logic s1_pool_q;
  logic s1_set_q;
  logic s2_valid_q;
  ctx_id_t s2_ctx_q;
  logic s2_invalid_q;
  ctx_mask_t s2_conflict_q;

  // Accept
  logic accept_s0;
  ctx_id_t alloc_ctx_s0;
  ctx_mask_t alloc_onehot_s0;
  fx_hazard_t hazard_accept_s0;
  logic scan_accept_s0;
  logic writer_accept_s0;
  logic set_accept_s0;
  logic consumer_accept_s0;
  logic pool_accept_s0;

  assign disp_fe_op_ready = !fe_disp_halt && !(&ctx_valid_q);
  assign accept_s0 = fe_disp_op_valid && disp_fe_op_ready;
  assign alloc_ctx_s0 = lowest_set(~ctx_valid_q);
  assign alloc_onehot_s0 = accept_s0 ? (ctx_mask_t'(1) << alloc_ctx_s0) : '0;
  assign hazard_accept_s0 = fx_hazard_of(
      fe_disp_op.invalid,
      fe_disp_op.opcode,
      fe_disp_op.tree_a,
      fe_disp_op.tree_b,
      fe_disp_op.tree_out
  );
  assign scan_accept_s0 = (fe_disp_op.opcode == OpScan) || fx_is_set_op(fe_disp_op.opcode);
  assign writer_accept_s0 = (fe_disp_op.opcode == OpInsert) || (fe_disp_op.opcode == OpDelete);

  // Pool users: INSERTs and set operations take nodes, DELETEs free them
  assign set_accept_s0 = !fe_disp_op.invalid && fx_is_set_op(fe_disp_op.opcode);
  assign consumer_accept_s0 = set_accept_s0 ||
      (!fe_disp_op.invalid && (fe_disp_op.opcode == OpInsert));
  assign pool_accept_s0 = consumer_accept_s0 ||
      (!fe_disp_op.invalid && (fe_disp_op.opcode == OpDelete));

  // The key stays in flops for the hazard compare
  always_ff @(posedge clk) begin
    if (accept_s0) begin
      info_table_q[alloc_ctx_s0] <= info_of(fe_disp_op);
      key_table_q[alloc_ctx_s0] <= fe_disp_op.key;
      hazard_table_q[alloc_ctx_s0] <= hazard_accept_s0;
    end
  end

  // Route of each context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_scan_q   <= '0;
      ctx_writer_q <= '0;
      ctx_delete_q <= '0;
      ctx_pool_q   <= '0;
      ctx_set_q    <= '0;
    end else if (accept_s0) begin
      ctx_scan_q[alloc_ctx_s0]   <= scan_accept_s0;
      ctx_writer_q[alloc_ctx_s0] <= writer_accept_s0;
      ctx_delete_q[alloc_ctx_s0] <= fe_disp_op.opcode == OpDelete;
      ctx_pool_q[alloc_ctx_s0]   <= pool_accept_s0;
      ctx_set_q[alloc_ctx_s0]    <= set_accept_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q    <= 1'b0;
      s1_ctx_q      <= '0;
      s1_scan_q     <= 1'b0;
      s1_consumer_q <= 1'b0;
      s1_pool_q     <= 1'b0;
      s1_set_q      <= 1'b0;
    end else begin
      s1_valid_q <= accept_s0;
      if (accept_s0) begin
        s1_ctx_q      <= alloc_ctx_s0;
        s1_scan_q     <= scan_accept_s0;
        s1_consumer_q <= consumer_accept_s0;
        s1_pool_q     <= pool_accept_s0;
        s1_set_q      <= set_accept_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      s1_hazard_q <= hazard_accept_s0;
      s1_key_q <= fe_disp_op.key;
    end
  end

  // Contexts named by the engines' results
  ctx_id_t search_result_ctx;
  ctx_id_t upd_result_ctx;
  ctx_id_t scan_result_ctx;

  assign search_result_ctx = CtxWidth'(search_disp_result.ctx);
  assign upd_result_ctx = CtxWidth'(upd_disp_result.ctx);
  assign scan_result_ctx = CtxWidth'(scan_disp_result.ctx);

  // Release at the retire handshake
  logic release_s3;
  ctx_id_t release_ctx_s3;
  ctx_mask_t release_onehot_s3;

  assign release_onehot_s3 = release_s3 ? (ctx_mask_t'(1) << release_ctx_s3) : '0;

  // Hazard compare. The op in the row write stage has no hold bit yet, so it
  // is bypassed into the compare to catch back-to-back conflicts.
  ctx_mask_t compare_scope_s1;
  ctx_mask_t conflict_s1;

  assign compare_scope_s1 = ctx_hold_q | (s2_valid_q ? (ctx_mask_t'(1) << s2_ctx_q) : '0);

  // Pool order. A consumer is scarce when it is a set operation, whose need
  // has no bound, or when a set operation is still in flight, because that
  // one may leave the pool short for every consumer that waits on it. Two
  // pool users conflict when either is a scarce consumer, so a scarce one
  // runs with no other INSERT, set operation or DELETE unretired. Every other
  // INSERT and DELETE enters the pool gate.
  logic scarce_s1;

  assign scarce_s1 = s1_consumer_q && (s1_set_q || (|(compare_scope_s1 & ctx_set_q)));

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      conflict_s1[i] = compare_scope_s1[i] &&
          (fx_hazard_conflict(s1_hazard_q, hazard_table_q[i], s1_key_q == key_table_q[i]) ||
           (s1_pool_q && ctx_pool_q[i] && (scarce_s1 || ctx_scarce_q[i])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_scarce_q <= '0;
    end else if (s1_valid_q) begin
      ctx_scarce_q[s1_ctx_q] <= scarce_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_ctx_q <= '0;
      s2_invalid_q <= 1'b0;
      s2_conflict_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_ctx_q <= s1_ctx_q;
        s2_invalid_q <= (s1_hazard_q.class_a == ClassNone);
        s2_conflict_q <= conflict_s1;
      end
    end
  end

  // Row write. Hazards released since the compare, or in this cycle, are
  // masked out because their column clear has already gone past.
  ctx_mask_t row_write_s2;
  logic row_write_valid_s2;
  ctx_mask_t row_write_onehot_s2;

  assign row_write_valid_s2 = s2_valid_q && !s2_invalid_q;
  assign row_write_s2 = s2_conflict_q & ctx_hold_q & ~release_onehot_s3;
  assign row_write_onehot_s2 = row_write_valid_s2 ? (ctx_mask_t'(1) << s2_ctx_q) : '0;

  // Invalid ops finish in the row write stage
  ctx_mask_t invalid_done_s2;

  assign invalid_done_s2 = (s2_valid_q && s2_invalid_q) ? (ctx_mask_t'(1) << s2_ctx_q) : '0;

  // Next state of the start candidates. Each start port registers its offer
  // and reads the op data with it, so it chooses from the contexts as they
  // will be in the next cycle. A row that holds only the retiring context
  // empties at the retire handshake.
  ctx_mask_t hold_next;
  logic scan_offer_valid;
  ctx_id_t search_start_ctx;
  ctx_id_t scan_start_ctx;
  ctx_mask_t row_empty_next;
  ctx_mask_t first_ready_next;
  ctx_mask_t search_candidate_next;
  ctx_mask_t scan_candidate_next;
  ctx_mask_t upd_candidate_next;
  ctx_mask_t search_start_onehot;
  ctx_mask_t scan_start_onehot;
  ctx_mask_t upd_start_onehot;
  ctx_mask_t upd_wait_set;
  logic ready_s1;

  assign hold_next = (ctx_hold_q | row_write_onehot_s2) & ~release_onehot_s3;
  // The candidates leave out each port's current offer whether it is taken or
  // not. A held offer is offered again, so the candidates do not matter then,
  // and the start readies reach only the hold select instead of the age compare.
  ctx_mask_t offered_next;
  assign offered_next = ctx_started_q | invalid_done_s2 |
      (disp_search_start_valid ? (ctx_mask_t'(1) << search_start_ctx) : '0) |
      (scan_offer_valid ? (ctx_mask_t'(1) << scan_start_ctx) : '0);

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      if (row_write_onehot_s2[i]) begin
        row_empty_next[i] = !(|row_write_s2);
      end else begin
        row_empty_next[i] = (row_q[i] == '0) ||
            (release_s3 && ((row_q[i] & ~(ctx_mask_t'(1) << release_ctx_s3)) == '0));
      end
    end
  end

  // The scan engine decides a set operation's NO_SPACE on the first refused
  // reserve, so the operation starts only with no reservation held and limbo
  // empty. It runs with no other pool user unretired, so the pool can only
  // stay quiet until its reserve, and a reserve refused then is the serial
  // outcome.
  ctx_mask_t set_hold;

  assign set_hold = mem_disp_pool_quiet ? '0 : ctx_set_q;

  assign first_ready_next = hold_next & ~offered_next & row_empty_next;
  assign search_candidate_next = first_ready_next & ~ctx_scan_q;
  assign scan_candidate_next = first_ready_next & ctx_scan_q & ~set_hold;
  assign upd_candidate_next = (ctx_upd_wait_q | upd_wait_set) & ~ctx_gate_q & ~upd_start_onehot &
      ~release_onehot_s3;

  // The op in the compare stage, if it will enter the row write stage ready
  assign ready_s1 = s1_valid_q && (s1_hazard_q.class_a != ClassNone) &&
      !(|(conflict_s1 & hold_next));

  // Start ports, oldest ready context first on each
  ctx_id_t upd_start_ctx;
  fx_op_data_t search_start_data;
  fx_op_data_t scan_start_data;
  fx_op_data_t upd_start_data;
  fx_start_t scan_offer;
  fx_op_data_t data_accept_s0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic upd_offer_read;
  ctx_id_t upd_offer_ctx_next;
  logic search_offer_read;
  logic scan_offer_read;
  ctx_id_t search_offer_ctx_next;
  ctx_id_t scan_offer_ctx_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign data_accept_s0 = data_of(fe_disp_op);

  fx_dispatch_start #(
      .Contexts(Contexts)
  ) u_search_start (
      .clk              (clk),
      .rst_n            (rst_n),
      .candidate_next   (search_candidate_next),
      .older            (older),
      .bypass_valid_next(ready_s1 && !s1_scan_q),
      .bypass_ctx_next  (s1_ctx_q),
      .data_write       (accept_s0),
      .data_write_ctx   (alloc_ctx_s0),
      .data_write_value (data_accept_s0),
      .offer_read       (search_offer_read),
      .offer_ctx_next   (search_offer_ctx_next),
      .start_valid      (disp_search_start_valid),
      .start_ctx        (search_start_ctx),
      .start_data       (search_start_data),
      .start_ready      (search_disp_start_ready),
      .start_onehot     (search_start_onehot)
  );

  // The scan offer is taken by the scan output register below, not by the port
  logic scan_stage_ready;

  fx_dispatch_start #(
      .Contexts(Contexts)
  ) u_scan_start (
      .clk              (clk),
      .rst_n            (rst_n),
      .candidate_next   (scan_candidate_next),
      .older            (older),
      .bypass_valid_next(ready_s1 && s1_scan_q && (!s1_set_q || mem_disp_pool_quiet)),
      .bypass_ctx_next  (s1_ctx_q),
      .data_write       (accept_s0),
      .data_write_ctx   (alloc_ctx_s0),
      .data_write_value (data_accept_s0),
      .offer_read       (scan_offer_read),
      .offer_ctx_next   (scan_offer_ctx_next),
      .start_valid      (scan_offer_valid),
      .start_ctx        (scan_start_ctx),
      .start_data       (scan_start_data),
      .start_ready      (scan_stage_ready),
      .start_onehot     (scan_start_onehot)
  );

  // The second pass of an INSERT or DELETE waits for its lookup result only
  fx_dispatch_start #(
      .Contexts(Contexts)
  ) u_upd_start (
      .clk              (clk),
      .rst_n            (rst_n),
      .candidate_next   (upd_candidate_next),
      .older            (older),
      .bypass_valid_next(1'b0),
      .bypass_ctx_next  ('0),
      .data_write       (accept_s0),
      .data_write_ctx   (alloc_ctx_s0),
      .data_write_value (data_accept_s0),
      .offer_read       (upd_offer_read),
      .offer_ctx_next   (upd_offer_ctx_next),
      .start_valid      (disp_upd_start_valid),
      .start_ctx        (upd_start_ctx),
      .start_data       (upd_start_data),
      .start_ready      (upd_disp_start_ready),
      .start_onehot     (upd_start_onehot)
  );

  // Lookup results for the update port, read with the registered offer like
  // the other op tables. A RAM read with the offer would put the search
  // result, through the oldest-candidate choice, in front of the read
  // address, and that path misses the clock across the border.
  fx_lookup_t lookup_table_q[Contexts];
  fx_lookup_t upd_lookup;

  always_ff @(posedge clk) begin
    if (search_disp_result_valid) begin
      lookup_table_q[search_result_ctx] <= '{
          found: search_disp_result.status == StatusOk,
          value: search_disp_result.value
      };
    end
  end

  assign upd_lookup = lookup_table_q[upd_start_ctx];

  // Start payloads
  assign disp_search_start = start_of(
      info_table_q[search_start_ctx],
      hazard_table_q[search_start_ctx],
      key_table_q[search_start_ctx],
      search_start_data,
      search_start_ctx
  );
  assign scan_offer = start_of(
      info_table_q[scan_start_ctx],
      hazard_table_q[scan_start_ctx],
      key_table_q[scan_start_ctx],
      scan_start_data,
      scan_start_ctx
  );

  // Scan output register. The table reads behind the scan offer do not fit
  // in the cycle together with the scan engine's input logic, so the record
  // is registered at the port. The offer is taken, and its context marked
  // started, when it enters the register, and the context's table entries
  // stay put until its result comes back after the port handshake.
  logic scan_take;
  logic scan_out_valid_q;
  fx_start_t scan_out_q;

  assign scan_stage_ready = !scan_out_valid_q || scan_disp_start_ready;
  assign scan_take = scan_offer_valid && scan_stage_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_out_valid_q <= 1'b0;
    end else if (scan_stage_ready) begin
      scan_out_valid_q <= scan_offer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_take) begin
      scan_out_q <= scan_offer;
    end
  end

  assign disp_scan_start_valid = scan_out_valid_q;
  assign disp_scan_start = scan_out_q;

  always_comb begin
    disp_upd_start.op = start_of(
      info_table_q[upd_start_ctx],
      hazard_table_q[upd_start_ctx],
      key_table_q[upd_start_ctx],
      upd_start_data,
      upd_start_ctx
    );
    disp_upd_start.found = upd_lookup.found;
    disp_upd_start.old_value = upd_lookup.value;
  end

  // Results. A lookup result of an INSERT or DELETE is kept in the lookup
  // RAM as the second pass's found flag and old value. A DELETE of an absent
  // key and a read error finish there.
  ctx_mask_t search_result_onehot;
  ctx_mask_t upd_result_onehot;
  ctx_mask_t scan_result_onehot;
  logic pass_one_update;
  ctx_mask_t search_done;

  assign disp_search_result_ready = 1'b1;
  assign disp_upd_result_ready = 1'b1;
  assign disp_scan_result_ready = 1'b1;

  assign search_result_onehot = search_disp_result_valid ?
      (ctx_mask_t'(1) << search_result_ctx) : '0;
  assign upd_result_onehot = upd_disp_result_valid ? (ctx_mask_t'(1) << upd_result_ctx) : '0;
  assign scan_result_onehot = scan_disp_result_valid ? (ctx_mask_t'(1) << scan_result_ctx) : '0;

  assign pass_one_update = ctx_writer_q[search_result_ctx] &&
      ((search_disp_result.status == StatusOk) ||
       ((search_disp_result.status == StatusNotFound) && !ctx_delete_q[search_result_ctx]));
  assign upd_wait_set = pass_one_update ? search_result_onehot : '0;
  assign search_done = pass_one_update ? '0 : search_result_onehot;

  // Result RAMs, read when retirement selects a context
  logic result_read;
  ctx_id_t result_read_ctx;
  fx_result_entry_t retire_result;

  fx_dispatch_result #(
      .Contexts(Contexts)
  ) u_result (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .search_disp_result_valid(search_disp_result_valid),
      .search_disp_result      (search_disp_result),
      .upd_disp_result_valid   (upd_disp_result_valid),
      .upd_disp_result         (upd_disp_result),
      .scan_disp_result_valid  (scan_disp_result_valid),
      .scan_disp_result        (scan_disp_result),
      .ctx_scan                (ctx_scan_q),
      .ctx_upd_run             (ctx_upd_run_q),
      .result_read             (result_read),
      .result_read_ctx         (result_read_ctx),
      .retire_result           (retire_result)
  );

  // Pool gate, with the earmark state that the checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_mask_t ctx_mark_q;
  ctx_mask_t ctx_alone_q;
  logic [CtxWidth:0] mark_count_q;
  logic [MarkNeedWidth-1:0] mark_need_q;
  /* verilator lint_on UNUSEDSIGNAL */

  fx_dispatch_pool #(
      .Contexts(Contexts)
  ) u_pool (
      .clk               (clk),
      .rst_n             (rst_n),
      .older             (older),
      .ctx_hold          (ctx_hold_q),
      .ctx_pool          (ctx_pool_q),
      .ctx_delete        (ctx_delete_q),
      .ctx_scarce        (ctx_scarce_q),
      .gate_enter_s1     (s1_valid_q && s1_pool_q && !scarce_s1),
      .gate_ctx_s1       (s1_ctx_q),
      .upd_result_onehot (upd_result_onehot),
      .release_onehot_s3 (release_onehot_s3),
      .mem_disp_pool_free(mem_disp_pool_free),
      .ctx_gate_q        (ctx_gate_q),
      .ctx_mark_q        (ctx_mark_q),
      .ctx_alone_q       (ctx_alone_q),
      .mark_count_q      (mark_count_q),
      .mark_need_q       (mark_need_q)
  );

  // Context flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= '0;
      ctx_hold_q <= '0;
      ctx_started_q <= '0;
      ctx_upd_wait_q <= '0;
      ctx_upd_run_q <= '0;
      ctx_done_q <= '0;
    end else begin
      ctx_valid_q <= (ctx_valid_q | alloc_onehot_s0) & ~release_onehot_s3;
      ctx_hold_q <= (ctx_hold_q | row_write_onehot_s2) & ~release_onehot_s3;
      ctx_started_q <= (ctx_started_q | search_start_onehot | scan_start_onehot |
                        invalid_done_s2) & ~release_onehot_s3;
      ctx_upd_wait_q <= (ctx_upd_wait_q | upd_wait_set) & ~upd_start_onehot & ~release_onehot_s3;
      ctx_upd_run_q <= (ctx_upd_run_q | upd_start_onehot) & ~release_onehot_s3;
      ctx_done_q <= (ctx_done_q | search_done | upd_result_onehot | scan_result_onehot |
                     invalid_done_s2) & ~release_onehot_s3;
    end
  end

  // Age matrix. Only the upper triangle is stored, because the order of two
  // contexts is one bit: pair_older_q of i < j is set when j was taken before
  // i. A new op is younger than every other context. The bits of contexts
  // not in use are stale, and every reader masks them with its own candidates.
  for (genvar i = 0; i < Contexts; i++) begin : g_age
    assign older[i][i] = 1'b0;

    for (genvar j = i + 1; j < Contexts; j++) begin : g_pair
      logic pair_older_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pair_older_q <= 1'b0;
        end else if (alloc_onehot_s0[i] || alloc_onehot_s0[j]) begin
          pair_older_q <= alloc_onehot_s0[i];
        end
      end

      assign older[i][j] = pair_older_q;
      assign older[j][i] = !pair_older_q;
    end
  end

  // Dependency matrix, the row write wins over the column clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Contexts; i++) begin
        row_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Contexts; i++) begin
        if (row_write_onehot_s2[i]) begin
          row_q[i] <= row_write_s2;
        end else if (release_s3) begin
          row_q[i] <= row_q[i] & ~release_onehot_s3;
        end
      end
    end
  end

  // Retirement, with the list state that the checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic retire_sel_valid;
  logic [RingCountWidth-1:0] retire_ring_count[Rings];
  /* verilator lint_on UNUSEDSIGNAL */

  fx_dispatch_retire #(
      .Contexts(Contexts),
      .Rings   (Rings)
  ) u_retire (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept_s0           (accept_s0),
      .accept_ctx_s0       (alloc_ctx_s0),
      .accept_ring_s0      (RingWidth'(fe_disp_op.ring)),
      .ctx_done            (ctx_done_q),
      .hazard_table        (hazard_table_q),
      .info_table          (info_table_q),
      .result_read         (result_read),
      .result_read_ctx     (result_read_ctx),
      .sel_result          (retire_result),
      .disp_fe_retire_valid(disp_fe_retire_valid),
      .disp_fe_retire      (disp_fe_retire),
      .fe_disp_retire_ready(fe_disp_retire_ready),
      .fe_disp_csn_tree    (fe_disp_csn_tree),
      .disp_fe_csn         (disp_fe_csn),
      .release_s3          (release_s3),
      .release_ctx_s3      (release_ctx_s3),
      .retire_sel_valid    (retire_sel_valid),
      .retire_ring_count   (retire_ring_count)
  );

  assign disp_fe_idle = !(|ctx_valid_q);

endmodule

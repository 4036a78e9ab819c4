// Dispatcher and ordering tracker. Each decoded op takes a free context, is
// compared against the hazards of every context in flight, and writes its row
// of the dependency matrix a cycle later. Ops whose rows are empty start
// oldest first on the search or the scan port, and an INSERT or DELETE goes
// on to the update port after its lookup in the search pipeline. Results
// retire in ring order through fx_dispatch_retire, which assigns commit
// sequence numbers and releases the context's hazards.
module fx_dispatch
  import fx_pkg::*;
  import fx_dispatch_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            fe_disp_op_valid,
    input  fx_op_t                          fe_disp_op,
    output logic                            disp_fe_op_ready,
    output logic                            disp_fe_retire_valid,
    output fx_retire_t                      disp_fe_retire,
    input  logic                            fe_disp_retire_ready,
    input  logic                            fe_disp_halt,
    output logic                            disp_fe_idle,
    input  logic          [TreeIdWidth-1:0] fe_disp_csn_tree,
    output logic          [   CsnWidth-1:0] disp_fe_csn,
    output logic                            disp_search_start_valid,
    output fx_start_t                       disp_search_start,
    input  logic                            search_disp_start_ready,
    input  logic                            search_disp_result_valid,
    input  fx_result_t                      search_disp_result,
    output logic                            disp_search_result_ready,
    output logic                            disp_upd_start_valid,
    output fx_upd_start_t                   disp_upd_start,
    input  logic                            upd_disp_start_ready,
    input  logic                            upd_disp_result_valid,
    input  fx_result_t                      upd_disp_result,
    output logic                            disp_upd_result_ready,
    output logic                            disp_scan_start_valid,
    output fx_start_t                       disp_scan_start,
    input  logic                            scan_disp_start_ready,
    input  logic                            scan_disp_result_valid,
    input  fx_result_t                      scan_disp_result,
    output logic                            disp_scan_result_ready
);

  localparam int unsigned RingCountWidth = CtxIdWidth + 1;

  typedef logic [NumContexts-1:0] ctx_mask_t;
  typedef logic [CtxIdWidth-1:0] ctx_id_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fx_start_t start_of(input fx_op_t op, input ctx_id_t ctx);
    fx_start_t start;
    start.ctx = ctx;
    start.opcode = op.opcode;
    start.tree_a = op.tree_a;
    start.tree_b = op.tree_b;
    start.tree_out = op.tree_out;
    start.key = op.key;
    start.upper_key = op.upper_key;
    start.value = op.value;
    start.out_addr = op.out_addr;
    start.max_count = op.max_count;
    return start;
  endfunction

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
  ctx_mask_t older_q[NumContexts];
  ctx_mask_t row_q[NumContexts];
  fx_op_t op_table_q[NumContexts];
  fx_hazard_t hazard_table_q[NumContexts];
  fx_result_entry_t result_table_q[NumContexts];

  // Dispatch pipeline
  logic s1_valid_q;
  ctx_id_t s1_ctx_q;
  logic s1_scan_q;
  fx_hazard_t s1_hazard_q;
  logic [KeyWidth-1:0] s1_key_q;
  logic s2_valid_q;
  ctx_id_t s2_ctx_q;
  logic s2_scan_q;
  logic s2_invalid_q;
  ctx_mask_t s2_conflict_q;

  // Accept
  logic accept_s0;
  ctx_id_t alloc_ctx_s0;
  ctx_mask_t alloc_onehot_s0;
  fx_hazard_t hazard_accept_s0;
  logic scan_accept_s0;
  logic writer_accept_s0;

  assign disp_fe_op_ready = !fe_disp_halt && !(&ctx_valid_q);
  assign accept_s0 = fe_disp_op_valid && disp_fe_op_ready;
  assign alloc_ctx_s0 = fx_lowest_set(~ctx_valid_q);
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

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      op_table_q[alloc_ctx_s0] <= fe_disp_op;
      hazard_table_q[alloc_ctx_s0] <= hazard_accept_s0;
    end
  end

  // Route of each context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_scan_q   <= '0;
      ctx_writer_q <= '0;
      ctx_delete_q <= '0;
    end else if (accept_s0) begin
      ctx_scan_q[alloc_ctx_s0]   <= scan_accept_s0;
      ctx_writer_q[alloc_ctx_s0] <= writer_accept_s0;
      ctx_delete_q[alloc_ctx_s0] <= fe_disp_op.opcode == OpDelete;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
      s1_scan_q  <= 1'b0;
    end else begin
      s1_valid_q <= accept_s0;
      if (accept_s0) begin
        s1_ctx_q  <= alloc_ctx_s0;
        s1_scan_q <= scan_accept_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      s1_hazard_q <= hazard_accept_s0;
      s1_key_q <= fe_disp_op.key;
    end
  end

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

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      conflict_s1[i] = compare_scope_s1[i] &&
          fx_hazard_conflict(s1_hazard_q, hazard_table_q[i], s1_key_q == op_table_q[i].key);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_ctx_q <= '0;
      s2_scan_q <= 1'b0;
      s2_invalid_q <= 1'b0;
      s2_conflict_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_ctx_q <= s1_ctx_q;
        s2_scan_q <= s1_scan_q;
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
  logic ready_s2;

  assign row_write_valid_s2 = s2_valid_q && !s2_invalid_q;
  assign row_write_s2 = s2_conflict_q & ctx_hold_q & ~release_onehot_s3;
  assign row_write_onehot_s2 = row_write_valid_s2 ? (ctx_mask_t'(1) << s2_ctx_q) : '0;
  assign ready_s2 = row_write_valid_s2 && !(|(s2_conflict_q & ctx_hold_q));

  // Invalid ops finish in the row write stage
  ctx_mask_t invalid_done_s2;

  assign invalid_done_s2 = (s2_valid_q && s2_invalid_q) ? (ctx_mask_t'(1) << s2_ctx_q) : '0;

  // Start ports, oldest ready context first on each
  ctx_mask_t first_ready;
  ctx_mask_t search_candidate;
  ctx_mask_t scan_candidate;
  ctx_id_t   search_start_ctx;
  ctx_id_t   scan_start_ctx;
  ctx_id_t   upd_start_ctx;
  ctx_mask_t search_start_onehot;
  ctx_mask_t scan_start_onehot;
  ctx_mask_t upd_start_onehot;

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      first_ready[i] = ctx_hold_q[i] && !ctx_started_q[i] && !(|row_q[i]);
    end
  end

  assign search_candidate = first_ready & ~ctx_scan_q;
  assign scan_candidate   = first_ready & ctx_scan_q;

  fx_dispatch_start u_search_start (
      .clk         (clk),
      .rst_n       (rst_n),
      .candidate   (search_candidate),
      .older       (older_q),
      .bypass_valid(ready_s2 && !s2_scan_q),
      .bypass_ctx  (s2_ctx_q),
      .start_valid (disp_search_start_valid),
      .start_ctx   (search_start_ctx),
      .start_ready (search_disp_start_ready),
      .start_onehot(search_start_onehot)
  );

  fx_dispatch_start u_scan_start (
      .clk         (clk),
      .rst_n       (rst_n),
      .candidate   (scan_candidate),
      .older       (older_q),
      .bypass_valid(ready_s2 && s2_scan_q),
      .bypass_ctx  (s2_ctx_q),
      .start_valid (disp_scan_start_valid),
      .start_ctx   (scan_start_ctx),
      .start_ready (scan_disp_start_ready),
      .start_onehot(scan_start_onehot)
  );

  // The second pass of an INSERT or DELETE waits for its lookup result only
  fx_dispatch_start u_upd_start (
      .clk         (clk),
      .rst_n       (rst_n),
      .candidate   (ctx_upd_wait_q),
      .older       (older_q),
      .bypass_valid(1'b0),
      .bypass_ctx  ('0),
      .start_valid (disp_upd_start_valid),
      .start_ctx   (upd_start_ctx),
      .start_ready (upd_disp_start_ready),
      .start_onehot(upd_start_onehot)
  );

  assign disp_search_start = start_of(op_table_q[search_start_ctx], search_start_ctx);
  assign disp_scan_start   = start_of(op_table_q[scan_start_ctx], scan_start_ctx);

  always_comb begin
    disp_upd_start.op = start_of(op_table_q[upd_start_ctx], upd_start_ctx);
    disp_upd_start.found = result_table_q[upd_start_ctx].status == StatusOk;
    disp_upd_start.old_value = result_table_q[upd_start_ctx].value;
  end

  // Results. A lookup result of an INSERT or DELETE is kept in the result
  // table as the second pass's found flag and old value. A DELETE of an
  // absent key and a read error finish there.
  ctx_mask_t search_result_onehot;
  ctx_mask_t upd_result_onehot;
  ctx_mask_t scan_result_onehot;
  logic pass_one_update;
  ctx_mask_t upd_wait_set;
  ctx_mask_t search_done;

  assign disp_search_result_ready = 1'b1;
  assign disp_upd_result_ready = 1'b1;
  assign disp_scan_result_ready = 1'b1;

  assign search_result_onehot = search_disp_result_valid ?
      (ctx_mask_t'(1) << search_disp_result.ctx) : '0;
  assign upd_result_onehot = upd_disp_result_valid ? (ctx_mask_t'(1) << upd_disp_result.ctx) : '0;
  assign scan_result_onehot = scan_disp_result_valid ?
      (ctx_mask_t'(1) << scan_disp_result.ctx) : '0;

  assign pass_one_update = ctx_writer_q[search_disp_result.ctx] &&
      ((search_disp_result.status == StatusOk) ||
       ((search_disp_result.status == StatusNotFound) && !ctx_delete_q[search_disp_result.ctx]));
  assign upd_wait_set = pass_one_update ? search_result_onehot : '0;
  assign search_done = pass_one_update ? '0 : search_result_onehot;

  always_ff @(posedge clk) begin
    if (search_disp_result_valid) begin
      result_table_q[search_disp_result.ctx] <= entry_of(search_disp_result);
    end
    if (upd_disp_result_valid) begin
      result_table_q[upd_disp_result.ctx] <= entry_of(upd_disp_result);
    end
    if (scan_disp_result_valid) begin
      result_table_q[scan_disp_result.ctx] <= entry_of(scan_disp_result);
    end
  end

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

  // Age matrix, a new op is younger than every context in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumContexts; i++) begin
        older_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumContexts; i++) begin
        if (alloc_onehot_s0[i]) begin
          older_q[i] <= ctx_valid_q;
        end else if (accept_s0) begin
          older_q[i] <= older_q[i] & ~alloc_onehot_s0;
        end
      end
    end
  end

  // Dependency matrix, the row write wins over the column clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumContexts; i++) begin
        row_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumContexts; i++) begin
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
  logic [RingCountWidth-1:0] retire_ring_count[NumRings];
  /* verilator lint_on UNUSEDSIGNAL */

  fx_dispatch_retire u_retire (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept_s0           (accept_s0),
      .accept_ctx_s0       (alloc_ctx_s0),
      .accept_ring_s0      (fe_disp_op.ring),
      .ctx_done            (ctx_done_q),
      .hazard_table        (hazard_table_q),
      .result_table        (result_table_q),
      .op_table            (op_table_q),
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

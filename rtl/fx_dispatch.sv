// Dispatcher and ordering tracker. Each decoded op takes a free context, is
// compared against the hazards of every context in flight, and writes its row
// of the dependency matrix a cycle later. Ops whose rows are empty start
// oldest first, and results retire in ring order through a two-stage pipeline
// that assigns commit sequence numbers and releases the context's hazards.
module fx_dispatch
  import fx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         fe_disp_op_valid,
    input  fx_op_t                       fe_disp_op,
    output logic                         disp_fe_op_ready,
    output logic                         disp_fe_retire_valid,
    output fx_retire_t                   disp_fe_retire,
    input  logic                         fe_disp_retire_ready,
    input  logic                         fe_disp_halt,
    output logic                         disp_fe_idle,
    input  logic       [TreeIdWidth-1:0] fe_disp_csn_tree,
    output logic       [   CsnWidth-1:0] disp_fe_csn,
    output logic                         disp_search_start_valid,
    output fx_start_t                    disp_search_start,
    input  logic                         search_disp_start_ready,
    input  logic                         search_disp_result_valid,
    input  fx_result_t                   search_disp_result,
    output logic                         disp_search_result_ready
);

  localparam int unsigned RingCountWidth = CtxIdWidth + 1;

  typedef logic [NumContexts-1:0] ctx_mask_t;
  typedef logic [CtxIdWidth-1:0] ctx_id_t;
  typedef logic [TreeIdWidth-1:0] tree_id_t;
  typedef logic [CsnWidth-1:0] csn_t;

  // Hazard entry, one class per named tree
  typedef struct packed {
    fx_class_e class_a;
    fx_class_e class_b;
    fx_class_e class_out;
    tree_id_t  tree_a;
    tree_id_t  tree_b;
    tree_id_t  tree_out;
  } hazard_t;

  // Hazard fields that retirement needs
  typedef struct packed {
    logic invalid;
    logic set_op;
    fx_class_e class_a;
    tree_id_t tree_a;
    tree_id_t tree_b;
    tree_id_t tree_out;
  } retire_info_t;

  typedef struct packed {
    fx_status_e status;
    logic changed;
    logic replaced;
    logic [KeyWidth-1:0] key;
    logic [ValueWidth-1:0] value;
  } result_entry_t;

  function automatic hazard_t hazard_of(input logic invalid, input logic [7:0] opcode,
                                        input tree_id_t tree_a, input tree_id_t tree_b,
                                        input tree_id_t tree_out);
    hazard_t hazard;
    hazard.tree_a = tree_a;
    hazard.tree_b = tree_b;
    hazard.tree_out = tree_out;
    hazard.class_a = ClassNone;
    hazard.class_b = ClassNone;
    hazard.class_out = ClassNone;
    if (!invalid) begin
      hazard.class_a = fx_class_a(opcode);
      if (fx_is_set_op(opcode)) begin
        hazard.class_b   = ClassTreeRead;
        hazard.class_out = ClassTreeWrite;
      end
    end
    return hazard;
  endfunction

  function automatic logic is_point(input fx_class_e op_class);
    return (op_class == ClassPointRead) || (op_class == ClassPointWrite);
  endfunction

  function automatic logic is_writer(input fx_class_e op_class);
    return (op_class == ClassPointWrite) || (op_class == ClassTreeWrite);
  endfunction

  // Conflict of two classes on one tree
  function automatic logic class_conflict(input fx_class_e first, input fx_class_e second,
                                          input logic key_equal);
    logic conflict;
    conflict = 1'b0;
    if ((first != ClassNone) && (second != ClassNone)) begin
      if ((first == ClassTreeWrite) || (second == ClassTreeWrite)) begin
        conflict = 1'b1;
      end else if ((first == ClassTreeRead) || (second == ClassTreeRead)) begin
        conflict = is_writer(first) || is_writer(second);
      end else begin
        conflict = key_equal && (is_writer(first) || is_writer(second));
      end
    end
    return conflict;
  endfunction

  function automatic logic hazard_conflict(input hazard_t first, input hazard_t second,
                                           input logic key_equal);
    logic conflict;
    fx_class_e first_class[3];
    fx_class_e second_class[3];
    tree_id_t first_tree[3];
    tree_id_t second_tree[3];
    first_class = '{first.class_a, first.class_b, first.class_out};
    second_class = '{second.class_a, second.class_b, second.class_out};
    first_tree = '{first.tree_a, first.tree_b, first.tree_out};
    second_tree = '{second.tree_a, second.tree_b, second.tree_out};
    conflict = 1'b0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        if (first_tree[i] == second_tree[j]) begin
          conflict |= class_conflict(first_class[i], second_class[j], key_equal);
        end
      end
    end
    return conflict;
  endfunction

  function automatic ctx_id_t lowest_set(input ctx_mask_t mask);
    ctx_id_t index;
    index = '0;
    for (int i = NumContexts - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = ctx_id_t'(i);
      end
    end
    return index;
  endfunction

  // Context state
  ctx_mask_t ctx_valid_q;
  ctx_mask_t ctx_hold_q;
  ctx_mask_t ctx_started_q;
  ctx_mask_t ctx_done_q;
  ctx_mask_t older_q[NumContexts];
  ctx_mask_t row_q[NumContexts];
  fx_op_t op_table_q[NumContexts];
  hazard_t hazard_table_q[NumContexts];
  result_entry_t result_table_q[NumContexts];

  // Dispatch pipeline
  logic s1_valid_q;
  ctx_id_t s1_ctx_q;
  hazard_t s1_hazard_q;
  logic [KeyWidth-1:0] s1_key_q;
  logic s2_valid_q;
  ctx_id_t s2_ctx_q;
  logic s2_invalid_q;
  ctx_mask_t s2_conflict_q;

  // Start and retirement
  logic start_lock_valid_q;
  ctx_id_t start_lock_ctx_q;
  ctx_id_t ring_head_q[NumRings];
  ctx_id_t ring_tail_q[NumRings];
  logic [RingCountWidth-1:0] ring_count_q[NumRings];
  ctx_id_t ring_next_q[NumContexts];
  logic [RingIdWidth-1:0] retire_pointer_q;
  logic sel_valid_q;
  ctx_id_t sel_ctx_q;
  retire_info_t sel_info_q;
  logic out_valid_q;
  ctx_id_t out_ctx_q;
  fx_retire_t out_record_q;
  logic out_csn_write_q;
  tree_id_t out_csn_tree_q;
  csn_t out_csn_value_q;
  csn_t csn_q[NumTrees];
  csn_t disp_fe_csn_q;

  // Accept
  logic accept_s0;
  ctx_id_t alloc_ctx_s0;
  ctx_mask_t alloc_onehot_s0;
  hazard_t hazard_accept_s0;

  assign disp_fe_op_ready = !fe_disp_halt && !(&ctx_valid_q);
  assign accept_s0 = fe_disp_op_valid && disp_fe_op_ready;
  assign alloc_ctx_s0 = lowest_set(~ctx_valid_q);
  assign alloc_onehot_s0 = accept_s0 ? (ctx_mask_t'(1) << alloc_ctx_s0) : '0;
  assign hazard_accept_s0 = hazard_of(
      fe_disp_op.invalid,
      fe_disp_op.opcode,
      fe_disp_op.tree_a,
      fe_disp_op.tree_b,
      fe_disp_op.tree_out
  );

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      op_table_q[alloc_ctx_s0] <= fe_disp_op;
      hazard_table_q[alloc_ctx_s0] <= hazard_accept_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
    end else begin
      s1_valid_q <= accept_s0;
      if (accept_s0) begin
        s1_ctx_q <= alloc_ctx_s0;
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
  ctx_mask_t release_onehot_s3;

  assign release_s3 = out_valid_q && fe_disp_retire_ready;
  assign release_onehot_s3 = release_s3 ? (ctx_mask_t'(1) << out_ctx_q) : '0;

  // Hazard compare. The op in the row write stage has no hold bit yet, so it
  // is bypassed into the compare to catch back-to-back conflicts.
  ctx_mask_t compare_scope_s1;
  ctx_mask_t conflict_s1;

  assign compare_scope_s1 = ctx_hold_q | (s2_valid_q ? (ctx_mask_t'(1) << s2_ctx_q) : '0);

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      conflict_s1[i] = compare_scope_s1[i] &&
          hazard_conflict(s1_hazard_q, hazard_table_q[i], s1_key_q == op_table_q[i].key);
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
  logic ready_s2;

  assign row_write_valid_s2 = s2_valid_q && !s2_invalid_q;
  assign row_write_s2 = s2_conflict_q & ctx_hold_q & ~release_onehot_s3;
  assign row_write_onehot_s2 = row_write_valid_s2 ? (ctx_mask_t'(1) << s2_ctx_q) : '0;
  assign ready_s2 = row_write_valid_s2 && !(|(s2_conflict_q & ctx_hold_q));

  // Invalid ops finish in the row write stage
  ctx_mask_t invalid_done_s2;

  assign invalid_done_s2 = (s2_valid_q && s2_invalid_q) ? (ctx_mask_t'(1) << s2_ctx_q) : '0;

  // Start select, oldest ready context first
  ctx_mask_t start_candidate;
  ctx_mask_t start_oldest;
  logic start_any;
  ctx_id_t start_ctx;
  logic start_fire;
  ctx_mask_t start_onehot;

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      start_candidate[i] = ctx_hold_q[i] && !ctx_started_q[i] && !(|row_q[i]);
    end
    for (int i = 0; i < NumContexts; i++) begin
      start_oldest[i] = start_candidate[i] && !(|(start_candidate & older_q[i]));
    end
  end

  assign start_any = |start_candidate;

  always_comb begin
    if (start_lock_valid_q) begin
      start_ctx = start_lock_ctx_q;
    end else if (start_any) begin
      start_ctx = lowest_set(start_oldest);
    end else begin
      start_ctx = s2_ctx_q;
    end
  end

  assign disp_search_start_valid = start_lock_valid_q || start_any || ready_s2;
  assign start_fire = disp_search_start_valid && search_disp_start_ready;
  assign start_onehot = start_fire ? (ctx_mask_t'(1) << start_ctx) : '0;

  always_comb begin
    disp_search_start.ctx = start_ctx;
    disp_search_start.opcode = op_table_q[start_ctx].opcode;
    disp_search_start.tree_a = op_table_q[start_ctx].tree_a;
    disp_search_start.tree_b = op_table_q[start_ctx].tree_b;
    disp_search_start.tree_out = op_table_q[start_ctx].tree_out;
    disp_search_start.key = op_table_q[start_ctx].key;
    disp_search_start.upper_key = op_table_q[start_ctx].upper_key;
    disp_search_start.value = op_table_q[start_ctx].value;
    disp_search_start.out_addr = op_table_q[start_ctx].out_addr;
    disp_search_start.max_count = op_table_q[start_ctx].max_count;
  end

  // Hold the start until the engine takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_lock_valid_q <= 1'b0;
      start_lock_ctx_q   <= '0;
    end else begin
      start_lock_valid_q <= disp_search_start_valid && !search_disp_start_ready;
      if (disp_search_start_valid && !search_disp_start_ready) begin
        start_lock_ctx_q <= start_ctx;
      end
    end
  end

  // Results
  ctx_mask_t result_onehot;

  assign disp_search_result_ready = 1'b1;
  assign result_onehot = search_disp_result_valid ? (ctx_mask_t'(1) << search_disp_result.ctx) : '0;

  always_ff @(posedge clk) begin
    if (search_disp_result_valid) begin
      result_table_q[search_disp_result.ctx] <= '{
          status: search_disp_result.status,
          changed: search_disp_result.changed,
          replaced: search_disp_result.replaced,
          key: search_disp_result.key,
          value: search_disp_result.value
      };
    end
  end

  // Context flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= '0;
      ctx_hold_q <= '0;
      ctx_started_q <= '0;
      ctx_done_q <= '0;
    end else begin
      ctx_valid_q <= (ctx_valid_q | alloc_onehot_s0) & ~release_onehot_s3;
      ctx_hold_q <= (ctx_hold_q | row_write_onehot_s2) & ~release_onehot_s3;
      ctx_started_q <= (ctx_started_q | start_onehot | invalid_done_s2) & ~release_onehot_s3;
      ctx_done_q <= (ctx_done_q | result_onehot | invalid_done_s2) & ~release_onehot_s3;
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

  // Ring order lists
  logic [RingIdWidth-1:0] accept_ring_s0;
  logic [NumRings-1:0] ring_head_done;
  logic retire_any;
  logic [RingIdWidth-1:0] retire_ring;
  logic out_free;
  logic sel_load;

  assign accept_ring_s0 = fe_disp_op.ring;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      ring_head_done[r] = (ring_count_q[r] != '0) && ctx_done_q[ring_head_q[r]];
    end
  end

  // Round robin over rings whose oldest op has finished
  always_comb begin
    retire_any  = 1'b0;
    retire_ring = '0;
    for (int offset = NumRings - 1; offset >= 0; offset--) begin
      logic [RingIdWidth-1:0] ring;
      ring = retire_pointer_q + RingIdWidth'(offset);
      if (ring_head_done[ring]) begin
        retire_any  = 1'b1;
        retire_ring = ring;
      end
    end
  end

  assign out_free = !out_valid_q || fe_disp_retire_ready;
  assign sel_load = retire_any && (!sel_valid_q || out_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRings; r++) begin
        ring_head_q[r]  <= '0;
        ring_tail_q[r]  <= '0;
        ring_count_q[r] <= '0;
      end
      for (int i = 0; i < NumContexts; i++) begin
        ring_next_q[i] <= '0;
      end
      retire_pointer_q <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        logic push;
        logic pop;
        push = accept_s0 && (accept_ring_s0 == RingIdWidth'(r));
        pop  = sel_load && (retire_ring == RingIdWidth'(r));
        if (push && ((ring_count_q[r] == '0) || (pop && (ring_count_q[r] == RingCountWidth'(1)))))
        begin
          ring_head_q[r] <= alloc_ctx_s0;
        end else if (pop) begin
          ring_head_q[r] <= ring_next_q[ring_head_q[r]];
        end
        if (push) begin
          ring_tail_q[r] <= alloc_ctx_s0;
        end
        if (push != pop) begin
          ring_count_q[r] <= push ? (ring_count_q[r] + 1'b1) : (ring_count_q[r] - 1'b1);
        end
      end
      if (accept_s0 && (ring_count_q[accept_ring_s0] != '0)) begin
        ring_next_q[ring_tail_q[accept_ring_s0]] <= alloc_ctx_s0;
      end
      if (sel_load) begin
        retire_pointer_q <= retire_ring + 1'b1;
      end
    end
  end

  // Retire select stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_ctx_q   <= '0;
    end else begin
      if (sel_load) begin
        sel_valid_q <= 1'b1;
        sel_ctx_q   <= ring_head_q[retire_ring];
      end else if (out_free) begin
        sel_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel_load) begin
      sel_info_q <= '{
          invalid: hazard_table_q[ring_head_q[retire_ring]].class_a == ClassNone,
          set_op: hazard_table_q[ring_head_q[retire_ring]].class_out == ClassTreeWrite,
          class_a: hazard_table_q[ring_head_q[retire_ring]].class_a,
          tree_a: hazard_table_q[ring_head_q[retire_ring]].tree_a,
          tree_b: hazard_table_q[ring_head_q[retire_ring]].tree_b,
          tree_out: hazard_table_q[ring_head_q[retire_ring]].tree_out
      };
    end
  end

  // Commit sequence numbers. The record in the output stage has not retired
  // yet, so its new CSN is forwarded to the op behind it.
  result_entry_t sel_result;
  logic sel_invalid;
  logic sel_set_op;
  logic sel_write_a;
  logic sel_write_out;
  csn_t csn_a_current;
  csn_t csn_b_current;
  csn_t csn_out_current;
  csn_t csn_a_new;
  csn_t csn_out_new;
  fx_retire_t sel_record;
  logic sel_advance;

  function automatic csn_t csn_forward(input csn_t table_value, input tree_id_t tree,
                                       input logic pending_valid, input tree_id_t pending_tree,
                                       input csn_t pending_value);
    return (pending_valid && (pending_tree == tree)) ? pending_value : table_value;
  endfunction

  assign sel_result = result_table_q[sel_ctx_q];
  assign sel_invalid = sel_info_q.invalid;
  assign sel_set_op = sel_info_q.set_op;
  assign sel_write_a = sel_result.changed && (sel_info_q.class_a == ClassPointWrite);
  assign sel_write_out = sel_result.changed && sel_set_op;

  assign csn_a_current = csn_forward(
      csn_q[sel_info_q.tree_a],
      sel_info_q.tree_a,
      out_valid_q && out_csn_write_q,
      out_csn_tree_q,
      out_csn_value_q
  );
  assign csn_b_current = csn_forward(
      csn_q[sel_info_q.tree_b],
      sel_info_q.tree_b,
      out_valid_q && out_csn_write_q,
      out_csn_tree_q,
      out_csn_value_q
  );
  assign csn_out_current = csn_forward(
      csn_q[sel_info_q.tree_out],
      sel_info_q.tree_out,
      out_valid_q && out_csn_write_q,
      out_csn_tree_q,
      out_csn_value_q
  );
  assign csn_a_new = csn_a_current + 1'b1;
  assign csn_out_new = csn_out_current + 1'b1;

  always_comb begin
    sel_record.ring = op_table_q[sel_ctx_q].ring;
    sel_record.tag = op_table_q[sel_ctx_q].tag;
    sel_record.opcode = op_table_q[sel_ctx_q].opcode;
    sel_record.result_write = op_table_q[sel_ctx_q].result_write;
    sel_record.result_index = op_table_q[sel_ctx_q].result_index;
    if (sel_invalid) begin
      sel_record.status = StatusInvalid;
      sel_record.replaced = 1'b0;
      sel_record.key = '0;
      sel_record.value = '0;
      sel_record.csn_a = '0;
      sel_record.csn_b = '0;
      sel_record.csn_out = '0;
    end else begin
      sel_record.status = sel_result.status;
      sel_record.replaced = sel_result.replaced;
      sel_record.key = sel_result.key;
      sel_record.value = sel_result.value;
      sel_record.csn_a = sel_write_a ? csn_a_new : csn_a_current;
      sel_record.csn_b = sel_set_op ? csn_b_current : '0;
      sel_record.csn_out = sel_set_op ? (sel_write_out ? csn_out_new : csn_out_current) : '0;
    end
  end

  assign sel_advance = sel_valid_q && out_free;

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_ctx_q <= '0;
      out_csn_write_q <= 1'b0;
      out_csn_tree_q <= '0;
      out_csn_value_q <= '0;
    end else begin
      if (sel_advance) begin
        out_valid_q <= 1'b1;
        out_ctx_q <= sel_ctx_q;
        out_csn_write_q <= !sel_invalid && (sel_write_a || sel_write_out);
        out_csn_tree_q <= sel_write_out ? sel_info_q.tree_out : sel_info_q.tree_a;
        out_csn_value_q <= sel_write_out ? csn_out_new : csn_a_new;
      end else if (fe_disp_retire_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel_advance) begin
      out_record_q <= sel_record;
    end
  end

  assign disp_fe_retire_valid = out_valid_q;
  assign disp_fe_retire = out_record_q;

  // CSN table, written at retirement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NumTrees; t++) begin
        csn_q[t] <= '0;
      end
      disp_fe_csn_q <= '0;
    end else begin
      if (release_s3 && out_csn_write_q) begin
        csn_q[out_csn_tree_q] <= out_csn_value_q;
      end
      disp_fe_csn_q <= csn_q[fe_disp_csn_tree];
    end
  end

  assign disp_fe_csn  = disp_fe_csn_q;
  assign disp_fe_idle = !(|ctx_valid_q);

endmodule

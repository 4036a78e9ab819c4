// Retirement of the dispatcher. A select stage picks, round robin, a ring
// whose oldest op has finished and pops it from the ring's linked list, and a
// CSN stage reads the CSNs of the op's trees, adds one for a writer that
// changed its tree and loads the retire record. The result is read from the
// dispatcher's result RAMs as the op is selected. The CSN table is written at
// the retire handshake.
module fx_dispatch_retire
  import fx_pkg::*;
  import fx_dispatch_pkg::*;
#(
    parameter  int unsigned Contexts       = NumContexts,
    parameter  int unsigned Rings          = NumRings,
    localparam int unsigned CtxWidth       = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned RingWidth      = (Rings > 1) ? $clog2(Rings) : 1,
    localparam int unsigned RingCountWidth = CtxWidth + 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  accept_s0,
    input  logic             [      CtxWidth-1:0] accept_ctx_s0,
    input  logic             [     RingWidth-1:0] accept_ring_s0,
    input  logic             [      Contexts-1:0] ctx_done,
    input  fx_hazard_t                            hazard_table        [Contexts],
    input  fx_op_info_t                           info_table          [Contexts],
    output logic                                  result_read,
    output logic             [      CtxWidth-1:0] result_read_ctx,
    input  fx_result_entry_t                      sel_result,
    output logic                                  disp_fe_retire_valid,
    output fx_retire_t                            disp_fe_retire,
    input  logic                                  fe_disp_retire_ready,
    input  logic             [   TreeIdWidth-1:0] fe_disp_csn_tree,
    output logic             [      CsnWidth-1:0] disp_fe_csn,
    output logic                                  release_s3,
    output logic             [      CtxWidth-1:0] release_ctx_s3,
    output logic                                  retire_sel_valid,
    output logic             [RingCountWidth-1:0] retire_ring_count   [   Rings]
);

  typedef logic [CtxWidth-1:0] ctx_id_t;
  typedef logic [TreeIdWidth-1:0] tree_id_t;
  typedef logic [CsnWidth-1:0] csn_t;

  // Hazard fields that retirement needs
  typedef struct packed {
    logic invalid;
    logic set_op;
    fx_class_e class_a;
    tree_id_t tree_a;
    tree_id_t tree_b;
    tree_id_t tree_out;
  } retire_info_t;

  ctx_id_t ring_head_q[Rings];
  ctx_id_t ring_tail_q[Rings];
  logic [RingCountWidth-1:0] ring_count_q[Rings];
  ctx_id_t ring_next_q[Contexts];
  logic [RingWidth-1:0] retire_pointer_q;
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

  // Ring order lists
  logic [Rings-1:0] ring_head_done;
  logic retire_any;
  logic [RingWidth-1:0] retire_ring;
  logic out_free;
  logic sel_load;

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      ring_head_done[r] = (ring_count_q[r] != '0) && ctx_done[ring_head_q[r]];
    end
  end

  // Round robin over rings whose oldest op has finished. The pointer wraps
  // at a power of two, so Rings must be one.
  always_comb begin
    retire_any  = 1'b0;
    retire_ring = '0;
    for (int offset = Rings - 1; offset >= 0; offset--) begin
      logic [RingWidth-1:0] ring;
      ring = retire_pointer_q + RingWidth'(offset);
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
      for (int r = 0; r < Rings; r++) begin
        ring_head_q[r]  <= '0;
        ring_tail_q[r]  <= '0;
        ring_count_q[r] <= '0;
      end
      for (int i = 0; i < Contexts; i++) begin
        ring_next_q[i] <= '0;
      end
      retire_pointer_q <= '0;
    end else begin
      for (int r = 0; r < Rings; r++) begin
        logic push;
        logic pop;
        push = accept_s0 && (accept_ring_s0 == RingWidth'(r));
        pop  = sel_load && (retire_ring == RingWidth'(r));
        if (push && ((ring_count_q[r] == '0) || (pop && (ring_count_q[r] == RingCountWidth'(1)))))
        begin
          ring_head_q[r] <= accept_ctx_s0;
        end else if (pop) begin
          ring_head_q[r] <= ring_next_q[ring_head_q[r]];
        end
        if (push) begin
          ring_tail_q[r] <= accept_ctx_s0;
        end
        if (push != pop) begin
          ring_count_q[r] <= push ? (ring_count_q[r] + 1'b1) : (ring_count_q[r] - 1'b1);
        end
      end
      if (accept_s0 && (ring_count_q[accept_ring_s0] != '0)) begin
        ring_next_q[ring_tail_q[accept_ring_s0]] <= accept_ctx_s0;
      end
      if (sel_load) begin
        retire_pointer_q <= retire_ring + 1'b1;
      end
    end
  end

  // Select stage, with the result read of the selected context
  assign result_read = sel_load;
  assign result_read_ctx = ring_head_q[retire_ring];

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
          invalid: hazard_table[ring_head_q[retire_ring]].class_a == ClassNone,
          set_op: hazard_table[ring_head_q[retire_ring]].class_out == ClassTreeWrite,
          class_a: hazard_table[ring_head_q[retire_ring]].class_a,
          tree_a: hazard_table[ring_head_q[retire_ring]].tree_a,
          tree_b: hazard_table[ring_head_q[retire_ring]].tree_b,
          tree_out: hazard_table[ring_head_q[retire_ring]].tree_out
      };
    end
  end

  // Commit sequence numbers. The record in the output stage has not retired
  // yet, so its new CSN is forwarded to the op behind it.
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
    sel_record.ring = info_table[sel_ctx_q].ring;
    sel_record.tag = info_table[sel_ctx_q].tag;
    sel_record.opcode = info_table[sel_ctx_q].opcode;
    sel_record.result_write = info_table[sel_ctx_q].result_write;
    sel_record.result_index = info_table[sel_ctx_q].result_index;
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
  assign release_s3 = out_valid_q && fe_disp_retire_ready;
  assign release_ctx_s3 = out_ctx_q;
  assign retire_sel_valid = sel_valid_q;
  assign retire_ring_count = ring_count_q;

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

  assign disp_fe_csn = disp_fe_csn_q;

endmodule

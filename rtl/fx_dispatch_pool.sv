// Pool gate of the dispatcher. An INSERT or DELETE that no set operation
// holds back enters the gate at its compare, and its second pass may start
// only once the gate lets it go. The oldest gated context is let go, one a
// cycle: a DELETE at once, an INSERT with an earmark of nine nodes while the
// memory unit's free count covers it and every earmark held, or else alone
// once every older pool user has retired.
module fx_dispatch_pool
  import fx_pkg::*;
#(
    parameter  int unsigned Contexts       = NumContexts,
    localparam int unsigned CtxWidth       = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned MarkCountWidth = CtxWidth + 1,
    localparam int unsigned NeedWidth      = $clog2(EarmarkNodes * (Contexts + 1) + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [      Contexts-1:0] older             [Contexts],
    input  logic [      Contexts-1:0] ctx_hold,
    input  logic [      Contexts-1:0] ctx_pool,
    input  logic [      Contexts-1:0] ctx_delete,
    input  logic [      Contexts-1:0] ctx_scarce,
    input  logic                      gate_enter_s1,
    input  logic [      CtxWidth-1:0] gate_ctx_s1,
    input  logic [      Contexts-1:0] upd_result_onehot,
    input  logic [      Contexts-1:0] release_onehot_s3,
    input  logic [ PoolFreeWidth-1:0] mem_disp_pool_free,
    output logic [      Contexts-1:0] ctx_gate_q,
    output logic [      Contexts-1:0] ctx_mark_q,
    output logic [      Contexts-1:0] ctx_alone_q,
    output logic [MarkCountWidth-1:0] mark_count_q,
    output logic [     NeedWidth-1:0] mark_need_q
);

  localparam int unsigned CompareWidth = (NeedWidth > PoolFreeWidth) ? NeedWidth : PoolFreeWidth;

  typedef logic [Contexts-1:0] ctx_mask_t;

  // Pool users ahead of each context
  ctx_mask_t scarce_held;
  ctx_mask_t pool_held;
  ctx_mask_t older_gated;
  ctx_mask_t older_scarce;
  ctx_mask_t older_pool;

  assign scarce_held = ctx_hold & ctx_scarce;
  assign pool_held   = ctx_hold & ctx_pool;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      older_gated[i]  = |(ctx_gate_q & older[i]);
      older_scarce[i] = |(scarce_held & older[i]);
      older_pool[i]   = |(pool_held & older[i]);
    end
  end

  // Let-go of the oldest gated context. The free count comes from the
  // memory unit's border, so it only selects between terms that the
  // registers have already decided.
  logic mark_fits;
  logic alone_held;
  ctx_mask_t head;
  logic head_insert;
  ctx_mask_t let_go;
  ctx_mask_t mark_set;
  ctx_mask_t alone_set;

  assign mark_fits = CompareWidth'(mem_disp_pool_free) >= CompareWidth'(mark_need_q);
  assign alone_held = |ctx_alone_q;
  assign head = alone_held ? '0 : (ctx_gate_q & ~older_gated & ~older_scarce);
  assign head_insert = |(head & ~ctx_delete & ~release_onehot_s3);
  assign let_go = head & (ctx_delete | (mark_fits ? '1 : ~older_pool));
  assign mark_set = mark_fits ? (head & ~ctx_delete & ~release_onehot_s3) : '0;
  assign alone_set = mark_fits ? '0 : (head & ~ctx_delete & ~older_pool);

  // Gate state
  ctx_mask_t gate_enter_onehot;
  ctx_mask_t mark_drop;

  assign gate_enter_onehot = gate_enter_s1 ? (ctx_mask_t'(1) << gate_ctx_s1) : '0;
  assign mark_drop = ctx_mark_q & (upd_result_onehot | release_onehot_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_gate_q  <= '0;
      ctx_mark_q  <= '0;
      ctx_alone_q <= '0;
    end else begin
      ctx_gate_q  <= (ctx_gate_q | gate_enter_onehot) & ~let_go & ~release_onehot_s3;
      ctx_mark_q  <= (ctx_mark_q | mark_set) & ~mark_drop;
      ctx_alone_q <= (ctx_alone_q | alone_set) & ~release_onehot_s3;
    end
  end

  // Earmark count and the nodes it needs for one more. A context drops its
  // earmark once, so a release in the cycle of its update result is not
  // counted again.
  logic mark_add;
  logic drop_result;
  logic drop_release;
  logic mark_step;
  logic [1:0] drops;
  logic [MarkCountWidth-1:0] count_dropped;
  logic [NeedWidth-1:0] need_dropped;
  logic [MarkCountWidth-1:0] count_next;
  logic [NeedWidth-1:0] need_next;

  assign mark_add = mark_fits && head_insert;
  assign drop_result = |(ctx_mark_q & upd_result_onehot);
  assign drop_release = |(ctx_mark_q & release_onehot_s3 & ~upd_result_onehot);
  assign drops = 2'(drop_result) + 2'(drop_release);
  assign mark_step = mark_add || (drops != '0);

  // Drops first from the registers, then the add by the free count
  always_comb begin
    case (drops)
      2'd1: begin
        count_dropped = mark_count_q - MarkCountWidth'(1);
        need_dropped  = mark_need_q - NeedWidth'(EarmarkNodes);
      end
      2'd2: begin
        count_dropped = mark_count_q - MarkCountWidth'(2);
        need_dropped  = mark_need_q - NeedWidth'(2 * EarmarkNodes);
      end
      default: begin
        count_dropped = mark_count_q;
        need_dropped  = mark_need_q;
      end
    endcase
  end

  assign count_next = mark_add ? (count_dropped + MarkCountWidth'(1)) : count_dropped;
  assign need_next  = mark_add ? (need_dropped + NeedWidth'(EarmarkNodes)) : need_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_count_q <= '0;
      mark_need_q  <= NeedWidth'(EarmarkNodes);
    end else if (mark_step) begin
      mark_count_q <= count_next;
      mark_need_q  <= need_next;
    end
  end

endmodule

// Bound assertions of the dispatcher's pool gate
module fx_dispatch_pool_checker
  import fx_pkg::*;
#(
    parameter  int unsigned Contexts       = NumContexts,
    localparam int unsigned CtxWidth       = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned MarkCountWidth = CtxWidth + 1,
    localparam int unsigned NeedWidth      = $clog2(EarmarkNodes * (Contexts + 1) + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [      Contexts-1:0] ctx_hold,
    input logic [      Contexts-1:0] release_onehot_s3,
    input logic [ PoolFreeWidth-1:0] mem_disp_pool_free,
    input logic [      Contexts-1:0] ctx_gate_q,
    input logic [      Contexts-1:0] ctx_mark_q,
    input logic [      Contexts-1:0] ctx_alone_q,
    input logic [MarkCountWidth-1:0] mark_count_q,
    input logic [     NeedWidth-1:0] mark_need_q,
    input logic [      Contexts-1:0] let_go,
    input logic [      Contexts-1:0] mark_set
);

  // Count and need follow the earmark flags
  a_mark_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mark_count_q) == $countones(ctx_mark_q));
  a_mark_need :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(mark_need_q) == EarmarkNodes * (32'(mark_count_q) + 1));

  // A context is gated, earmarked, alone or none of them
  a_flags_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ctx_gate_q & ctx_mark_q) == '0) && ((ctx_gate_q & ctx_alone_q) == '0) &&
      ((ctx_mark_q & ctx_alone_q) == '0));

  // One let-go a cycle, none beside an alone context, and one alone at most
  a_one_let_go :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(let_go) <= 1);
  a_alone_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_alone_q != '0) |-> (let_go == '0));
  a_one_alone :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ctx_alone_q) <= 1);

  // An earmark is given only where the free count covers every earmark
  a_mark_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mark_set != '0) |->
      32'(mem_disp_pool_free) >= EarmarkNodes * ($countones(
      ctx_mark_q
  ) + 1));

  // Flags of a context that retires are gone in the next cycle
  a_release_clears :
  assert property (@(posedge clk) disable iff (!rst_n) (release_onehot_s3 != '0) |=> (($past(
      release_onehot_s3
  ) & (ctx_gate_q | ctx_mark_q | ctx_alone_q)) == '0));

  // Earmarked and alone contexts are in flight
  a_flags_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ctx_mark_q | ctx_alone_q) & ~ctx_hold) == '0);

endmodule

bind fx_dispatch_pool fx_dispatch_pool_checker #(
    .Contexts(Contexts)
) u_fx_dispatch_pool_checker (.*);

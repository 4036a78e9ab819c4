// Start port of the dispatcher. It picks the offer of the next cycle from the
// next state of the contexts: the held offer, else the oldest candidate, else
// the op that enters the row write stage ready. The offer is registered and
// its op data is read from the port's own RAM in the same cycle, so the data
// arrives with the offer.
module fx_dispatch_start
  import fx_pkg::*;
  import fx_dispatch_pkg::*;
#(
    parameter  int unsigned Contexts = NumContexts,
    localparam int unsigned CtxWidth = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [Contexts-1:0] candidate_next,
    input  logic        [Contexts-1:0] older            [Contexts],
    input  logic                       bypass_valid_next,
    input  logic        [CtxWidth-1:0] bypass_ctx_next,
    input  logic                       data_write,
    input  logic        [CtxWidth-1:0] data_write_ctx,
    input  fx_op_data_t                data_write_value,
    output logic                       offer_read,
    output logic        [CtxWidth-1:0] offer_ctx_next,
    output logic                       start_valid,
    output logic        [CtxWidth-1:0] start_ctx,
    output fx_op_data_t                start_data,
    input  logic                       start_ready,
    output logic        [Contexts-1:0] start_onehot
);

  function automatic logic [CtxWidth-1:0] lowest_set(input logic [Contexts-1:0] mask);
    logic [CtxWidth-1:0] index;
    index = '0;
    for (int i = Contexts - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = CtxWidth'(i);
      end
    end
    return index;
  endfunction

  logic                offer_valid_q;
  logic [CtxWidth-1:0] offer_ctx_q;
  logic [Contexts-1:0] oldest_next;
  logic                any_next;
  logic                offer_hold;
  logic                offer_valid_next;

  // Oldest candidate of the next cycle
  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      oldest_next[i] = candidate_next[i] && !(|(candidate_next & older[i]));
    end
  end

  assign any_next   = |candidate_next;

  // Hold the offer until the engine takes it
  assign offer_hold = offer_valid_q && !start_ready;

  always_comb begin
    if (offer_hold) begin
      offer_ctx_next = offer_ctx_q;
    end else if (any_next) begin
      offer_ctx_next = lowest_set(oldest_next);
    end else begin
      offer_ctx_next = bypass_ctx_next;
    end
  end

  assign offer_valid_next = offer_hold || any_next || bypass_valid_next;
  assign offer_read = offer_valid_next && !offer_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_ctx_q   <= '0;
    end else begin
      offer_valid_q <= offer_valid_next;
      if (offer_read) begin
        offer_ctx_q <= offer_ctx_next;
      end
    end
  end

  // Op data, read with the offer
  fx_ram_1r1w #(
      .Depth(Contexts),
      .Width($bits(fx_op_data_t))
  ) u_data (
      .clk  (clk),
      .re   (offer_read),
      .raddr(offer_ctx_next),
      .rdata(start_data),
      .we   (data_write),
      .waddr(data_write_ctx),
      .wdata(data_write_value)
  );

  assign start_valid  = offer_valid_q;
  assign start_ctx    = offer_ctx_q;
  assign start_onehot = (offer_valid_q && start_ready) ? (Contexts'(1) << offer_ctx_q) : '0;

endmodule

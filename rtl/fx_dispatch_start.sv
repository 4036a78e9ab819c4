// Start port of the dispatcher. It offers the oldest candidate context, or
// the op in the row write stage when no context waits, and holds the offer on
// the same context until the engine takes it.
module fx_dispatch_start
  import fx_pkg::*;
  import fx_dispatch_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [NumContexts-1:0] candidate,
    input  logic [NumContexts-1:0] older       [NumContexts],
    input  logic                   bypass_valid,
    input  logic [ CtxIdWidth-1:0] bypass_ctx,
    output logic                   start_valid,
    output logic [ CtxIdWidth-1:0] start_ctx,
    input  logic                   start_ready,
    output logic [NumContexts-1:0] start_onehot
);

  logic                   lock_valid_q;
  logic [ CtxIdWidth-1:0] lock_ctx_q;
  logic [NumContexts-1:0] oldest;
  logic                   any;
  logic                   fire;

  // Oldest candidate
  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      oldest[i] = candidate[i] && !(|(candidate & older[i]));
    end
  end

  assign any = |candidate;

  always_comb begin
    if (lock_valid_q) begin
      start_ctx = lock_ctx_q;
    end else if (any) begin
      start_ctx = fx_lowest_set(oldest);
    end else begin
      start_ctx = bypass_ctx;
    end
  end

  assign start_valid = lock_valid_q || any || bypass_valid;
  assign fire = start_valid && start_ready;
  assign start_onehot = fire ? (NumContexts'(1) << start_ctx) : '0;

  // Hold the offer until the engine takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= 1'b0;
      lock_ctx_q   <= '0;
    end else begin
      lock_valid_q <= start_valid && !start_ready;
      if (start_valid && !start_ready) begin
        lock_ctx_q <= start_ctx;
      end
    end
  end

endmodule

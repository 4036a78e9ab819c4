// Oldest-first arbitration over the contexts. An age matrix records the start
// order, and each request vector is granted to the requester that no other
// requester predates. One matrix serves node accesses and results.
module fx_search_arbiter
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  start_fire,
    input logic [CtxIdWidth-1:0] start_ctx,

    input  logic [NumContexts-1:0] issue_request,
    output logic [NumContexts-1:0] issue_grant,

    input  logic [NumContexts-1:0] result_request,
    output logic [NumContexts-1:0] result_grant
);

  // older_q[i][j] is set when context i started before context j
  logic [NumContexts-1:0][NumContexts-1:0] older_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (start_fire) begin
      for (int i = 0; i < NumContexts; i++) begin
        older_q[start_ctx][i] <= 1'b0;
        if (CtxIdWidth'(i) != start_ctx) begin
          older_q[i][start_ctx] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NumContexts; j++) begin
      logic issue_blocked;
      logic result_blocked;
      issue_blocked  = 1'b0;
      result_blocked = 1'b0;
      for (int i = 0; i < NumContexts; i++) begin
        issue_blocked |= issue_request[i] && older_q[i][j];
        result_blocked |= result_request[i] && older_q[i][j];
      end
      issue_grant[j]  = issue_request[j] && !issue_blocked;
      result_grant[j] = result_request[j] && !result_blocked;
    end
  end

endmodule

// Tree table port of the search pipeline. Path write-back, restarts and new
// commands share the port in that order, and the chosen read index is
// registered before it leaves the unit. The entry arrives two cycles after
// the port, and the command register file is read one cycle before that.
module fx_search_tree_read
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   publish_read_valid,
    input logic [TreeIdWidth-1:0] publish_read_tree,

    input  logic                   disp_search_start_valid,
    input  logic [ CtxIdWidth-1:0] start_ctx,
    input  logic [TreeIdWidth-1:0] start_tree,
    output logic                   start_ready,
    output logic                   start_fire,

    input  logic [NumContexts-1:0]                  restart_request,
    input  logic [NumContexts-1:0][TreeIdWidth-1:0] ctx_tree,
    output logic                                    restart_fire,
    output logic [ CtxIdWidth-1:0]                  restart_ctx,

    output logic                   read_valid,
    output logic [TreeIdWidth-1:0] read_tree,

    output logic                  command_read_valid,
    output logic [CtxIdWidth-1:0] command_read_ctx,
    output logic                  tree_valid,
    output logic [CtxIdWidth-1:0] tree_ctx
);

  localparam int unsigned TreeReadDelay = 3;

  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Lowest restarting context first
  always_comb begin
    restart_ctx = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (restart_request[c]) begin
        restart_ctx = CtxIdWidth'(c);
      end
    end
  end

  assign start_ready  = ready_q && !(|restart_request) && !publish_read_valid;
  assign start_fire   = disp_search_start_valid && start_ready;
  assign restart_fire = ready_q && (|restart_request) && !publish_read_valid;

  // Port register
  logic                   read_load;
  logic                   read_valid_q;
  logic [TreeIdWidth-1:0] read_tree_q;

  assign read_load = publish_read_valid || start_fire || restart_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_load;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      read_tree_q <= publish_read_valid ? publish_read_tree :
          start_fire ? start_tree : ctx_tree[restart_ctx];
    end
  end

  assign read_valid = read_valid_q;
  assign read_tree  = read_tree_q;

  // Reads of starts and restarts in flight
  logic [TreeReadDelay-1:0]                 pending_valid_q;
  logic [TreeReadDelay-1:0][CtxIdWidth-1:0] pending_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
    end else begin
      pending_valid_q <= {pending_valid_q[TreeReadDelay-2:0], start_fire || restart_fire};
    end
  end

  always_ff @(posedge clk) begin
    pending_ctx_q <= {pending_ctx_q[TreeReadDelay-2:0], start_fire ? start_ctx : restart_ctx};
  end

  assign command_read_valid = pending_valid_q[TreeReadDelay-2];
  assign command_read_ctx   = pending_ctx_q[TreeReadDelay-2];
  assign tree_valid         = pending_valid_q[TreeReadDelay-1];
  assign tree_ctx           = pending_ctx_q[TreeReadDelay-1];

endmodule

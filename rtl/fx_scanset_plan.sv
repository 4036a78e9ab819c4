// Output shape of a set operation. The first merge pass counts its keys into
// a chain of counters, one per level, where a level gains a node whenever the
// level below starts one, so the node count of every level is ceil(m / 30)
// without a divider. A short walk up the levels then sums the nodes and finds
// the height.
module fx_scanset_plan
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic count_valid,
    input logic compute_valid,

    output logic                                   plan_done_q,
    output logic [ PlanLevels-1:0][CountWidth-1:0] plan_items_q,
    output logic [HeightWidth-1:0]                 plan_height_q,
    output logic [NodeIdWidth-1:0]                 plan_total_q
);

  localparam int unsigned LeafEntries = NodeEntries;

  logic [PlanLevels-1:0][PhaseWidth-1:0] phase_q;
  logic [PlanLevels-1:0]                 bump;

  // Counter chain
  always_comb begin
    logic carry;
    carry = count_valid;
    for (int l = 0; l < PlanLevels; l++) begin
      bump[l] = carry;
      carry   = carry && (phase_q[l] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_items_q <= '0;
      phase_q      <= '0;
    end else if (clear) begin
      plan_items_q <= '0;
      phase_q      <= '0;
    end else begin
      for (int l = 0; l < PlanLevels; l++) begin
        if (bump[l]) begin
          plan_items_q[l] <= plan_items_q[l] + CountWidth'(1);
          phase_q[l] <= (phase_q[l] == PhaseWidth'(LeafEntries - 1)) ? '0 :
              phase_q[l] + PhaseWidth'(1);
        end
      end
    end
  end

  // Walk up the levels until one holds a single node. The count of a level
  // is registered before it is added, to keep the mux and the adder apart.
  logic                  walk_q;
  logic [LevelWidth-1:0] walk_level_q;
  logic [CountWidth-1:0] walk_nodes;
  logic                  walk_root;
  logic                  add_q;
  logic                  add_last_q;
  logic [CountWidth-1:0] add_nodes_q;

  assign walk_nodes = plan_items_q[{1'b0, walk_level_q}+(LevelWidth+1)'(1)];
  assign walk_root = (walk_nodes == CountWidth'(1)) || (walk_level_q == LevelWidth'(MaxHeight - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q        <= 1'b0;
      walk_level_q  <= '0;
      add_q         <= 1'b0;
      add_last_q    <= 1'b0;
      plan_done_q   <= 1'b0;
      plan_height_q <= '0;
      plan_total_q  <= '0;
    end else if (clear) begin
      walk_q        <= 1'b0;
      walk_level_q  <= '0;
      add_q         <= 1'b0;
      add_last_q    <= 1'b0;
      plan_done_q   <= 1'b0;
      plan_height_q <= '0;
      plan_total_q  <= '0;
    end else begin
      if (compute_valid && !walk_q && !add_q) begin
        walk_q       <= 1'b1;
        walk_level_q <= '0;
        plan_total_q <= '0;
      end else if (walk_q) begin
        if (walk_root) begin
          walk_q        <= 1'b0;
          plan_height_q <= HeightWidth'(walk_level_q) + HeightWidth'(1);
        end else begin
          walk_level_q <= walk_level_q + LevelWidth'(1);
        end
      end
      add_q <= walk_q;
      if (walk_q) begin
        add_last_q <= walk_root;
      end
      if (add_q) begin
        plan_total_q <= plan_total_q + NodeIdWidth'(add_nodes_q);
        if (add_last_q) begin
          plan_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_q) begin
      add_nodes_q <= walk_nodes;
    end
  end

endmodule

// Node allocator for the update and scan engines. Never-used ids come from the
// bump pointer while it is below the pool size, and after that from the top of
// the free stack. The available count is kept as a register and moved by
// reserves, unreserves and ids that reach the stack, so a reserve is answered
// in the cycle it arrives. A bump or depth write or a pool size change
// recomputes it in the following cycle, during which reserves are refused.
module fx_memory_alloc
  import fx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic             [NodeIdWidth-1:0] cfg_pool_size,
    input  logic                               fe_mem_bump_write_valid,
    input  logic             [NodeIdWidth-1:0] fe_mem_bump_write,
    input  logic                               fe_mem_stack_write_valid,
    output fx_alloc_status_t                   mem_fe_alloc_status,
    input  logic                               upd_mem_reserve_valid,
    input  logic             [NodeIdWidth-1:0] upd_mem_reserve_count,
    output logic                               mem_upd_reserve_ok,
    input  logic                               upd_mem_unreserve_valid,
    input  logic             [NodeIdWidth-1:0] upd_mem_unreserve_count,
    input  logic                               upd_mem_alloc_valid,
    output logic                               mem_upd_alloc_ready,
    output logic             [NodeIdWidth-1:0] mem_upd_alloc_id,
    input  logic                               scan_mem_reserve_valid,
    input  logic             [NodeIdWidth-1:0] scan_mem_reserve_count,
    output logic                               mem_scan_reserve_ok,
    input  logic                               scan_mem_unreserve_valid,
    input  logic             [NodeIdWidth-1:0] scan_mem_unreserve_count,
    input  logic                               scan_mem_alloc_valid,
    output logic                               mem_scan_alloc_ready,
    output logic             [NodeIdWidth-1:0] mem_scan_alloc_id,
    output logic                               alloc_reserve_none,
    // Free stack and limbo
    input  logic                               stack_alloc_pop_ready,
    input  logic             [NodeIdWidth-1:0] stack_alloc_pop_id,
    output logic                               alloc_stack_pop,
    input  logic                               stack_push,
    input  logic             [NodeIdWidth-1:0] stack_depth,
    input  logic             [            6:0] limbo_count
);

  localparam int unsigned WideWidth = NodeIdWidth + 3;

  logic [NodeIdWidth-1:0] pool_size_q;
  logic [NodeIdWidth-1:0] bump_q;
  logic [NodeIdWidth-1:0] upd_reserved_q;
  logic [NodeIdWidth-1:0] scan_reserved_q;
  logic [NodeIdWidth-1:0] available_q;
  logic resync_q;
  logic pool_size_change;
  logic resync_start;
  logic reserve_open;
  logic reserve_any;
  logic unreserve_any;
  logic [NodeIdWidth:0] reserve_both;
  logic upd_alloc_take;
  logic scan_alloc_take;
  logic alloc_take;
  logic alloc_base_ready;
  logic from_bump;
  logic bump_en;
  logic upd_reserved_en;
  logic scan_reserved_en;
  logic available_en;
  logic [NodeIdWidth-1:0] upd_reserve_amount;
  logic [NodeIdWidth-1:0] scan_reserve_amount;
  logic [NodeIdWidth-1:0] upd_unreserve_amount;
  logic [NodeIdWidth-1:0] scan_unreserve_amount;
  logic [WideWidth-1:0] recount;
  logic [NodeIdWidth-1:0] available_step;

  // Configuration changes
  assign pool_size_change = (cfg_pool_size != pool_size_q);
  assign resync_start = fe_mem_bump_write_valid || fe_mem_stack_write_valid || pool_size_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_size_q <= '0;
    end else if (pool_size_change) begin
      pool_size_q <= cfg_pool_size;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q <= 1'b0;
    end else begin
      resync_q <= resync_start;
    end
  end

  // Reserve. Both engines can be served in one cycle. The scan engine's count is then
  // checked against the sum, which is one bit wider so it cannot wrap.
  assign reserve_open = !resync_q && !resync_start;
  assign reserve_both = {1'b0, upd_mem_reserve_count} + {1'b0, scan_mem_reserve_count};
  assign mem_upd_reserve_ok = upd_mem_reserve_valid && reserve_open &&
      (upd_mem_reserve_count <= available_q);
  assign mem_scan_reserve_ok = scan_mem_reserve_valid && reserve_open &&
      (mem_upd_reserve_ok ? (reserve_both <= {1'b0, available_q}) :
      (scan_mem_reserve_count <= available_q));
  assign upd_reserve_amount = mem_upd_reserve_ok ? upd_mem_reserve_count : '0;
  assign scan_reserve_amount = mem_scan_reserve_ok ? scan_mem_reserve_count : '0;
  assign upd_unreserve_amount = upd_mem_unreserve_valid ? upd_mem_unreserve_count : '0;
  assign scan_unreserve_amount = scan_mem_unreserve_valid ? scan_mem_unreserve_count : '0;
  assign reserve_any = mem_upd_reserve_ok || mem_scan_reserve_ok;
  assign unreserve_any = upd_mem_unreserve_valid || scan_mem_unreserve_valid;

  // Allocate, never-used ids first. The stack pops one id per cycle, so the update engine
  // has priority and the scan engine is not ready in a cycle where the update engine takes.
  assign from_bump = (bump_q < pool_size_q);
  assign alloc_base_ready = (from_bump || stack_alloc_pop_ready) && !resync_q;
  assign mem_upd_alloc_ready = alloc_base_ready && (upd_reserved_q != '0);
  assign mem_upd_alloc_id = from_bump ? bump_q : stack_alloc_pop_id;
  assign upd_alloc_take = upd_mem_alloc_valid && mem_upd_alloc_ready;
  assign mem_scan_alloc_ready = alloc_base_ready && (scan_reserved_q != '0) && !upd_alloc_take;
  assign mem_scan_alloc_id = mem_upd_alloc_id;
  assign scan_alloc_take = scan_mem_alloc_valid && mem_scan_alloc_ready;
  assign alloc_take = upd_alloc_take || scan_alloc_take;
  assign alloc_stack_pop = alloc_take && !from_bump;

  // Bump pointer
  assign bump_en = fe_mem_bump_write_valid || (alloc_take && from_bump);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q <= '0;
    end else if (bump_en) begin
      bump_q <= fe_mem_bump_write_valid ? fe_mem_bump_write : bump_q + NodeIdWidth'(1);
    end
  end

  // Reservations of each engine
  assign upd_reserved_en  = mem_upd_reserve_ok || upd_mem_unreserve_valid || upd_alloc_take;
  assign scan_reserved_en = mem_scan_reserve_ok || scan_mem_unreserve_valid || scan_alloc_take;

  // The reserve amounts depend on the compares with the available count, so they go last
  logic [NodeIdWidth-1:0] upd_reserved_next;
  logic [NodeIdWidth-1:0] scan_reserved_next;

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(5)
  ) u_upd_reserved (
      .operand(
      '{
          upd_reserved_q,
          NodeIdWidth'(2),
          ~NodeIdWidth'(upd_alloc_take),
          ~upd_unreserve_amount,
          upd_reserve_amount
      }
      ),
      .sum(upd_reserved_next)
  );

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(5)
  ) u_scan_reserved (
      .operand(
      '{
          scan_reserved_q,
          NodeIdWidth'(2),
          ~NodeIdWidth'(scan_alloc_take),
          ~scan_unreserve_amount,
          scan_reserve_amount
      }
      ),
      .sum(scan_reserved_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_reserved_q <= '0;
    end else if (upd_reserved_en) begin
      upd_reserved_q <= upd_reserved_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_reserved_q <= '0;
    end else if (scan_reserved_en) begin
      scan_reserved_q <= scan_reserved_next;
    end
  end

  assign alloc_reserve_none = (upd_reserved_q == '0) && (scan_reserved_q == '0);

  // Available count, clamped at zero when a bump write passes the pool size. An allocation
  // moves the bump or the depth and the reservations together, so it leaves the count alone.
  // Both sums take the registers first and the engines' counts last. Each subtrahend is
  // added inverted, and the constant operand holds their plus ones and the pushed id.
  fx_memory_sum #(
      .Width(WideWidth),
      .Count(8)
  ) u_recount (
      .operand(
      '{
          WideWidth'(pool_size_q),
          ~WideWidth'(bump_q),
          WideWidth'(stack_depth),
          ~WideWidth'(upd_reserved_q),
          ~WideWidth'(scan_reserved_q),
          WideWidth'(3'd3 + 3'(stack_push)),
          WideWidth'(upd_unreserve_amount),
          WideWidth'(scan_unreserve_amount)
      }
      ),
      .sum(recount)
  );

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(6)
  ) u_available_step (
      .operand(
      '{
          available_q,
          NodeIdWidth'(2'd2 + 2'(stack_push)),
          upd_unreserve_amount,
          scan_unreserve_amount,
          ~upd_reserve_amount,
          ~scan_reserve_amount
      }
      ),
      .sum(available_step)
  );
  assign available_en = resync_q || reserve_any || unreserve_any || stack_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q <= '0;
    end else if (available_en) begin
      if (resync_q) begin
        available_q <= recount[WideWidth-1] ? '0 : recount[NodeIdWidth-1:0];
      end else begin
        available_q <= available_step;
      end
    end
  end

  assign mem_fe_alloc_status.bump = bump_q;
  assign mem_fe_alloc_status.available = available_q;
  assign mem_fe_alloc_status.stack_depth = stack_depth;
  assign mem_fe_alloc_status.limbo_count = limbo_count;

endmodule

// Node allocator for the update and scan engines. Never-used ids come from the
// bump pointer while it is below the pool size, and after that from the top of
// the free stack. Reserves are decided in the cycle they arrive and answered
// from a register in the next one. The grants and the scan engine's unreserves
// reach the counters a cycle after the decision, and every decision uses the
// counters corrected by those pending changes. A bump or depth write or a pool
// size change recomputes the available count in the following cycle, during
// which reserves are refused. The dispatcher gets the available count from a
// register, saturated at the width of its port.
module fx_memory_alloc
  import fx_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic             [  NodeIdWidth-1:0] cfg_pool_size,
    input  logic                                 fe_mem_bump_write_valid,
    input  logic             [  NodeIdWidth-1:0] fe_mem_bump_write,
    input  logic                                 fe_mem_stack_write_valid,
    output fx_alloc_status_t                     mem_fe_alloc_status,
    input  logic                                 upd_mem_reserve_valid,
    input  logic             [  NodeIdWidth-1:0] upd_mem_reserve_count,
    output logic                                 mem_upd_reserve_ok,
    input  logic                                 upd_mem_unreserve_valid,
    input  logic             [  NodeIdWidth-1:0] upd_mem_unreserve_count,
    input  logic                                 upd_mem_alloc_valid,
    output logic                                 mem_upd_alloc_ready,
    output logic             [  NodeIdWidth-1:0] mem_upd_alloc_id,
    input  logic                                 scan_mem_reserve_valid,
    input  logic             [  NodeIdWidth-1:0] scan_mem_reserve_count,
    output logic                                 mem_scan_reserve_ok,
    input  logic                                 scan_mem_unreserve_valid,
    input  logic             [  NodeIdWidth-1:0] scan_mem_unreserve_count,
    input  logic                                 scan_mem_alloc_valid,
    output logic                                 mem_scan_alloc_ready,
    output logic             [  NodeIdWidth-1:0] mem_scan_alloc_id,
    output logic                                 alloc_reserve_none,
    output logic             [PoolFreeWidth-1:0] mem_disp_pool_free,
    // Free stack and limbo
    input  logic                                 stack_alloc_pop_ready,
    input  logic             [  NodeIdWidth-1:0] stack_alloc_pop_id,
    output logic                                 alloc_stack_pop,
    input  logic                                 stack_push,
    input  logic             [  NodeIdWidth-1:0] stack_depth,
    input  logic             [              6:0] limbo_count
);

  // Signed, wide enough for the available count less both reserve counts
  localparam int unsigned WideWidth = NodeIdWidth + 4;

  localparam int unsigned PoolFreeMax = (1 << PoolFreeWidth) - 1;

  logic [NodeIdWidth-1:0] pool_size_q;
  logic [NodeIdWidth-1:0] bump_q;
  logic [NodeIdWidth-1:0] upd_reserved_q;
  logic [NodeIdWidth-1:0] scan_reserved_q;
  logic [WideWidth-1:0] available_q;
  logic resync_q;
  logic pool_size_change;
  logic resync_start;
  logic reserve_open;
  logic reserve_any;
  logic upd_reserve_take;
  logic scan_reserve_take;
  logic upd_reserve_ok_q;
  logic scan_reserve_ok_q;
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

  // Changes of the last cycle
  logic [NodeIdWidth-1:0] upd_grant_q;
  logic [NodeIdWidth-1:0] scan_grant_q;
  logic [NodeIdWidth-1:0] scan_return_q;
  logic change_pending_q;
  logic change_en;

  // Counts of this cycle
  logic upd_reserved_none;
  logic scan_reserved_none;
  logic [WideWidth-1:0] available_sum;
  logic [NodeIdWidth-1:0] available;

  // Reserve compares
  logic [WideWidth-1:0] upd_left;
  logic [WideWidth-1:0] scan_left;
  logic [WideWidth-1:0] both_left;
  logic upd_fits;
  logic scan_fits;
  logic both_fit;

  // Whether first + second equals third modulo 2^n. Each bit of the three XORed must equal the
  // carry that the sum would need from the bit below, which needs no carry chain.
  function automatic logic sum_equals(input logic [NodeIdWidth-1:0] first,
                                      input logic [NodeIdWidth-1:0] second,
                                      input logic [NodeIdWidth-1:0] third);
    localparam int unsigned Top = NodeIdWidth - 2;
    logic [Top:0] carry;
    carry = (first[Top:0] & second[Top:0]) | ((first[Top:0] ^ second[Top:0]) & ~third[Top:0]);
    return (first ^ second ^ third) == {carry, 1'b0};
  endfunction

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

  // Reserve. Each compare is the sign of the available count less the request, summed with
  // the requests last. A count of zero always fits, also while the count is clamped at zero.
  // Both engines can be served in one cycle, and the scan engine's request is then checked
  // against what the update engine's leaves.
  fx_memory_sum #(
      .Width(WideWidth),
      .Count(6)
  ) u_upd_left (
      .operand(
      '{
          available_q,
          WideWidth'(scan_return_q),
          ~WideWidth'(upd_grant_q),
          ~WideWidth'(scan_grant_q),
          WideWidth'(3),
          ~WideWidth'(upd_mem_reserve_count)
      }
      ),
      .sum(upd_left)
  );

  fx_memory_sum #(
      .Width(WideWidth),
      .Count(6)
  ) u_scan_left (
      .operand(
      '{
          available_q,
          WideWidth'(scan_return_q),
          ~WideWidth'(upd_grant_q),
          ~WideWidth'(scan_grant_q),
          WideWidth'(3),
          ~WideWidth'(scan_mem_reserve_count)
      }
      ),
      .sum(scan_left)
  );

  fx_memory_sum #(
      .Width(WideWidth),
      .Count(7)
  ) u_both_left (
      .operand(
      '{
          available_q,
          WideWidth'(scan_return_q),
          ~WideWidth'(upd_grant_q),
          ~WideWidth'(scan_grant_q),
          WideWidth'(4),
          ~WideWidth'(upd_mem_reserve_count),
          ~WideWidth'(scan_mem_reserve_count)
      }
      ),
      .sum(both_left)
  );

  assign reserve_open = !resync_q && !resync_start;
  assign upd_fits = !upd_left[WideWidth-1] || (upd_mem_reserve_count == '0);
  assign scan_fits = !scan_left[WideWidth-1] || (scan_mem_reserve_count == '0);
  assign both_fit = !both_left[WideWidth-1] ||
      ((upd_mem_reserve_count == '0) && (scan_mem_reserve_count == '0));
  assign upd_reserve_take = upd_mem_reserve_valid && reserve_open && upd_fits;
  assign scan_reserve_take = scan_mem_reserve_valid && reserve_open &&
      (upd_reserve_take ? both_fit : scan_fits);
  assign upd_reserve_amount = upd_reserve_take ? upd_mem_reserve_count : '0;
  assign scan_reserve_amount = scan_reserve_take ? scan_mem_reserve_count : '0;
  assign upd_unreserve_amount = upd_mem_unreserve_valid ? upd_mem_unreserve_count : '0;
  assign scan_unreserve_amount = scan_mem_unreserve_valid ? scan_mem_unreserve_count : '0;
  assign reserve_any = upd_reserve_take || scan_reserve_take;

  // Answers leave registers, a cycle after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_reserve_ok_q  <= 1'b0;
      scan_reserve_ok_q <= 1'b0;
    end else begin
      upd_reserve_ok_q  <= upd_reserve_take;
      scan_reserve_ok_q <= scan_reserve_take;
    end
  end

  assign mem_upd_reserve_ok = upd_reserve_ok_q;
  assign mem_scan_reserve_ok = scan_reserve_ok_q;

  // The grants hang on the compares and the scan engine's unreserve count on a subtraction in
  // that engine, so all three are registered before they meet a sum. The update engine's
  // unreserve comes from a register and goes to the counters in its own cycle.
  assign change_en = upd_mem_reserve_valid || scan_mem_reserve_valid || scan_mem_unreserve_valid ||
      change_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_grant_q <= '0;
      scan_grant_q <= '0;
      scan_return_q <= '0;
      change_pending_q <= 1'b0;
    end else if (change_en) begin
      upd_grant_q <= upd_reserve_amount;
      scan_grant_q <= scan_reserve_amount;
      scan_return_q <= scan_unreserve_amount;
      change_pending_q <= reserve_any || scan_mem_unreserve_valid;
    end
  end

  // Reservations of each engine as of this cycle, tested for zero without a carry chain
  // because the test sits in front of the stack pop. The scan engine's reservations are the
  // register plus its grant less its unreserve, so they are zero exactly when the first two
  // sum to the third.
  assign upd_reserved_none = (upd_reserved_q == '0) && (upd_grant_q == '0);
  assign scan_reserved_none = sum_equals(scan_reserved_q, scan_grant_q, scan_return_q);
  assign alloc_reserve_none = upd_reserved_none && scan_reserved_none;

  // Allocate, never-used ids first. The stack pops one id per cycle, so the update engine
  // has priority and the scan engine is not ready in a cycle where the update engine takes.
  assign from_bump = (bump_q < pool_size_q);
  assign alloc_base_ready = (from_bump || stack_alloc_pop_ready) && !resync_q;
  assign mem_upd_alloc_ready = alloc_base_ready && !upd_reserved_none;
  assign mem_upd_alloc_id = from_bump ? bump_q : stack_alloc_pop_id;
  assign upd_alloc_take = upd_mem_alloc_valid && mem_upd_alloc_ready;
  assign mem_scan_alloc_ready = alloc_base_ready && !scan_reserved_none && !upd_alloc_take;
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

  // Reservation registers
  assign upd_reserved_en  = change_pending_q || upd_mem_unreserve_valid || upd_alloc_take;
  assign scan_reserved_en = change_pending_q || scan_alloc_take;

  logic [NodeIdWidth-1:0] upd_reserved_next;
  logic [NodeIdWidth-1:0] scan_reserved_next;

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(5)
  ) u_upd_reserved_next (
      .operand(
      '{
          upd_reserved_q,
          upd_grant_q,
          NodeIdWidth'(2),
          ~upd_unreserve_amount,
          ~NodeIdWidth'(upd_alloc_take)
      }
      ),
      .sum(upd_reserved_next)
  );

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(5)
  ) u_scan_reserved_next (
      .operand(
      '{
          scan_reserved_q,
          scan_grant_q,
          ~scan_return_q,
          NodeIdWidth'(2),
          ~NodeIdWidth'(scan_alloc_take)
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

  // Available count as of this cycle, clamped at zero when a recount went negative
  fx_memory_sum #(
      .Width(WideWidth),
      .Count(5)
  ) u_available (
      .operand(
      '{
          available_q,
          WideWidth'(scan_return_q),
          ~WideWidth'(upd_grant_q),
          ~WideWidth'(scan_grant_q),
          WideWidth'(2)
      }
      ),
      .sum(available_sum)
  );

  assign available = available_sum[WideWidth-1] ? '0 : available_sum[NodeIdWidth-1:0];

  // The recount is negative when a bump write passes the pool size, and it is stored as it is,
  // so that the scan engine's unreserve of the same cycle still counts before the clamp.
  // Reserves are refused in the cycle before a recount, so no grant is pending in it.
  // An allocation moves the bump or the depth and the reservations together, so it leaves
  // the count alone. Each subtrahend is added inverted, and the constant operand holds their
  // plus ones and the pushed id.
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
          WideWidth'(scan_return_q),
          WideWidth'(upd_unreserve_amount)
      }
      ),
      .sum(recount)
  );

  fx_memory_sum #(
      .Width(NodeIdWidth),
      .Count(3)
  ) u_available_step (
      .operand('{available, NodeIdWidth'(stack_push), upd_unreserve_amount}),
      .sum    (available_step)
  );

  assign available_en = resync_q || change_pending_q || upd_mem_unreserve_valid || stack_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q <= '0;
    end else if (available_en) begin
      available_q <= resync_q ? recount : WideWidth'(available_step);
    end
  end

  // Free count for the dispatcher. It is taken from the sum beside the clamp,
  // because another load on the clamped count slows its path back into the
  // count register.
  logic [PoolFreeWidth-1:0] pool_free_q;
  logic [PoolFreeWidth-1:0] pool_free_next;

  assign pool_free_next = available_sum[WideWidth-1] ? '0 :
      ((|available_sum[NodeIdWidth-1:PoolFreeWidth]) ? PoolFreeWidth'(PoolFreeMax) :
       available_sum[PoolFreeWidth-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q <= '0;
    end else begin
      pool_free_q <= pool_free_next;
    end
  end

  assign mem_disp_pool_free = pool_free_q;

  assign mem_fe_alloc_status.bump = bump_q;
  assign mem_fe_alloc_status.available = available;
  assign mem_fe_alloc_status.stack_depth = stack_depth;
  assign mem_fe_alloc_status.limbo_count = limbo_count;

endmodule

// Node allocator. Never-used ids come from the bump pointer while it is below
// the pool size, and after that from the top of the free stack. The available
// count is kept as a register and moved by reserves, unreserves and ids that
// reach the stack, so a reserve is answered with one compare in the cycle it
// arrives. A bump or depth write or a pool size change recomputes it in the
// following cycle, during which reserves are refused.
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
  logic [NodeIdWidth-1:0] reserved_q;
  logic [NodeIdWidth-1:0] available_q;
  logic resync_q;
  logic pool_size_change;
  logic resync_start;
  logic reserve_take;
  logic alloc_take;
  logic from_bump;
  logic bump_en;
  logic reserved_en;
  logic available_en;
  logic [NodeIdWidth-1:0] reserve_amount;
  logic [NodeIdWidth-1:0] unreserve_amount;
  logic [WideWidth-1:0] recount;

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

  // Reserve
  assign mem_upd_reserve_ok = upd_mem_reserve_valid && !resync_q && !resync_start &&
      (upd_mem_reserve_count <= available_q);
  assign reserve_take = mem_upd_reserve_ok;
  assign reserve_amount = reserve_take ? upd_mem_reserve_count : '0;
  assign unreserve_amount = upd_mem_unreserve_valid ? upd_mem_unreserve_count : '0;

  // Allocate, never-used ids first
  assign from_bump = (bump_q < pool_size_q);
  assign mem_upd_alloc_ready = (from_bump || stack_alloc_pop_ready) && (reserved_q != '0) &&
      !resync_q;
  assign mem_upd_alloc_id = from_bump ? bump_q : stack_alloc_pop_id;
  assign alloc_take = upd_mem_alloc_valid && mem_upd_alloc_ready;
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

  // Reservations
  assign reserved_en = reserve_take || upd_mem_unreserve_valid || alloc_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (reserved_en) begin
      reserved_q <= reserved_q + reserve_amount - unreserve_amount - NodeIdWidth'(alloc_take);
    end
  end

  // Available count, clamped at zero when a bump write passes the pool size. An allocation
  // moves the bump or the depth and the reservations together, so it leaves the count alone.
  assign recount = WideWidth'(pool_size_q) - WideWidth'(bump_q) + WideWidth'(stack_depth) -
      WideWidth'(reserved_q) + WideWidth'(unreserve_amount) + WideWidth'(stack_push);
  assign available_en = resync_q || reserve_take || upd_mem_unreserve_valid || stack_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q <= '0;
    end else if (available_en) begin
      if (resync_q) begin
        available_q <= recount[WideWidth-1] ? '0 : recount[NodeIdWidth-1:0];
      end else begin
        available_q <= available_q - reserve_amount + unreserve_amount + NodeIdWidth'(stack_push);
      end
    end
  end

  assign mem_fe_alloc_status.bump = bump_q;
  assign mem_fe_alloc_status.available = available_q;
  assign mem_fe_alloc_status.stack_depth = stack_depth;
  assign mem_fe_alloc_status.limbo_count = limbo_count;

endmodule

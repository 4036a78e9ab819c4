// Holding registers of the node cache for one count-add and one node write.
// Each waits here until it gets a pipeline slot, and parks on a miss slot
// when its node is being fetched. An age bit keeps the two in arrival order.
module fx_nodecache_hold
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           upd_cache_count_add_valid,
    input  fx_count_add_t  upd_cache_count_add,
    output logic           cache_upd_count_add_ready,
    input  logic           upd_cache_write_valid,
    input  fx_node_write_t upd_cache_write,
    output logic           cache_upd_write_ready,

    // Slot grants and outcomes
    input logic                    take_count_s0,
    input logic                    take_write_s0,
    input logic                    count_stop_s1,
    input logic                    count_park_s1,
    input logic [MshrIdxWidth-1:0] count_park_mshr_s1,
    input logic                    write_stop_s1,
    input logic                    write_park_s1,
    input logic [MshrIdxWidth-1:0] write_park_mshr_s1,
    input logic                    fill_last_s1,
    input logic [MshrIdxWidth-1:0] fill_mshr_s1,
    input logic                    count_write_s2,
    input logic                    node_write_s2,

    // Held operations
    output fx_count_add_t  count_q,
    output fx_node_write_t write_q,
    output logic           releasing_s1,
    output logic           count_want,
    output logic           write_want,
    output logic           count_first_q
);

  logic [NodeIdWidth-1:0] write_id_q;
  fx_node_t write_node_q;
  logic count_parked_q;
  logic write_parked_q;
  logic count_hold_q;
  logic write_hold_q;
  logic count_busy_q;
  logic write_busy_q;
  logic [MshrIdxWidth-1:0] count_mshr_q;
  logic [MshrIdxWidth-1:0] write_mshr_q;
  logic count_take;
  logic write_take;
  logic same_node;
  logic count_gate;
  logic write_gate;

  assign cache_upd_count_add_ready = !count_hold_q;
  assign cache_upd_write_ready = !write_hold_q;
  assign count_take = upd_cache_count_add_valid && cache_upd_count_add_ready;
  assign write_take = upd_cache_write_valid && cache_upd_write_ready;

  // Payloads. The count-add and the node id of the write are reset, because
  // they feed the slot choice and the miss-slot compare before the first take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_take) begin
      count_q <= upd_cache_count_add;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_id_q <= '0;
    end else if (write_take) begin
      write_id_q <= upd_cache_write.id;
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      write_node_q <= upd_cache_write.node;
    end
  end

  assign write_q.id   = write_id_q;
  assign write_q.node = write_node_q;

  // Count-add state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_hold_q   <= 1'b0;
      count_busy_q   <= 1'b0;
      count_parked_q <= 1'b0;
      count_mshr_q   <= '0;
    end else begin
      if (count_take || count_write_s2) begin
        count_hold_q <= !count_write_s2;
      end
      if (take_count_s0 || count_stop_s1 || count_write_s2) begin
        count_busy_q <= take_count_s0;
      end
      if (count_park_s1 || (fill_last_s1 && (fill_mshr_s1 == count_mshr_q))) begin
        count_parked_q <= count_park_s1;
      end
      if (count_park_s1) begin
        count_mshr_q <= count_park_mshr_s1;
      end
    end
  end

  // Node write state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_hold_q   <= 1'b0;
      write_busy_q   <= 1'b0;
      write_parked_q <= 1'b0;
      write_mshr_q   <= '0;
    end else begin
      if (write_take || node_write_s2) begin
        write_hold_q <= !node_write_s2;
      end
      if (take_write_s0 || write_stop_s1 || node_write_s2) begin
        write_busy_q <= take_write_s0;
      end
      if (write_park_s1 || (fill_last_s1 && (fill_mshr_s1 == write_mshr_q))) begin
        write_parked_q <= write_park_s1;
      end
      if (write_park_s1) begin
        write_mshr_q <= write_park_mshr_s1;
      end
    end
  end

  // Arrival order of the two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_first_q <= 1'b0;
    end else begin
      if (count_write_s2) begin
        count_first_q <= 1'b0;
      end
      if (node_write_s2) begin
        count_first_q <= 1'b1;
      end
      if (write_take && !count_hold_q) begin
        count_first_q <= 1'b0;
      end
      if (count_take && !write_hold_q) begin
        count_first_q <= 1'b1;
      end
    end
  end

  // A last fill word that ends the park of either of them
  assign releasing_s1 = fill_last_s1 && ((count_parked_q && (fill_mshr_s1 == count_mshr_q)) ||
                                         (write_parked_q && (fill_mshr_s1 == write_mshr_q)));

  // The younger of the two waits while the older is parked on the same node,
  // or it could reach the line in the cycle after the install.
  assign same_node = (count_q.id == write_q.id);
  assign count_gate = !(write_hold_q && write_parked_q && !count_first_q && same_node);
  assign write_gate = !(count_hold_q && count_parked_q && count_first_q && same_node);
  assign count_want = count_hold_q && !count_parked_q && !count_busy_q && count_gate;
  assign write_want = write_hold_q && !write_parked_q && !write_busy_q && write_gate;

endmodule

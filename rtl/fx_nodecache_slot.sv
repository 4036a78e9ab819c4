// Slot choice of the node cache. Each cycle one operation takes the slot of
// stage 0, in this order: the write half of a count-add, a fill word, the
// held count-add or node write, a flush read, an invalidation, and a node
// request when none of these wants it. While a request port has waited out
// its limit, node requests go right after the count-add's write half. The flush walk and the invalidation
// request register and the holding registers of the update engine's
// count-adds and node writes live here as well, since they only ask for slots.
module fx_nodecache_slot
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Flush and invalidation requests
    input  logic                   fe_cache_flush_start,
    output logic                   cache_fe_flush_busy,
    input  logic                   mem_cache_inval_valid,
    input  logic [NodeIdWidth-1:0] mem_cache_inval_id,
    output logic                   cache_mem_inval_ready,

    // Count-adds and node writes of the update engine
    input  logic           upd_cache_count_add_valid,
    input  fx_count_add_t  upd_cache_count_add,
    output logic           cache_upd_count_add_ready,
    input  logic           upd_cache_write_valid,
    input  fx_node_write_t upd_cache_write,
    output logic           cache_upd_write_ready,
    output fx_count_add_t  count_q,
    output fx_node_write_t write_q,

    // Outcomes of held operations in stages 1 and 2
    input logic                    count_stop_s1,
    input logic                    count_park_s1,
    input logic [MshrIdxWidth-1:0] count_park_mshr_s1,
    input logic                    write_stop_s1,
    input logic                    write_park_s1,
    input logic                    count_write_s2,
    input logic                    node_write_s2,

    // Operations that want a slot
    input logic                 fill_queue_empty,
    input logic [CacheWays-1:0] flush_dirty,
    input logic                 wb_idle,

    // Stages 1 and 2
    input logic                    op_valid_s2,
    input logic                    count_hit_s2,
    input logic                    count_read_slot_s1,
    input logic [MshrIdxWidth-1:0] fill_mshr_s1,
    input logic                    fill_last_s1,
    input logic                    flush_slot_s1,
    input logic                    inval_slot_s1,
    input logic                    inval_done_s1,
    input logic                    inval_wait_s1,
    input logic [MshrIdxWidth-1:0] mshr_lookup_idx,

    // Node request ports
    input  logic                   port_urgent,
    input  logic [NodeIdWidth-1:0] read_id_s0,
    output logic                   read_behind_s0,

    // Slot grants
    output logic                   take_count_write_s0,
    output logic                   take_fill_s0,
    output logic                   take_count_s0,
    output logic                   take_write_s0,
    output logic                   take_flush_s0,
    output logic                   take_inval_s0,
    output logic                   slot_free_s0,
    output logic [NodeIdWidth-1:0] held_id_s0,
    output logic [SetIdxWidth-1:0] flush_set,
    output logic [NodeIdWidth-1:0] inval_id
);

  logic bubble_s0;
  logic internal_s0;
  logic ops_s0;
  logic release_block;
  logic releasing_s1;
  logic count_want;
  logic write_want;
  logic count_first_q;
  logic flush_scan_q;
  logic flush_busy_q;
  logic [SetIdxWidth-1:0] flush_set_q;
  logic flush_want;
  logic inval_req_q;
  logic inval_wait_q;
  logic inval_ready_q;
  logic [NodeIdWidth-1:0] inval_id_q;
  logic [MshrIdxWidth-1:0] inval_mshr_q;
  logic inval_want;

  fx_nodecache_hold u_hold (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .upd_cache_count_add_valid(upd_cache_count_add_valid),
      .upd_cache_count_add      (upd_cache_count_add),
      .cache_upd_count_add_ready(cache_upd_count_add_ready),
      .upd_cache_write_valid    (upd_cache_write_valid),
      .upd_cache_write          (upd_cache_write),
      .cache_upd_write_ready    (cache_upd_write_ready),
      .take_count_s0            (take_count_s0),
      .take_write_s0            (take_write_s0),
      .count_stop_s1            (count_stop_s1),
      .count_park_s1            (count_park_s1),
      .count_park_mshr_s1       (count_park_mshr_s1),
      .write_stop_s1            (write_stop_s1),
      .write_park_s1            (write_park_s1),
      .write_park_mshr_s1       (mshr_lookup_idx),
      .fill_last_s1             (fill_last_s1),
      .fill_mshr_s1             (fill_mshr_s1),
      .count_write_s2           (count_write_s2),
      .node_write_s2            (node_write_s2),
      .count_q                  (count_q),
      .write_q                  (write_q),
      .releasing_s1             (releasing_s1),
      .count_want               (count_want),
      .write_want               (write_want),
      .count_first_q            (count_first_q)
  );

  // Flush walk, one set at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_scan_q <= 1'b0;
      flush_busy_q <= 1'b0;
      flush_set_q  <= '0;
    end else begin
      if (fe_cache_flush_start) begin
        flush_scan_q <= 1'b1;
        flush_set_q  <= '0;
      end else if (flush_scan_q && (flush_dirty == '0) && !flush_slot_s1) begin
        flush_scan_q <= (flush_set_q != SetIdxWidth'(CacheSets - 1));
        flush_set_q  <= flush_set_q + 1'b1;
      end
      if (fe_cache_flush_start) begin
        flush_busy_q <= 1'b1;
      end else if (!flush_scan_q && wb_idle && !flush_slot_s1) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  assign cache_fe_flush_busy = flush_busy_q;
  assign flush_set = flush_set_q;

  // Invalidation of a freed node. The request is registered, takes a slot
  // and raises ready for one cycle once the tag compare stage has dropped the
  // line. It waits for the release of an open miss slot on the same id.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_id_q <= '0;
    end else if (mem_cache_inval_valid && !inval_req_q && !inval_ready_q) begin
      inval_id_q <= mem_cache_inval_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_req_q   <= 1'b0;
      inval_wait_q  <= 1'b0;
      inval_ready_q <= 1'b0;
      inval_mshr_q  <= '0;
    end else begin
      if ((mem_cache_inval_valid && !inval_req_q && !inval_ready_q) || inval_done_s1) begin
        inval_req_q <= !inval_done_s1;
      end
      inval_ready_q <= inval_done_s1;
      if (inval_wait_s1 || (fill_last_s1 && (fill_mshr_s1 == inval_mshr_q))) begin
        inval_wait_q <= inval_wait_s1;
      end
      if (inval_wait_s1) begin
        inval_mshr_q <= mshr_lookup_idx;
      end
    end
  end

  assign cache_mem_inval_ready = inval_ready_q;
  assign inval_id = inval_id_q;
  assign inval_want = inval_req_q && !inval_wait_q && !inval_slot_s1 && wb_idle;

  // Slot choice. A count-add holds the slot two cycles after its read so
  // that no access to its line reads the bank before the add is written.
  assign take_count_write_s0 = op_valid_s2 && count_hit_s2;
  assign bubble_s0 = count_read_slot_s1;
  assign flush_want = flush_scan_q && (flush_dirty != '0) && wb_idle && !flush_slot_s1;

  // Hold node accesses back while a parked count-add or node write is being
  // released, so that it enters the pipeline ahead of later reads
  assign release_block = releasing_s1;

  // Once a node request port has waited out its limit, node requests come
  // first, and fill words, held operations, flush reads and invalidations
  // wait. Fill words wait even for a slot that no request takes, to keep the
  // node request grant out of the slot's id select.
  assign internal_s0 = !take_count_write_s0 && !bubble_s0;
  assign ops_s0 = internal_s0 && !port_urgent;

  assign take_fill_s0 = internal_s0 && !fill_queue_empty && !port_urgent;
  assign take_count_s0 = ops_s0 && fill_queue_empty && count_want && (count_first_q || !write_want);
  assign take_write_s0 = ops_s0 && fill_queue_empty && write_want &&
      (!count_first_q || !count_want);
  assign take_flush_s0 = ops_s0 && fill_queue_empty && !count_want && !write_want && flush_want;
  assign take_inval_s0 = ops_s0 && fill_queue_empty && !count_want && !write_want &&
      !flush_want && inval_want;

  // Id of the held operation that the slot choice would take, from flops only.
  // The miss-slot CAM compares it apart from the node request.
  assign held_id_s0 = (count_want && (count_first_q || !write_want)) ? count_q.id :
      write_want ? write_q.id : inval_id_q;

  assign slot_free_s0 = internal_s0 && !release_block && (port_urgent ||
      (fill_queue_empty && !count_want && !write_want && !flush_want && !inval_want));

  // A request that passes a waiting count-add or node write of its own node
  // is answered with a retry, so it cannot read the node before the change
  // that was accepted ahead of it.
  assign read_behind_s0 = (count_want && (count_q.id == read_id_s0)) ||
      (write_want && (write_q.id == read_id_s0));

endmodule

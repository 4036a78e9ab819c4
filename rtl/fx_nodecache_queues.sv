// Memory side queues of the node cache: fill words on their way to a slot,
// and misses in allocation order on their way to the memory unit
module fx_nodecache_queues
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fill words
    input  logic     mem_cache_fill_valid,
    input  fx_fill_t mem_cache_fill,
    output logic     cache_mem_fill_ready,
    input  logic     fill_pop,
    output fx_fill_t fill_head,
    output logic     fill_empty,

    // Misses
    input  logic                                         miss_push,
    input  logic     [MshrIdxWidth-1:0]                  miss_push_mshr,
    output logic                                         miss_full,
    input  logic     [    NumMshrs-1:0][NodeIdWidth-1:0] mshr_id,
    input  logic                                         wb_idle,
    output logic                                         cache_mem_miss_valid,
    output fx_miss_t                                     cache_mem_miss,
    input  logic                                         mem_cache_miss_ready
);

  localparam int unsigned FillQueueDepth = 2;

  logic fill_full;
  logic miss_empty;
  logic [MshrIdxWidth-1:0] miss_head;
  logic miss_shown_q;
  logic miss_pop;

  // Fill words wait here so that the slot choice depends on flops only
  fx_nodecache_fifo #(
      .Depth(FillQueueDepth),
      .Width($bits(fx_fill_t))
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mem_cache_fill_valid && cache_mem_fill_ready),
      .push_data(mem_cache_fill),
      .pop      (fill_pop),
      .head_data(fill_head),
      .empty    (fill_empty),
      .full     (fill_full)
  );

  assign cache_mem_fill_ready = !fill_full;

  // Misses in allocation order, pushed when the slot is written. A miss is
  // not shown while a victim is on its way to the memory unit, because a
  // later miss on the victim's id must find it in the write-back buffer.
  fx_nodecache_fifo #(
      .Depth(NumMshrs),
      .Width(MshrIdxWidth)
  ) u_miss_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (miss_push),
      .push_data(miss_push_mshr),
      .pop      (miss_pop),
      .head_data(miss_head),
      .empty    (miss_empty),
      .full     (miss_full)
  );

  assign cache_mem_miss_valid = !miss_empty && (miss_shown_q || wb_idle);
  assign cache_mem_miss.mshr = miss_head;
  assign cache_mem_miss.id = mshr_id[miss_head];
  assign miss_pop = cache_mem_miss_valid && mem_cache_miss_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_shown_q <= 1'b0;
    end else begin
      miss_shown_q <= cache_mem_miss_valid && !mem_cache_miss_ready;
    end
  end

endmodule

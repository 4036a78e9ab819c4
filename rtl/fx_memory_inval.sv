// Invalidation requests to the node cache. Each id that the set engine writes
// around the cache is queued here when the write-back buffer takes its node,
// and leaves once the cache has dropped its line, so the scan port reports
// idle only after that. Limbo shares the cache's one request port, which a
// request keeps until the cache answers it.
module fx_memory_inval
  import fx_pkg::*;
#(
    parameter  int unsigned Entries        = 4,
    localparam int unsigned EntryWidth     = $clog2(Entries),
    localparam int unsigned OccupancyWidth = $clog2(Entries + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Set-engine nodes taken by the write-back buffer
    input  logic                   wbuf_inval_push_valid,
    input  logic [NodeIdWidth-1:0] wbuf_inval_push_id,
    output logic                   inval_wbuf_room,
    // Write-back of the cache, matched against the queued ids
    input  logic [NodeIdWidth-1:0] cache_mem_wb_id,
    output logic                   inval_wbuf_wb_match,
    output logic                   inval_scan_pending,
    // Freed ids from limbo
    input  logic                   limbo_inval_valid,
    input  logic [NodeIdWidth-1:0] limbo_inval_id,
    output logic                   inval_limbo_ready,
    // Cache port
    output logic                   mem_cache_inval_valid,
    output logic [NodeIdWidth-1:0] mem_cache_inval_id,
    input  logic                   cache_mem_inval_ready
);

  // Queue of set-engine ids
  logic [Entries-1:0] entry_valid_q;
  logic [NodeIdWidth-1:0] entry_id_q[Entries];
  logic [EntryWidth-1:0] head_q;
  logic [EntryWidth-1:0] tail_q;
  logic [OccupancyWidth-1:0] count_q;
  logic [Entries-1:0] entry_same_wb;
  logic queue_pop;
  logic count_en;

  // Port ownership
  logic lock_q;
  logic owner_queue_q;
  logic prefer_queue_q;
  logic grant_queue;
  logic queue_valid;
  logic prefer_en;

  // Queue in arrival order
  assign queue_valid = (count_q != '0);
  assign inval_wbuf_room = (count_q != OccupancyWidth'(Entries));
  assign inval_scan_pending = queue_valid;
  assign queue_pop = grant_queue && cache_mem_inval_ready;
  assign count_en = wbuf_inval_push_valid || queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_q + OccupancyWidth'(wbuf_inval_push_valid) - OccupancyWidth'(queue_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (wbuf_inval_push_valid) begin
      tail_q <= tail_q + EntryWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (queue_pop) begin
      head_q <= head_q + EntryWidth'(1);
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic push_here;
    logic pop_here;
    logic valid_en;

    assign push_here = wbuf_inval_push_valid && (tail_q == EntryWidth'(entry));
    assign pop_here  = queue_pop && (head_q == EntryWidth'(entry));
    assign valid_en  = push_here || pop_here;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (valid_en) begin
        entry_valid_q[entry] <= push_here;
      end
    end

    always_ff @(posedge clk) begin
      if (push_here) begin
        entry_id_q[entry] <= wbuf_inval_push_id;
      end
    end

    assign entry_same_wb[entry] = entry_valid_q[entry] && (entry_id_q[entry] == cache_mem_wb_id);
  end

  assign inval_wbuf_wb_match = (entry_same_wb != '0);

  // Port arbitration. The cache registers the id of a request in its first
  // cycle, so the owner stays fixed from then until the answer.
  assign grant_queue = lock_q ? owner_queue_q :
      (queue_valid && (!limbo_inval_valid || prefer_queue_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
    end else begin
      lock_q <= mem_cache_inval_valid && !cache_mem_inval_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_queue_q <= 1'b0;
    end else if (!lock_q) begin
      owner_queue_q <= grant_queue;
    end
  end

  // The two sources take turns when both wait
  assign prefer_en = mem_cache_inval_valid && cache_mem_inval_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_queue_q <= 1'b0;
    end else if (prefer_en) begin
      prefer_queue_q <= !grant_queue;
    end
  end

  assign mem_cache_inval_valid = grant_queue ? queue_valid : limbo_inval_valid;
  assign mem_cache_inval_id = grant_queue ? entry_id_q[head_q] : limbo_inval_id;
  assign inval_limbo_ready = !grant_queue && cache_mem_inval_ready;

endmodule

// Border events that the top-level tests count on the wires of fx_top

module fx_border_watch
  import fx_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic cache_mem_miss_valid,
  input logic mem_cache_miss_ready,
  input logic cache_mem_wb_valid,
  input logic mem_cache_wb_ready
);

  longint unsigned cycle = 0;
  bit miss_held;
  bit wb_valid_last;
  bit wb_take_last;
  longint unsigned shown_at;

  initial fx_border_log::present = 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      miss_held = 0;
      wb_valid_last = 0;
      wb_take_last = 0;
    end else begin
      automatic bit wb_rise = cache_mem_wb_valid && (!wb_valid_last || wb_take_last);

      // A victim enters the write-back register beside a miss shown earlier
      if (wb_rise && cache_mem_miss_valid && miss_held) begin
        if (fx_border_log::victims_beside_held_miss == 0) begin
          fx_border_log::first_at = cycle;
          fx_border_log::first_shown_at = shown_at;
        end
        fx_border_log::victims_beside_held_miss++;
        if (cycle - shown_at > fx_border_log::longest_hold) fx_border_log::longest_hold = cycle - shown_at;
      end

      if (cache_mem_miss_valid && !miss_held) shown_at = cycle;
      miss_held = cache_mem_miss_valid && !mem_cache_miss_ready;
      wb_valid_last = cache_mem_wb_valid;
      wb_take_last = cache_mem_wb_valid && mem_cache_wb_ready;
    end
  end
endmodule

bind fx_top fx_border_watch u_border_watch (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cache_mem_miss_valid(cache_mem_miss_valid),
    .mem_cache_miss_ready(mem_cache_miss_ready),
    .cache_mem_wb_valid  (cache_mem_wb_valid),
    .mem_cache_wb_ready  (mem_cache_wb_ready)
);

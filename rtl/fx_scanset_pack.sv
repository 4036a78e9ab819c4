// Scan output packer. Pairs are placed in 32-byte beats, two per beat, from
// the 16-byte aligned output address, and a finished beat moves to the
// output register so that packing goes on while the memory unit holds off.
// Write responses are counted so the scan completes after the last one.
module fx_scanset_pack
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    start_valid,
    input logic [AxiAddrWidth-1:0] start_addr,

    input  logic      pair_valid,
    input  fx_entry_t pair,
    output logic      pair_ready,
    input  logic      flush,

    output logic           scan_mem_out_valid,
    output fx_scan_write_t scan_mem_out,
    input  logic           mem_scan_out_ready,
    input  logic           mem_scan_out_done_valid,
    input  logic           mem_scan_out_done_error,

    output logic                pack_idle,
    output logic                pack_error_q,
    output logic [        31:0] pack_count_q,
    output logic [KeyWidth-1:0] pack_last_key_q
);

  localparam int unsigned HalfBits = AxiDataWidth / 2;
  localparam int unsigned HalfStrb = AxiStrbWidth / 2;
  // The memory unit keeps at most 16 beats open, the checker asserts 127
  localparam int unsigned OutstandingWidth = 7;

  // Beat being filled
  logic                                  fill_valid_q;
  logic                                  fill_upper_q;
  logic           [    AxiAddrWidth-1:0] fill_addr_q;
  logic           [    AxiDataWidth-1:0] fill_data_q;
  logic           [    AxiStrbWidth-1:0] fill_strb_q;

  // Beat offered to the memory unit
  logic                                  out_valid_q;
  fx_scan_write_t                        out_q;

  logic                                  out_free;
  logic                                  pair_fire;
  logic                                  beat_full;
  logic                                  beat_flush;
  logic                                  beat_move;
  logic                                  out_fire;
  logic           [OutstandingWidth-1:0] outstanding_q;
  logic                                  sent_q;
  logic                                  done_q;
  logic           [    AxiDataWidth-1:0] beat_data;
  logic           [    AxiStrbWidth-1:0] beat_strb;
  logic           [OutstandingWidth-1:0] outstanding_up;
  logic           [OutstandingWidth-1:0] outstanding_down;

  assign out_free   = !out_valid_q || mem_scan_out_ready;
  assign out_fire   = out_valid_q && mem_scan_out_ready;
  assign pair_ready = !fill_upper_q || out_free;
  assign pair_fire  = pair_valid && pair_ready;
  assign beat_full  = pair_fire && fill_upper_q;
  assign beat_flush = flush && !pair_valid && fill_valid_q && out_free;
  assign beat_move  = beat_full || beat_flush;

  // Both counter steps come from the register alone, so the response only selects one
  assign outstanding_up   = outstanding_q + OutstandingWidth'(1);
  assign outstanding_down = outstanding_q - OutstandingWidth'(1);

  // Beat with the upper half placed
  always_comb begin
    beat_data = fill_data_q;
    beat_strb = fill_strb_q;
    if (beat_full) begin
      beat_data[HalfBits+:HalfBits] = pair;
      beat_strb[HalfStrb+:HalfStrb] = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q  <= 1'b0;
      fill_upper_q  <= 1'b0;
      out_valid_q   <= 1'b0;
      outstanding_q <= '0;
      pack_error_q  <= 1'b0;
      pack_count_q  <= '0;
      sent_q        <= 1'b0;
      done_q        <= 1'b0;
    end else if (start_valid) begin
      fill_valid_q  <= 1'b0;
      fill_upper_q  <= start_addr[BeatAddrShift-1];
      out_valid_q   <= 1'b0;
      outstanding_q <= '0;
      pack_error_q  <= 1'b0;
      pack_count_q  <= '0;
    end else begin
      sent_q <= out_fire;
      done_q <= mem_scan_out_done_valid;
      if (pair_fire) begin
        fill_upper_q <= !fill_upper_q;
        pack_count_q <= pack_count_q + 32'd1;
      end
      if (beat_move) begin
        fill_valid_q <= 1'b0;
      end else if (pair_fire) begin
        fill_valid_q <= 1'b1;
      end
      if (out_free) begin
        out_valid_q <= beat_move;
      end
      unique case ({
        sent_q, done_q
      })
        2'b10:   outstanding_q <= outstanding_up;
        2'b01:   outstanding_q <= outstanding_down;
        default: outstanding_q <= outstanding_q;
      endcase
      if (mem_scan_out_done_valid && mem_scan_out_done_error) begin
        pack_error_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      fill_addr_q <= {start_addr[AxiAddrWidth-1:BeatAddrShift], BeatAddrShift'(0)};
      fill_data_q <= '0;
      fill_strb_q <= '0;
    end else if (beat_move) begin
      fill_addr_q <= fill_addr_q + AxiAddrWidth'(BeatBytes);
      fill_data_q <= '0;
      fill_strb_q <= '0;
    end else if (pair_fire) begin
      fill_data_q[0+:HalfBits] <= pair;
      fill_strb_q[0+:HalfStrb] <= '1;
    end
    if (beat_move) begin
      out_q.addr <= fill_addr_q;
      out_q.strb <= beat_strb;
      out_q.data <= beat_data;
    end
    if (pair_fire) begin
      pack_last_key_q <= pair.key;
    end
  end

  assign scan_mem_out_valid = out_valid_q;
  assign scan_mem_out = out_q;
  // Beats and responses are counted a cycle late, off the port timing paths
  assign pack_idle = !fill_valid_q && !out_valid_q && !sent_q && !done_q && (outstanding_q == '0);

endmodule

// Write-combining lines of the partition unit. Each partition owns one row in
// four one-port banks, one bank per place of its 64-byte line. A tuple that
// leaves its line open is written to its bank. A tuple that closes the line
// is not written. In its cycle the banks of the earlier places are read
// instead, and the next stage merges the tuple in from its own register.
module fx_hj_partition_lines
  import fx_hj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   kill,
    input logic [HjAddrWidth-1:0] output_base,

    // Placed tuple from the pointer stage
    input logic                             place_valid,
    input logic      [HjPartitionWidth-1:0] place_partition,
    input hj_tuple_t                        place_tuple,
    input logic      [    HjCountWidth-1:0] place_position,
    input logic      [                 1:0] place_first,
    input logic                             place_last,

    output logic     line_valid,
    output hj_line_t line
);

  localparam int unsigned Places = HjTuplesPerLine;
  localparam int unsigned PlaceBytes = HjTupleBytes;
  localparam int unsigned LineShift = $clog2(HjLineBytes);

  logic      [            1:0] place_index;
  logic                        place_closes;
  logic      [     Places-1:0] place_earlier;
  logic      [     Places-1:0] merge_earlier;
  logic      [     Places-1:0] merge_run;
  logic      [     Places-1:0] bank_enable;
  logic      [     Places-1:0] bank_write;
  logic      [HjTupleBits-1:0] bank_rdata    [Places];
  logic      [HjAddrWidth-1:0] line_addr;

  logic                        merge_valid_q;
  hj_tuple_t                   merge_tuple_q;
  logic      [            1:0] merge_place_q;
  logic      [            1:0] merge_first_q;
  logic      [HjAddrWidth-1:0] merge_addr_q;

  assign place_index = place_position[1:0];
  assign place_closes = place_last || (place_index == 2'd3);

  // Places of this partition ahead of the tuple in its line
  assign place_earlier = ~((Places'(1) << place_first) - 1'b1) & ((Places'(1) << place_index) - 1'b1);

  // Bank access of the closing tuple or the open one
  for (genvar bank = 0; bank < Places; bank++) begin : g_bank
    always_comb begin
      if (place_closes) begin
        bank_enable[bank] = place_valid && place_earlier[bank];
      end else begin
        bank_enable[bank] = place_valid && (2'(bank) == place_index);
      end
      bank_write[bank] = !place_closes;
    end

    fx_ram_sp #(
        .Depth       (HjPartitions),
        .Width       (HjTupleBits),
        .NarrowMacros(1'b1)
    ) u_bank (
        .clk  (clk),
        .ce   (bank_enable[bank]),
        .we   (bank_write[bank]),
        .addr (place_partition),
        .wdata(place_tuple),
        .rdata(bank_rdata[bank])
    );
  end

  assign line_addr = output_base + {{(HjAddrWidth - HjCountWidth - LineShift + 2) {1'b0}},
                                    place_position[HjCountWidth-1:2], {LineShift{1'b0}}};

  // Merge stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= place_valid && place_closes && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (place_valid && place_closes) begin
      merge_tuple_q <= place_tuple;
      merge_place_q <= place_index;
      merge_first_q <= place_first;
      merge_addr_q  <= line_addr;
    end
  end

  assign merge_earlier = ~((Places'(1) << merge_first_q) - 1'b1) &
      ((Places'(1) << merge_place_q) - 1'b1);
  assign merge_run = merge_earlier | (Places'(1) << merge_place_q);

  // Places outside this partition's run are sent as zeros with no strobe, so
  // stale bank contents never leave the unit.
  always_comb begin
    line_valid = merge_valid_q;
    line.addr  = merge_addr_q;
    for (int unsigned slot = 0; slot < Places; slot++) begin
      if (2'(slot) == merge_place_q) begin
        line.data[slot*HjTupleBits+:HjTupleBits] = merge_tuple_q;
      end else if (merge_earlier[slot]) begin
        line.data[slot*HjTupleBits+:HjTupleBits] = bank_rdata[slot];
      end else begin
        line.data[slot*HjTupleBits+:HjTupleBits] = '0;
      end
      line.strobe[slot*PlaceBytes+:PlaceBytes] = {PlaceBytes{merge_run[slot]}};
    end
  end

endmodule

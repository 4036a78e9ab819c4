// Bank stages of the node cache: stage 2 reads or writes the eight banks,
// stage 3 registers the bank data and captures victims for write-back, and
// stage 4 drives the response. The wake of a finished fill travels down with
// them, so it leaves behind the response of a requester that merged just
// before the install.
module fx_nodecache_bank
  import fx_pkg::*;
#(
    localparam int unsigned TagBits = NodeIdWidth - SetIdxWidth,
    localparam int unsigned NumLines = CacheSets * CacheWays,
    localparam int unsigned LineIdxWidth = $clog2(NumLines)
) (
    input logic clk,
    input logic rst_n,

    // Decisions of the tag compare stage
    input logic                                           op_valid_s1,
    input logic                                           bank_read_s1,
    input logic                                           victim_read_s1,
    input logic         [   WayIdxWidth-1:0]              victim_way_s1,
    input logic                                           rsp_valid_s1,
    input fx_node_rsp_e                                   rsp_outcome_s1,
    input logic         [RequesterWidth-1:0]              op_requester_s1,
    input logic                                           count_hit_s1,
    input logic                                           count_write_slot_s1,
    input logic                                           write_go_s1,
    input logic                                           fill_slot_s1,
    input logic         [  BankIdxWidth-1:0]              fill_bank_s1,
    input logic         [      BankBits-1:0]              fill_data_s1,
    input logic                                           fill_error_s1,
    input logic         [   SetIdxWidth-1:0]              set_s1,
    input logic         [   WayIdxWidth-1:0]              way_s1,
    input logic         [     CacheWays-1:0][TagBits-1:0] row_tag,
    input logic                                           wake_valid_s1,
    input logic         [ NumRequesters-1:0]              wake_mask_s1,

    // Held count-add and node write
    input logic [EntryIdxWidth-1:0] count_entry,
    input logic [CountWidth-1:0] count_delta,
    input fx_node_t write_node,

    // Stage state for the slot choice and the eviction guard
    output logic                     op_valid_s2,
    output logic [ LineIdxWidth-1:0] line_s2,
    output logic                     count_hit_s2,
    output logic                     count_write_s2,
    output logic                     node_write_s2,
    output logic                     wb_idle,
    output logic                     wake_valid_s2,
    output logic [NumRequesters-1:0] wake_mask_s2,

    // Response, wake and write-back
    output logic          rsp_valid_s4,
    output fx_node_rsp_t  rsp_s4,
    output fx_node_t      rsp_node_upd_s4,
    output fx_node_t      rsp_node_scan_s4,
    output logic          cache_wake_valid,
    output fx_wake_t      cache_wake,
    output logic          cache_mem_wb_valid,
    output fx_writeback_t cache_mem_wb,
    input  logic          mem_cache_wb_ready
);

  logic bank_read_s2;
  logic victim_s2;
  logic [NodeIdWidth-1:0] victim_id_s2;
  logic [CacheWays-1:0][TagBits-1:0] victim_tags_s2;
  logic [WayIdxWidth-1:0] victim_way_s2;
  logic rsp_valid_s2;
  fx_node_rsp_e rsp_outcome_s2;
  logic [RequesterWidth-1:0] rsp_requester_s2;
  logic fill_write_s2;
  logic [BankIdxWidth-1:0] fill_bank_s2;
  logic [BankBits-1:0] fill_data_s2;
  logic [BankIdxWidth-1:0] count_bank;
  fx_node_t count_node;
  logic [NumBanks-1:0] bank_ce;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][BankBits-1:0] bank_wdata;
  logic [NumBanks-1:0][BankBits-1:0] bank_rdata;
  logic bank_read_s3;
  logic victim_s3;
  logic [NodeIdWidth-1:0] victim_id_s3;
  logic rsp_valid_s3;
  fx_node_rsp_e rsp_outcome_s3;
  logic [RequesterWidth-1:0] rsp_requester_s3;
  fx_node_rsp_e rsp_outcome_s4;
  logic [RequesterWidth-1:0] rsp_requester_s4;
  fx_node_t data_s4;
  (* keep *) fx_node_t node_upd_s4;
  (* keep *) fx_node_t node_scan_s4;
  fx_node_t read_node_s3;
  logic [CountWidth-1:0] header_count_s4;
  logic [CountWidth-1:0] entry_count_s3;
  logic [CountWidth-1:0] entry_count_s4;
  fx_wake_t wake_s2;
  logic wake_valid_s3;
  logic wake_valid_q;
  fx_wake_t wake_s3;
  fx_wake_t wake_q;
  logic wb_valid_q;
  fx_writeback_t wb_q;

  assign wb_idle = !wb_valid_q && !victim_s2 && !victim_s3;

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
      bank_read_s2 <= 1'b0;
      victim_s2 <= 1'b0;
      rsp_valid_s2 <= 1'b0;
      count_hit_s2 <= 1'b0;
      count_write_s2 <= 1'b0;
      node_write_s2 <= 1'b0;
      fill_write_s2 <= 1'b0;
    end else begin
      op_valid_s2 <= op_valid_s1;
      bank_read_s2 <= bank_read_s1 || victim_read_s1;
      victim_s2 <= victim_read_s1;
      rsp_valid_s2 <= rsp_valid_s1;
      count_hit_s2 <= count_hit_s1;
      count_write_s2 <= count_write_slot_s1;
      node_write_s2 <= write_go_s1;
      fill_write_s2 <= fill_slot_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1) begin
      line_s2 <= {set_s1, way_s1};
      victim_tags_s2 <= row_tag;
      victim_way_s2 <= victim_way_s1;
      rsp_outcome_s2 <= rsp_outcome_s1;
      rsp_requester_s2 <= op_requester_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_slot_s1) begin
      fill_bank_s2 <= fill_bank_s1;
      fill_data_s2 <= fill_data_s1;
    end
  end

  // Count-add on the node read two slots before. The two counts are picked
  // out of the bank data a stage early, which leaves the cycle of the bank
  // write to the adders.
  assign count_bank = BankIdxWidth'(({1'b0, count_entry} + 6'd2) >> 2);

  always_comb begin
    count_node = data_s4;
    count_node.header.count = header_count_s4 + count_delta;
    for (int entry = 0; entry < NodeEntries; entry++) begin
      if (count_entry == EntryIdxWidth'(entry)) begin
        count_node.entries[entry].value[ValueWidth-1-:CountWidth] = entry_count_s4 + count_delta;
      end
    end
  end

  // Bank access
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_ce[bank] = bank_read_s2 || node_write_s2 ||
          (fill_write_s2 && (fill_bank_s2 == BankIdxWidth'(bank))) ||
          (count_write_s2 && ((bank == 0) || (count_bank == BankIdxWidth'(bank))));
      bank_we[bank] = fill_write_s2 || node_write_s2 || count_write_s2;
      if (fill_write_s2) begin
        bank_wdata[bank] = fill_data_s2;
      end else if (node_write_s2) begin
        bank_wdata[bank] = write_node[bank*BankBits+:BankBits];
      end else begin
        bank_wdata[bank] = count_node[bank*BankBits+:BankBits];
      end
    end
  end

  fx_nodecache_data u_data (
      .clk       (clk),
      .bank_ce   (bank_ce),
      .bank_we   (bank_we),
      .line      (line_s2),
      .bank_wdata(bank_wdata),
      .bank_rdata(bank_rdata)
  );

  // The victim's tag is picked from the registered row, off the way choice
  assign victim_id_s2 = {victim_tags_s2[victim_way_s2], line_s2[LineIdxWidth-1:WayIdxWidth]};

  // Stage 3 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_s3 <= 1'b0;
      victim_s3 <= 1'b0;
      rsp_valid_s3 <= 1'b0;
    end else begin
      bank_read_s3 <= bank_read_s2;
      victim_s3 <= victim_s2;
      rsp_valid_s3 <= rsp_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s2) begin
      victim_id_s3 <= victim_id_s2;
      rsp_outcome_s3 <= rsp_outcome_s2;
      rsp_requester_s3 <= rsp_requester_s2;
    end
  end

  // Data register and response. The entry count is picked with one compare
  // per entry, so an entry number past the last entry picks nothing.
  assign read_node_s3 = bank_rdata;

  always_comb begin
    entry_count_s3 = '0;
    for (int entry = 0; entry < NodeEntries; entry++) begin
      if (count_entry == EntryIdxWidth'(entry)) begin
        entry_count_s3 = read_node_s3.entries[entry].value[ValueWidth-1-:CountWidth];
      end
    end
  end

  // The update and scan ports take the node from copies of the data
  // register, each with only its port's pins as load, so that the tools can
  // place them at the die edge. Their receivers leave a short budget, which
  // the one register beside the banks missed by its wire to the far pins.
  // The copies are kept, since synthesis would otherwise join equal registers.
  always_ff @(posedge clk) begin
    if (bank_read_s3 && !victim_s3) begin
      data_s4 <= bank_rdata;
      node_upd_s4 <= bank_rdata;
      node_scan_s4 <= bank_rdata;
      header_count_s4 <= read_node_s3.header.count;
      entry_count_s4 <= entry_count_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s4 <= 1'b0;
      rsp_outcome_s4 <= RspRetry;
      rsp_requester_s4 <= '0;
    end else begin
      rsp_valid_s4 <= rsp_valid_s3;
      if (rsp_valid_s3) begin
        rsp_outcome_s4   <= rsp_outcome_s3;
        rsp_requester_s4 <= rsp_requester_s3;
      end
    end
  end

  assign rsp_s4.requester = rsp_requester_s4;
  assign rsp_s4.outcome = rsp_outcome_s4;
  assign rsp_s4.node = data_s4;
  assign rsp_node_upd_s4 = node_upd_s4;
  assign rsp_node_scan_s4 = node_scan_s4;

  // Write-back buffer of one victim or flushed line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else if (victim_s3 || (cache_mem_wb_valid && mem_cache_wb_ready)) begin
      wb_valid_q <= victim_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (victim_s3) begin
      wb_q.id   <= victim_id_s3;
      wb_q.node <= bank_rdata;
    end
  end

  assign cache_mem_wb_valid = wb_valid_q;
  assign cache_mem_wb = wb_q;

  // Wake of the requesters parked on a finished fill. It travels down to the
  // output stage so that it follows the RspParked of a requester that merged
  // into the miss slot just before the install.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_s2 <= 1'b0;
      wake_valid_s3 <= 1'b0;
      wake_valid_q  <= 1'b0;
    end else begin
      wake_valid_s2 <= wake_valid_s1;
      wake_valid_s3 <= wake_valid_s2;
      wake_valid_q  <= wake_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (wake_valid_s1) begin
      wake_s2.error <= fill_error_s1;
      wake_s2.mask  <= wake_mask_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (wake_valid_s2) begin
      wake_s3 <= wake_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q <= '0;
    end else if (wake_valid_s3) begin
      wake_q <= wake_s3;
    end
  end

  assign wake_mask_s2 = wake_s2.mask;
  assign cache_wake_valid = wake_valid_q;
  assign cache_wake = wake_q;

endmodule

// Read side of the memory unit. Cache misses, descriptor fetches and free
// stack refills share one AR slice, and a miss that hits a pending write-back
// goes to the buffer instead. Read data is routed by RID: fetch and refill
// beats go straight out, and node beats are paired through a per-slot staging
// RAM into 64-byte fill words.
module fx_memory_read
  import fx_pkg::*;
#(
    parameter int unsigned EntryWidth = 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic           [AxiAddrWidth-1:0] cfg_pool_base,
    // Cache misses
    input  logic                              cache_mem_miss_valid,
    input  fx_miss_t                          cache_mem_miss,
    output logic                              mem_cache_miss_ready,
    input  logic                              wbuf_read_match_valid,
    input  logic           [  EntryWidth-1:0] wbuf_read_match_entry,
    // Forwarding from the write-back buffer
    output logic                              read_wbuf_forward_valid,
    output logic           [  EntryWidth-1:0] read_wbuf_forward_entry,
    output logic           [MshrIdxWidth-1:0] read_wbuf_forward_mshr,
    input  logic                              wbuf_read_forward_ready,
    input  logic                              wbuf_read_word_valid,
    input  fx_fill_t                          wbuf_read_word,
    output logic                              read_wbuf_word_ready,
    // Fills
    output logic                              mem_cache_fill_valid,
    output fx_fill_t                          mem_cache_fill,
    input  logic                              cache_mem_fill_ready,
    // Descriptor fetches
    input  logic                              fe_mem_fetch_valid,
    input  fx_fetch_req_t                     fe_mem_fetch,
    output logic                              mem_fe_fetch_ready,
    output logic                              mem_fe_fetch_beat_valid,
    output fx_fetch_beat_t                    mem_fe_fetch_beat,
    // Free stack refills
    input  logic                              stack_read_refill_valid,
    input  logic           [AxiAddrWidth-1:0] stack_read_refill_addr,
    output logic                              read_stack_refill_ready,
    output logic                              read_stack_beat_valid,
    output logic           [AxiDataWidth-1:0] read_stack_beat_data,
    output logic                              read_refill_error,
    // AXI4 read channels
    output logic                              m_axi_arvalid,
    input  logic                              m_axi_arready,
    output logic           [  AxiIdWidth-1:0] m_axi_arid,
    output logic           [AxiAddrWidth-1:0] m_axi_araddr,
    output logic           [ AxiLenWidth-1:0] m_axi_arlen,
    output logic           [             2:0] m_axi_arsize,
    output logic           [             1:0] m_axi_arburst,
    output logic           [             3:0] m_axi_arcache,
    output logic           [             2:0] m_axi_arprot,
    input  logic                              m_axi_rvalid,
    output logic                              m_axi_rready,
    input  logic           [  AxiIdWidth-1:0] m_axi_rid,
    input  logic           [AxiDataWidth-1:0] m_axi_rdata,
    input  logic           [             1:0] m_axi_rresp,
    input  logic                              m_axi_rlast,
    output logic                              read_idle
);

  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillCountWidth = $clog2(FillDepth + 1);
  localparam int unsigned PendingWidth = FillCountWidth + 1;
  localparam int unsigned OutstandingWidth = 7;
  localparam int unsigned BeatIdxWidth = 4;
  // The RAM is addressed as the full macro depth, the upper half stays unused
  localparam int unsigned StagingDepth = 2 * NumMshrs;
  localparam logic [AxiLenWidth-1:0] NodeLen = AxiLenWidth'(BeatsPerNode - 1);
  localparam logic [AxiLenWidth-1:0] RefillLen = AxiLenWidth'(3);

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0]  len;
  } ar_req_t;

  // Miss stage
  logic miss_valid_s1;
  logic [MshrIdxWidth-1:0] miss_mshr_s1;
  logic [NodeIdWidth-1:0] miss_id_s1;
  logic miss_forward_s1;
  logic [EntryWidth-1:0] miss_entry_s1;
  logic miss_take;
  logic miss_advance_s1;
  logic miss_valid_en;
  logic [AxiAddrWidth-1:0] miss_addr;

  // AR arbitration
  logic ar_request_miss;
  logic ar_in_ready;
  logic ar_grant_miss;
  logic ar_grant_fetch;
  logic ar_grant_refill;
  logic ar_prefer_fetch_q;
  logic ar_prefer_en;
  logic ar_in_valid;
  ar_req_t ar_in;
  ar_req_t ar_out;
  logic ar_out_valid;
  logic ar_take;

  // Read data pipeline
  logic run_q;
  logic r_take;
  logic r_valid_r1;
  logic [AxiIdWidth-1:0] r_id_r1;
  logic [AxiDataWidth-1:0] r_data_r1;
  logic r_error_r1;
  logic r_last_r1;
  logic r_node_r1;
  logic r_fetch_r1;
  logic r_refill_r1;
  logic [MshrIdxWidth-1:0] r_mshr_r1;
  logic [BeatIdxWidth-1:0] beat_count_q[NumMshrs];
  logic [NumMshrs-1:0] beat_error_q;
  logic [BeatIdxWidth-1:0] r_beat_r1;
  logic r_odd_r1;
  logic r_error_acc_r1;
  logic [AxiDataWidth-1:0] staging_rdata;
  logic word_valid_r2;
  logic word_en_r2;
  logic [MshrIdxWidth-1:0] word_mshr_r2;
  logic [BankIdxWidth-1:0] word_bank_r2;
  logic word_last_r2;
  logic word_error_r2;
  logic [AxiDataWidth-1:0] word_high_r2;

  // Fill queue
  fx_fill_t fill_push_data;
  logic fill_push;
  logic fill_pop;
  logic fill_empty;
  logic [FillCountWidth-1:0] fill_count;
  logic [PendingWidth-1:0] fill_pending;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic outstanding_en;
  logic r_done;
  logic unused_rresp;

  // Miss stage
  assign mem_cache_miss_ready = !miss_valid_s1 || miss_advance_s1;
  assign miss_take = cache_mem_miss_valid && mem_cache_miss_ready;
  assign miss_valid_en = mem_cache_miss_ready;
  assign miss_advance_s1 = miss_forward_s1 ? wbuf_read_forward_ready : ar_grant_miss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_valid_s1 <= 1'b0;
    end else if (miss_valid_en) begin
      miss_valid_s1 <= miss_take;
    end
  end

  always_ff @(posedge clk) begin
    if (miss_take) begin
      miss_mshr_s1 <= cache_mem_miss.mshr;
      miss_id_s1 <= cache_mem_miss.id;
      miss_forward_s1 <= wbuf_read_match_valid;
      miss_entry_s1 <= wbuf_read_match_entry;
    end
  end

  fx_memory_sum #(
      .Width(AxiAddrWidth),
      .Count(2)
  ) u_miss_addr (
      .operand('{cfg_pool_base, AxiAddrWidth'({miss_id_s1, 9'd0})}),
      .sum    (miss_addr)
  );

  assign read_wbuf_forward_valid = miss_valid_s1 && miss_forward_s1;
  assign read_wbuf_forward_entry = miss_entry_s1;
  assign read_wbuf_forward_mshr = miss_mshr_s1;

  // AR arbitration, refills first and then alternating when both wait
  assign ar_request_miss = miss_valid_s1 && !miss_forward_s1;
  assign ar_grant_refill = ar_in_ready && stack_read_refill_valid;
  assign ar_grant_fetch = ar_in_ready && !stack_read_refill_valid && fe_mem_fetch_valid &&
      (!ar_request_miss || ar_prefer_fetch_q);
  assign ar_grant_miss = ar_in_ready && !stack_read_refill_valid && ar_request_miss &&
      (!fe_mem_fetch_valid || !ar_prefer_fetch_q);
  assign mem_fe_fetch_ready = ar_grant_fetch;
  assign read_stack_refill_ready = ar_grant_refill;
  assign ar_prefer_en = ar_grant_fetch || ar_grant_miss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_prefer_fetch_q <= 1'b1;
    end else if (ar_prefer_en) begin
      ar_prefer_fetch_q <= ar_grant_miss;
    end
  end

  assign ar_in_valid = ar_grant_fetch || ar_grant_miss || ar_grant_refill;

  always_comb begin
    if (ar_grant_refill) begin
      ar_in.id   = AxiIdFreeList;
      ar_in.addr = stack_read_refill_addr;
      ar_in.len  = RefillLen;
    end else if (ar_grant_fetch) begin
      ar_in.id   = AxiIdFetchBase | AxiIdWidth'(fe_mem_fetch.ring);
      ar_in.addr = fe_mem_fetch.addr;
      ar_in.len  = fe_mem_fetch.len;
    end else begin
      ar_in.id   = AxiIdNodeBase | AxiIdWidth'(miss_mshr_s1);
      ar_in.addr = miss_addr;
      ar_in.len  = NodeLen;
    end
  end

  fx_memory_skid #(
      .Width($bits(ar_req_t))
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_valid),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arvalid = ar_out_valid;
  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen = ar_out.len;
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = AxiBurstIncr;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;
  assign ar_take = ar_out_valid && m_axi_arready;

  // Read ready, held low until the fill queue has room for every beat in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign fill_pending = PendingWidth'(fill_count) + PendingWidth'(r_node_r1) +
      PendingWidth'(word_valid_r2);
  assign m_axi_rready = run_q && (fill_pending < PendingWidth'(FillDepth));
  assign r_take = m_axi_rvalid && m_axi_rready;

  // Beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_r1 <= 1'b0;
    end else begin
      r_valid_r1 <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_id_r1 <= m_axi_rid;
      r_data_r1 <= m_axi_rdata;
      r_error_r1 <= m_axi_rresp[1];
      r_last_r1 <= m_axi_rlast;
    end
  end

  // SLVERR and DECERR both count as errors
  assign unused_rresp = m_axi_rresp[0];

  // Fetch beats
  assign r_fetch_r1 = r_valid_r1 && (r_id_r1[AxiIdWidth-1:RingIdWidth] ==
      AxiIdFetchBase[AxiIdWidth-1:RingIdWidth]);
  assign mem_fe_fetch_beat_valid = r_fetch_r1;
  assign mem_fe_fetch_beat.ring = r_id_r1[RingIdWidth-1:0];
  assign mem_fe_fetch_beat.last = r_last_r1;
  assign mem_fe_fetch_beat.error = r_error_r1;
  assign mem_fe_fetch_beat.data = r_data_r1;

  // Refill beats
  assign r_refill_r1 = r_valid_r1 && (r_id_r1 == AxiIdFreeList);
  assign read_stack_beat_valid = r_refill_r1;
  assign read_stack_beat_data = r_data_r1;
  assign read_refill_error = r_refill_r1 && r_error_r1;

  // Node beats, counted per slot
  assign r_node_r1 = r_valid_r1 && (r_id_r1[AxiIdWidth-1:MshrIdxWidth] == '0);
  assign r_mshr_r1 = r_id_r1[MshrIdxWidth-1:0];
  assign r_beat_r1 = beat_count_q[r_mshr_r1];
  assign r_odd_r1 = r_beat_r1[0];
  assign r_error_acc_r1 = beat_error_q[r_mshr_r1] || r_error_r1;

  for (genvar slot = 0; slot < NumMshrs; slot++) begin : g_slot
    logic slot_en;
    assign slot_en = r_node_r1 && (r_mshr_r1 == MshrIdxWidth'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_count_q[slot] <= '0;
      end else if (slot_en) begin
        beat_count_q[slot] <= beat_count_q[slot] + BeatIdxWidth'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_error_q[slot] <= 1'b0;
      end else if (slot_en) begin
        beat_error_q[slot] <= r_error_acc_r1 && (r_beat_r1 != '1);
      end
    end
  end

  // Even beats wait in the staging RAM for their odd partner
  fx_ram_sp #(
      .Depth(StagingDepth),
      .Width(AxiDataWidth)
  ) u_staging (
      .clk  (clk),
      .ce   (r_node_r1),
      .we   (!r_odd_r1),
      .addr ({1'b0, r_mshr_r1}),
      .wdata(r_data_r1),
      .rdata(staging_rdata)
  );

  assign word_en_r2 = r_node_r1 && r_odd_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_r2 <= 1'b0;
    end else begin
      word_valid_r2 <= word_en_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (word_en_r2) begin
      word_mshr_r2  <= r_mshr_r1;
      word_bank_r2  <= r_beat_r1[BeatIdxWidth-1:1];
      word_last_r2  <= (r_beat_r1 == '1);
      word_error_r2 <= r_error_acc_r1;
      word_high_r2  <= r_data_r1;
    end
  end

  // Fill queue, node read words first and forwarded words in the gaps
  assign read_wbuf_word_ready = !word_valid_r2 && (fill_pending < PendingWidth'(FillDepth - 1));
  assign fill_push = word_valid_r2 || wbuf_read_word_valid && read_wbuf_word_ready;

  always_comb begin
    if (word_valid_r2) begin
      fill_push_data.mshr  = word_mshr_r2;
      fill_push_data.bank  = word_bank_r2;
      fill_push_data.last  = word_last_r2;
      fill_push_data.error = word_error_r2;
      fill_push_data.data  = {word_high_r2, staging_rdata};
    end else begin
      fill_push_data = wbuf_read_word;
    end
  end

  fx_memory_fifo #(
      .Width($bits(fx_fill_t)),
      .Depth(FillDepth)
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fill_push),
      .push_data(fill_push_data),
      .pop      (fill_pop),
      .head_data(mem_cache_fill),
      .empty    (fill_empty),
      .count    (fill_count)
  );

  assign mem_cache_fill_valid = !fill_empty;
  assign fill_pop = !fill_empty && cache_mem_fill_ready;

  // Outstanding reads
  assign r_done = r_take && m_axi_rlast;
  assign outstanding_en = ar_take ^ r_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (outstanding_en) begin
      outstanding_q <= ar_take ? outstanding_q + OutstandingWidth'(1) :
          outstanding_q - OutstandingWidth'(1);
    end
  end

  assign read_idle = !miss_valid_s1 && !ar_out_valid && (outstanding_q == '0) &&
      !r_valid_r1 && !word_valid_r2 && fill_empty;

endmodule

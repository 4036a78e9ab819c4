// Write side of the memory unit. Completion entries, scan output beats, node
// writes from the write-back buffer and free stack spills share one AW slice,
// and W beats follow in AW order from a small beat queue. Write responses are
// routed by BID to the front end, the scan engine, the buffer or the stack.
module fx_memory_write
  import fx_pkg::*;
#(
    parameter  int unsigned EntryWidth   = 2,
    parameter  int unsigned GroupWidth   = 2,
    localparam int unsigned RamAddrWidth = EntryWidth + BankIdxWidth
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Completion entries
    input  logic                              fe_mem_cpl_valid,
    input  fx_cpl_write_t                     fe_mem_cpl,
    output logic                              mem_fe_cpl_ready,
    output logic                              mem_fe_cpl_done_valid,
    output fx_cpl_done_t                      mem_fe_cpl_done,
    // Scan output beats
    input  logic                              scan_mem_out_valid,
    input  fx_scan_write_t                    scan_mem_out,
    output logic                              mem_scan_out_ready,
    output logic                              mem_scan_out_done_valid,
    output logic                              mem_scan_out_done_error,
    // Write-back buffer
    input  logic                              wbuf_write_issue_valid,
    input  logic           [  EntryWidth-1:0] wbuf_write_issue_entry,
    input  logic           [AxiAddrWidth-1:0] wbuf_write_issue_addr,
    output logic                              write_wbuf_issue_ready,
    output logic                              write_wbuf_row_valid,
    output logic           [RamAddrWidth-1:0] write_wbuf_row,
    input  logic           [    BankBits-1:0] wbuf_write_row_data,
    output logic                              write_wbuf_done_valid,
    output logic           [  EntryWidth-1:0] write_wbuf_done_entry,
    // Free stack spills
    input  logic                              stack_write_spill_valid,
    input  logic           [AxiAddrWidth-1:0] stack_write_spill_addr,
    input  logic           [  GroupWidth-1:0] stack_write_spill_group,
    output logic                              write_stack_spill_ready,
    output logic                              write_stack_row_valid,
    output logic           [    GroupWidth:0] write_stack_row,
    input  logic           [    BankBits-1:0] stack_write_row_data,
    output logic                              write_stack_done_valid,
    // Errors
    output logic                              write_node_error,
    output logic                              write_cpl_error,
    output logic                              write_spill_error,
    // AXI4 write channels
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic           [  AxiIdWidth-1:0] m_axi_awid,
    output logic           [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic           [ AxiLenWidth-1:0] m_axi_awlen,
    output logic           [             2:0] m_axi_awsize,
    output logic           [             1:0] m_axi_awburst,
    output logic           [             3:0] m_axi_awcache,
    output logic           [             2:0] m_axi_awprot,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    output logic           [AxiDataWidth-1:0] m_axi_wdata,
    output logic           [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    input  logic           [  AxiIdWidth-1:0] m_axi_bid,
    input  logic           [             1:0] m_axi_bresp,
    output logic                              write_idle
);

  localparam int unsigned CplDepth = 4;
  localparam int unsigned CplCountWidth = $clog2(CplDepth + 1);
  localparam int unsigned ScanDepth = 4;
  localparam int unsigned ScanCountWidth = $clog2(ScanDepth + 1);
  localparam int unsigned ScanOpenMax = 16;
  localparam int unsigned ScanOpenWidth = $clog2(ScanOpenMax + 1);
  localparam int unsigned JobDepth = 16;
  localparam int unsigned JobCountWidth = $clog2(JobDepth + 1);
  localparam int unsigned BeatDepth = 2;
  localparam int unsigned BeatCountWidth = $clog2(BeatDepth + 1);
  localparam int unsigned OutstandingWidth = 7;
  localparam int unsigned CplOpenMax = 64;
  localparam logic [AxiLenWidth-1:0] NodeLen = AxiLenWidth'(BeatsPerNode - 1);
  localparam logic [AxiLenWidth-1:0] SpillLen = AxiLenWidth'(3);
  localparam logic [BankIdxWidth-1:0] SpillLastRow = BankIdxWidth'(1);

  // The stack group of a spill travels with its AW and is not on the bus
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0]  len;
    logic [GroupWidth-1:0]   group;
  } aw_req_t;

  // One W job per AW, a completion or scan beat, a node from the buffer or a stack group
  typedef struct packed {
    logic node;
    logic spill;
    logic scan;
    logic [EntryWidth-1:0] entry;
    logic [GroupWidth-1:0] group;
  } w_job_t;

  // Requester served first in the AW rotation
  typedef enum logic [1:0] {
    TurnCpl  = 2'd0,
    TurnNode = 2'd1,
    TurnScan = 2'd2
  } aw_turn_e;

  // Scan beat data and strobes, waiting for their AW
  typedef struct packed {
    logic [AxiStrbWidth-1:0] strb;
    logic [AxiDataWidth-1:0] data;
  } scan_beat_t;

  // Two beats per queue slot, one for a completion entry or a scan beat
  typedef struct packed {
    logic pair;
    logic last;
    logic [AxiStrbWidth-1:0] strb;
    logic [BankBits-1:0] data;
  } w_slot_t;

  // AW arbitration
  logic cpl_space;
  logic cpl_want;
  logic scan_space;
  logic scan_want;
  logic aw_in_ready;
  logic aw_grant_cpl;
  logic aw_grant_node;
  logic aw_grant_scan;
  logic aw_grant_spill;
  aw_turn_e aw_turn_q;
  logic aw_turn_en;
  logic aw_in_valid;
  aw_req_t aw_in;
  aw_req_t aw_out;
  logic aw_out_valid;
  logic aw_take;

  // Completion data and W jobs
  logic [CplBits-1:0] cpl_head;
  logic cpl_empty;
  logic cpl_pop;
  logic [CplCountWidth-1:0] cpl_count;
  scan_beat_t scan_head;
  logic scan_empty;
  logic scan_pop;
  logic [ScanCountWidth-1:0] scan_count;
  logic [ScanOpenWidth-1:0] scan_open_q;
  logic scan_open_en;
  w_job_t job_push_data;
  w_job_t job_head;
  logic job_empty;
  logic job_pop;
  logic [JobCountWidth-1:0] job_count;

  // W feeder and beat queue
  logic [BankIdxWidth-1:0] feed_row_q;
  logic feed_wait_q;
  logic feed_wait_last_q;
  logic feed_wait_spill_q;
  logic feed_room;
  logic feed_cpl;
  logic feed_scan;
  logic feed_node;
  logic feed_spill;
  logic feed_row;
  logic feed_last;
  logic beat_push;
  w_slot_t beat_push_data;
  w_slot_t beat_head;
  logic beat_empty;
  logic beat_pop;
  logic [BeatCountWidth-1:0] beat_count;
  logic beat_half_q;
  logic beat_half_en;
  logic w_take;

  // Responses
  logic run_q;
  logic b_take;
  logic b_valid_q;
  logic [AxiIdWidth-1:0] b_id_q;
  logic b_error_q;
  logic b_cpl;
  logic b_node;
  logic b_spill;
  logic b_scan;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic outstanding_en;
  logic unused_bresp;

  // AW arbitration, spills first and then a rotation over the other three
  // Completions are the only writes without a bound of their own, so they
  // stop at 64 open writes to keep the open-write count from wrapping
  assign cpl_space = (cpl_count < CplCountWidth'(CplDepth)) &&
      (outstanding_q < OutstandingWidth'(CplOpenMax));
  assign cpl_want = fe_mem_cpl_valid && cpl_space;
  assign scan_space = (scan_count < ScanCountWidth'(ScanDepth)) &&
      (scan_open_q < ScanOpenWidth'(ScanOpenMax));
  assign scan_want = scan_mem_out_valid && scan_space;
  assign aw_grant_spill = aw_in_ready && stack_write_spill_valid;

  always_comb begin
    aw_grant_cpl  = 1'b0;
    aw_grant_node = 1'b0;
    aw_grant_scan = 1'b0;
    if (aw_in_ready && !stack_write_spill_valid) begin
      unique case (aw_turn_q)
        TurnNode: begin
          aw_grant_node = wbuf_write_issue_valid;
          aw_grant_scan = !wbuf_write_issue_valid && scan_want;
          aw_grant_cpl  = !wbuf_write_issue_valid && !scan_want && cpl_want;
        end
        TurnScan: begin
          aw_grant_scan = scan_want;
          aw_grant_cpl  = !scan_want && cpl_want;
          aw_grant_node = !scan_want && !cpl_want && wbuf_write_issue_valid;
        end
        default: begin
          aw_grant_cpl  = cpl_want;
          aw_grant_node = !cpl_want && wbuf_write_issue_valid;
          aw_grant_scan = !cpl_want && !wbuf_write_issue_valid && scan_want;
        end
      endcase
    end
  end

  assign mem_fe_cpl_ready = aw_grant_cpl;
  assign mem_scan_out_ready = aw_grant_scan;
  assign write_wbuf_issue_ready = aw_grant_node;
  assign write_stack_spill_ready = aw_grant_spill;
  assign aw_turn_en = aw_grant_cpl || aw_grant_node || aw_grant_scan;

  // The requester after the one just served goes first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_turn_q <= TurnCpl;
    end else if (aw_turn_en) begin
      if (aw_grant_cpl) begin
        aw_turn_q <= TurnNode;
      end else if (aw_grant_node) begin
        aw_turn_q <= TurnScan;
      end else begin
        aw_turn_q <= TurnCpl;
      end
    end
  end

  assign aw_in_valid = aw_grant_cpl || aw_grant_node || aw_grant_scan || aw_grant_spill;

  always_comb begin
    aw_in.group = stack_write_spill_group;
    if (aw_grant_spill) begin
      aw_in.id   = AxiIdFreeList;
      aw_in.addr = stack_write_spill_addr;
      aw_in.len  = SpillLen;
    end else if (aw_grant_scan) begin
      aw_in.id   = AxiIdScanOut;
      aw_in.addr = scan_mem_out.addr;
      aw_in.len  = '0;
    end else if (aw_grant_cpl) begin
      aw_in.id   = AxiIdCplBase | AxiIdWidth'(fe_mem_cpl.ring);
      aw_in.addr = fe_mem_cpl.addr;
      aw_in.len  = '0;
    end else begin
      aw_in.id   = AxiIdNodeWriteBase | AxiIdWidth'(wbuf_write_issue_entry);
      aw_in.addr = wbuf_write_issue_addr;
      aw_in.len  = NodeLen;
    end
  end

  fx_memory_skid #(
      .Width($bits(aw_req_t))
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_in_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awvalid = aw_out_valid;
  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = AxiBurstIncr;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign aw_take = aw_out_valid && m_axi_awready;

  // Completion data waits here until its AW has gone
  fx_memory_fifo #(
      .Width(CplBits),
      .Depth(CplDepth)
  ) u_cpl_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_grant_cpl),
      .push_data(fe_mem_cpl.data),
      .pop      (cpl_pop),
      .head_data(cpl_head),
      .empty    (cpl_empty),
      .count    (cpl_count)
  );

  // Scan beats wait here in the same way
  fx_memory_fifo #(
      .Width($bits(scan_beat_t)),
      .Depth(ScanDepth)
  ) u_scan_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_grant_scan),
      .push_data({scan_mem_out.strb, scan_mem_out.data}),
      .pop      (scan_pop),
      .head_data(scan_head),
      .empty    (scan_empty),
      .count    (scan_count)
  );

  // W jobs in AW order, queued at the AW handshake
  assign job_push_data.node = (aw_out.id[AxiIdWidth-1:EntryWidth] ==
      AxiIdNodeWriteBase[AxiIdWidth-1:EntryWidth]);
  assign job_push_data.spill = (aw_out.id == AxiIdFreeList);
  assign job_push_data.scan = (aw_out.id == AxiIdScanOut);
  assign job_push_data.entry = aw_out.id[EntryWidth-1:0];
  assign job_push_data.group = aw_out.group;

  fx_memory_fifo #(
      .Width($bits(w_job_t)),
      .Depth(JobDepth)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_take),
      .push_data(job_push_data),
      .pop      (job_pop),
      .head_data(job_head),
      .empty    (job_empty),
      .count    (job_count)
  );

  // W feeder, a buffer or stack row arrives one cycle after its read
  assign feed_room = (32'(beat_count) + 32'(feed_wait_q)) < BeatDepth;
  assign feed_cpl = !job_empty && !job_head.node && !job_head.spill && !job_head.scan &&
      feed_room && !feed_wait_q;
  assign feed_scan = !job_empty && job_head.scan && feed_room && !feed_wait_q;
  assign feed_node = !job_empty && job_head.node && feed_room;
  assign feed_spill = !job_empty && job_head.spill && feed_room;
  assign feed_row = feed_node || feed_spill;
  assign feed_last = feed_spill ? (feed_row_q == SpillLastRow) : (feed_row_q == '1);
  assign cpl_pop = feed_cpl;
  assign scan_pop = feed_scan;
  assign job_pop = feed_cpl || feed_scan || (feed_row && feed_last);

  assign write_wbuf_row_valid = feed_node;
  assign write_wbuf_row = {job_head.entry, feed_row_q};
  assign write_stack_row_valid = feed_spill;
  assign write_stack_row = {job_head.group, feed_row_q[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_row_q <= '0;
    end else if (feed_row) begin
      feed_row_q <= feed_last ? '0 : feed_row_q + BankIdxWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_wait_q <= 1'b0;
    end else begin
      feed_wait_q <= feed_row;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_row) begin
      feed_wait_last_q  <= feed_last;
      feed_wait_spill_q <= feed_spill;
    end
  end

  assign beat_push = feed_wait_q || feed_cpl || feed_scan;

  always_comb begin
    if (feed_wait_q) begin
      beat_push_data.pair = 1'b1;
      beat_push_data.last = feed_wait_last_q;
      beat_push_data.strb = '1;
      beat_push_data.data = feed_wait_spill_q ? stack_write_row_data : wbuf_write_row_data;
    end else if (feed_scan) begin
      beat_push_data.pair = 1'b0;
      beat_push_data.last = 1'b1;
      beat_push_data.strb = scan_head.strb;
      beat_push_data.data = BankBits'(scan_head.data);
    end else begin
      beat_push_data.pair = 1'b0;
      beat_push_data.last = 1'b1;
      beat_push_data.strb = '1;
      beat_push_data.data = BankBits'(cpl_head);
    end
  end

  fx_memory_fifo #(
      .Width($bits(w_slot_t)),
      .Depth(BeatDepth)
  ) u_beat_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_push),
      .push_data(beat_push_data),
      .pop      (beat_pop),
      .head_data(beat_head),
      .empty    (beat_empty),
      .count    (beat_count)
  );

  // W channel, low half of a slot first
  assign m_axi_wvalid = !beat_empty;
  assign m_axi_wdata = beat_half_q ? beat_head.data[BankBits-1:AxiDataWidth] :
      beat_head.data[AxiDataWidth-1:0];
  assign m_axi_wstrb = beat_head.strb;
  assign m_axi_wlast = beat_head.last && (beat_half_q || !beat_head.pair);
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign beat_pop = w_take && (beat_half_q || !beat_head.pair);
  assign beat_half_en = w_take && beat_head.pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_half_q <= 1'b0;
    end else if (beat_half_en) begin
      beat_half_q <= !beat_half_q;
    end
  end

  // Write responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign m_axi_bready = run_q;
  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_take;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      b_id_q <= m_axi_bid;
      b_error_q <= m_axi_bresp[1];
    end
  end

  assign unused_bresp = m_axi_bresp[0];

  assign b_cpl = b_valid_q && (b_id_q[AxiIdWidth-1:RingIdWidth] ==
      AxiIdCplBase[AxiIdWidth-1:RingIdWidth]);
  assign b_node = b_valid_q && (b_id_q[AxiIdWidth-1:EntryWidth] ==
      AxiIdNodeWriteBase[AxiIdWidth-1:EntryWidth]);

  assign b_spill = b_valid_q && (b_id_q == AxiIdFreeList);
  assign b_scan = b_valid_q && (b_id_q == AxiIdScanOut);

  assign mem_fe_cpl_done_valid = b_cpl;
  assign mem_fe_cpl_done.ring = b_id_q[RingIdWidth-1:0];
  assign mem_fe_cpl_done.error = b_error_q;
  assign write_wbuf_done_valid = b_node;
  assign write_wbuf_done_entry = b_id_q[EntryWidth-1:0];
  assign write_cpl_error = b_cpl && b_error_q;
  assign write_node_error = b_node && b_error_q;
  assign write_stack_done_valid = b_spill;
  assign write_spill_error = b_spill && b_error_q;
  assign mem_scan_out_done_valid = b_scan;
  assign mem_scan_out_done_error = b_error_q;

  // Scan beats from grant to response, so the open writes stay bounded
  assign scan_open_en = aw_grant_scan ^ b_scan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_open_q <= '0;
    end else if (scan_open_en) begin
      scan_open_q <= aw_grant_scan ? scan_open_q + ScanOpenWidth'(1) :
          scan_open_q - ScanOpenWidth'(1);
    end
  end

  // Outstanding writes
  assign outstanding_en = aw_take ^ b_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (outstanding_en) begin
      outstanding_q <= aw_take ? outstanding_q + OutstandingWidth'(1) :
          outstanding_q - OutstandingWidth'(1);
    end
  end

  assign write_idle = !aw_out_valid && cpl_empty && scan_empty && (job_count == '0) && !feed_wait_q &&
      beat_empty && (outstanding_q == '0) && !b_valid_q;

endmodule

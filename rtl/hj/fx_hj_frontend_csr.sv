// Register block of the front end. A write is taken in the cycle where its
// address and data are both present and answered on B one cycle later, and a
// read is answered one cycle after its address. The engine-moved pointers
// (SQ_HEAD, CQ_HEAD, CQ_TAIL) live in the fetch and completion logic, which
// see a ring restart in the same cycle as the CTRL write that causes it.
module fx_hj_frontend_csr
  import fx_hj_pkg::*;
#(
    localparam int unsigned RingIdxWidth = HjRingSizeLog2Max,
    localparam int unsigned BaseWidth = HjAddrWidth - 6
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [HjLiteAddrWidth-1:0] s_axil_awaddr,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [HjLiteDataWidth-1:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [HjLiteAddrWidth-1:0] s_axil_araddr,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [HjLiteDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       irq,

    // Ring configuration
    output logic                    csr_enable,
    output logic                    csr_restart,
    output logic                    csr_ring_stop,
    output logic [   BaseWidth-1:0] csr_sq_base,
    output logic [             3:0] csr_sq_log2,
    output logic [RingIdxWidth-1:0] csr_sq_tail,
    output logic [   BaseWidth-1:0] csr_cq_base,
    output logic [             3:0] csr_cq_log2,
    output logic                    csr_cq_head_write,
    output logic [RingIdxWidth-1:0] csr_cq_head_value,

    // Engine state
    input logic                    busy,
    input logic                    table_valid,
    input logic [RingIdxWidth-1:0] fetch_sq_head,
    input logic                    fetch_error_set,
    input logic [RingIdxWidth-1:0] cpl_cq_head,
    input logic [RingIdxWidth-1:0] cpl_cq_tail,
    input logic                    cpl_done_set,
    input logic                    cpl_error_set
);

  // Register offsets, word index
  typedef enum logic [5:0] {
    RegId        = 6'h00,
    RegCtrl      = 6'h01,
    RegStatus    = 6'h02,
    RegIntStatus = 6'h03,
    RegIntEnable = 6'h04,
    RegJobsDone  = 6'h05,
    RegSqBaseLo  = 6'h08,
    RegSqBaseHi  = 6'h09,
    RegSqSize    = 6'h0a,
    RegSqTail    = 6'h0b,
    RegSqHead    = 6'h0c,
    RegCqBaseLo  = 6'h10,
    RegCqBaseHi  = 6'h11,
    RegCqSize    = 6'h12,
    RegCqHead    = 6'h13,
    RegCqTail    = 6'h14
  } reg_index_e;

  localparam logic [HjLiteDataWidth-1:0] IdValue = 32'h484A_0001;
  localparam int unsigned IntBits = 2;
  localparam int unsigned IntCompletion = 0;
  localparam int unsigned IntError = 1;

  logic                             enable_q;
  logic                             enable_refused_q;
  logic                             fetch_error_q;
  logic                             cpl_error_q;
  logic       [        IntBits-1:0] int_status_q;
  logic       [        IntBits-1:0] int_enable_q;
  logic       [   HjCountWidth-1:0] jobs_done_q;
  logic       [               31:6] sq_base_lo_q;
  logic       [               15:0] sq_base_hi_q;
  logic       [                3:0] sq_size_q;
  logic       [                3:0] sq_log2_q;
  logic       [   RingIdxWidth-1:0] sq_tail_q;
  logic       [               31:6] cq_base_lo_q;
  logic       [               15:0] cq_base_hi_q;
  logic       [                3:0] cq_size_q;
  logic       [                3:0] cq_log2_q;

  logic                             bvalid_q;
  logic                             rvalid_q;
  logic       [HjLiteDataWidth-1:0] rdata_q;

  logic                             write_fire;
  logic                             read_fire;
  reg_index_e                       write_index;
  reg_index_e                       read_index;
  logic       [HjLiteDataWidth-1:0] read_data;
  logic                             ctrl_write;
  logic                             enable_request;
  logic                             enable_refuse;
  logic       [        IntBits-1:0] int_set;
  logic       [        IntBits-1:0] int_clear;
  logic       [   RingIdxWidth-1:0] sq_mask;
  logic       [   RingIdxWidth-1:0] cq_mask;

  // Ring size field, taken as the nearest of 1 and 12
  function automatic logic [3:0] clamp_log2(input logic [3:0] value);
    if (value < 4'(HjRingSizeLog2Min)) begin
      clamp_log2 = 4'(HjRingSizeLog2Min);
    end else if (value > 4'(HjRingSizeLog2Max)) begin
      clamp_log2 = 4'(HjRingSizeLog2Max);
    end else begin
      clamp_log2 = value;
    end
  endfunction

  function automatic logic [RingIdxWidth-1:0] index_mask(input logic [3:0] log2);
    index_mask = ~(RingIdxWidth'('1) << log2);
  endfunction

  // AXI4-Lite handshakes. Ready is held low through reset, and the B and R
  // registers free up in the cycle their response is taken.
  assign s_axil_awready = rst_n && s_axil_awvalid && s_axil_wvalid && (!bvalid_q || s_axil_bready);
  assign s_axil_wready = s_axil_awready;
  assign s_axil_arready = rst_n && (!rvalid_q || s_axil_rready);
  assign write_fire = s_axil_awready;
  assign read_fire = s_axil_arvalid && s_axil_arready;
  assign write_index = reg_index_e'(s_axil_awaddr[HjLiteAddrWidth-1:2]);
  assign read_index = reg_index_e'(s_axil_araddr[HjLiteAddrWidth-1:2]);

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = HjRespOkay;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = HjRespOkay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
    end else if (write_fire || s_axil_bready) begin
      bvalid_q <= write_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
    end else if (read_fire || s_axil_rready) begin
      rvalid_q <= read_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (read_fire) begin
      rdata_q <= read_data;
    end
  end

  // Enable and restart
  assign ctrl_write = write_fire && (write_index == RegCtrl);
  assign enable_request = ctrl_write && s_axil_wdata[0] && !enable_q;
  assign enable_refuse = enable_request && busy;
  assign csr_restart = enable_request && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (ctrl_write && !enable_refuse) begin
      enable_q <= s_axil_wdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_refused_q <= 1'b0;
    end else if (enable_request) begin
      enable_refused_q <= enable_refuse;
    end
  end

  // Ring errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_error_q <= 1'b0;
    end else if (fetch_error_set || csr_restart) begin
      fetch_error_q <= fetch_error_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_error_q <= 1'b0;
    end else if (cpl_error_set || csr_restart) begin
      cpl_error_q <= cpl_error_set;
    end
  end

  // A completion error stops the fetch in its own cycle, so that no fetch
  // decided in parallel slips out after it.
  assign csr_ring_stop = fetch_error_q || cpl_error_q || cpl_error_set;

  // Interrupts. A bit set by the engine in the cycle of its clear stays set.
  assign int_set[IntCompletion] = cpl_done_set;
  assign int_set[IntError] = fetch_error_set || cpl_error_set;
  assign int_clear = (write_fire && (write_index == RegIntStatus)) ? s_axil_wdata[IntBits-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else if ((|int_set) || (|int_clear)) begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
    end else if (write_fire && (write_index == RegIntEnable)) begin
      int_enable_q <= s_axil_wdata[IntBits-1:0];
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_done_q <= '0;
    end else if (cpl_done_set) begin
      jobs_done_q <= jobs_done_q + 1'b1;
    end
  end

  // Ring configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_base_lo_q <= '0;
    end else if (write_fire && (write_index == RegSqBaseLo)) begin
      sq_base_lo_q <= s_axil_wdata[31:6];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_base_hi_q <= '0;
    end else if (write_fire && (write_index == RegSqBaseHi)) begin
      sq_base_hi_q <= s_axil_wdata[15:0];
    end
  end

  // The size reads back as written, and the clamped copy is the one in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_size_q <= '0;
      sq_log2_q <= 4'(HjRingSizeLog2Min);
    end else if (write_fire && (write_index == RegSqSize)) begin
      sq_size_q <= s_axil_wdata[3:0];
      sq_log2_q <= clamp_log2(s_axil_wdata[3:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_base_lo_q <= '0;
    end else if (write_fire && (write_index == RegCqBaseLo)) begin
      cq_base_lo_q <= s_axil_wdata[31:6];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_base_hi_q <= '0;
    end else if (write_fire && (write_index == RegCqBaseHi)) begin
      cq_base_hi_q <= s_axil_wdata[15:0];
    end
  end

  // The size reads back as written, and the clamped copy is the one in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_size_q <= '0;
      cq_log2_q <= 4'(HjRingSizeLog2Min);
    end else if (write_fire && (write_index == RegCqSize)) begin
      cq_size_q <= s_axil_wdata[3:0];
      cq_log2_q <= clamp_log2(s_axil_wdata[3:0]);
    end
  end

  // Doorbells
  assign sq_mask = index_mask(sq_log2_q);
  assign cq_mask = index_mask(cq_log2_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_tail_q <= '0;
    end else if (csr_restart || (write_fire && (write_index == RegSqTail))) begin
      sq_tail_q <= csr_restart ? '0 : s_axil_wdata[RingIdxWidth-1:0] & sq_mask;
    end
  end

  assign csr_cq_head_write = write_fire && (write_index == RegCqHead);
  assign csr_cq_head_value = s_axil_wdata[RingIdxWidth-1:0] & cq_mask;

  assign csr_enable = enable_q;
  assign csr_sq_base = {sq_base_hi_q, sq_base_lo_q};
  assign csr_sq_log2 = sq_log2_q;
  assign csr_sq_tail = sq_tail_q;
  assign csr_cq_base = {cq_base_hi_q, cq_base_lo_q};
  assign csr_cq_log2 = cq_log2_q;

  // Read mux
  always_comb begin
    read_data = '0;
    unique case (read_index)
      RegId: read_data = IdValue;
      RegCtrl: read_data[0] = enable_q;
      RegStatus: read_data[4:0] = {enable_refused_q, table_valid, cpl_error_q, fetch_error_q, busy};
      RegIntStatus: read_data[IntBits-1:0] = int_status_q;
      RegIntEnable: read_data[IntBits-1:0] = int_enable_q;
      RegJobsDone: read_data = jobs_done_q;
      RegSqBaseLo: read_data[31:6] = sq_base_lo_q;
      RegSqBaseHi: read_data[15:0] = sq_base_hi_q;
      RegSqSize: read_data[3:0] = sq_size_q;
      RegSqTail: read_data[RingIdxWidth-1:0] = sq_tail_q;
      RegSqHead: read_data[RingIdxWidth-1:0] = fetch_sq_head;
      RegCqBaseLo: read_data[31:6] = cq_base_lo_q;
      RegCqBaseHi: read_data[15:0] = cq_base_hi_q;
      RegCqSize: read_data[3:0] = cq_size_q;
      RegCqHead: read_data[RingIdxWidth-1:0] = cpl_cq_head;
      RegCqTail: read_data[RingIdxWidth-1:0] = cpl_cq_tail;
      default: read_data = '0;
    endcase
  end

  // Byte strobes and the byte offset within a register are ignored
  logic unused_lanes;
  assign unused_lanes = ^{s_axil_wstrb, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule

// Register block of the front end. A write is taken in the cycle where the
// address and the data are both present and is answered on B one cycle
// later. A read is answered one cycle after its address. Pointers that the
// engine moves are read from the fetch and completion logic, and a ring's
// enable rising reaches them as a restart pulse one cycle after the write.
module fx_frontend_csr
  import fx_pkg::*;
#(
    localparam int unsigned RingIdxWidth = RingSizeLog2Max,
    localparam int unsigned SqBaseWidth = AxiAddrWidth - 6,
    localparam int unsigned CqBaseWidth = AxiAddrWidth - 5,
    localparam int unsigned SizeFieldWidth = 8,
    localparam int unsigned IntWidth = 17
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [LiteAddrWidth-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [LiteDataWidth-1:0] s_axil_wdata,
    input  logic [              3:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [LiteAddrWidth-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [LiteDataWidth-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     irq,

    // Global control
    output logic csr_ctrl_enable,
    output logic csr_fatal,
    output logic csr_flush_busy,
    input  logic frontend_busy,

    // Ring configuration
    output logic [    NumRings-1:0] csr_ring_enable,
    output logic [    NumRings-1:0] csr_ring_restart,
    output logic [    NumRings-1:0] csr_sq_size_ok,
    output logic [    NumRings-1:0] csr_cq_size_ok,
    output logic [ SqBaseWidth-1:0] csr_sq_base      [NumRings],
    output logic [             3:0] csr_sq_log2      [NumRings],
    output logic [RingIdxWidth-1:0] csr_sq_tail      [NumRings],
    output logic [ CqBaseWidth-1:0] csr_cq_base      [NumRings],
    output logic [             3:0] csr_cq_log2      [NumRings],
    output logic [RingIdxWidth-1:0] csr_cq_head      [NumRings],
    output logic [    NumRings-1:0] csr_cq_head_write,

    // Ring state
    input logic [RingIdxWidth-1:0] fetch_sq_head  [NumRings],
    input logic [    NumRings-1:0] fetch_error,
    input logic [    NumRings-1:0] fetch_error_set,
    input logic [    NumRings-1:0] ring_active,
    input logic [    NumRings-1:0] ring_commands_busy,
    input logic [RingIdxWidth-1:0] cpl_cq_tail    [NumRings],
    input logic [    NumRings-1:0] cpl_done_set,

    // Other units
    input  logic                        disp_fe_idle,
    input  logic                        mem_fe_idle,
    input  logic                        search_fe_tree_fault,
    input  fx_fatal_t                   mem_fe_fatal,
    output logic      [TreeIdWidth-1:0] fe_disp_csn_tree,
    input  logic      [   CsnWidth-1:0] disp_fe_csn,

    output logic                             fe_cache_tree_write_valid,
    output logic           [TreeIdWidth-1:0] fe_cache_tree_sel,
    output fx_tree_write_t                   fe_cache_tree_write,
    input  fx_tree_entry_t                   cache_fe_tree_read,
    output logic                             fe_cache_flush_start,
    input  logic                             cache_fe_flush_busy,
    input  logic                             mem_fe_flush_busy,

    output fx_cfg_t                            fe_cfg,
    input  fx_alloc_status_t                   mem_fe_alloc_status,
    output logic                               fe_mem_bump_write_valid,
    output logic             [NodeIdWidth-1:0] fe_mem_bump_write,
    output logic                               fe_mem_stack_write_valid,
    output logic             [NodeIdWidth-1:0] fe_mem_stack_write
);

  // Global register offsets
  localparam logic [LiteAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [LiteAddrWidth-1:0] AddrCtrl = 12'h004;
  localparam logic [LiteAddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [LiteAddrWidth-1:0] AddrFatalCause = 12'h00c;
  localparam logic [LiteAddrWidth-1:0] AddrIntStatus = 12'h010;
  localparam logic [LiteAddrWidth-1:0] AddrIntEnable = 12'h014;
  localparam logic [LiteAddrWidth-1:0] AddrPoolBaseLo = 12'h020;
  localparam logic [LiteAddrWidth-1:0] AddrPoolBaseHi = 12'h024;
  localparam logic [LiteAddrWidth-1:0] AddrPoolSize = 12'h028;
  localparam logic [LiteAddrWidth-1:0] AddrBump = 12'h02c;
  localparam logic [LiteAddrWidth-1:0] AddrAvailable = 12'h030;
  localparam logic [LiteAddrWidth-1:0] AddrStackDepth = 12'h034;
  localparam logic [LiteAddrWidth-1:0] AddrLimboCount = 12'h038;
  localparam logic [LiteAddrWidth-1:0] AddrFreeListBaseLo = 12'h03c;
  localparam logic [LiteAddrWidth-1:0] AddrFreeListBaseHi = 12'h040;
  localparam logic [LiteAddrWidth-1:0] AddrTreeSel = 12'h060;
  localparam logic [LiteAddrWidth-1:0] AddrTreeRoot = 12'h064;
  localparam logic [LiteAddrWidth-1:0] AddrTreeInfo = 12'h068;
  localparam logic [LiteAddrWidth-1:0] AddrTreeCmd = 12'h06c;
  localparam logic [LiteAddrWidth-1:0] AddrTreeCsn = 12'h070;

  // Ring register offsets within a ring's window
  localparam logic [5:0] RingSqBaseLo = 6'h00;
  localparam logic [5:0] RingSqBaseHi = 6'h04;
  localparam logic [5:0] RingSqSize = 6'h08;
  localparam logic [5:0] RingSqTail = 6'h0c;
  localparam logic [5:0] RingSqHead = 6'h10;
  localparam logic [5:0] RingCqBaseLo = 6'h14;
  localparam logic [5:0] RingCqBaseHi = 6'h18;
  localparam logic [5:0] RingCqSize = 6'h1c;
  localparam logic [5:0] RingCqHead = 6'h20;
  localparam logic [5:0] RingCqTail = 6'h24;
  localparam logic [5:0] RingCtrl = 6'h28;
  localparam logic [5:0] RingStatus = 6'h2c;

  localparam logic [LiteDataWidth-1:0] IdValue = 32'h4658_0001;
  localparam logic [1:0] FlushHoldCycles = 2'd2;

  // Global registers
  logic                      ctrl_enable_q;
  logic                      reg_reject_q;
  logic                      tree_fault_q;
  logic [               2:0] fatal_cause_q;
  logic [      IntWidth-1:0] int_status_q;
  logic [      IntWidth-1:0] int_enable_q;
  logic [              31:9] pool_base_lo_q;
  logic [              15:0] pool_base_hi_q;
  logic [   NodeIdWidth-1:0] pool_size_q;
  logic [              31:7] free_list_lo_q;
  logic [              15:0] free_list_hi_q;
  logic [   TreeIdWidth-1:0] tree_sel_q;
  logic [   NodeIdWidth-1:0] stage_root_q;
  logic [   HeightWidth-1:0] stage_height_q;
  logic                      stage_pin_q;
  logic                      tree_write_valid_q;
  logic                      flush_start_q;
  logic [               1:0] flush_hold_q;
  logic                      bump_write_valid_q;
  logic [   NodeIdWidth-1:0] bump_write_q;
  logic                      stack_write_valid_q;
  logic [   NodeIdWidth-1:0] stack_write_q;

  // Ring registers
  logic [              31:6] sq_base_lo_q        [NumRings];
  logic [              15:0] sq_base_hi_q        [NumRings];
  logic [SizeFieldWidth-1:0] sq_size_q           [NumRings];
  logic [  RingIdxWidth-1:0] sq_tail_q           [NumRings];
  logic [              31:5] cq_base_lo_q        [NumRings];
  logic [              15:0] cq_base_hi_q        [NumRings];
  logic [SizeFieldWidth-1:0] cq_size_q           [NumRings];
  logic [  RingIdxWidth-1:0] cq_head_q           [NumRings];
  logic [      NumRings-1:0] ring_enable_q;
  logic [      NumRings-1:0] enable_refused_q;
  logic [      NumRings-1:0] ring_restart_q;
  logic [      NumRings-1:0] cq_head_write_q;

  // Handshakes
  logic                      bvalid_q;
  logic                      rvalid_q;
  logic [ LiteDataWidth-1:0] rdata_q;
  logic                      write_fire;
  logic                      read_fire;

  // Write decode
  logic [ LiteDataWidth-1:0] write_mask;
  logic                      write_global;
  logic                      write_ring_window;
  logic [   RingIdWidth-1:0] write_ring;
  logic [               5:0] write_ring_offset;
  logic                      engine_idle;
  logic                      flush_busy;
  logic                      fatal_any;

  // Read decode
  logic                      read_ring_window;
  logic [   RingIdWidth-1:0] read_ring;
  logic [               5:0] read_ring_offset;
  logic [ LiteDataWidth-1:0] read_data;

  logic                      unused_prot;

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  function automatic logic [LiteDataWidth-1:0] merge(input logic [LiteDataWidth-1:0] old_value,
                                                     input logic [LiteDataWidth-1:0] new_value,
                                                     input logic [LiteDataWidth-1:0] mask);
    merge = (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic size_in_range(input logic [SizeFieldWidth-1:0] size);
    size_in_range = (size >= SizeFieldWidth'(RingSizeLog2Min)) &&
        (size <= SizeFieldWidth'(RingSizeLog2Max));
  endfunction

  // AXI-Lite handshakes
  assign s_axil_awready = rst_n && s_axil_awvalid && s_axil_wvalid && !bvalid_q;
  assign s_axil_wready = s_axil_awready;
  assign s_axil_arready = rst_n && !rvalid_q;
  assign write_fire = s_axil_awready;
  assign read_fire = s_axil_arvalid && s_axil_arready;

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = AxiRespOkay;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = AxiRespOkay;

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

  // Write address decode
  assign write_mask = {
    {8{s_axil_wstrb[3]}}, {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}
  };
  assign write_ring_window = (s_axil_awaddr[11:10] == 2'b00) && (s_axil_awaddr[9:8] != 2'b00) &&
      (s_axil_awaddr[9:8] != 2'b11);
  assign write_global = write_fire && (s_axil_awaddr[11:8] == 4'h0);
  assign write_ring = RingIdWidth'(s_axil_awaddr[9:6] - 4'd4);
  assign write_ring_offset = {s_axil_awaddr[5:2], 2'b00};

  // Idle and fatal
  assign flush_busy = cache_fe_flush_busy || mem_fe_flush_busy || (flush_hold_q != 2'd0);
  assign engine_idle = !frontend_busy && disp_fe_idle && mem_fe_idle && !flush_busy;
  assign fatal_any = |mem_fe_fatal;

  // Global control and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
    end else if (write_global && (s_axil_awaddr == AddrCtrl) && s_axil_wstrb[0]) begin
      ctrl_enable_q <= s_axil_wdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_cause_q <= '0;
    end else if (fatal_any) begin
      fatal_cause_q <= fatal_cause_q | mem_fe_fatal;
    end
  end

  // Writes that need the engine idle
  logic write_bump;
  logic write_stack;
  logic write_tree_cmd;
  logic write_flush;
  logic write_pool;
  logic reject_set;
  logic reject_clear;

  assign write_bump = write_global && (s_axil_awaddr == AddrBump) && (|s_axil_wstrb);
  assign write_stack = write_global && (s_axil_awaddr == AddrStackDepth) && (|s_axil_wstrb);
  assign write_tree_cmd = write_global && (s_axil_awaddr == AddrTreeCmd) && s_axil_wstrb[0] &&
      s_axil_wdata[0];
  assign write_flush = write_global && (s_axil_awaddr == AddrCtrl) && s_axil_wstrb[0] &&
      s_axil_wdata[1];
  assign write_pool = write_global && (|s_axil_wstrb) &&
      ((s_axil_awaddr == AddrPoolBaseLo) || (s_axil_awaddr == AddrPoolBaseHi) ||
       (s_axil_awaddr == AddrPoolSize) || (s_axil_awaddr == AddrFreeListBaseLo) ||
       (s_axil_awaddr == AddrFreeListBaseHi));
  assign reject_set = (write_bump || write_stack || write_tree_cmd || write_pool) && !engine_idle;
  assign reject_clear = write_global && (s_axil_awaddr == AddrStatus) && s_axil_wstrb[0] &&
      s_axil_wdata[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_reject_q <= 1'b0;
    end else if (reject_set || reject_clear) begin
      reg_reject_q <= reject_set;
    end
  end

  // A fault in the cycle of its clear is kept, so that none is lost.
  logic tree_fault_clear;

  assign tree_fault_clear = write_global && (s_axil_awaddr == AddrStatus) && s_axil_wstrb[0] &&
      s_axil_wdata[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_fault_q <= 1'b0;
    end else if (search_fe_tree_fault || tree_fault_clear) begin
      tree_fault_q <= search_fe_tree_fault;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_write_valid_q <= 1'b0;
      flush_start_q <= 1'b0;
      bump_write_valid_q <= 1'b0;
      stack_write_valid_q <= 1'b0;
    end else begin
      tree_write_valid_q <= write_tree_cmd && engine_idle;
      flush_start_q <= write_flush && engine_idle;
      bump_write_valid_q <= write_bump && engine_idle;
      stack_write_valid_q <= write_stack && engine_idle;
    end
  end

  // The cache may take a cycle to raise busy, so we hold flush busy over it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_hold_q <= '0;
    end else if (write_flush && engine_idle) begin
      flush_hold_q <= FlushHoldCycles;
    end else if (flush_hold_q != 2'd0) begin
      flush_hold_q <= flush_hold_q - 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_write_q <= '0;
    end else if (write_bump) begin
      bump_write_q <= merge(mem_fe_alloc_status.bump, s_axil_wdata, write_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_write_q <= '0;
    end else if (write_stack) begin
      stack_write_q <= merge(mem_fe_alloc_status.stack_depth, s_axil_wdata, write_mask);
    end
  end

  // Interrupts
  logic [IntWidth-1:0] int_set;
  logic [IntWidth-1:0] int_clear;

  assign int_set = {fatal_any, fetch_error_set, cpl_done_set};
  assign int_clear = (write_global && (s_axil_awaddr == AddrIntStatus)) ?
      s_axil_wdata[IntWidth-1:0] & write_mask[IntWidth-1:0] : '0;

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
    end else if (write_global && (s_axil_awaddr == AddrIntEnable)) begin
      int_enable_q <= (int_enable_q & ~write_mask[IntWidth-1:0]) |
          (s_axil_wdata[IntWidth-1:0] & write_mask[IntWidth-1:0]);
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // Pool and free-list configuration. The memory unit reads these at every
  // request, so a write is taken only while the engine is idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_base_lo_q <= '0;
      pool_base_hi_q <= '0;
      pool_size_q <= '0;
      free_list_lo_q <= '0;
      free_list_hi_q <= '0;
    end else if (write_pool && engine_idle) begin
      unique case (s_axil_awaddr)
        AddrPoolBaseLo: begin
          pool_base_lo_q <= (pool_base_lo_q & ~write_mask[31:9]) | (s_axil_wdata[31:9] & write_mask[31:9]);
        end
        AddrPoolBaseHi: begin
          pool_base_hi_q <= (pool_base_hi_q & ~write_mask[15:0]) | (s_axil_wdata[15:0] & write_mask[15:0]);
        end
        AddrPoolSize: begin
          pool_size_q <= merge(pool_size_q, s_axil_wdata, write_mask);
        end
        AddrFreeListBaseLo: begin
          free_list_lo_q <= (free_list_lo_q & ~write_mask[31:7]) | (s_axil_wdata[31:7] & write_mask[31:7]);
        end
        AddrFreeListBaseHi: begin
          free_list_hi_q <= (free_list_hi_q & ~write_mask[15:0]) | (s_axil_wdata[15:0] & write_mask[15:0]);
        end
        default: ;
      endcase
    end
  end

  assign fe_cfg.pool_base = {pool_base_hi_q, pool_base_lo_q, 9'd0};
  assign fe_cfg.pool_size = pool_size_q;
  assign fe_cfg.free_list_base = {free_list_hi_q, free_list_lo_q, 7'd0};

  // Tree table staging
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_sel_q <= '0;
      stage_root_q <= NodeNone;
      stage_height_q <= '0;
      stage_pin_q <= 1'b1;
    end else if (write_global) begin
      unique case (s_axil_awaddr)
        AddrTreeSel: begin
          tree_sel_q <= (tree_sel_q & ~write_mask[TreeIdWidth-1:0]) |
              (s_axil_wdata[TreeIdWidth-1:0] & write_mask[TreeIdWidth-1:0]);
        end
        AddrTreeRoot: begin
          stage_root_q <= merge(stage_root_q, s_axil_wdata, write_mask);
        end
        AddrTreeInfo: begin
          stage_height_q <= (stage_height_q & ~write_mask[HeightWidth-1:0]) |
              (s_axil_wdata[HeightWidth-1:0] & write_mask[HeightWidth-1:0]);
          stage_pin_q <= s_axil_wstrb[1] ? s_axil_wdata[8] : stage_pin_q;
        end
        default: ;
      endcase
    end
  end

  assign fe_cache_tree_sel = tree_sel_q;
  assign fe_disp_csn_tree = tree_sel_q;
  assign fe_cache_tree_write_valid = tree_write_valid_q;
  assign fe_cache_tree_write.root = stage_root_q;
  assign fe_cache_tree_write.height = stage_height_q;
  assign fe_cache_tree_write.pin = stage_pin_q;
  assign fe_cache_flush_start = flush_start_q;
  assign fe_mem_bump_write_valid = bump_write_valid_q;
  assign fe_mem_bump_write = bump_write_q;
  assign fe_mem_stack_write_valid = stack_write_valid_q;
  assign fe_mem_stack_write = stack_write_q;

  // Ring registers
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic ring_write;
    logic enable_write;
    logic enable_new;
    logic enable_rise;
    logic enable_refused;

    assign ring_write   = write_fire && write_ring_window && (write_ring == RingIdWidth'(ring));
    assign enable_write = ring_write && (write_ring_offset == RingCtrl) && s_axil_wstrb[0];
    assign enable_new   = s_axil_wdata[0];

    // An enable while commands of the ring are dispatched and not completed is
    // refused, because their completions would land in the restarted
    // completion ring. A decode select in the cycle of the write counts.
    assign enable_refused = enable_write && enable_new && !ring_enable_q[ring] &&
        ring_commands_busy[ring];
    assign enable_rise = enable_write && enable_new && !ring_enable_q[ring] &&
        !ring_commands_busy[ring];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sq_base_lo_q[ring] <= '0;
        sq_base_hi_q[ring] <= '0;
        sq_size_q[ring] <= '0;
        cq_base_lo_q[ring] <= '0;
        cq_base_hi_q[ring] <= '0;
        cq_size_q[ring] <= '0;
      end else if (ring_write) begin
        unique case (write_ring_offset)
          RingSqBaseLo: begin
            sq_base_lo_q[ring] <= (sq_base_lo_q[ring] & ~write_mask[31:6]) |
                (s_axil_wdata[31:6] & write_mask[31:6]);
          end
          RingSqBaseHi: begin
            sq_base_hi_q[ring] <= (sq_base_hi_q[ring] & ~write_mask[15:0]) |
                (s_axil_wdata[15:0] & write_mask[15:0]);
          end
          RingSqSize: begin
            sq_size_q[ring] <= (sq_size_q[ring] & ~write_mask[SizeFieldWidth-1:0]) |
                (s_axil_wdata[SizeFieldWidth-1:0] & write_mask[SizeFieldWidth-1:0]);
          end
          RingCqBaseLo: begin
            cq_base_lo_q[ring] <= (cq_base_lo_q[ring] & ~write_mask[31:5]) |
                (s_axil_wdata[31:5] & write_mask[31:5]);
          end
          RingCqBaseHi: begin
            cq_base_hi_q[ring] <= (cq_base_hi_q[ring] & ~write_mask[15:0]) |
                (s_axil_wdata[15:0] & write_mask[15:0]);
          end
          RingCqSize: begin
            cq_size_q[ring] <= (cq_size_q[ring] & ~write_mask[SizeFieldWidth-1:0]) |
                (s_axil_wdata[SizeFieldWidth-1:0] & write_mask[SizeFieldWidth-1:0]);
          end
          default: ;
        endcase
      end
    end

    // Doorbell and consumer pointer, both cleared by a restart
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sq_tail_q[ring] <= '0;
      end else if (enable_rise) begin
        sq_tail_q[ring] <= '0;
      end else if (ring_write && (write_ring_offset == RingSqTail)) begin
        sq_tail_q[ring] <= (sq_tail_q[ring] & ~write_mask[RingIdxWidth-1:0]) |
            (s_axil_wdata[RingIdxWidth-1:0] & write_mask[RingIdxWidth-1:0]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cq_head_q[ring] <= '0;
      end else if (enable_rise) begin
        cq_head_q[ring] <= '0;
      end else if (ring_write && (write_ring_offset == RingCqHead)) begin
        cq_head_q[ring] <= (cq_head_q[ring] & ~write_mask[RingIdxWidth-1:0]) |
            (s_axil_wdata[RingIdxWidth-1:0] & write_mask[RingIdxWidth-1:0]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cq_head_write_q[ring] <= 1'b0;
      end else begin
        cq_head_write_q[ring] <= ring_write && (write_ring_offset == RingCqHead) &&
            (|s_axil_wstrb[1:0]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_enable_q[ring] <= 1'b0;
      end else if (enable_write && !enable_refused) begin
        ring_enable_q[ring] <= enable_new;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_refused_q[ring] <= 1'b0;
      end else if (enable_refused || enable_rise) begin
        enable_refused_q[ring] <= enable_refused;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_restart_q[ring] <= 1'b0;
      end else begin
        ring_restart_q[ring] <= enable_rise;
      end
    end

    assign csr_sq_base[ring] = {sq_base_hi_q[ring], sq_base_lo_q[ring]};
    assign csr_sq_log2[ring] = sq_size_q[ring][3:0];
    assign csr_sq_tail[ring] = sq_tail_q[ring];
    assign csr_sq_size_ok[ring] = size_in_range(sq_size_q[ring]);
    assign csr_cq_base[ring] = {cq_base_hi_q[ring], cq_base_lo_q[ring]};
    assign csr_cq_log2[ring] = cq_size_q[ring][3:0];
    assign csr_cq_head[ring] = cq_head_q[ring];
    assign csr_cq_size_ok[ring] = size_in_range(cq_size_q[ring]);
  end

  assign csr_ring_enable = ring_enable_q;
  assign csr_ring_restart = ring_restart_q;
  assign csr_cq_head_write = cq_head_write_q;
  assign csr_ctrl_enable = ctrl_enable_q;
  assign csr_fatal = |fatal_cause_q;
  assign csr_flush_busy = flush_busy;

  // Read data
  assign read_ring_window = (s_axil_araddr[11:10] == 2'b00) && (s_axil_araddr[9:8] != 2'b00) &&
      (s_axil_araddr[9:8] != 2'b11);
  assign read_ring = RingIdWidth'(s_axil_araddr[9:6] - 4'd4);
  assign read_ring_offset = {s_axil_araddr[5:2], 2'b00};

  always_comb begin
    read_data = '0;
    if (read_ring_window) begin
      unique case (read_ring_offset)
        RingSqBaseLo: read_data = {sq_base_lo_q[read_ring], 6'd0};
        RingSqBaseHi: read_data = {16'd0, sq_base_hi_q[read_ring]};
        RingSqSize: read_data = LiteDataWidth'(sq_size_q[read_ring]);
        RingSqTail: read_data = LiteDataWidth'(sq_tail_q[read_ring]);
        RingSqHead: read_data = LiteDataWidth'(fetch_sq_head[read_ring]);
        RingCqBaseLo: read_data = {cq_base_lo_q[read_ring], 5'd0};
        RingCqBaseHi: read_data = {16'd0, cq_base_hi_q[read_ring]};
        RingCqSize: read_data = LiteDataWidth'(cq_size_q[read_ring]);
        RingCqHead: read_data = LiteDataWidth'(cq_head_q[read_ring]);
        RingCqTail: read_data = LiteDataWidth'(cpl_cq_tail[read_ring]);
        RingCtrl: read_data = LiteDataWidth'(ring_enable_q[read_ring]);
        RingStatus: begin
          read_data = {
            29'd0, enable_refused_q[read_ring], ring_active[read_ring], fetch_error[read_ring]
          };
        end
        default: read_data = '0;
      endcase
    end else if (s_axil_araddr[11:8] == 4'h0) begin
      unique case (s_axil_araddr)
        AddrId: read_data = IdValue;
        AddrCtrl: read_data = {30'd0, flush_busy, ctrl_enable_q};
        AddrStatus: begin
          read_data = {27'd0, tree_fault_q, reg_reject_q, flush_busy, csr_fatal, engine_idle};
        end
        AddrFatalCause: read_data = {29'd0, fatal_cause_q};
        AddrIntStatus: read_data = LiteDataWidth'(int_status_q);
        AddrIntEnable: read_data = LiteDataWidth'(int_enable_q);
        AddrPoolBaseLo: read_data = {pool_base_lo_q, 9'd0};
        AddrPoolBaseHi: read_data = {16'd0, pool_base_hi_q};
        AddrPoolSize: read_data = pool_size_q;
        AddrBump: read_data = mem_fe_alloc_status.bump;
        AddrAvailable: read_data = mem_fe_alloc_status.available;
        AddrStackDepth: read_data = mem_fe_alloc_status.stack_depth;
        AddrLimboCount: read_data = LiteDataWidth'(mem_fe_alloc_status.limbo_count);
        AddrFreeListBaseLo: read_data = {free_list_lo_q, 7'd0};
        AddrFreeListBaseHi: read_data = {16'd0, free_list_hi_q};
        AddrTreeSel: read_data = LiteDataWidth'(tree_sel_q);
        AddrTreeRoot: read_data = cache_fe_tree_read.root;
        AddrTreeInfo: begin
          read_data = {
            cache_fe_tree_read.version,
            7'd0,
            cache_fe_tree_read.pin,
            4'd0,
            cache_fe_tree_read.height
          };
        end
        AddrTreeCsn: read_data = disp_fe_csn;
        default: read_data = '0;
      endcase
    end
  end

  logic unused_tree_read;
  assign unused_tree_read = ^cache_fe_tree_read.busy;

endmodule

// Command front end. The register block holds the rings' configuration and
// doorbells, the fetch logic reads descriptors into a pool shared by the
// rings, decode hands commands to the dispatcher in ring order, and the
// completion logic turns retirements into completion writes.
module fx_frontend
  import fx_pkg::*;
(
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

    // Dispatcher
    output logic                         fe_disp_op_valid,
    output fx_op_t                       fe_disp_op,
    input  logic                         disp_fe_op_ready,
    input  logic                         disp_fe_retire_valid,
    input  fx_retire_t                   disp_fe_retire,
    output logic                         fe_disp_retire_ready,
    output logic                         fe_disp_halt,
    input  logic                         disp_fe_idle,
    output logic       [TreeIdWidth-1:0] fe_disp_csn_tree,
    input  logic       [   CsnWidth-1:0] disp_fe_csn,

    // Node cache
    output logic                             fe_cache_tree_write_valid,
    output logic           [TreeIdWidth-1:0] fe_cache_tree_sel,
    output fx_tree_write_t                   fe_cache_tree_write,
    input  fx_tree_entry_t                   cache_fe_tree_read,
    output logic                             fe_cache_flush_start,
    input  logic                             cache_fe_flush_busy,
    input  logic                             mem_fe_flush_busy,

    // Memory unit
    output logic                               fe_mem_fetch_valid,
    output fx_fetch_req_t                      fe_mem_fetch,
    input  logic                               mem_fe_fetch_ready,
    input  logic                               mem_fe_fetch_beat_valid,
    input  fx_fetch_beat_t                     mem_fe_fetch_beat,
    output logic                               fe_mem_cpl_valid,
    output fx_cpl_write_t                      fe_mem_cpl,
    input  logic                               mem_fe_cpl_ready,
    input  logic                               mem_fe_cpl_done_valid,
    input  fx_cpl_done_t                       mem_fe_cpl_done,
    output fx_cfg_t                            fe_cfg,
    input  fx_alloc_status_t                   mem_fe_alloc_status,
    output logic                               fe_mem_bump_write_valid,
    output logic             [NodeIdWidth-1:0] fe_mem_bump_write,
    output logic                               fe_mem_stack_write_valid,
    output logic             [NodeIdWidth-1:0] fe_mem_stack_write,
    input  fx_fatal_t                          mem_fe_fatal,
    input  logic                               mem_fe_idle,

    // Search pipeline
    input logic search_fe_tree_fault
);

  localparam int unsigned RingIdxWidth = RingSizeLog2Max;
  localparam int unsigned SqBaseWidth = AxiAddrWidth - 6;
  localparam int unsigned CqBaseWidth = AxiAddrWidth - 5;
  localparam int unsigned EntryWidth = DescPoolIdxWidth;
  localparam int unsigned EntryCountWidth = $clog2(DescPerRingMax + 1);
  localparam int unsigned ResultBits = KeyWidth + ValueWidth;

  // Register block outputs
  logic                       csr_ctrl_enable;
  logic                       csr_fatal;
  logic                       csr_flush_busy;
  logic [       NumRings-1:0] csr_ring_enable;
  logic [       NumRings-1:0] csr_ring_restart;
  logic [       NumRings-1:0] csr_sq_size_ok;
  logic [       NumRings-1:0] csr_cq_size_ok;
  logic [    SqBaseWidth-1:0] csr_sq_base             [NumRings];
  logic [                3:0] csr_sq_log2             [NumRings];
  logic [   RingIdxWidth-1:0] csr_sq_tail             [NumRings];
  logic [    CqBaseWidth-1:0] csr_cq_base             [NumRings];
  logic [                3:0] csr_cq_log2             [NumRings];
  logic [   RingIdxWidth-1:0] csr_cq_head             [NumRings];
  logic [       NumRings-1:0] csr_cq_head_write;

  // Fetch outputs
  logic [   RingIdxWidth-1:0] fetch_sq_head           [NumRings];
  logic [       NumRings-1:0] fetch_error;
  logic [       NumRings-1:0] fetch_error_set;
  logic [EntryCountWidth-1:0] fetch_ring_count        [NumRings];
  logic [       NumRings-1:0] fetch_ring_busy;
  logic                       fetch_busy;
  logic [       NumRings-1:0] fetch_head_valid;
  logic [     EntryWidth-1:0] fetch_head_entry        [NumRings];
  logic [  NumResultRegs-1:0] fetch_head_read_mask    [NumRings];
  logic [       NumRings-1:0] fetch_head_result_write;
  logic [ ResultIdxWidth-1:0] fetch_head_result_index [NumRings];
  logic                       fetch_pool_write_busy;
  logic [   AxiDataWidth-1:0] fetch_pool_beat0;
  logic [   AxiDataWidth-1:0] fetch_pool_beat1;
  logic                       fetch_desc_write_valid;
  logic [     EntryWidth-1:0] fetch_desc_write_entry;

  // Decode outputs
  logic                       decode_pop_valid;
  logic [    RingIdWidth-1:0] decode_pop_ring;
  logic                       decode_busy;

  // Completion outputs
  logic [   RingIdxWidth-1:0] cpl_cq_tail             [NumRings];
  logic [       NumRings-1:0] cpl_cq_credit;
  logic [     ResultBits-1:0] cpl_result_reg          [NumRings] [NumResultRegs];
  logic [       NumRings-1:0] cpl_done_set;
  logic [       NumRings-1:0] cpl_ring_busy;
  logic [       NumRings-1:0] cpl_ring_dispatched;
  logic                       cpl_busy;
  logic                       retire_fire;

  logic [       NumRings-1:0] ring_active;
  logic                       frontend_busy;

  assign ring_active   = fetch_ring_busy | cpl_ring_busy;
  assign frontend_busy = fetch_busy || decode_busy || cpl_busy;
  assign fe_disp_halt  = csr_fatal;

  fx_frontend_csr u_csr (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .irq                      (irq),
      .csr_ctrl_enable          (csr_ctrl_enable),
      .csr_fatal                (csr_fatal),
      .csr_flush_busy           (csr_flush_busy),
      .frontend_busy            (frontend_busy),
      .csr_ring_enable          (csr_ring_enable),
      .csr_ring_restart         (csr_ring_restart),
      .csr_sq_size_ok           (csr_sq_size_ok),
      .csr_cq_size_ok           (csr_cq_size_ok),
      .csr_sq_base              (csr_sq_base),
      .csr_sq_log2              (csr_sq_log2),
      .csr_sq_tail              (csr_sq_tail),
      .csr_cq_base              (csr_cq_base),
      .csr_cq_log2              (csr_cq_log2),
      .csr_cq_head              (csr_cq_head),
      .csr_cq_head_write        (csr_cq_head_write),
      .fetch_sq_head            (fetch_sq_head),
      .fetch_error              (fetch_error),
      .fetch_error_set          (fetch_error_set),
      .ring_active              (ring_active),
      .ring_commands_busy       (cpl_ring_dispatched),
      .cpl_cq_tail              (cpl_cq_tail),
      .cpl_done_set             (cpl_done_set),
      .disp_fe_idle             (disp_fe_idle),
      .mem_fe_idle              (mem_fe_idle),
      .search_fe_tree_fault     (search_fe_tree_fault),
      .mem_fe_fatal             (mem_fe_fatal),
      .fe_disp_csn_tree         (fe_disp_csn_tree),
      .disp_fe_csn              (disp_fe_csn),
      .fe_cache_tree_write_valid(fe_cache_tree_write_valid),
      .fe_cache_tree_sel        (fe_cache_tree_sel),
      .fe_cache_tree_write      (fe_cache_tree_write),
      .cache_fe_tree_read       (cache_fe_tree_read),
      .fe_cache_flush_start     (fe_cache_flush_start),
      .cache_fe_flush_busy      (cache_fe_flush_busy),
      .mem_fe_flush_busy        (mem_fe_flush_busy),
      .fe_cfg                   (fe_cfg),
      .mem_fe_alloc_status      (mem_fe_alloc_status),
      .fe_mem_bump_write_valid  (fe_mem_bump_write_valid),
      .fe_mem_bump_write        (fe_mem_bump_write),
      .fe_mem_stack_write_valid (fe_mem_stack_write_valid),
      .fe_mem_stack_write       (fe_mem_stack_write)
  );

  fx_frontend_fetch u_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_ctrl_enable        (csr_ctrl_enable),
      .csr_fatal              (csr_fatal),
      .csr_ring_enable        (csr_ring_enable),
      .csr_ring_restart       (csr_ring_restart),
      .csr_ring_size_ok       (csr_sq_size_ok & csr_cq_size_ok),
      .csr_sq_base            (csr_sq_base),
      .csr_sq_log2            (csr_sq_log2),
      .csr_sq_tail            (csr_sq_tail),
      .fe_mem_fetch_valid     (fe_mem_fetch_valid),
      .fe_mem_fetch           (fe_mem_fetch),
      .mem_fe_fetch_ready     (mem_fe_fetch_ready),
      .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
      .mem_fe_fetch_beat      (mem_fe_fetch_beat),
      .fetch_sq_head          (fetch_sq_head),
      .fetch_error            (fetch_error),
      .fetch_error_set        (fetch_error_set),
      .fetch_ring_count       (fetch_ring_count),
      .fetch_ring_busy        (fetch_ring_busy),
      .fetch_busy             (fetch_busy),
      .fetch_head_valid       (fetch_head_valid),
      .fetch_head_entry       (fetch_head_entry),
      .fetch_head_read_mask   (fetch_head_read_mask),
      .fetch_head_result_write(fetch_head_result_write),
      .fetch_head_result_index(fetch_head_result_index),
      .decode_pop_valid       (decode_pop_valid),
      .decode_pop_ring        (decode_pop_ring),
      .fetch_pool_write_busy  (fetch_pool_write_busy),
      .fetch_pool_beat0       (fetch_pool_beat0),
      .fetch_pool_beat1       (fetch_pool_beat1),
      .fetch_desc_write_valid (fetch_desc_write_valid),
      .fetch_desc_write_entry (fetch_desc_write_entry)
  );

  fx_frontend_decode u_decode (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_ctrl_enable        (csr_ctrl_enable),
      .csr_fatal              (csr_fatal),
      .csr_flush_busy         (csr_flush_busy),
      .fetch_head_valid       (fetch_head_valid),
      .fetch_head_entry       (fetch_head_entry),
      .fetch_head_read_mask   (fetch_head_read_mask),
      .fetch_head_result_write(fetch_head_result_write),
      .fetch_head_result_index(fetch_head_result_index),
      .decode_pop_valid       (decode_pop_valid),
      .decode_pop_ring        (decode_pop_ring),
      .fetch_pool_write_busy  (fetch_pool_write_busy),
      .fetch_pool_beat0       (fetch_pool_beat0),
      .fetch_pool_beat1       (fetch_pool_beat1),
      .fetch_desc_write_valid (fetch_desc_write_valid),
      .fetch_desc_write_entry (fetch_desc_write_entry),
      .mem_fe_fetch_beat      (mem_fe_fetch_beat),
      .cpl_cq_credit          (cpl_cq_credit),
      .cpl_result_reg         (cpl_result_reg),
      .retire_fire            (retire_fire),
      .retire_ring            (disp_fe_retire.ring),
      .retire_result_write    (disp_fe_retire.result_write),
      .retire_result_index    (disp_fe_retire.result_index),
      .fe_disp_op_valid       (fe_disp_op_valid),
      .fe_disp_op             (fe_disp_op),
      .disp_fe_op_ready       (disp_fe_op_ready),
      .decode_busy            (decode_busy)
  );

  fx_frontend_cpl u_cpl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_ring_restart     (csr_ring_restart),
      .csr_cq_size_ok       (csr_cq_size_ok),
      .csr_cq_base          (csr_cq_base),
      .csr_cq_log2          (csr_cq_log2),
      .csr_cq_head          (csr_cq_head),
      .csr_cq_head_write    (csr_cq_head_write),
      .decode_pop_valid     (decode_pop_valid),
      .decode_pop_ring      (decode_pop_ring),
      .disp_fe_retire_valid (disp_fe_retire_valid),
      .disp_fe_retire       (disp_fe_retire),
      .fe_disp_retire_ready (fe_disp_retire_ready),
      .fe_mem_cpl_valid     (fe_mem_cpl_valid),
      .fe_mem_cpl           (fe_mem_cpl),
      .mem_fe_cpl_ready     (mem_fe_cpl_ready),
      .mem_fe_cpl_done_valid(mem_fe_cpl_done_valid),
      .mem_fe_cpl_done      (mem_fe_cpl_done),
      .cpl_cq_tail          (cpl_cq_tail),
      .cpl_cq_credit        (cpl_cq_credit),
      .cpl_result_reg       (cpl_result_reg),
      .cpl_done_set         (cpl_done_set),
      .cpl_ring_busy        (cpl_ring_busy),
      .cpl_ring_dispatched  (cpl_ring_dispatched),
      .cpl_busy             (cpl_busy),
      .retire_fire          (retire_fire)
  );

  logic unused_count;
  assign unused_count = ^{fetch_ring_count[0], fetch_ring_count[1], fetch_ring_count[2],
                          fetch_ring_count[3], fetch_ring_count[4], fetch_ring_count[5],
                          fetch_ring_count[6], fetch_ring_count[7]};

endmodule

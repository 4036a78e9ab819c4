// Front end of the hash-join engine. The register block holds the rings'
// configuration and the interrupt, the fetch logic reads descriptors into a
// one-entry buffer, the job logic decodes and sequences one job at a time,
// and the completion logic writes each job's entry once every unit is idle.
module fx_hj_frontend
  import fx_hj_pkg::*;
(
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

    // Memory unit
    output logic           fe_mem_fetch_valid,
    output hj_read_addr_t  fe_mem_fetch,
    input  logic           mem_fe_fetch_ready,
    input  logic           mem_fe_fetch_beat_valid,
    input  hj_read_beat_t  mem_fe_fetch_beat,
    output logic           fe_mem_cpl_aw_valid,
    output hj_write_addr_t fe_mem_cpl_aw,
    input  logic           mem_fe_cpl_aw_ready,
    output logic           fe_mem_cpl_w_valid,
    output hj_write_beat_t fe_mem_cpl_w,
    input  logic           mem_fe_cpl_w_ready,
    input  logic           mem_fe_cpl_b_valid,
    input  logic           mem_fe_cpl_b_error,

    // Job control
    output hj_job_t fe_unit_job,
    output logic    fe_unit_job_start,
    output logic    fe_unit_abort,
    output logic    fe_table_invalidate,
    output logic    fe_table_commit,

    // Stream unit
    output logic           fe_stream_cmd_valid,
    output hj_stream_cmd_t fe_stream_cmd,
    input  logic           stream_fe_cmd_ready,
    input  logic           stream_fe_idle,
    input  logic           stream_fe_error,

    // Hash, partition, table and output units
    input logic                                hash_fe_idle,
    input logic                                part_fe_pass_done,
    input hj_part_result_t                     part_fe_result,
    input logic                                part_fe_idle,
    input logic                                table_fe_done,
    input hj_table_result_t                    table_fe_result,
    input logic                                table_fe_valid,
    input logic                                table_fe_idle,
    input logic                                out_fe_idle,
    input logic                                out_fe_error,
    input logic             [HjCountWidth-1:0] out_fe_bytes
);

  localparam int unsigned RingIdxWidth = HjRingSizeLog2Max;
  localparam int unsigned BaseWidth = HjAddrWidth - 6;

  // Register block
  logic                        csr_enable;
  logic                        csr_restart;
  logic                        csr_ring_stop;
  logic     [   BaseWidth-1:0] csr_sq_base;
  logic     [             3:0] csr_sq_log2;
  logic     [RingIdxWidth-1:0] csr_sq_tail;
  logic     [   BaseWidth-1:0] csr_cq_base;
  logic     [             3:0] csr_cq_log2;
  logic                        csr_cq_head_write;
  logic     [RingIdxWidth-1:0] csr_cq_head_value;

  // Fetch
  logic                        fetch_desc_valid;
  hj_desc_t                    fetch_desc;
  logic     [RingIdxWidth-1:0] fetch_sq_head;
  logic                        fetch_error_set;

  // Job
  logic                        job_desc_take;
  logic                        job_cpl_issue;
  hj_cpl_t                     job_cpl;
  logic                        job_active;
  logic                        job_entry_held;

  // Completion
  logic                        cpl_job_done;
  logic                        cpl_credit;
  logic     [RingIdxWidth-1:0] cpl_cq_head;
  logic     [RingIdxWidth-1:0] cpl_cq_tail;
  logic                        cpl_done_set;
  logic                        cpl_error_set;

  logic                        busy;

  assign busy = fetch_desc_valid || job_active;

  fx_hj_frontend_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq),
      .csr_enable       (csr_enable),
      .csr_restart      (csr_restart),
      .csr_ring_stop    (csr_ring_stop),
      .csr_sq_base      (csr_sq_base),
      .csr_sq_log2      (csr_sq_log2),
      .csr_sq_tail      (csr_sq_tail),
      .csr_cq_base      (csr_cq_base),
      .csr_cq_log2      (csr_cq_log2),
      .csr_cq_head_write(csr_cq_head_write),
      .csr_cq_head_value(csr_cq_head_value),
      .busy             (busy),
      .table_valid      (table_fe_valid),
      .fetch_sq_head    (fetch_sq_head),
      .fetch_error_set  (fetch_error_set),
      .cpl_cq_head      (cpl_cq_head),
      .cpl_cq_tail      (cpl_cq_tail),
      .cpl_done_set     (cpl_done_set),
      .cpl_error_set    (cpl_error_set)
  );

  fx_hj_frontend_fetch u_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_enable             (csr_enable),
      .csr_restart            (csr_restart),
      .csr_ring_stop          (csr_ring_stop),
      .csr_sq_base            (csr_sq_base),
      .csr_sq_log2            (csr_sq_log2),
      .csr_sq_tail            (csr_sq_tail),
      .cpl_credit             (cpl_credit),
      .fe_mem_fetch_valid     (fe_mem_fetch_valid),
      .fe_mem_fetch           (fe_mem_fetch),
      .mem_fe_fetch_ready     (mem_fe_fetch_ready),
      .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
      .mem_fe_fetch_beat      (mem_fe_fetch_beat),
      .fetch_desc_valid       (fetch_desc_valid),
      .fetch_desc             (fetch_desc),
      .job_desc_take          (job_desc_take),
      .fetch_sq_head          (fetch_sq_head),
      .fetch_error_set        (fetch_error_set)
  );

  fx_hj_frontend_job u_job (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_desc_valid   (fetch_desc_valid),
      .fetch_desc         (fetch_desc),
      .job_desc_take      (job_desc_take),
      .fe_unit_job        (fe_unit_job),
      .fe_unit_job_start  (fe_unit_job_start),
      .fe_unit_abort      (fe_unit_abort),
      .fe_table_invalidate(fe_table_invalidate),
      .fe_table_commit    (fe_table_commit),
      .fe_stream_cmd_valid(fe_stream_cmd_valid),
      .fe_stream_cmd      (fe_stream_cmd),
      .stream_fe_cmd_ready(stream_fe_cmd_ready),
      .stream_fe_idle     (stream_fe_idle),
      .stream_fe_error    (stream_fe_error),
      .hash_fe_idle       (hash_fe_idle),
      .part_fe_pass_done  (part_fe_pass_done),
      .part_fe_result     (part_fe_result),
      .part_fe_idle       (part_fe_idle),
      .table_fe_done      (table_fe_done),
      .table_fe_result    (table_fe_result),
      .table_fe_valid     (table_fe_valid),
      .table_fe_idle      (table_fe_idle),
      .out_fe_idle        (out_fe_idle),
      .out_fe_error       (out_fe_error),
      .out_fe_bytes       (out_fe_bytes),
      .job_cpl_issue      (job_cpl_issue),
      .job_cpl            (job_cpl),
      .cpl_job_done       (cpl_job_done),
      .job_active         (job_active),
      .job_entry_held     (job_entry_held)
  );

  fx_hj_frontend_cpl u_cpl (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_restart        (csr_restart),
      .csr_cq_base        (csr_cq_base),
      .csr_cq_log2        (csr_cq_log2),
      .csr_cq_head_write  (csr_cq_head_write),
      .csr_cq_head_value  (csr_cq_head_value),
      .job_cpl_issue      (job_cpl_issue),
      .job_cpl            (job_cpl),
      .job_entry_held     (job_entry_held),
      .cpl_job_done       (cpl_job_done),
      .fe_mem_cpl_aw_valid(fe_mem_cpl_aw_valid),
      .fe_mem_cpl_aw      (fe_mem_cpl_aw),
      .mem_fe_cpl_aw_ready(mem_fe_cpl_aw_ready),
      .fe_mem_cpl_w_valid (fe_mem_cpl_w_valid),
      .fe_mem_cpl_w       (fe_mem_cpl_w),
      .mem_fe_cpl_w_ready (mem_fe_cpl_w_ready),
      .mem_fe_cpl_b_valid (mem_fe_cpl_b_valid),
      .mem_fe_cpl_b_error (mem_fe_cpl_b_error),
      .cpl_credit         (cpl_credit),
      .cpl_cq_head        (cpl_cq_head),
      .cpl_cq_tail        (cpl_cq_tail),
      .cpl_done_set       (cpl_done_set),
      .cpl_error_set      (cpl_error_set)
  );

endmodule

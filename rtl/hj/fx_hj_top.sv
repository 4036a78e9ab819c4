// Hash-join and radix-partitioning engine top level. The reset is synchronized
// once here and every unit runs from the released copy.
module fx_hj_top
  import fx_hj_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Register port
  input  logic                       s_axil_awvalid,
  output logic                       s_axil_awready,
  input  logic [HjLiteAddrWidth-1:0] s_axil_awaddr,
  input  logic [2:0]                 s_axil_awprot,
  input  logic                       s_axil_wvalid,
  output logic                       s_axil_wready,
  input  logic [HjLiteDataWidth-1:0] s_axil_wdata,
  input  logic [3:0]                 s_axil_wstrb,
  output logic                       s_axil_bvalid,
  input  logic                       s_axil_bready,
  output logic [1:0]                 s_axil_bresp,
  input  logic                       s_axil_arvalid,
  output logic                       s_axil_arready,
  input  logic [HjLiteAddrWidth-1:0] s_axil_araddr,
  input  logic [2:0]                 s_axil_arprot,
  output logic                       s_axil_rvalid,
  input  logic                       s_axil_rready,
  output logic [HjLiteDataWidth-1:0] s_axil_rdata,
  output logic [1:0]                 s_axil_rresp,

  // Memory port
  output logic                   m_axi_awvalid,
  input  logic                   m_axi_awready,
  output logic [HjIdWidth-1:0]   m_axi_awid,
  output logic [HjAddrWidth-1:0] m_axi_awaddr,
  output logic [HjLenWidth-1:0]  m_axi_awlen,
  output logic [2:0]             m_axi_awsize,
  output logic [1:0]             m_axi_awburst,
  output logic [3:0]             m_axi_awcache,
  output logic [2:0]             m_axi_awprot,
  output logic                   m_axi_wvalid,
  input  logic                   m_axi_wready,
  output logic [HjDataWidth-1:0] m_axi_wdata,
  output logic [HjStrbWidth-1:0] m_axi_wstrb,
  output logic                   m_axi_wlast,
  input  logic                   m_axi_bvalid,
  output logic                   m_axi_bready,
  input  logic [HjIdWidth-1:0]   m_axi_bid,
  input  logic [1:0]             m_axi_bresp,
  output logic                   m_axi_arvalid,
  input  logic                   m_axi_arready,
  output logic [HjIdWidth-1:0]   m_axi_arid,
  output logic [HjAddrWidth-1:0] m_axi_araddr,
  output logic [HjLenWidth-1:0]  m_axi_arlen,
  output logic [2:0]             m_axi_arsize,
  output logic [1:0]             m_axi_arburst,
  output logic [3:0]             m_axi_arcache,
  output logic [2:0]             m_axi_arprot,
  input  logic                   m_axi_rvalid,
  output logic                   m_axi_rready,
  input  logic [HjIdWidth-1:0]   m_axi_rid,
  input  logic [HjDataWidth-1:0] m_axi_rdata,
  input  logic [1:0]             m_axi_rresp,
  input  logic                   m_axi_rlast,

  output logic irq
);

  logic rst_sync_n;

  // Job control from the front end
  hj_job_t fe_unit_job;
  logic    fe_unit_job_start;
  logic    fe_unit_abort;
  logic    fe_table_invalidate;
  logic    fe_table_commit;

  // Front end and memory unit
  logic           fe_mem_fetch_valid;
  hj_read_addr_t  fe_mem_fetch;
  logic           mem_fe_fetch_ready;
  logic           mem_fe_fetch_beat_valid;
  hj_read_beat_t  mem_fe_fetch_beat;
  logic           fe_mem_cpl_aw_valid;
  hj_write_addr_t fe_mem_cpl_aw;
  logic           mem_fe_cpl_aw_ready;
  logic           fe_mem_cpl_w_valid;
  hj_write_beat_t fe_mem_cpl_w;
  logic           mem_fe_cpl_w_ready;
  logic           mem_fe_cpl_b_valid;
  logic           mem_fe_cpl_b_error;

  // Front end and stream unit
  logic           fe_stream_cmd_valid;
  hj_stream_cmd_t fe_stream_cmd;
  logic           stream_fe_cmd_ready;
  logic           stream_fe_idle;
  logic           stream_fe_error;

  // Stream unit and memory unit
  logic          stream_mem_ar_valid;
  hj_read_addr_t stream_mem_ar;
  logic          mem_stream_ar_ready;
  logic          mem_stream_beat_valid;
  hj_read_beat_t mem_stream_beat;

  // Stream unit and hash unit
  logic      stream_hash_valid;
  hj_tuple_t stream_hash_tuple;
  logic      stream_hash_last;
  logic      hash_stream_ready;

  // Hash unit and its consumers
  logic       hash_out_valid;
  hj_hashed_t hash_out_tuple;
  logic       part_hash_ready;
  logic       table_hash_ready;
  logic       hash_part_valid;
  logic       hash_table_valid;
  logic       consumer_hash_ready;
  logic       hash_fe_idle;

  // Partition unit
  logic            part_out_line_valid;
  hj_line_t        part_out_line;
  logic            out_part_line_ready;
  logic            part_fe_pass_done;
  hj_part_result_t part_fe_result;
  logic            part_fe_idle;

  // Table unit
  logic             table_out_record_valid;
  hj_record_t       table_out_record;
  logic             out_table_record_ready;
  logic             out_table_full;
  logic             table_fe_done;
  hj_table_result_t table_fe_result;
  logic             table_fe_valid;
  logic             table_fe_idle;

  // Output unit and memory unit
  logic                    out_mem_aw_valid;
  hj_write_addr_t          out_mem_aw;
  logic                    mem_out_aw_ready;
  logic                    out_mem_w_valid;
  hj_write_beat_t          out_mem_w;
  logic                    mem_out_w_ready;
  logic                    mem_out_b_valid;
  logic                    mem_out_b_error;
  logic                    out_fe_idle;
  logic                    out_fe_error;
  logic [HjCountWidth-1:0] out_fe_bytes;

  fx_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  fx_hj_frontend u_frontend (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_awaddr          (s_axil_awaddr),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_wdata           (s_axil_wdata),
    .s_axil_wstrb           (s_axil_wstrb),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_araddr          (s_axil_araddr),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .irq                    (irq),
    .fe_mem_fetch_valid     (fe_mem_fetch_valid),
    .fe_mem_fetch           (fe_mem_fetch),
    .mem_fe_fetch_ready     (mem_fe_fetch_ready),
    .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
    .mem_fe_fetch_beat      (mem_fe_fetch_beat),
    .fe_mem_cpl_aw_valid    (fe_mem_cpl_aw_valid),
    .fe_mem_cpl_aw          (fe_mem_cpl_aw),
    .mem_fe_cpl_aw_ready    (mem_fe_cpl_aw_ready),
    .fe_mem_cpl_w_valid     (fe_mem_cpl_w_valid),
    .fe_mem_cpl_w           (fe_mem_cpl_w),
    .mem_fe_cpl_w_ready     (mem_fe_cpl_w_ready),
    .mem_fe_cpl_b_valid     (mem_fe_cpl_b_valid),
    .mem_fe_cpl_b_error     (mem_fe_cpl_b_error),
    .fe_unit_job            (fe_unit_job),
    .fe_unit_job_start      (fe_unit_job_start),
    .fe_unit_abort          (fe_unit_abort),
    .fe_table_invalidate    (fe_table_invalidate),
    .fe_table_commit        (fe_table_commit),
    .fe_stream_cmd_valid    (fe_stream_cmd_valid),
    .fe_stream_cmd          (fe_stream_cmd),
    .stream_fe_cmd_ready    (stream_fe_cmd_ready),
    .stream_fe_idle         (stream_fe_idle),
    .stream_fe_error        (stream_fe_error),
    .hash_fe_idle           (hash_fe_idle),
    .part_fe_pass_done      (part_fe_pass_done),
    .part_fe_result         (part_fe_result),
    .part_fe_idle           (part_fe_idle),
    .table_fe_done          (table_fe_done),
    .table_fe_result        (table_fe_result),
    .table_fe_valid         (table_fe_valid),
    .table_fe_idle          (table_fe_idle),
    .out_fe_idle            (out_fe_idle),
    .out_fe_error           (out_fe_error),
    .out_fe_bytes           (out_fe_bytes)
  );

  fx_hj_stream u_stream (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .fe_unit_abort        (fe_unit_abort),
    .fe_stream_cmd_valid  (fe_stream_cmd_valid),
    .fe_stream_cmd        (fe_stream_cmd),
    .stream_fe_cmd_ready  (stream_fe_cmd_ready),
    .stream_fe_idle       (stream_fe_idle),
    .stream_fe_error      (stream_fe_error),
    .stream_mem_ar_valid  (stream_mem_ar_valid),
    .stream_mem_ar        (stream_mem_ar),
    .mem_stream_ar_ready  (mem_stream_ar_ready),
    .mem_stream_beat_valid(mem_stream_beat_valid),
    .mem_stream_beat      (mem_stream_beat),
    .stream_hash_valid    (stream_hash_valid),
    .stream_hash_tuple    (stream_hash_tuple),
    .stream_hash_last     (stream_hash_last),
    .hash_stream_ready    (hash_stream_ready)
  );

  fx_hj_hash u_hash (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .fe_unit_job      (fe_unit_job),
    .fe_unit_abort    (fe_unit_abort),
    .stream_hash_valid(stream_hash_valid),
    .stream_hash_tuple(stream_hash_tuple),
    .stream_hash_last (stream_hash_last),
    .hash_stream_ready(hash_stream_ready),
    .hash_out_valid   (hash_out_valid),
    .hash_out_tuple   (hash_out_tuple),
    .out_hash_ready   (consumer_hash_ready),
    .hash_fe_idle     (hash_fe_idle)
  );

  // Hashed tuples go to the partition unit or the table by job
  assign hash_part_valid = hash_out_valid && (fe_unit_job.opcode == HJ_OP_PARTITION);
  assign hash_table_valid = hash_out_valid && (fe_unit_job.opcode != HJ_OP_PARTITION);
  assign consumer_hash_ready = (fe_unit_job.opcode == HJ_OP_PARTITION) ?
      part_hash_ready : table_hash_ready;

  fx_hj_partition u_partition (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .fe_unit_job        (fe_unit_job),
    .fe_unit_job_start  (fe_unit_job_start),
    .fe_unit_abort      (fe_unit_abort),
    .hash_part_valid    (hash_part_valid),
    .hash_part_tuple    (hash_out_tuple),
    .part_hash_ready    (part_hash_ready),
    .part_out_line_valid(part_out_line_valid),
    .part_out_line      (part_out_line),
    .out_part_line_ready(out_part_line_ready),
    .part_fe_pass_done  (part_fe_pass_done),
    .part_fe_result     (part_fe_result),
    .part_fe_idle       (part_fe_idle)
  );

  fx_hj_table u_table (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .fe_unit_job           (fe_unit_job),
    .fe_unit_job_start     (fe_unit_job_start),
    .fe_unit_abort         (fe_unit_abort),
    .fe_table_invalidate   (fe_table_invalidate),
    .fe_table_commit       (fe_table_commit),
    .hash_table_valid      (hash_table_valid),
    .hash_table_tuple      (hash_out_tuple),
    .table_hash_ready      (table_hash_ready),
    .table_out_record_valid(table_out_record_valid),
    .table_out_record      (table_out_record),
    .out_table_record_ready(out_table_record_ready),
    .out_table_full        (out_table_full),
    .table_fe_done         (table_fe_done),
    .table_fe_result       (table_fe_result),
    .table_fe_valid        (table_fe_valid),
    .table_fe_idle         (table_fe_idle)
  );

  fx_hj_output u_output (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .fe_unit_job           (fe_unit_job),
    .fe_unit_job_start     (fe_unit_job_start),
    .fe_unit_abort         (fe_unit_abort),
    .part_out_line_valid   (part_out_line_valid),
    .part_out_line         (part_out_line),
    .out_part_line_ready   (out_part_line_ready),
    .table_out_record_valid(table_out_record_valid),
    .table_out_record      (table_out_record),
    .out_table_record_ready(out_table_record_ready),
    .out_table_full        (out_table_full),
    .out_mem_aw_valid      (out_mem_aw_valid),
    .out_mem_aw            (out_mem_aw),
    .mem_out_aw_ready      (mem_out_aw_ready),
    .out_mem_w_valid       (out_mem_w_valid),
    .out_mem_w             (out_mem_w),
    .mem_out_w_ready       (mem_out_w_ready),
    .mem_out_b_valid       (mem_out_b_valid),
    .mem_out_b_error       (mem_out_b_error),
    .out_fe_idle           (out_fe_idle),
    .out_fe_error          (out_fe_error),
    .out_fe_bytes          (out_fe_bytes)
  );

  fx_hj_memory u_memory (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .fe_mem_fetch_valid     (fe_mem_fetch_valid),
    .fe_mem_fetch           (fe_mem_fetch),
    .mem_fe_fetch_ready     (mem_fe_fetch_ready),
    .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
    .mem_fe_fetch_beat      (mem_fe_fetch_beat),
    .fe_mem_cpl_aw_valid    (fe_mem_cpl_aw_valid),
    .fe_mem_cpl_aw          (fe_mem_cpl_aw),
    .mem_fe_cpl_aw_ready    (mem_fe_cpl_aw_ready),
    .fe_mem_cpl_w_valid     (fe_mem_cpl_w_valid),
    .fe_mem_cpl_w           (fe_mem_cpl_w),
    .mem_fe_cpl_w_ready     (mem_fe_cpl_w_ready),
    .mem_fe_cpl_b_valid     (mem_fe_cpl_b_valid),
    .mem_fe_cpl_b_error     (mem_fe_cpl_b_error),
    .stream_mem_ar_valid    (stream_mem_ar_valid),
    .stream_mem_ar          (stream_mem_ar),
    .mem_stream_ar_ready    (mem_stream_ar_ready),
    .mem_stream_beat_valid  (mem_stream_beat_valid),
    .mem_stream_beat        (mem_stream_beat),
    .out_mem_aw_valid       (out_mem_aw_valid),
    .out_mem_aw             (out_mem_aw),
    .mem_out_aw_ready       (mem_out_aw_ready),
    .out_mem_w_valid        (out_mem_w_valid),
    .out_mem_w              (out_mem_w),
    .mem_out_w_ready        (mem_out_w_ready),
    .mem_out_b_valid        (mem_out_b_valid),
    .mem_out_b_error        (mem_out_b_error),
    .m_axi_awvalid          (m_axi_awvalid),
    .m_axi_awready          (m_axi_awready),
    .m_axi_awid             (m_axi_awid),
    .m_axi_awaddr           (m_axi_awaddr),
    .m_axi_awlen            (m_axi_awlen),
    .m_axi_awsize           (m_axi_awsize),
    .m_axi_awburst          (m_axi_awburst),
    .m_axi_awcache          (m_axi_awcache),
    .m_axi_awprot           (m_axi_awprot),
    .m_axi_wvalid           (m_axi_wvalid),
    .m_axi_wready           (m_axi_wready),
    .m_axi_wdata            (m_axi_wdata),
    .m_axi_wstrb            (m_axi_wstrb),
    .m_axi_wlast            (m_axi_wlast),
    .m_axi_bvalid           (m_axi_bvalid),
    .m_axi_bready           (m_axi_bready),
    .m_axi_bid              (m_axi_bid),
    .m_axi_bresp            (m_axi_bresp),
    .m_axi_arvalid          (m_axi_arvalid),
    .m_axi_arready          (m_axi_arready),
    .m_axi_arid             (m_axi_arid),
    .m_axi_araddr           (m_axi_araddr),
    .m_axi_arlen            (m_axi_arlen),
    .m_axi_arsize           (m_axi_arsize),
    .m_axi_arburst          (m_axi_arburst),
    .m_axi_arcache          (m_axi_arcache),
    .m_axi_arprot           (m_axi_arprot),
    .m_axi_rvalid           (m_axi_rvalid),
    .m_axi_rready           (m_axi_rready),
    .m_axi_rid              (m_axi_rid),
    .m_axi_rdata            (m_axi_rdata),
    .m_axi_rresp            (m_axi_rresp),
    .m_axi_rlast            (m_axi_rlast)
  );

  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule

// Signals of the front end and memory unit testbench
interface tb_fx_hj_frontend_if (
    input logic clk
);
  import fx_hj_pkg::*;

  logic                                   rst_n;
  longint unsigned                        cycle;

  // Register port
  logic                                   s_axil_awvalid;
  logic                                   s_axil_awready;
  logic             [HjLiteAddrWidth-1:0] s_axil_awaddr;
  logic                                   s_axil_wvalid;
  logic                                   s_axil_wready;
  logic             [HjLiteDataWidth-1:0] s_axil_wdata;
  logic             [                3:0] s_axil_wstrb;
  logic                                   s_axil_bvalid;
  logic                                   s_axil_bready;
  logic             [                1:0] s_axil_bresp;
  logic                                   s_axil_arvalid;
  logic                                   s_axil_arready;
  logic             [HjLiteAddrWidth-1:0] s_axil_araddr;
  logic                                   s_axil_rvalid;
  logic                                   s_axil_rready;
  logic             [HjLiteDataWidth-1:0] s_axil_rdata;
  logic             [                1:0] s_axil_rresp;
  logic                                   irq;

  // Job control
  hj_job_t                                fe_unit_job;
  logic                                   fe_unit_job_start;
  logic                                   fe_unit_abort;
  logic                                   fe_table_invalidate;
  logic                                   fe_table_commit;

  // Stream unit
  logic                                   fe_stream_cmd_valid;
  hj_stream_cmd_t                         fe_stream_cmd;
  logic                                   stream_fe_cmd_ready;
  logic                                   stream_fe_idle;
  logic                                   stream_fe_error;
  logic                                   stream_mem_ar_valid;
  hj_read_addr_t                          stream_mem_ar;
  logic                                   mem_stream_ar_ready;
  logic                                   mem_stream_beat_valid;
  hj_read_beat_t                          mem_stream_beat;

  // Other units
  logic                                   hash_fe_idle;
  logic                                   part_fe_pass_done;
  hj_part_result_t                        part_fe_result;
  logic                                   part_fe_idle;
  logic                                   table_fe_done;
  hj_table_result_t                       table_fe_result;
  logic                                   table_fe_valid;
  logic                                   table_fe_idle;
  logic                                   out_fe_idle;
  logic                                   out_fe_error;
  logic             [   HjCountWidth-1:0] out_fe_bytes;
  logic                                   out_mem_aw_valid;
  hj_write_addr_t                         out_mem_aw;
  logic                                   mem_out_aw_ready;
  logic                                   out_mem_w_valid;
  hj_write_beat_t                         out_mem_w;
  logic                                   mem_out_w_ready;
  logic                                   mem_out_b_valid;
  logic                                   mem_out_b_error;

  // Front end and memory unit, watched for latency
  logic                                   fe_mem_cpl_aw_valid;
  logic                                   mem_fe_fetch_beat_valid;
  hj_read_beat_t                          mem_fe_fetch_beat;

  // Memory port
  logic                                   m_axi_awvalid;
  logic                                   m_axi_awready;
  logic             [      HjIdWidth-1:0] m_axi_awid;
  logic             [    HjAddrWidth-1:0] m_axi_awaddr;
  logic             [     HjLenWidth-1:0] m_axi_awlen;
  logic             [                2:0] m_axi_awsize;
  logic             [                1:0] m_axi_awburst;
  logic             [                3:0] m_axi_awcache;
  logic             [                2:0] m_axi_awprot;
  logic                                   m_axi_wvalid;
  logic                                   m_axi_wready;
  logic             [    HjDataWidth-1:0] m_axi_wdata;
  logic             [    HjStrbWidth-1:0] m_axi_wstrb;
  logic                                   m_axi_wlast;
  logic                                   m_axi_bvalid;
  logic                                   m_axi_bready;
  logic             [      HjIdWidth-1:0] m_axi_bid;
  logic             [                1:0] m_axi_bresp;
  logic                                   m_axi_arvalid;
  logic                                   m_axi_arready;
  logic             [      HjIdWidth-1:0] m_axi_arid;
  logic             [    HjAddrWidth-1:0] m_axi_araddr;
  logic             [     HjLenWidth-1:0] m_axi_arlen;
  logic             [                2:0] m_axi_arsize;
  logic             [                1:0] m_axi_arburst;
  logic             [                3:0] m_axi_arcache;
  logic             [                2:0] m_axi_arprot;
  logic                                   m_axi_rvalid;
  logic                                   m_axi_rready;
  logic             [      HjIdWidth-1:0] m_axi_rid;
  logic             [    HjDataWidth-1:0] m_axi_rdata;
  logic             [                1:0] m_axi_rresp;
  logic                                   m_axi_rlast;

endinterface

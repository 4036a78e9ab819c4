// Protocol and invariant checks of the hash-join front end
module fx_hj_frontend_checker
  import fx_hj_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_axil_awvalid,
    input logic                                 s_axil_awready,
    input logic                                 s_axil_wvalid,
    input logic                                 s_axil_wready,
    input logic                                 s_axil_bvalid,
    input logic                                 s_axil_bready,
    input logic           [                1:0] s_axil_bresp,
    input logic                                 s_axil_arvalid,
    input logic                                 s_axil_arready,
    input logic                                 s_axil_rvalid,
    input logic                                 s_axil_rready,
    input logic           [HjLiteDataWidth-1:0] s_axil_rdata,
    input logic           [                1:0] s_axil_rresp,
    input logic                                 irq,
    input logic                                 fe_mem_fetch_valid,
    input hj_read_addr_t                        fe_mem_fetch,
    input logic                                 mem_fe_fetch_ready,
    input logic                                 mem_fe_fetch_beat_valid,
    input hj_read_beat_t                        mem_fe_fetch_beat,
    input logic                                 fe_mem_cpl_aw_valid,
    input hj_write_addr_t                       fe_mem_cpl_aw,
    input logic                                 mem_fe_cpl_aw_ready,
    input logic                                 fe_mem_cpl_w_valid,
    input hj_write_beat_t                       fe_mem_cpl_w,
    input logic                                 mem_fe_cpl_w_ready,
    input logic                                 mem_fe_cpl_b_valid,
    input hj_job_t                              fe_unit_job,
    input logic                                 fe_unit_job_start,
    input logic                                 fe_unit_abort,
    input logic                                 fe_table_invalidate,
    input logic                                 fe_table_commit,
    input logic                                 fe_stream_cmd_valid,
    input hj_stream_cmd_t                       fe_stream_cmd,
    input logic                                 stream_fe_cmd_ready,
    input logic                                 stream_fe_idle,
    input logic                                 hash_fe_idle,
    input logic                                 part_fe_idle,
    input logic                                 table_fe_idle,
    input logic                                 out_fe_idle,
    input logic           [                1:0] int_status,
    input logic           [                1:0] int_enable,
    input logic           [                3:0] cq_log2,
    input logic           [ HjRingPtrWidth-1:0] cq_used,
    input logic                                 cq_head_write,
    input logic                                 fetch_in_flight,
    input logic                                 desc_valid,
    input logic                                 job_active,
    input logic                                 cpl_b_wait,
    input logic                                 restart
);

  logic clocked_q = 1'b0;
  logic all_idle;
  logic [1:0] fetch_beats_q;
  logic [1:0] cpl_writes_q;

  always_ff @(posedge clk) begin
    clocked_q <= 1'b1;
  end

  assign all_idle = stream_fe_idle && hash_fe_idle && part_fe_idle && table_fe_idle && out_fe_idle;

  // Register port
  a_lite_reset_quiet :
  assert property (@(posedge clk) clocked_q === 1'b1 && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
  a_lite_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> s_axil_awready == s_axil_wready);
  a_lite_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_lite_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));
  a_lite_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp == HjRespOkay) and
      (s_axil_rvalid |-> s_axil_rresp == HjRespOkay));
  a_lite_write_only_with_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready |-> s_axil_awvalid && s_axil_wvalid);
  // The reset term is sampled, so the edge that releases reset is skipped
  a_lite_read_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !s_axil_rvalid |-> s_axil_arready);
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  // Descriptor fetch requests
  a_fetch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_fetch_valid && !mem_fe_fetch_ready |=> fe_mem_fetch_valid && $stable(
      fe_mem_fetch
  ));
  a_fetch_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_fetch_valid |-> fe_mem_fetch.len == HjLenWidth'(1) && fe_mem_fetch.addr[5:0] == '0);

  // One fetch at a time, two beats each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beats_q <= '0;
    end else if ((fe_mem_fetch_valid && mem_fe_fetch_ready) || mem_fe_fetch_beat_valid) begin
      fetch_beats_q <= fetch_beats_q + ((fe_mem_fetch_valid && mem_fe_fetch_ready) ? 2'd2 : 2'd0)
          - (mem_fe_fetch_beat_valid ? 2'd1 : 2'd0);
    end
  end

  a_fetch_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_fetch_valid && mem_fe_fetch_ready |-> fetch_beats_q == '0);
  a_fetch_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_fe_fetch_beat_valid |-> fetch_beats_q != '0);
  a_fetch_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_fe_fetch_beat_valid |-> mem_fe_fetch_beat.last == (fetch_beats_q == 2'd1));
  a_fetch_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_in_flight |-> !desc_valid);

  // Completion writes
  a_cpl_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_cpl_aw_valid && !mem_fe_cpl_aw_ready |=> fe_mem_cpl_aw_valid &&
      $stable(
      fe_mem_cpl_aw
  ));
  a_cpl_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_cpl_w_valid && !mem_fe_cpl_w_ready |=> fe_mem_cpl_w_valid && $stable(
      fe_mem_cpl_w
  ));
  a_cpl_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_cpl_aw_valid |-> fe_mem_cpl_aw.len == '0 && fe_mem_cpl_aw.addr[4:0] == '0);
  a_cpl_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_cpl_w_valid |-> fe_mem_cpl_w.last && (&fe_mem_cpl_w.strobe));
  a_cpl_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      fe_mem_cpl_aw_valid
  ) |-> $past(
      all_idle
  ));

  // At most one completion in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_writes_q <= '0;
    end else if ((fe_mem_cpl_aw_valid && mem_fe_cpl_aw_ready) || mem_fe_cpl_b_valid) begin
      cpl_writes_q <= cpl_writes_q + ((fe_mem_cpl_aw_valid && mem_fe_cpl_aw_ready) ? 2'd1 : 2'd0)
          - (mem_fe_cpl_b_valid ? 2'd1 : 2'd0);
    end
  end

  a_cpl_single :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_writes_q <= 2'd1);
  a_cpl_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mem_fe_cpl_b_valid |-> cpl_b_wait);
  a_cq_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cq_used <= (HjRingPtrWidth'(1) << cq_log2));
  // A head write only returns entries, besides the one whose address goes out with it
  a_cq_head_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_head_write |=> int'(cq_used) <= int'($past(
      cq_used
  )) + 1);

  // Job boundary
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_unit_job_start |-> all_idle && !fe_unit_abort);
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_unit_job_start |-> $stable(fe_unit_job));
  a_invalidate_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_table_invalidate |-> !fe_unit_job_start && !fe_table_commit);
  a_invalidate_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_unit_job_start && fe_unit_job.opcode == HJ_OP_BUILD |-> $past(
      fe_table_invalidate
  ));
  a_commit_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_table_commit |-> fe_unit_job.opcode == HJ_OP_BUILD && job_active);
  a_stream_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_stream_cmd_valid && !stream_fe_cmd_ready |=> fe_stream_cmd_valid &&
      $stable(
      fe_stream_cmd
  ));
  a_stream_cmd_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) fe_stream_cmd_valid |-> job_active);
  a_restart_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !job_active && !desc_valid);

endmodule

bind fx_hj_frontend fx_hj_frontend_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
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
    .fe_unit_job            (fe_unit_job),
    .fe_unit_job_start      (fe_unit_job_start),
    .fe_unit_abort          (fe_unit_abort),
    .fe_table_invalidate    (fe_table_invalidate),
    .fe_table_commit        (fe_table_commit),
    .fe_stream_cmd_valid    (fe_stream_cmd_valid),
    .fe_stream_cmd          (fe_stream_cmd),
    .stream_fe_cmd_ready    (stream_fe_cmd_ready),
    .stream_fe_idle         (stream_fe_idle),
    .hash_fe_idle           (hash_fe_idle),
    .part_fe_idle           (part_fe_idle),
    .table_fe_idle          (table_fe_idle),
    .out_fe_idle            (out_fe_idle),
    .int_status             (u_csr.int_status_q),
    .int_enable             (u_csr.int_enable_q),
    .cq_log2                (csr_cq_log2),
    .cq_used                (u_cpl.used_q),
    .cq_head_write          (csr_cq_head_write),
    .fetch_in_flight        (u_fetch.in_flight_q),
    .desc_valid             (fetch_desc_valid),
    .job_active             (job_active),
    .cpl_b_wait             (u_cpl.b_wait_q),
    .restart                (csr_restart)
);

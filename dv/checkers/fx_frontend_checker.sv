// Assertions bound into the front end
module fx_frontend_checker
  import fx_pkg::*;
#(
  localparam int unsigned EntryCountWidth = $clog2(DescPerRingMax + 1),
  localparam int unsigned OwedWidth = CtxIdWidth + 2,
  localparam int unsigned SlotWidth = RingSizeLog2Max + 1,
  localparam int unsigned BeatCountWidth = $clog2(DescPerRingMax * BeatsPerDesc + 1)
) (
  input logic clk,
  input logic rst_n,

  // Register port
  input logic                     s_axil_awvalid,
  input logic                     s_axil_awready,
  input logic [LiteAddrWidth-1:0] s_axil_awaddr,
  input logic                     s_axil_wvalid,
  input logic                     s_axil_wready,
  input logic [LiteDataWidth-1:0] s_axil_wdata,
  input logic [              3:0] s_axil_wstrb,
  input logic                     s_axil_bvalid,
  input logic                     s_axil_bready,
  input logic                     s_axil_arvalid,
  input logic                     s_axil_arready,
  input logic [LiteAddrWidth-1:0] s_axil_araddr,
  input logic                     s_axil_rvalid,
  input logic                     s_axil_rready,
  input logic [LiteDataWidth-1:0] s_axil_rdata,
  input logic                     search_fe_tree_fault,

  // Unit handshakes
  input logic          fe_disp_op_valid,
  input fx_op_t        fe_disp_op,
  input logic          disp_fe_op_ready,
  input logic          disp_fe_retire_valid,
  input fx_retire_t    disp_fe_retire,
  input logic          fe_disp_retire_ready,
  input logic          fe_mem_fetch_valid,
  input fx_fetch_req_t fe_mem_fetch,
  input logic          mem_fe_fetch_ready,
  input logic          fe_mem_cpl_valid,
  input fx_cpl_write_t fe_mem_cpl,
  input logic          mem_fe_cpl_ready,

  // Internal state
  input logic [      OwedWidth-1:0] owed_count [NumRings][NumResultRegs],
  input logic [EntryCountWidth-1:0] ring_count [NumRings],
  input logic [DescPoolEntries-1:0] pool_free,
  input logic [      SlotWidth-1:0] cq_used    [NumRings],
  input logic [      SlotWidth-1:0] cq_written [NumRings],
  input logic [                3:0] cq_log2    [NumRings],
  input logic [       NumRings-1:0] cq_size_ok,
  input logic                       tree_fault,
  input logic [                2:0] decode_queue_write,
  input logic [                2:0] decode_queue_read,
  input logic                       engine_idle,
  input logic                       flush_busy,
  input fx_cfg_t                    cfg,
  input logic [       NumRings-1:0] ring_restart,
  input logic [       NumRings-1:0] fetch_drop,
  input logic [ BeatCountWidth-1:0] beats_pending [NumRings],
  input logic                       pop_valid,
  input logic [    RingIdWidth-1:0] pop_ring,
  input logic [       NumRings-1:0] head_valid,
  input logic [    RingIdWidth-1:0] pool_owner [DescPoolEntries],
  input logic [      SlotWidth-1:0] cq_inflight [NumRings],
  input logic                       cpl_out_valid,
  input logic                       cpl_skid_valid,
  input fx_cpl_write_t              cpl_skid
);

  localparam int unsigned SharedEntries = DescPoolEntries - NumRings * DescPerRingReserved;

  // The first edge is skipped because a run from a random start state sees no
  // reset edge when the reset was already low at time zero.
  logic clocked_q = 1'b0;

  always_ff @(posedge clk) begin
    clocked_q <= 1'b1;
  end

  // Register port quiet in reset
  a_lite_reset_quiet :
  assert property (@(posedge clk) clocked_q === 1'b1 && !rst_n |-> !s_axil_awready &&
                   !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Register port stability
  a_lite_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  a_lite_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));
  a_lite_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid &&
                   $stable(s_axil_awaddr));
  a_lite_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) &&
                   $stable(s_axil_wstrb));
  a_lite_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid &&
                   $stable(s_axil_araddr));

  // STATUS.TREE_FAULT, set by a pulse, cleared by a write of 1 to bit 4
  logic tree_fault_clear;

  assign tree_fault_clear = s_axil_awready && (s_axil_awaddr == 12'h008) && s_axil_wstrb[0] &&
      s_axil_wdata[4];

  a_tree_fault_set :
  assert property (@(posedge clk) disable iff (!rst_n) search_fe_tree_fault |=> tree_fault);
  a_tree_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tree_fault && !tree_fault_clear |=> tree_fault);
  a_tree_fault_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !search_fe_tree_fault && tree_fault_clear |=> !tree_fault);
  a_tree_fault_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !tree_fault && !search_fe_tree_fault |=> !tree_fault);

  // Unit handshakes hold until taken
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fe_disp_op_valid && !disp_fe_op_ready |=> fe_disp_op_valid &&
                   $stable(fe_disp_op));
  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fe_mem_fetch_valid && !mem_fe_fetch_ready |=> fe_mem_fetch_valid &&
                   $stable(fe_mem_fetch));
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fe_mem_cpl_valid && !mem_fe_cpl_ready |=> fe_mem_cpl_valid &&
                   $stable(fe_mem_cpl));
  a_retire_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_fe_retire_valid && !fe_disp_retire_ready |=> disp_fe_retire_valid &&
                   $stable(disp_fe_retire));

  // Completion stage. The retire ready leaves the skid entry's flop, and a
  // retire that finds the output register free reaches the port a cycle later.
  logic retire_take;
  logic cpl_take;
  fx_cpl_t cpl_entry;

  assign retire_take = disp_fe_retire_valid && fe_disp_retire_ready;
  assign cpl_take = fe_mem_cpl_valid && mem_fe_cpl_ready;
  assign cpl_entry = fx_cpl_t'(fe_mem_cpl.data);

  a_retire_ready_skid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_disp_retire_ready == !cpl_skid_valid);
  a_cpl_valid_out :
  assert property (@(posedge clk) disable iff (!rst_n) fe_mem_cpl_valid == cpl_out_valid);
  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_skid_valid |-> fe_mem_cpl_valid);
  a_skid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_skid_valid && !mem_fe_cpl_ready |=> cpl_skid_valid && $stable(cpl_skid));
  a_skid_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_skid_valid && mem_fe_cpl_ready |=> !cpl_skid_valid && fe_mem_cpl_valid &&
                   (fe_mem_cpl == $past(cpl_skid)));
  a_retire_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_take && (!fe_mem_cpl_valid || mem_fe_cpl_ready) |=> fe_mem_cpl_valid &&
                   (fe_mem_cpl.ring == $past(disp_fe_retire.ring)) &&
                   (cpl_entry.tag == $past(disp_fe_retire.tag)));

  // Retires not yet written, oldest first, against the stage's two entries
  fx_retire_t staged_q[2];
  logic [1:0] staged_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_count_q <= '0;
    end else begin
      staged_count_q <= staged_count_q + 2'(retire_take) - 2'(cpl_take);
      if (cpl_take) begin
        staged_q[0] <= staged_q[1];
      end
      if (retire_take) begin
        staged_q[staged_count_q-2'(cpl_take)] <= disp_fe_retire;
      end
    end
  end

  a_stage_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   staged_count_q == 2'(cpl_out_valid) + 2'(cpl_skid_valid));
  a_cpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_take |-> (staged_count_q != '0) && (fe_mem_cpl.ring == staged_q[0].ring) &&
                   (cpl_entry.tag == staged_q[0].tag) &&
                   (cpl_entry.key == staged_q[0].key) &&
                   (cpl_entry.value == staged_q[0].value) &&
                   (cpl_entry.status == staged_q[0].status));

  // Fetch bursts
  a_fetch_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fe_mem_fetch_valid |-> fe_mem_fetch.len[0] &&
                   (fe_mem_fetch.len < AxiLenWidth'(DescPerRingMax * BeatsPerDesc)) &&
                   (fe_mem_fetch.addr[5:0] == 6'd0) &&
                   ({1'b0, fe_mem_fetch.addr[11:0]} + {fe_mem_fetch.len, 5'd0} < 13'h1000));

  // Owed counts never go below zero
  a_owed_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_fe_retire_valid && fe_disp_retire_ready && disp_fe_retire.result_write |->
                   owed_count[disp_fe_retire.ring][disp_fe_retire.result_index] != '0);

  // Decode queue pointers
  a_decode_queue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot(decode_queue_write) && $onehot(decode_queue_read));

  // Nothing goes to the dispatcher while a flush runs
  a_flush_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) flush_busy |-> !fe_disp_op_valid);

  // Pool configuration changes only while idle
  a_cfg_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_idle |=> $stable(cfg));

  // Pool occupancy
  logic [$clog2(DescPoolEntries + 1)-1:0] pool_total;
  logic [$clog2(DescPoolEntries + 1)-1:0] pool_shared;

  always_comb begin
    pool_total = '0;
    pool_shared = '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      pool_total = pool_total + $bits(pool_total)'(ring_count[ring]);
      if (ring_count[ring] > EntryCountWidth'(DescPerRingReserved)) begin
        pool_shared = pool_shared +
            $bits(pool_shared)'(ring_count[ring] - EntryCountWidth'(DescPerRingReserved));
      end
    end
  end

  a_pool_total :
  assert property (@(posedge clk) disable iff (!rst_n) pool_total <= DescPoolEntries);
  a_pool_shared :
  assert property (@(posedge clk) disable iff (!rst_n) pool_shared <= SharedEntries);
  a_pool_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $countones(~pool_free) <= pool_total);

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic [SlotWidth-1:0] capacity;
    assign capacity = SlotWidth'(1) << cq_log2[ring];

    a_ring_entries :
    assert property (@(posedge clk) disable iff (!rst_n) ring_count[ring] <= DescPerRingMax);

    // Completion credits never negative
    a_cq_used :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cq_size_ok[ring] |-> cq_used[ring] <= capacity);
    a_cq_written :
    assert property (@(posedge clk) disable iff (!rst_n) cq_written[ring] <= cq_used[ring]);

    // Beats owed at a restart are dropped
    a_restart_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ring_restart[ring] |=> fetch_drop[ring] || (beats_pending[ring] == '0));

    // A taken restart finds no command of the ring selected and not completed,
    // selects none in its own cycle, and leaves the ring without descriptors
    logic [DescPoolEntries-1:0] ring_held;

    for (genvar entry = 0; entry < DescPoolEntries; entry++) begin : g_held
      assign ring_held[entry] = !pool_free[entry] && (pool_owner[entry] == RingIdWidth'(ring));
    end

    a_restart_no_command :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ring_restart[ring] |-> cq_inflight[ring] == '0);
    a_restart_no_select :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ring_restart[ring] |-> !(pop_valid && (pop_ring == RingIdWidth'(ring))));
    a_restart_discard :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ring_restart[ring] |=> (ring_count[ring] == '0) && !head_valid[ring] &&
                     (ring_held == '0));
  end

endmodule

bind fx_frontend fx_frontend_checker u_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .s_axil_awvalid      (s_axil_awvalid),
  .s_axil_awready      (s_axil_awready),
  .s_axil_awaddr       (s_axil_awaddr),
  .s_axil_wvalid       (s_axil_wvalid),
  .s_axil_wready       (s_axil_wready),
  .s_axil_wdata        (s_axil_wdata),
  .s_axil_wstrb        (s_axil_wstrb),
  .s_axil_bvalid       (s_axil_bvalid),
  .s_axil_bready       (s_axil_bready),
  .s_axil_arvalid      (s_axil_arvalid),
  .s_axil_arready      (s_axil_arready),
  .s_axil_araddr       (s_axil_araddr),
  .s_axil_rvalid       (s_axil_rvalid),
  .s_axil_rready       (s_axil_rready),
  .s_axil_rdata        (s_axil_rdata),
  .search_fe_tree_fault(search_fe_tree_fault),
  .fe_disp_op_valid    (fe_disp_op_valid),
  .fe_disp_op          (fe_disp_op),
  .disp_fe_op_ready    (disp_fe_op_ready),
  .disp_fe_retire_valid(disp_fe_retire_valid),
  .disp_fe_retire      (disp_fe_retire),
  .fe_disp_retire_ready(fe_disp_retire_ready),
  .fe_mem_fetch_valid  (fe_mem_fetch_valid),
  .fe_mem_fetch        (fe_mem_fetch),
  .mem_fe_fetch_ready  (mem_fe_fetch_ready),
  .fe_mem_cpl_valid    (fe_mem_cpl_valid),
  .fe_mem_cpl          (fe_mem_cpl),
  .mem_fe_cpl_ready    (mem_fe_cpl_ready),
  .owed_count          (u_decode.owed_q),
  .ring_count          (fetch_ring_count),
  .pool_free           (u_fetch.free_q),
  .cq_used             (u_cpl.used_q),
  .cq_written          (u_cpl.written_q),
  .cq_log2             (csr_cq_log2),
  .cq_size_ok          (csr_cq_size_ok),
  .tree_fault          (u_csr.tree_fault_q),
  .decode_queue_write  (u_decode.queue_write_q),
  .decode_queue_read   (u_decode.queue_read_q),
  .engine_idle         (u_csr.engine_idle),
  .flush_busy          (csr_flush_busy),
  .cfg                 (fe_cfg),
  .ring_restart        (csr_ring_restart),
  .fetch_drop          (u_fetch.drop_q),
  .beats_pending       (u_fetch.beats_pending_q),
  .pop_valid           (decode_pop_valid),
  .pop_ring            (decode_pop_ring),
  .head_valid          (fetch_head_valid),
  .pool_owner          (u_fetch.owner_q),
  .cq_inflight         (u_cpl.inflight_q),
  .cpl_out_valid       (u_cpl.out_valid_q),
  .cpl_skid_valid      (u_cpl.skid_valid_q),
  .cpl_skid            (u_cpl.skid_q)
);

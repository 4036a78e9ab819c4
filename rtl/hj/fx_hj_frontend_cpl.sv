// Completion writes and the completion ring's pointers. An entry is loaded
// with its phase and slot address, written as one beat with ID 1, and CQ_TAIL
// moves when its address is taken. The credit counts the entries written and
// not yet returned, plus the one held by a job in progress.
module fx_hj_frontend_cpl
  import fx_hj_pkg::*;
#(
    localparam int unsigned RingIdxWidth = HjRingSizeLog2Max,
    localparam int unsigned BaseWidth = HjAddrWidth - 6
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration
    input logic                    csr_restart,
    input logic [   BaseWidth-1:0] csr_cq_base,
    input logic [             3:0] csr_cq_log2,
    input logic                    csr_cq_head_write,
    input logic [RingIdxWidth-1:0] csr_cq_head_value,

    // Job
    input  logic    job_cpl_issue,
    input  hj_cpl_t job_cpl,
    input  logic    job_entry_held,
    output logic    cpl_job_done,

    // Memory unit
    output logic           fe_mem_cpl_aw_valid,
    output hj_write_addr_t fe_mem_cpl_aw,
    input  logic           mem_fe_cpl_aw_ready,
    output logic           fe_mem_cpl_w_valid,
    output hj_write_beat_t fe_mem_cpl_w,
    input  logic           mem_fe_cpl_w_ready,
    input  logic           mem_fe_cpl_b_valid,
    input  logic           mem_fe_cpl_b_error,

    // Ring state
    output logic                    cpl_credit,
    output logic [RingIdxWidth-1:0] cpl_cq_head,
    output logic [RingIdxWidth-1:0] cpl_cq_tail,
    output logic                    cpl_done_set,
    output logic                    cpl_error_set
);

  localparam int unsigned CountWidth = HjRingPtrWidth;
  localparam int unsigned SlotShift = $clog2(HjCplBytes);

  logic                                aw_valid_q;
  logic                                w_valid_q;
  logic                                b_wait_q;
  logic    [          HjAddrWidth-1:0] aw_addr_q;
  logic    [            HjCplBits-1:0] entry_q;
  logic                                phase_q;
  logic    [         RingIdxWidth-1:0] cq_tail_q;
  logic    [         RingIdxWidth-1:0] cq_head_q;
  logic    [           CountWidth-1:0] used_q;

  logic                                aw_fire;
  logic    [         RingIdxWidth-1:0] cq_mask;
  logic    [         RingIdxWidth-1:0] tail_next;
  logic    [         RingIdxWidth-1:0] head_gap;
  logic    [           CountWidth-1:0] kept;
  logic    [           CountWidth-1:0] entries;
  logic    [HjAddrWidth-SlotShift-1:0] slot_address;
  hj_cpl_t                             entry;

  assign cq_mask = ~(RingIdxWidth'('1) << csr_cq_log2);
  assign entries = CountWidth'(1) << csr_cq_log2;
  assign aw_fire = aw_valid_q && mem_fe_cpl_aw_ready;

  // Entry and slot address
  assign slot_address = {csr_cq_base, 1'b0} + (HjAddrWidth - SlotShift)'(cq_tail_q);

  always_comb begin
    entry = job_cpl;
    entry.phase = {7'd0, phase_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
      entry_q   <= '0;
    end else if (job_cpl_issue) begin
      aw_addr_q <= {slot_address, SlotShift'(0)};
      entry_q   <= entry;
    end
  end

  // Channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (job_cpl_issue || mem_fe_cpl_aw_ready) begin
      aw_valid_q <= job_cpl_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (job_cpl_issue || mem_fe_cpl_w_ready) begin
      w_valid_q <= job_cpl_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_wait_q <= 1'b0;
    end else if (job_cpl_issue || mem_fe_cpl_b_valid) begin
      b_wait_q <= job_cpl_issue;
    end
  end

  assign fe_mem_cpl_aw_valid = aw_valid_q;
  assign fe_mem_cpl_aw.addr = aw_addr_q;
  assign fe_mem_cpl_aw.len = '0;
  assign fe_mem_cpl_w_valid = w_valid_q;
  assign fe_mem_cpl_w.data = entry_q;
  assign fe_mem_cpl_w.strobe = '1;
  assign fe_mem_cpl_w.last = 1'b1;

  // Response
  assign cpl_job_done = b_wait_q && mem_fe_cpl_b_valid;
  assign cpl_done_set = cpl_job_done && !mem_fe_cpl_b_error;
  assign cpl_error_set = cpl_job_done && mem_fe_cpl_b_error;

  // Tail and phase move when the entry's address is taken
  assign tail_next = (cq_tail_q + 1'b1) & cq_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_tail_q <= '0;
      phase_q   <= 1'b0;
    end else if (csr_restart || aw_fire) begin
      cq_tail_q <= csr_restart ? '0 : tail_next;
      phase_q   <= csr_restart ? 1'b1 : phase_q ^ (tail_next == '0);
    end
  end

  // Credits. A head write returns every written entry before the new head,
  // so the entries kept are the gap from the head to the tail when the head
  // lies among the written entries. A head outside them returns them all,
  // and a head equal to the tail gives a gap of 0 even on a full ring.
  assign head_gap = (cq_tail_q - csr_cq_head_value) & cq_mask;
  assign kept = (CountWidth'(head_gap) <= used_q) ? CountWidth'(head_gap) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_head_q <= '0;
    end else if (csr_restart || csr_cq_head_write) begin
      cq_head_q <= csr_restart ? '0 : csr_cq_head_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (csr_restart) begin
      used_q <= '0;
    end else if (csr_cq_head_write) begin
      used_q <= kept + CountWidth'(aw_fire);
    end else if (aw_fire) begin
      used_q <= used_q + 1'b1;
    end
  end

  assign cpl_credit  = (used_q + CountWidth'(job_entry_held || aw_valid_q)) < entries;
  assign cpl_cq_head = cq_head_q;
  assign cpl_cq_tail = cq_tail_q;

endmodule

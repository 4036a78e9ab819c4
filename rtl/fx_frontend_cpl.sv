// Retirement and completion rings. A retired command writes its result
// register and becomes one completion entry, addressed by the ring's base plus
// its tail, in the output register or behind it in a skid entry. The retire
// ready comes from the skid entry alone, so the memory unit's ready ends at
// flops here. Slots are reserved when decode selects a command and return when
// software moves CQ_HEAD past written entries.
module fx_frontend_cpl
  import fx_pkg::*;
#(
    localparam int unsigned RingIdxWidth = RingSizeLog2Max,
    localparam int unsigned CqBaseWidth = AxiAddrWidth - 5,
    localparam int unsigned SlotWidth = RingSizeLog2Max + 1,
    localparam int unsigned ResultBits = KeyWidth + ValueWidth
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [    NumRings-1:0] csr_ring_restart,
    input logic [    NumRings-1:0] csr_cq_size_ok,
    input logic [ CqBaseWidth-1:0] csr_cq_base      [NumRings],
    input logic [             3:0] csr_cq_log2      [NumRings],
    input logic [RingIdxWidth-1:0] csr_cq_head      [NumRings],
    input logic [    NumRings-1:0] csr_cq_head_write,

    // Slot reservation at decode
    input logic                   decode_pop_valid,
    input logic [RingIdWidth-1:0] decode_pop_ring,

    // Dispatcher
    input  logic       disp_fe_retire_valid,
    input  fx_retire_t disp_fe_retire,
    output logic       fe_disp_retire_ready,

    // Memory unit
    output logic          fe_mem_cpl_valid,
    output fx_cpl_write_t fe_mem_cpl,
    input  logic          mem_fe_cpl_ready,
    input  logic          mem_fe_cpl_done_valid,
    input  fx_cpl_done_t  mem_fe_cpl_done,

    // State for registers and decode
    output logic [RingIdxWidth-1:0] cpl_cq_tail        [NumRings],
    output logic [    NumRings-1:0] cpl_cq_credit,
    output logic [  ResultBits-1:0] cpl_result_reg     [NumRings][NumResultRegs],
    output logic [    NumRings-1:0] cpl_done_set,
    output logic [    NumRings-1:0] cpl_ring_busy,
    output logic [    NumRings-1:0] cpl_ring_dispatched,
    output logic                    cpl_busy,
    output logic                    retire_fire
);

  logic          [RingIdxWidth-1:0] tail_q       [NumRings];
  logic          [    NumRings-1:0] phase_q;
  logic          [   SlotWidth-1:0] used_q       [NumRings];
  logic          [   SlotWidth-1:0] written_q    [NumRings];
  logic          [   SlotWidth-1:0] inflight_q   [NumRings];
  logic          [  ResultBits-1:0] result_q     [NumRings] [NumResultRegs];

  logic                             out_valid_q;
  fx_cpl_write_t                    out_q;
  logic                             skid_valid_q;
  fx_cpl_write_t                    skid_q;
  logic                             out_free;
  fx_cpl_t                          entry;
  fx_cpl_write_t                    cpl_write;
  logic          [ RingIdWidth-1:0] retire_ring;
  logic          [ CqBaseWidth-1:0] tail_addr_q  [NumRings];

  assign fe_disp_retire_ready = !skid_valid_q;
  assign retire_fire = disp_fe_retire_valid && fe_disp_retire_ready;
  assign retire_ring = disp_fe_retire.ring;

  // Completion entry
  always_comb begin
    entry.key = disp_fe_retire.key;
    entry.value = disp_fe_retire.value;
    entry.tag = disp_fe_retire.tag;
    entry.opcode = disp_fe_retire.opcode;
    entry.status = disp_fe_retire.status;
    entry.replaced = disp_fe_retire.replaced;
    entry.reserved = '0;
    entry.phase = phase_q[retire_ring];
    entry.csn_a = disp_fe_retire.csn_a;
    entry.csn_b = disp_fe_retire.csn_b;
    entry.csn_out = disp_fe_retire.csn_out;
  end

  always_comb begin
    cpl_write.ring = retire_ring;
    cpl_write.addr = {tail_addr_q[retire_ring], 5'd0};
    cpl_write.data = entry;
  end

  // Output register and skid entry. A retire goes straight to the output
  // register when it is free, so an unstalled completion leaves a cycle after
  // the handshake. The skid entry drains first and the retire ready is low
  // while it is full, so entries leave in retire order.
  assign out_free = !out_valid_q || mem_fe_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= skid_valid_q || retire_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else if (out_free && (skid_valid_q || retire_fire)) begin
      out_q <= skid_valid_q ? skid_q : cpl_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      skid_valid_q <= 1'b0;
    end else if (retire_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_q <= '0;
    end else if (retire_fire && !out_free) begin
      skid_q <= cpl_write;
    end
  end

  assign fe_mem_cpl_valid = out_valid_q;
  assign fe_mem_cpl = out_q;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic                    advance;
    logic                    reserve;
    logic                    done;
    logic [   SlotWidth-1:0] capacity;
    logic [RingIdxWidth-1:0] ring_mask;
    logic                    wrap;
    logic [   SlotWidth-1:0] unread;
    logic [   SlotWidth-1:0] consumed;
    logic [   SlotWidth-1:0] used_kept;
    logic [   SlotWidth-1:0] used_taken;

    assign advance = retire_fire && (retire_ring == RingIdWidth'(ring));
    assign reserve = decode_pop_valid && (decode_pop_ring == RingIdWidth'(ring));
    assign done = mem_fe_cpl_done_valid && (mem_fe_cpl_done.ring == RingIdWidth'(ring));
    assign capacity = SlotWidth'(1) << csr_cq_log2[ring];
    assign ring_mask = RingIdxWidth'(capacity - SlotWidth'(1));
    assign wrap = tail_q[ring] == ring_mask;

    // Software has read every written entry before the new head. A head
    // equal to the tail therefore returns every written entry.
    assign unread = SlotWidth'((tail_q[ring] - csr_cq_head[ring]) & ring_mask);
    assign consumed = csr_cq_head_write[ring] ? (written_q[ring] - unread) : '0;

    // The reservation comes late from the decode select, so it only picks
    // between two sums worked out without it.
    assign used_kept = used_q[ring] - consumed;
    assign used_taken = used_kept + SlotWidth'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q[ring]  <= '0;
        phase_q[ring] <= 1'b1;
      end else if (csr_ring_restart[ring]) begin
        tail_q[ring]  <= '0;
        phase_q[ring] <= 1'b1;
      end else if (advance) begin
        tail_q[ring]  <= wrap ? '0 : (tail_q[ring] + RingIdxWidth'(1));
        phase_q[ring] <= phase_q[ring] ^ wrap;
      end
    end

    // Address of the tail entry, kept beside the tail because the retiring
    // ring arrives too late to select a base ahead of the add. The base is
    // taken at the enable and at the wrap, which is enough because it may
    // change only while the ring is disabled.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_addr_q[ring] <= '0;
      end else if (csr_ring_restart[ring]) begin
        tail_addr_q[ring] <= csr_cq_base[ring];
      end else if (advance) begin
        tail_addr_q[ring] <= wrap ? csr_cq_base[ring] : (tail_addr_q[ring] + CqBaseWidth'(1));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used_q[ring] <= '0;
        written_q[ring] <= '0;
      end else if (csr_ring_restart[ring]) begin
        used_q[ring] <= '0;
        written_q[ring] <= '0;
      end else if (reserve || advance || csr_cq_head_write[ring]) begin
        used_q[ring] <= reserve ? used_taken : used_kept;
        written_q[ring] <= written_q[ring] + SlotWidth'(advance) - consumed;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[ring] <= '0;
      end else if (reserve != done) begin
        inflight_q[ring] <= reserve ? (inflight_q[ring] + SlotWidth'(1)) :
            (inflight_q[ring] - SlotWidth'(1));
      end
    end

    // Result registers
    for (genvar index = 0; index < NumResultRegs; index++) begin : g_result
      logic result_write;
      assign result_write = advance && disp_fe_retire.result_write &&
          (disp_fe_retire.result_index == ResultIdxWidth'(index));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          result_q[ring][index] <= '0;
        end else if (csr_ring_restart[ring] || result_write) begin
          result_q[ring][index] <= csr_ring_restart[ring] ? '0 :
              {disp_fe_retire.value, disp_fe_retire.key};
        end
      end

      assign cpl_result_reg[ring][index] = result_q[ring][index];
    end

    assign cpl_cq_tail[ring] = tail_q[ring];
    assign cpl_cq_credit[ring] = csr_cq_size_ok[ring] && (used_q[ring] != capacity);
    assign cpl_done_set[ring] = done;
    assign cpl_ring_busy[ring] = inflight_q[ring] != '0;

    // A command selected in this cycle counts as dispatched, so that an enable
    // in the same cycle is refused rather than restarting the ring under it.
    assign cpl_ring_dispatched[ring] = (inflight_q[ring] != '0) || reserve;
  end

  assign cpl_busy = out_valid_q || skid_valid_q || (|cpl_ring_busy);

  logic unused_done;
  assign unused_done = mem_fe_cpl_done.error;

endmodule

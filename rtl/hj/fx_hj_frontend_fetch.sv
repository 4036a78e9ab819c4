// Descriptor fetch. One 2-beat read at a time fills a one-descriptor buffer,
// so the next descriptor can arrive while a job runs. A fetch is issued only
// while the completion ring has an entry left for it. A fetch still in flight
// when the ring restarts is dropped on return, because it belongs to the old
// ring.
module fx_hj_frontend_fetch
  import fx_hj_pkg::*;
#(
    localparam int unsigned RingIdxWidth = HjRingSizeLog2Max,
    localparam int unsigned BaseWidth = HjAddrWidth - 6
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration
    input logic                    csr_enable,
    input logic                    csr_restart,
    input logic                    csr_ring_stop,
    input logic [   BaseWidth-1:0] csr_sq_base,
    input logic [             3:0] csr_sq_log2,
    input logic [RingIdxWidth-1:0] csr_sq_tail,
    input logic                    cpl_credit,

    // Memory unit
    output logic          fe_mem_fetch_valid,
    output hj_read_addr_t fe_mem_fetch,
    input  logic          mem_fe_fetch_ready,
    input  logic          mem_fe_fetch_beat_valid,
    input  hj_read_beat_t mem_fe_fetch_beat,

    // Descriptor buffer
    output logic     fetch_desc_valid,
    output hj_desc_t fetch_desc,
    input  logic     job_desc_take,

    // Ring state
    output logic [RingIdxWidth-1:0] fetch_sq_head,
    output logic                    fetch_error_set
);

  localparam int unsigned HalfBits = HjDescBits / 2;
  localparam logic [HjLenWidth-1:0] DescLen = HjLenWidth'(HjDescBytes / (HjDataWidth / 8) - 1);

  logic                    request_valid_q;
  logic [ HjAddrWidth-1:0] request_addr_q;
  logic                    in_flight_q;
  logic                    drop_q;
  logic                    beat_error_q;
  logic [    HalfBits-1:0] low_half_q;
  logic [    HalfBits-1:0] high_half_q;
  logic                    desc_valid_q;
  logic [RingIdxWidth-1:0] sq_head_q;

  logic                    issue;
  logic                    beat_last;
  logic                    beat_error;
  logic                    fetch_done;
  logic                    fetch_ok;
  logic [RingIdxWidth-1:0] sq_mask;
  logic [   BaseWidth-1:0] slot_index;

  // Issue
  assign issue = csr_enable && !csr_ring_stop && !csr_restart && (sq_head_q != csr_sq_tail) &&
      cpl_credit && !in_flight_q && !desc_valid_q;
  assign slot_index = BaseWidth'(sq_head_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (issue || mem_fe_fetch_ready) begin
      request_valid_q <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_addr_q <= '0;
    end else if (issue) begin
      request_addr_q <= {csr_sq_base + slot_index, 6'd0};
    end
  end

  assign fe_mem_fetch_valid = request_valid_q;
  assign fe_mem_fetch.addr = request_addr_q;
  assign fe_mem_fetch.len = DescLen;

  // Return
  assign beat_last = mem_fe_fetch_beat_valid && mem_fe_fetch_beat.last;
  assign beat_error = beat_error_q || mem_fe_fetch_beat.error;
  assign fetch_done = beat_last && !drop_q && !csr_restart;
  assign fetch_ok = fetch_done && !beat_error;
  assign fetch_error_set = fetch_done && beat_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (issue || beat_last) begin
      in_flight_q <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if ((csr_restart && in_flight_q) || beat_last) begin
      drop_q <= !beat_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_error_q <= 1'b0;
    end else if (mem_fe_fetch_beat_valid) begin
      beat_error_q <= beat_error && !mem_fe_fetch_beat.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_half_q <= '0;
    end else if (mem_fe_fetch_beat_valid && !mem_fe_fetch_beat.last) begin
      low_half_q <= mem_fe_fetch_beat.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_half_q <= '0;
    end else if (fetch_ok) begin
      high_half_q <= mem_fe_fetch_beat.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
    end else if (fetch_ok || job_desc_take) begin
      desc_valid_q <= fetch_ok;
    end
  end

  assign fetch_desc_valid = desc_valid_q;
  assign fetch_desc = hj_desc_t'({high_half_q, low_half_q});

  // Head
  assign sq_mask = ~(RingIdxWidth'('1) << csr_sq_log2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_head_q <= '0;
    end else if (csr_restart || fetch_ok) begin
      sq_head_q <= csr_restart ? '0 : (sq_head_q + 1'b1) & sq_mask;
    end
  end

  assign fetch_sq_head = sq_head_q;

endmodule

// Merge of the two stream heads. Each cycle the registered head keys are
// compared and the engine's operation decides which heads are popped and
// which entry goes to the output register. A scan uses stream 0 alone and
// stops at the upper key or the maximum count. A failed stream ends the merge
// with an error only when the step needs its head, so a read error on a
// leaf that the result does not depend on is never reported. The error waits
// until every head the step needs has arrived, ended or failed, so whether a
// failed node check is among its causes does not depend on timing.
module fx_scanset_merge
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             start_valid,
    input fx_scanset_merge_e                start_mode,
    input logic              [KeyWidth-1:0] start_upper,
    input logic              [        31:0] start_max_count,

    input  logic      [NumStreams-1:0] head_valid,
    input  fx_entry_t [NumStreams-1:0] head,
    input  logic      [NumStreams-1:0] ended,
    input  logic      [NumStreams-1:0] failed,
    input  logic      [NumStreams-1:0] fault,
    output logic      [NumStreams-1:0] pop,

    output logic      out_valid_q,
    output fx_entry_t out_q,
    input  logic      out_ready,
    output logic      merge_done,
    output logic      merge_error_q,
    output logic      merge_fault_q
);

  fx_scanset_merge_e                   mode_q;
  logic              [   KeyWidth-1:0] upper_q;
  logic              [           31:0] left_q;
  logic                                finished_q;

  logic                                out_free;
  logic                                emit;
  logic              [StreamWidth-1:0] emit_stream;
  logic                                finish;
  logic                                error;
  logic                                a_valid;
  logic                                b_valid;
  logic                                a_end;
  logic                                b_end;
  logic                                a_less;
  logic                                a_equal;
  logic                                a_above;
  logic              [ NumStreams-1:0] used;
  logic              [ NumStreams-1:0] pending;

  assign out_free = !out_valid_q || out_ready;
  assign a_valid = head_valid[0];
  assign b_valid = head_valid[1];
  assign a_end = ended[0];
  assign b_end = ended[1];
  assign a_less = head[0].key < head[1].key;
  assign a_equal = head[0].key == head[1].key;
  assign a_above = head[0].key > upper_q;
  assign used = (mode_q == MergeScan) ? 2'b01 : 2'b11;
  assign pending = used & ~head_valid & ~ended & ~failed;

  // Step decision
  always_comb begin
    pop = '0;
    emit = 1'b0;
    emit_stream = '0;
    finish = 1'b0;
    error = 1'b0;
    if (!finished_q && out_free) begin
      unique case (mode_q)
        MergeScan: begin
          if (a_end || (left_q == '0) || (a_valid && a_above)) begin
            finish = 1'b1;
          end else if (a_valid) begin
            emit   = 1'b1;
            pop[0] = 1'b1;
          end
        end
        MergeUnion: begin
          if (a_end && b_end) begin
            finish = 1'b1;
          end else if (a_valid && (b_end || (b_valid && (a_less || a_equal)))) begin
            emit   = 1'b1;
            pop[0] = 1'b1;
            pop[1] = b_valid && a_equal;
          end else if (b_valid && (a_end || a_valid)) begin
            emit        = 1'b1;
            emit_stream = 1'b1;
            pop[1]      = 1'b1;
          end
        end
        MergeIntersect: begin
          if (a_end || b_end) begin
            finish = 1'b1;
          end else if (a_valid && b_valid) begin
            emit   = a_equal;
            pop[0] = a_less || a_equal;
            pop[1] = !a_less;
          end
        end
        default: begin
          if (a_end) begin
            finish = 1'b1;
          end else if (a_valid && (b_end || (b_valid && a_less))) begin
            emit   = 1'b1;
            pop[0] = 1'b1;
          end else if (a_valid && b_valid) begin
            pop[0] = a_equal;
            pop[1] = 1'b1;
          end
        end
      endcase

      // A step that cannot finish waits for every head that is neither
      // present nor ended, and a failed one will never come
      if (!finish && (failed != '0)) begin
        error = pending == '0;
        emit  = 1'b0;
        pop   = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_q    <= 1'b1;
      merge_error_q <= 1'b0;
      merge_fault_q <= 1'b0;
      out_valid_q   <= 1'b0;
      mode_q        <= MergeScan;
    end else if (start_valid) begin
      finished_q    <= 1'b0;
      merge_error_q <= 1'b0;
      merge_fault_q <= 1'b0;
      out_valid_q   <= 1'b0;
      mode_q        <= start_mode;
    end else begin
      if (finish || error) begin
        finished_q <= 1'b1;
      end
      if (error) begin
        merge_error_q <= 1'b1;
        merge_fault_q <= |(failed & fault);
      end
      if (out_free) begin
        out_valid_q <= emit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      upper_q <= start_upper;
      left_q  <= start_max_count;
    end else if (emit && (mode_q == MergeScan)) begin
      left_q <= left_q - 32'd1;
    end
    if (emit) begin
      out_q <= head[emit_stream];
    end
  end

  assign merge_done = finished_q && !out_valid_q;

endmodule

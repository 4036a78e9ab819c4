// Probe pipeline of the table. Each probe tuple reads its bucket state,
// then its bucket line and each overflow line in turn, up to the bucket's
// line count. Slots whose tag matches read the tuple store one per cycle,
// and the full keys are compared a stage later. The last stage turns key
// matches into INNER, SEMI or ANTI records in order, drops the skipped
// records of the job's first tuple and stops when the output is full.
module fx_hj_table_probe
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic                        job_start,
    input hj_join_e                    join_kind,
    input logic     [HjCountWidth-1:0] job_count,
    input logic     [HjCountWidth-1:0] job_skip,
    input logic                        run,
    input logic                        table_valid,

    // Probe tuples, in the cycle their state row is read
    input  logic       in_valid,
    input  hj_hashed_t in_tuple,
    output logic       in_ready,

    input hj_state_row_t bucket_row,

    // Directory
    output logic                               line_read_valid,
    output hj_line_read_t                      line_read,
    input  hj_line_slots_t                     line_slots,
    input  logic           [OverflowWidth-1:0] line_link_next,

    // Tuple store
    output logic                         store_read_valid,
    output logic [HjTupleIndexWidth-1:0] store_read_index,
    input  logic [   StoreDataWidth-1:0] store_data,

    // Records
    output logic       record_valid,
    output hj_record_t record,
    input  logic       record_ready,
    input  logic       output_full,

    output logic             finish,
    output logic             done,
    output hj_table_result_t result,
    output logic             busy
);

  typedef enum logic [1:0] {
    LINE_BUCKET,
    LINE_FIRST,
    LINE_CHAIN
  } hj_line_e;

  typedef struct packed {
    hj_tuple_t                tuple;
    logic [HjBucketWidth-1:0] bucket;
    logic [HjTagWidth-1:0]    tag;
  } hj_probe_t;

  localparam int unsigned SlotCountWidth = SlotIndexWidth + 1;
  localparam logic [BucketCountWidth-1:0] LineSlots = BucketCountWidth'(HjSlotsPerLine);

  // State stage
  logic                                      state_valid_q;
  hj_probe_t                                 state_probe_q;
  hj_bucket_fields_t                         state_fields;
  hj_bucket_state_t                          state_bucket;
  logic              [ BucketCountWidth-1:0] state_count;
  logic                                      state_move;
  logic                                      state_ready;

  // Line issue stage
  logic                                      issue_valid_q;
  hj_probe_t                                 issue_probe_q;
  logic              [ BucketCountWidth-1:0] issue_remaining_q;
  hj_line_e                                  issue_line_q;
  logic              [    OverflowWidth-1:0] issue_first_q;
  logic                                      issue_last;
  logic                                      issue_move;
  logic                                      issue_ready;
  logic              [    OverflowWidth-1:0] issue_overflow;

  // Line data and tag compare stage
  logic                                      line_valid_q;
  hj_probe_t                                 line_probe_q;
  logic              [   SlotCountWidth-1:0] line_slots_used_q;
  logic                                      line_last_q;
  logic              [   HjSlotsPerLine-1:0] line_hits;
  logic                                      line_move;
  logic                                      line_ready;

  // Match select stage
  logic                                      match_valid_q;
  hj_tuple_t                                 match_tuple_q;
  logic              [   HjSlotsPerLine-1:0] match_mask_q;
  logic              [HjTupleIndexWidth-1:0] match_index_q       [HjSlotsPerLine];
  logic                                      match_last_q;
  logic              [   HjSlotsPerLine-1:0] match_lowest;
  logic              [   HjSlotsPerLine-1:0] match_rest;
  logic                                      match_send;
  logic                                      match_done;
  logic                                      match_ready;

  // Key compare stage
  logic                                      key_valid_q;
  hj_tuple_t                                 key_tuple_q;
  logic                                      key_read_q;
  logic                                      key_upper_q;
  logic                                      key_end_q;
  hj_tuple_t                                 key_build;
  logic                                      key_move;
  logic                                      key_ready;

  // Record stage
  logic                                      out_valid_q;
  hj_tuple_t                                 out_tuple_q;
  logic              [   HjPayloadWidth-1:0] out_build_payload_q;
  logic                                      out_match_q;
  logic                                      out_end_q;
  logic                                      out_produce;
  logic                                      out_skip;
  logic                                      out_send;
  logic                                      out_stop;
  logic                                      out_consume;
  logic                                      out_ready;
  logic                                      tuple_matched_q;
  logic              [     HjCountWidth-1:0] skip_left_q;
  logic              [ BucketCountWidth-1:0] tuple_records_q;
  logic              [     HjCountWidth-1:0] finished_q;
  logic              [     HjCountWidth-1:0] count_last_q;
  logic                                      empty_job_q;
  logic                                      out_last;
  logic                                      done_q;
  hj_table_result_t                          result_q;

  // State stage
  assign state_fields = hj_bucket_fields_t'(state_probe_q.bucket);
  assign state_bucket = bucket_row[state_fields.place];
  assign state_count  = table_valid ? state_bucket.count : '0;
  assign state_ready  = !state_valid_q || issue_ready;
  assign state_move   = state_valid_q && issue_ready;
  assign in_ready     = state_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= 1'b0;
    end else if (!run) begin
      state_valid_q <= 1'b0;
    end else if (state_ready) begin
      state_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && state_ready) begin
      state_probe_q <= '{tuple: in_tuple.tuple, bucket: in_tuple.bucket, tag: in_tuple.tag};
    end
  end

  // Line issue. The first overflow line comes from the bucket state and
  // each later one from the link read with the line before it, which the
  // link RAM still holds because no read is issued in between.
  assign issue_last     = (issue_remaining_q <= LineSlots);
  assign issue_ready    = !issue_valid_q || (line_ready && issue_last);
  assign issue_move     = issue_valid_q && line_ready;
  assign issue_overflow = (issue_line_q == LINE_FIRST) ? issue_first_q : line_link_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (!run) begin
      issue_valid_q <= 1'b0;
    end else if (issue_ready) begin
      issue_valid_q <= state_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_move) begin
      issue_probe_q     <= state_probe_q;
      issue_remaining_q <= state_count;
      issue_first_q     <= state_bucket.first;
      issue_line_q      <= LINE_BUCKET;
    end else if (issue_move) begin
      issue_remaining_q <= issue_remaining_q - LineSlots;
      issue_line_q      <= (issue_line_q == LINE_BUCKET) ? LINE_FIRST : LINE_CHAIN;
    end
  end

  assign line_read_valid = issue_move;
  assign line_read.line      = (issue_line_q == LINE_BUCKET) ?
      HjLineIndexWidth'(issue_probe_q.bucket) : OverflowBase + HjLineIndexWidth'(issue_overflow);
  assign line_read.link_read = (issue_line_q != LINE_BUCKET);
  assign line_read.overflow = issue_overflow;

  // Line data and tag compare
  assign line_ready = !line_valid_q || match_ready;
  assign line_move = line_valid_q && match_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
    end else if (!run) begin
      line_valid_q <= 1'b0;
    end else if (line_ready) begin
      line_valid_q <= issue_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_move) begin
      line_probe_q <= issue_probe_q;
      line_slots_used_q <= issue_last ? SlotCountWidth'(issue_remaining_q) :
          SlotCountWidth'(HjSlotsPerLine);
      line_last_q <= issue_last;
    end
  end

  for (genvar slot = 0; slot < HjSlotsPerLine; slot++) begin : g_tag
    assign line_hits[slot] = (SlotCountWidth'(slot) < line_slots_used_q) &&
        (line_slots[slot].tag == line_probe_q.tag);
  end

  // Match select
  assign match_lowest = match_mask_q & (~match_mask_q + 1'b1);
  assign match_rest = match_mask_q & ~match_lowest;
  assign match_send = match_valid_q && key_ready && ((match_mask_q != '0) || match_last_q);
  assign match_done   = match_valid_q &&
      (((match_mask_q == '0) && !match_last_q) || ((match_rest == '0) && key_ready));
  assign match_ready = !match_valid_q || match_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid_q <= 1'b0;
    end else if (!run) begin
      match_valid_q <= 1'b0;
    end else if (match_ready) begin
      match_valid_q <= line_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (line_move) begin
      match_tuple_q <= line_probe_q.tuple;
      match_mask_q  <= line_hits;
      match_last_q  <= line_last_q;
      for (int slot = 0; slot < HjSlotsPerLine; slot++) begin
        match_index_q[slot] <= line_slots[slot].index;
      end
    end else if (match_send) begin
      match_mask_q <= match_rest;
    end
  end

  always_comb begin
    store_read_index = '0;
    for (int slot = 0; slot < HjSlotsPerLine; slot++) begin
      if (match_lowest[slot]) begin
        store_read_index = match_index_q[slot];
      end
    end
  end

  assign store_read_valid = match_send && (match_mask_q != '0);

  // Key compare
  assign key_ready = !key_valid_q || out_ready;
  assign key_move = key_valid_q && out_ready;
  assign key_build = key_upper_q ? store_data[StoreDataWidth-1:HjTupleBits] :
      store_data[HjTupleBits-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= 1'b0;
    end else if (!run) begin
      key_valid_q <= 1'b0;
    end else if (key_ready) begin
      key_valid_q <= match_send;
    end
  end

  always_ff @(posedge clk) begin
    if (match_send) begin
      key_tuple_q <= match_tuple_q;
      key_read_q  <= (match_mask_q != '0);
      key_upper_q <= store_read_index[0];
      key_end_q   <= match_last_q && (match_rest == '0);
    end
  end

  // Record stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (!run) begin
      out_valid_q <= 1'b0;
    end else if (out_ready) begin
      out_valid_q <= key_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (key_move) begin
      out_tuple_q         <= key_tuple_q;
      out_build_payload_q <= key_build.payload;
      out_match_q         <= key_read_q && (key_build.key == key_tuple_q.key);
      out_end_q           <= key_end_q;
    end
  end

  always_comb begin
    unique case (join_kind)
      HJ_JOIN_INNER: out_produce = out_match_q;
      HJ_JOIN_SEMI:  out_produce = out_match_q && !tuple_matched_q;
      default:       out_produce = out_end_q && !out_match_q && !tuple_matched_q;
    endcase
  end

  assign out_skip = out_produce && (skip_left_q != '0);
  assign out_send = out_produce && !out_skip;
  assign out_stop = run && out_valid_q && out_send && output_full;
  assign out_consume = out_valid_q && (!out_send || (record_ready && !output_full));
  assign out_ready = !out_valid_q || out_consume;

  assign record_valid = run && out_valid_q && out_send && !output_full;
  assign record.inner = (join_kind == HJ_JOIN_INNER);
  assign record.data  = (join_kind == HJ_JOIN_INNER) ?
      {HjKeyWidth'(0), out_tuple_q.payload, out_build_payload_q, out_tuple_q.key} :
      {HjTupleBits'(0), out_tuple_q};

  // Per probe tuple
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuple_matched_q <= 1'b0;
      tuple_records_q <= '0;
      skip_left_q     <= '0;
      finished_q      <= '0;
    end else if (job_start) begin
      tuple_matched_q <= 1'b0;
      tuple_records_q <= '0;
      skip_left_q     <= job_skip;
      finished_q      <= '0;
    end else if (run && out_consume) begin
      if (out_end_q) begin
        tuple_matched_q <= 1'b0;
        tuple_records_q <= '0;
        skip_left_q     <= '0;
        finished_q      <= finished_q + 1'b1;
      end else begin
        tuple_matched_q <= tuple_matched_q || out_match_q;
        if (out_produce) begin
          tuple_records_q <= tuple_records_q + 1'b1;
        end
        if (out_skip) begin
          skip_left_q <= skip_left_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      count_last_q <= job_count - 1'b1;
    end
  end

  // Job end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_job_q <= 1'b0;
    end else begin
      empty_job_q <= job_start && (job_count == '0);
    end
  end

  assign out_last = run && out_consume && out_end_q && (finished_q == count_last_q);
  assign finish   = empty_job_q || out_stop || out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (empty_job_q) begin
      result_q <= '0;
    end else if (out_stop) begin
      result_q.tuples       <= finished_q;
      result_q.next_records <= HjCountWidth'(tuple_records_q);
      result_q.output_full  <= 1'b1;
    end else if (run && out_consume && out_end_q) begin
      result_q.tuples       <= finished_q + 1'b1;
      result_q.next_records <= '0;
      result_q.output_full  <= 1'b0;
    end
  end

  assign done   = done_q;
  assign result = result_q;
  logic unused_probe;
  assign unused_probe = ^{in_tuple.partition, in_tuple.last, state_bucket.last, state_fields.row, state_fields.file,
      line_probe_q.bucket};

  assign busy   = state_valid_q || issue_valid_q || line_valid_q || match_valid_q ||
      key_valid_q || out_valid_q;

endmodule

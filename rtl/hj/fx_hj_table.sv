// Hash table of the join. A BUILD clears the bucket state, then stores its
// tuples in build order and files each one in its bucket's directory line.
// A PROBE looks up each probe tuple and sends its records in order. This
// level holds the job mode, the input buffer and the table's valid flag,
// and steers the RAM ports between the build and probe pipelines.
module fx_hj_table
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job control
    input hj_job_t fe_unit_job,
    input logic    fe_unit_job_start,
    input logic    fe_unit_abort,
    input logic    fe_table_invalidate,
    input logic    fe_table_commit,

    // Hashed tuples
    input  logic       hash_table_valid,
    input  hj_hashed_t hash_table_tuple,
    output logic       table_hash_ready,

    // Records
    output logic       table_out_record_valid,
    output hj_record_t table_out_record,
    input  logic       out_table_record_ready,
    input  logic       out_table_full,

    // Results
    output logic             table_fe_done,
    output hj_table_result_t table_fe_result,
    output logic             table_fe_valid,
    output logic             table_fe_idle
);

  typedef enum logic [2:0] {
    MODE_IDLE,
    MODE_CLEAR,
    MODE_BUILD,
    MODE_FLUSH,
    MODE_PROBE,
    MODE_DROP
  } hj_table_mode_e;

  localparam int unsigned BufferDepth = 2;

  hj_table_mode_e                           mode_q;
  logic                                     table_valid_q;
  logic                                     build_start;
  logic                                     probe_start;
  logic                                     probe_run;

  // Input buffer
  hj_hashed_t                               buffer_q           [BufferDepth];
  logic                                     buffer_write_q;
  logic                                     buffer_read_q;
  logic             [                  1:0] buffer_count_q;
  logic                                     buffer_push;
  logic                                     buffer_pop;
  logic                                     buffer_valid;
  hj_hashed_t                               buffer_head;
  logic                                     buffer_drop;

  // Build
  logic             [ BucketCountWidth-1:0] build_stored_q;
  logic                                     build_all_stored;
  logic                                     build_done_q;
  logic             [     HjCountWidth-1:0] build_count_q;
  logic                                     build_pop;
  logic                                     build_busy;
  logic             [      OverflowWidth:0] overflow_used;

  // Parts
  logic                                     clear_busy;
  logic                                     state_read;
  hj_state_row_t                            bucket_row;
  logic                                     state_write_valid;
  hj_state_write_t                          state_write;
  logic                                     slot_write_valid;
  hj_slot_write_t                           slot_write;
  logic                                     link_write_valid;
  hj_link_write_t                           link_write;
  logic                                     store_write_valid;
  hj_store_write_t                          store_write;
  logic                                     store_flush;
  logic                                     store_pair_pending;
  logic                                     line_read_valid;
  hj_line_read_t                            line_read;
  hj_line_slots_t                           line_slots;
  logic             [    OverflowWidth-1:0] line_link_next;
  logic                                     store_read_valid;
  logic             [HjTupleIndexWidth-1:0] store_read_index;
  logic             [   StoreDataWidth-1:0] store_data;
  logic                                     probe_ready;
  logic                                     probe_finish;
  logic                                     probe_done;
  hj_table_result_t                         probe_result;
  logic                                     probe_busy;

  assign build_start = fe_unit_job_start && (fe_unit_job.opcode == HJ_OP_BUILD);
  assign probe_start = fe_unit_job_start && (fe_unit_job.opcode == HJ_OP_PROBE);

  // Job mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_IDLE;
    end else if (fe_unit_job_start) begin
      mode_q <= build_start ? MODE_CLEAR : probe_start ? MODE_PROBE : MODE_IDLE;
    end else if (fe_unit_abort) begin
      mode_q <= MODE_DROP;
    end else begin
      unique case (mode_q)
        MODE_CLEAR: if (!clear_busy) mode_q <= MODE_BUILD;
        MODE_BUILD: if (build_all_stored) mode_q <= MODE_FLUSH;
        MODE_FLUSH: mode_q <= MODE_DROP;
        MODE_PROBE: if (probe_finish) mode_q <= MODE_DROP;
        default:    mode_q <= mode_q;
      endcase
    end
  end

  // Table valid flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= 1'b0;
    end else if (fe_table_invalidate) begin
      table_valid_q <= 1'b0;
    end else if (fe_table_commit) begin
      table_valid_q <= 1'b1;
    end
  end

  assign table_fe_valid = table_valid_q;

  // Input buffer. Ready is a flop so that no combinational path runs back
  // into the hash unit.
  assign buffer_drop = (mode_q == MODE_DROP);
  assign buffer_valid = (buffer_count_q != '0);
  assign buffer_head = buffer_q[buffer_read_q];
  assign table_hash_ready = buffer_drop ||
      (((mode_q == MODE_BUILD) || (mode_q == MODE_PROBE)) && (buffer_count_q != 2'd2));
  assign buffer_push = hash_table_valid && table_hash_ready && !buffer_drop;

  always_comb begin
    unique case (mode_q)
      MODE_BUILD: buffer_pop = buffer_valid;
      MODE_PROBE: buffer_pop = buffer_valid && probe_ready;
      default:    buffer_pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_write_q <= 1'b0;
      buffer_read_q  <= 1'b0;
      buffer_count_q <= '0;
    end else if (buffer_drop || fe_unit_job_start) begin
      buffer_write_q <= 1'b0;
      buffer_read_q  <= 1'b0;
      buffer_count_q <= '0;
    end else begin
      if (buffer_push) begin
        buffer_write_q <= !buffer_write_q;
      end
      if (buffer_pop) begin
        buffer_read_q <= !buffer_read_q;
      end
      buffer_count_q <= buffer_count_q + 2'(buffer_push) - 2'(buffer_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push) begin
      buffer_q[buffer_write_q] <= hash_table_tuple;
    end
  end

  assign state_read = buffer_pop;
  assign build_pop  = buffer_pop && (mode_q == MODE_BUILD);
  assign probe_run  = (mode_q == MODE_PROBE);

  // Build count
  always_ff @(posedge clk) begin
    if (build_start) begin
      build_count_q <= fe_unit_job.count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_stored_q <= '0;
    end else if (build_start) begin
      build_stored_q <= '0;
    end else if (store_write_valid) begin
      build_stored_q <= build_stored_q + 1'b1;
    end
  end

  assign build_all_stored = (HjCountWidth'(build_stored_q) == build_count_q);
  assign store_flush      = (mode_q == MODE_FLUSH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_done_q <= 1'b0;
    end else begin
      build_done_q <= store_flush && !fe_unit_abort && !fe_unit_job_start;
    end
  end

  // Parts
  fx_hj_table_bucket u_bucket (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_start(build_start),
      .clear_busy (clear_busy),
      .read_valid (state_read),
      .read_bucket(buffer_head.bucket),
      .read_row   (bucket_row),
      .write_valid(state_write_valid),
      .write      (state_write)
  );

  fx_hj_table_build u_build (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (build_start),
      .in_valid         (build_pop),
      .in_tuple         (buffer_head),
      .bucket_row       (bucket_row),
      .state_write_valid(state_write_valid),
      .state_write      (state_write),
      .slot_write_valid (slot_write_valid),
      .slot_write       (slot_write),
      .link_write_valid (link_write_valid),
      .link_write       (link_write),
      .store_write_valid(store_write_valid),
      .store_write      (store_write),
      .build_busy       (build_busy),
      .overflow_used    (overflow_used)
  );

  fx_hj_table_directory u_directory (
      .clk             (clk),
      .slot_write_valid(slot_write_valid),
      .slot_write      (slot_write),
      .link_write_valid(link_write_valid),
      .link_write      (link_write),
      .read_valid      (line_read_valid),
      .read            (line_read),
      .read_slots      (line_slots),
      .read_link_next  (line_link_next)
  );

  fx_hj_table_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (build_start),
      .write_valid (store_write_valid),
      .write       (store_write),
      .flush       (store_flush),
      .pair_pending(store_pair_pending),
      .read_valid  (store_read_valid),
      .read_index  (store_read_index),
      .read_data   (store_data)
  );

  fx_hj_table_probe u_probe (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (probe_start),
      .join_kind       (fe_unit_job.join_kind),
      .job_count       (fe_unit_job.count),
      .job_skip        (fe_unit_job.skip),
      .run             (probe_run),
      .table_valid     (table_valid_q),
      .in_valid        (buffer_valid && probe_run),
      .in_tuple        (buffer_head),
      .in_ready        (probe_ready),
      .bucket_row      (bucket_row),
      .line_read_valid (line_read_valid),
      .line_read       (line_read),
      .line_slots      (line_slots),
      .line_link_next  (line_link_next),
      .store_read_valid(store_read_valid),
      .store_read_index(store_read_index),
      .store_data      (store_data),
      .record_valid    (table_out_record_valid),
      .record          (table_out_record),
      .record_ready    (out_table_record_ready),
      .output_full     (out_table_full),
      .finish          (probe_finish),
      .done            (probe_done),
      .result          (probe_result),
      .busy            (probe_busy)
  );

  // Results
  assign table_fe_done = build_done_q || probe_done;

  always_comb begin
    table_fe_result = probe_result;
    if (build_done_q) begin
      table_fe_result = '{tuples: build_count_q, next_records: '0, output_full: 1'b0};
    end
  end

  assign table_fe_idle = !buffer_valid && !build_busy && !probe_busy &&
      !clear_busy && (mode_q != MODE_CLEAR) && (mode_q != MODE_FLUSH) && !table_fe_done;

  // The job's other fields belong to other units
  logic unused_table;
  assign unused_table = ^{fe_unit_job, store_pair_pending, overflow_used};

endmodule

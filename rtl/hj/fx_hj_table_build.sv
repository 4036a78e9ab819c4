// Build pipeline of the table. Each build tuple reads its bucket's state
// row, takes the next slot of the bucket's last line (a new overflow line
// when that one is full) and writes the row back, one tuple per cycle. The
// row read can miss the two writes just ahead of it, so those rows are
// forwarded when the row address matches.
module fx_hj_table_build
  import fx_hj_pkg::*;
  import fx_hj_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_start,

    // Tuples in build order, in the cycle their state row is read
    input logic       in_valid,
    input hj_hashed_t in_tuple,

    // State row of the tuple in the first stage
    input hj_state_row_t bucket_row,

    // Writes
    output logic            state_write_valid,
    output hj_state_write_t state_write,
    output logic            slot_write_valid,
    output hj_slot_write_t  slot_write,
    output logic            link_write_valid,
    output hj_link_write_t  link_write,
    output logic            store_write_valid,
    output hj_store_write_t store_write,

    output logic                   build_busy,
    output logic [OverflowWidth:0] overflow_used
);

  // Read stage
  logic                                      read_valid_q;
  hj_hashed_t                                read_tuple_q;
  logic              [HjTupleIndexWidth-1:0] read_index_q;
  logic                                      read_hit_write_q;
  logic                                      read_hit_written_q;
  logic              [HjTupleIndexWidth-1:0] next_index_q;
  logic              [      OverflowWidth:0] alloc_q;
  hj_bucket_fields_t                         in_fields;
  hj_bucket_fields_t                         read_fields;
  hj_state_addr_t                            in_addr;
  hj_state_addr_t                            read_addr;

  // Update
  hj_state_row_t                             row_current;
  hj_state_row_t                             row_next;
  logic              [  StatePlaceWidth-1:0] place;
  hj_bucket_state_t                          state_old;
  hj_bucket_state_t                          state_new;
  logic                                      in_bucket_line;
  logic                                      new_line;
  logic              [    OverflowWidth-1:0] line_overflow;
  logic                                      allocate;

  // Write stage and the write before it
  logic                                      write_valid_q;
  hj_state_write_t                           write_state_q;
  hj_slot_write_t                            write_slot_q;
  logic                                      write_link_valid_q;
  hj_link_write_t                            write_link_q;
  hj_store_write_t                           write_store_q;
  hj_state_row_t                             written_row_q;

  assign in_fields   = hj_bucket_fields_t'(in_tuple.bucket);
  assign read_fields = hj_bucket_fields_t'(read_tuple_q.bucket);
  assign in_addr     = '{file: in_fields.file, row: in_fields.row};
  assign read_addr   = '{file: read_fields.file, row: read_fields.row};

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= in_valid;
    end
  end

  // The row of a tuple now in the read stage is written in the next cycle,
  // and the row now in the write stage was written in the read cycle, so
  // both are compared a cycle early.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      read_tuple_q       <= in_tuple;
      read_index_q       <= next_index_q;
      read_hit_write_q   <= read_valid_q && (read_addr == in_addr);
      read_hit_written_q <= write_valid_q && (write_state_q.addr == in_addr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (job_start) begin
      next_index_q <= '0;
    end else if (in_valid) begin
      next_index_q <= next_index_q + 1'b1;
    end
  end

  // Forwarded row
  always_comb begin
    if (read_hit_write_q) begin
      row_current = write_state_q.row;
    end else if (read_hit_written_q) begin
      row_current = written_row_q;
    end else begin
      row_current = bucket_row;
    end
  end

  assign place = read_fields.place;
  assign state_old = row_current[place];

  // Slot and line of the tuple
  assign in_bucket_line = (state_old.count < BucketCountWidth'(HjSlotsPerLine));
  assign new_line = !in_bucket_line && (state_old.count[SlotIndexWidth-1:0] == '0);
  assign allocate = read_valid_q && new_line;
  assign line_overflow = new_line ? alloc_q[OverflowWidth-1:0] : state_old.last;

  always_comb begin
    state_new = state_old;
    state_new.count = state_old.count + 1'b1;
    if (new_line) begin
      state_new.last = alloc_q[OverflowWidth-1:0];
    end
    if (state_old.count == BucketCountWidth'(HjSlotsPerLine)) begin
      state_new.first = alloc_q[OverflowWidth-1:0];
    end
  end

  always_comb begin
    row_next = row_current;
    row_next[place] = state_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
    end else if (job_start) begin
      alloc_q <= '0;
    end else if (allocate) begin
      alloc_q <= alloc_q + 1'b1;
    end
  end

  // Write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q      <= 1'b0;
      write_link_valid_q <= 1'b0;
    end else begin
      write_valid_q      <= read_valid_q;
      write_link_valid_q <= allocate && (state_old.count != BucketCountWidth'(HjSlotsPerLine));
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      write_state_q.addr <= read_addr;
      write_state_q.row <= row_next;
      write_slot_q.bank <= state_old.count[SlotIndexWidth-1:0];
      write_slot_q.line       <= in_bucket_line ? HjLineIndexWidth'(read_tuple_q.bucket) :
          OverflowBase + HjLineIndexWidth'(line_overflow);
      write_slot_q.slot.spare <= '0;
      write_slot_q.slot.tag <= read_tuple_q.tag;
      write_slot_q.slot.index <= read_index_q;
      write_link_q.line <= state_old.last;
      write_link_q.next <= alloc_q[OverflowWidth-1:0];
      write_store_q.index <= read_index_q;
      write_store_q.tuple <= read_tuple_q.tuple;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_q) begin
      written_row_q <= write_state_q.row;
    end
  end

  assign state_write_valid = write_valid_q;
  assign state_write       = write_state_q;
  assign slot_write_valid  = write_valid_q;
  assign slot_write        = write_slot_q;
  assign link_write_valid  = write_link_valid_q;
  assign link_write        = write_link_q;
  assign store_write_valid = write_valid_q;
  assign store_write       = write_store_q;

  assign build_busy        = read_valid_q || write_valid_q;
  assign overflow_used     = alloc_q;

  logic unused_tuple;
  assign unused_tuple = ^{in_fields.place, read_tuple_q.partition, read_tuple_q.last};

endmodule

// Hash unit. Every CRC bit is a fixed XOR of key bits, so the CRC-64 is an
// XOR network built from a matrix that a constant function works out at
// elaboration. The first stage XORs each half of the key, the second joins
// the halves and forms the partition, bucket and tag fields. A skid register
// at the input keeps the ready toward the stream unit off the ready chain.
module fx_hj_hash
  import fx_hj_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  hj_job_t    fe_unit_job,
    input  logic       fe_unit_abort,
    input  logic       stream_hash_valid,
    input  hj_tuple_t  stream_hash_tuple,
    input  logic       stream_hash_last,
    output logic       hash_stream_ready,
    output logic       hash_out_valid,
    output hj_hashed_t hash_out_tuple,
    input  logic       out_hash_ready,
    output logic       hash_fe_idle
);

  localparam int unsigned CrcWidth = 64;
  localparam int unsigned HalfWidth = HjKeyWidth / 2;

  typedef logic [CrcWidth-1:0][HjKeyWidth-1:0] crc_matrix_t;

  typedef struct packed {
    hj_tuple_t tuple;
    logic      last;
  } hash_entry_t;

  // Row j holds the key bits whose XOR is CRC bit j. The message is the key's
  // bytes in memory order, byte 0 first and each byte most significant bit
  // first, so key bit 8*b+i is message bit 8*b+7-i.
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t rows;
    logic [CrcWidth-1:0] crc;
    logic feedback;
    int unsigned message_bit;
    rows = '0;
    for (int key_bit = 0; key_bit < HjKeyWidth; key_bit++) begin
      crc = '0;
      for (int step = 0; step < HjKeyWidth; step++) begin
        message_bit = (step / 8) * 8 + 7 - (step % 8);
        feedback = crc[CrcWidth-1] ^ (message_bit == key_bit);
        crc = {crc[CrcWidth-2:0], 1'b0};
        if (feedback) begin
          crc = crc ^ HjCrcPolynomial;
        end
      end
      for (int row = 0; row < CrcWidth; row++) begin
        rows[row][key_bit] = crc[row];
      end
    end
    return rows;
  endfunction

  localparam crc_matrix_t CrcMatrix = crc_matrix();

  // Input skid
  logic skid_full_q;
  hash_entry_t skid_entry_q;
  logic in_valid;
  hash_entry_t in_entry;
  logic in_take;
  logic skid_fill;
  logic skid_drain;
  logic skid_en;

  // Stage 1, partial sums of each key half
  logic valid_s1;
  hash_entry_t entry_s1;
  logic [CrcWidth-1:0] crc_low_s1;
  logic [CrcWidth-1:0] crc_high_s1;
  logic [CrcWidth-1:0] crc_low;
  logic [CrcWidth-1:0] crc_high;
  logic load_s1;
  logic en_s1;

  // Stage 2, hash and fields
  logic valid_s2;
  hj_hashed_t hashed_s2;
  logic [CrcWidth-1:0] crc;
  logic [HjKeyWidth-1:0] hash_source;
  logic [HjPartitionWidth-1:0] hash_shifted;
  logic [HjPartitionWidth-1:0] partition_mask;
  hj_hashed_t hashed;
  logic en_s2;

  // Stage enables, each stage moves when it is empty or the next one moves
  assign en_s2 = !valid_s2 || out_hash_ready;
  assign en_s1 = !valid_s1 || en_s2;

  // Input skid. The input side sees only the skid's full flag as ready.
  assign hash_stream_ready = !skid_full_q || fe_unit_abort;
  assign in_valid = skid_full_q || stream_hash_valid;
  assign in_entry = skid_full_q ? skid_entry_q : '{
          tuple: stream_hash_tuple,
          last: stream_hash_last
      };
  assign in_take = in_valid && en_s1;
  assign skid_fill = stream_hash_valid && !skid_full_q && !en_s1;
  assign skid_drain = skid_full_q && en_s1;
  assign skid_en = skid_fill || skid_drain || fe_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_full_q <= 1'b0;
    end else if (skid_en) begin
      skid_full_q <= skid_fill && !fe_unit_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_fill) begin
      skid_entry_q <= '{tuple: stream_hash_tuple, last: stream_hash_last};
    end
  end

  // CRC halves
  always_comb begin
    for (int row = 0; row < CrcWidth; row++) begin
      crc_low[row] = ^(in_entry.tuple.key[HalfWidth-1:0] & CrcMatrix[row][HalfWidth-1:0]);
      crc_high[row] = ^(in_entry.tuple.key[HjKeyWidth-1:HalfWidth] &
                        CrcMatrix[row][HjKeyWidth-1:HalfWidth]);
    end
  end

  // Stage 1
  assign load_s1 = in_take && !fe_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (en_s1 || fe_unit_abort) begin
      valid_s1 <= load_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1) begin
      entry_s1 <= in_entry;
      crc_low_s1 <= crc_low;
      crc_high_s1 <= crc_high;
    end
  end

  // Fields
  assign crc = crc_low_s1 ^ crc_high_s1;
  assign hash_source = fe_unit_job.hash_mode ? crc : entry_s1.tuple.key;
  assign hash_shifted = HjPartitionWidth'(hash_source >> fe_unit_job.shift);

  always_comb begin
    for (int index = 0; index < HjPartitionWidth; index++) begin
      partition_mask[index] = (index < int'(fe_unit_job.bits));
    end
  end

  assign hashed.tuple = entry_s1.tuple;
  assign hashed.partition = hash_shifted & partition_mask;
  assign hashed.bucket = crc[HjBucketLsb+:HjBucketWidth];
  assign hashed.tag = crc[HjTagLsb+:HjTagWidth];
  assign hashed.last = entry_s1.last;

  // Stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (en_s2 || fe_unit_abort) begin
      valid_s2 <= valid_s1 && !fe_unit_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (en_s2 && valid_s1) begin
      hashed_s2 <= hashed;
    end
  end

  assign hash_out_valid = valid_s2;
  assign hash_out_tuple = hashed_s2;
  logic unused_job;
  assign unused_job = ^{fe_unit_job.opcode, fe_unit_job.join_kind, fe_unit_job.input_base,
                        fe_unit_job.count, fe_unit_job.skip, fe_unit_job.output_base,
                        fe_unit_job.capacity, fe_unit_job.table_base};

  assign hash_fe_idle = !skid_full_q && !valid_s1 && !valid_s2;

endmodule

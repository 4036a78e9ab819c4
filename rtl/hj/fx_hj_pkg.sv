// Sizes, memory formats and inter-unit records of the hash-join engine
package fx_hj_pkg;

  // Port widths
  localparam int unsigned HjAddrWidth = 48;
  localparam int unsigned HjDataWidth = 256;
  localparam int unsigned HjStrbWidth = 32;
  localparam int unsigned HjIdWidth = 4;
  localparam int unsigned HjLenWidth = 8;
  localparam int unsigned HjLiteAddrWidth = 8;
  localparam int unsigned HjLiteDataWidth = 32;

  // AXI IDs. Each stream of requests keeps one ID, so its responses come back in order.
  localparam logic [HjIdWidth-1:0] HjIdStream = 4'd0;
  localparam logic [HjIdWidth-1:0] HjIdFetch = 4'd1;
  localparam logic [HjIdWidth-1:0] HjIdOutput = 4'd0;
  localparam logic [HjIdWidth-1:0] HjIdCompletion = 4'd1;
  localparam logic [1:0] HjRespOkay = 2'b00;
  localparam logic [1:0] HjBurstIncr = 2'b01;
  localparam logic [2:0] HjBeatSize = 3'd5;

  // Tuples and lines
  localparam int unsigned HjKeyWidth = 64;
  localparam int unsigned HjPayloadWidth = 64;
  localparam int unsigned HjTupleBits = 128;
  localparam int unsigned HjTupleBytes = 16;
  localparam int unsigned HjTuplesPerBeat = 2;
  localparam int unsigned HjLineBytes = 64;
  localparam int unsigned HjLineBits = 512;
  localparam int unsigned HjTuplesPerLine = 4;
  localparam int unsigned HjCountWidth = 32;
  localparam int unsigned HjBurstBeats = 16;
  localparam int unsigned HjReadsInFlight = 4;

  // Descriptor and completion sizes
  localparam int unsigned HjDescBytes = 64;
  localparam int unsigned HjDescBits = 512;
  localparam int unsigned HjCplBytes = 32;
  localparam int unsigned HjCplBits = 256;
  localparam int unsigned HjRingSizeLog2Min = 1;
  localparam int unsigned HjRingSizeLog2Max = 12;
  localparam int unsigned HjRingPtrWidth = 13;

  // Partitioning
  localparam int unsigned HjPartitionBitsMax = 8;
  localparam int unsigned HjPartitions = 256;
  localparam int unsigned HjPartitionWidth = 8;
  localparam int unsigned HjShiftWidth = 6;

  // Table. Bucket and tag are fixed bits of the CRC-64, kept clear of the
  // partition bits that software is told to use (below bit 36).
  localparam int unsigned HjTableTuples = 8192;
  localparam int unsigned HjTupleIndexWidth = 13;
  localparam int unsigned HjBuckets = 4096;
  localparam int unsigned HjBucketWidth = 12;
  localparam int unsigned HjBucketLsb = 52;
  localparam int unsigned HjTagWidth = 16;
  localparam int unsigned HjTagLsb = 36;
  localparam int unsigned HjSlotsPerLine = 8;
  localparam int unsigned HjOverflowLines = 1024;
  localparam int unsigned HjDirectoryLines = HjBuckets + HjOverflowLines;
  localparam int unsigned HjLineIndexWidth = 13;

  // CRC-64 of ECMA-182, not reflected, zero start, no final inversion
  localparam logic [63:0] HjCrcPolynomial = 64'h42F0_E1EB_A9EA_3693;

  typedef enum logic [7:0] {
    HJ_OP_PARTITION = 8'd1,
    HJ_OP_BUILD     = 8'd2,
    HJ_OP_PROBE     = 8'd3
  } hj_opcode_e;

  typedef enum logic [1:0] {
    HJ_JOIN_INNER = 2'd0,
    HJ_JOIN_SEMI  = 2'd1,
    HJ_JOIN_ANTI  = 2'd2
  } hj_join_e;

  typedef enum logic [7:0] {
    HJ_STATUS_OK             = 8'd0,
    HJ_STATUS_INVALID        = 8'd1,
    HJ_STATUS_TABLE_FULL     = 8'd2,
    HJ_STATUS_NO_TABLE       = 8'd3,
    HJ_STATUS_OUTPUT_FULL    = 8'd4,
    HJ_STATUS_COUNT_MISMATCH = 8'd5,
    HJ_STATUS_MEM_ERROR      = 8'd6
  } hj_status_e;

  // Record sizes of the join kinds
  localparam int unsigned HjInnerRecordBytes = 32;
  localparam int unsigned HjHalfRecordBytes = 16;

  // Tuple in memory order: key in bytes 0 to 7, payload in bytes 8 to 15
  typedef struct packed {
    logic [HjPayloadWidth-1:0] payload;
    logic [HjKeyWidth-1:0]     key;
  } hj_tuple_t;

  // Descriptor as stored in the ring, bytes 0 upward from bit 0
  typedef struct packed {
    logic [127:0]             reserved;
    logic [63:0]              table_base;
    logic [31:0]              reserved_capacity;
    logic [31:0]              capacity;
    logic [63:0]              output_base;
    logic [31:0]              skip;
    logic [31:0]              count;
    logic [63:0]              input_base;
    logic [31:0]              user_tag;
    logic [7:0]               shift;
    logic [7:0]               bits;
    logic [7:0]               flags;
    logic [7:0]               opcode;
  } hj_desc_t;

  // Descriptor flags
  localparam int unsigned HjFlagHashMode = 0;
  localparam int unsigned HjFlagJoinLsb = 1;

  // Completion as stored in the ring
  typedef struct packed {
    logic [63:0] reserved_high;
    logic [31:0] reserved_bytes;
    logic [31:0] bytes_written;
    logic [31:0] next_records;
    logic [31:0] tuples;
    logic [7:0]  reserved_flags;
    logic [7:0]  phase;
    logic [7:0]  status;
    logic [7:0]  opcode;
    logic [31:0] user_tag;
  } hj_cpl_t;

  // Decoded job, held by the front end for the whole job
  typedef struct packed {
    hj_opcode_e                  opcode;
    logic                        hash_mode;
    hj_join_e                    join_kind;
    logic [3:0]                  bits;
    logic [HjShiftWidth-1:0]     shift;
    logic [HjAddrWidth-1:0]      input_base;
    logic [HjCountWidth-1:0]     count;
    logic [HjCountWidth-1:0]     skip;
    logic [HjAddrWidth-1:0]      output_base;
    logic [HjCountWidth-1:0]     capacity;
    logic [HjAddrWidth-1:0]      table_base;
  } hj_job_t;

  // One pass over the input, from the front end to the stream unit
  typedef struct packed {
    logic [HjAddrWidth-1:0]  base;
    logic [HjCountWidth-1:0] count;
  } hj_stream_cmd_t;

  // Tuple with its hash fields, out of the hash unit
  typedef struct packed {
    hj_tuple_t                   tuple;
    logic [HjPartitionWidth-1:0] partition;
    logic [HjBucketWidth-1:0]    bucket;
    logic [HjTagWidth-1:0]       tag;
    logic                        last;
  } hj_hashed_t;

  // A 64-byte aligned line write with byte strobes (partitions and partition table)
  typedef struct packed {
    logic [HjAddrWidth-1:0]   addr;
    logic [HjLineBits-1:0]    data;
    logic [HjLineBytes-1:0]   strobe;
  } hj_line_t;

  // A result record, in its low bytes
  typedef struct packed {
    logic [HjDataWidth-1:0] data;
    logic                   inner;
  } hj_record_t;

  // Job results reported to the front end
  typedef struct packed {
    logic [HjCountWidth-1:0] tuples;
    logic                    mismatch;
  } hj_part_result_t;

  typedef struct packed {
    logic [HjCountWidth-1:0] tuples;
    logic [HjCountWidth-1:0] next_records;
    logic                    output_full;
  } hj_table_result_t;

  // Write request of the front end or the output unit to the memory unit
  typedef struct packed {
    logic [HjAddrWidth-1:0] addr;
    logic [HjLenWidth-1:0]  len;
  } hj_write_addr_t;

  typedef struct packed {
    logic [HjDataWidth-1:0] data;
    logic [HjStrbWidth-1:0] strobe;
    logic                   last;
  } hj_write_beat_t;

  typedef struct packed {
    logic [HjAddrWidth-1:0] addr;
    logic [HjLenWidth-1:0]  len;
  } hj_read_addr_t;

  typedef struct packed {
    logic [HjDataWidth-1:0] data;
    logic                   last;
    logic                   error;
  } hj_read_beat_t;

endpackage

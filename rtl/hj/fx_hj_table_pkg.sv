// Layouts of the table unit's RAMs and the records between its parts
package fx_hj_table_pkg;
  import fx_hj_pkg::*;

  // Bucket state: eight register files of 128 rows, four buckets to a row.
  // Bucket bits 11:5 pick the row, 4:2 the file and 1:0 the place in the row.
  localparam int unsigned StateFiles = 8;
  localparam int unsigned StateRows = 128;
  localparam int unsigned BucketsPerRow = 4;
  localparam int unsigned StateFileWidth = 3;
  localparam int unsigned StateRowWidth = 7;
  localparam int unsigned StatePlaceWidth = 2;

  // Tuples of one bucket, 0 to 8,192
  localparam int unsigned BucketCountWidth = HjTupleIndexWidth + 1;
  localparam int unsigned OverflowWidth = 10;
  localparam int unsigned SlotWidth = 32;
  localparam int unsigned SlotIndexWidth = 3;
  localparam int unsigned SlotSpareWidth = SlotWidth - HjTagWidth - HjTupleIndexWidth;

  // Tuple store: two tuples to a 256-bit row
  localparam int unsigned StoreRows = HjTableTuples / 2;
  localparam int unsigned StoreRowWidth = HjTupleIndexWidth - 1;
  localparam int unsigned StoreDataWidth = 2 * HjTupleBits;

  localparam logic [StateRowWidth-1:0] StateLastRow = StateRowWidth'(StateRows - 1);
  localparam logic [HjLineIndexWidth-1:0] OverflowBase = HjLineIndexWidth'(HjBuckets);

  typedef struct packed {
    logic [BucketCountWidth-1:0] count;
    logic [OverflowWidth-1:0]    first;
    logic [OverflowWidth-1:0]    last;
  } hj_bucket_state_t;

  typedef hj_bucket_state_t [BucketsPerRow-1:0] hj_state_row_t;

  typedef struct packed {
    logic [StateFileWidth-1:0] file;
    logic [StateRowWidth-1:0]  row;
  } hj_state_addr_t;

  typedef struct packed {
    logic [StateRowWidth-1:0]   row;
    logic [StateFileWidth-1:0]  file;
    logic [StatePlaceWidth-1:0] place;
  } hj_bucket_fields_t;

  typedef struct packed {
    logic [SlotSpareWidth-1:0]    spare;
    logic [HjTagWidth-1:0]        tag;
    logic [HjTupleIndexWidth-1:0] index;
  } hj_slot_t;

  typedef hj_slot_t [HjSlotsPerLine-1:0] hj_line_slots_t;

  // Build writes, one of each per build tuple at most
  typedef struct packed {
    hj_state_addr_t addr;
    hj_state_row_t  row;
  } hj_state_write_t;

  typedef struct packed {
    logic [SlotIndexWidth-1:0]   bank;
    logic [HjLineIndexWidth-1:0] line;
    hj_slot_t                    slot;
  } hj_slot_write_t;

  typedef struct packed {
    logic [OverflowWidth-1:0] line;
    logic [OverflowWidth-1:0] next;
  } hj_link_write_t;

  typedef struct packed {
    logic [HjTupleIndexWidth-1:0] index;
    hj_tuple_t                    tuple;
  } hj_store_write_t;

  // Probe reads
  typedef struct packed {
    logic [HjLineIndexWidth-1:0] line;
    logic                        link_read;
    logic [OverflowWidth-1:0]    overflow;
  } hj_line_read_t;

endpackage

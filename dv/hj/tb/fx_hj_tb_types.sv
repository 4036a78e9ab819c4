// Records, error counting and the sparse memory image shared by the testbench classes

class fx_hj_report;
  static int unsigned errors;
  static int unsigned max_print = 40;

  static function void error(string msg);
    errors++;
    if (errors <= max_print) $error("%s", msg);
    else if (errors == max_print + 1) $error("further errors not printed");
  endfunction
endclass

class fx_hj_regs;
  static const bit [7:0] Id = 8'h00;
  static const bit [7:0] Ctrl = 8'h04;
  static const bit [7:0] Status = 8'h08;
  static const bit [7:0] IntStatus = 8'h0c;
  static const bit [7:0] IntEnable = 8'h10;
  static const bit [7:0] JobsDone = 8'h14;
  static const bit [7:0] SqBaseLo = 8'h20;
  static const bit [7:0] SqBaseHi = 8'h24;
  static const bit [7:0] SqSize = 8'h28;
  static const bit [7:0] SqTail = 8'h2c;
  static const bit [7:0] SqHead = 8'h30;
  static const bit [7:0] CqBaseLo = 8'h40;
  static const bit [7:0] CqBaseHi = 8'h44;
  static const bit [7:0] CqSize = 8'h48;
  static const bit [7:0] CqHead = 8'h4c;
  static const bit [7:0] CqTail = 8'h50;

  static const bit [31:0] IdValue = 32'h484a_0001;
  static const bit [31:0] Busy = 32'h1;
  static const bit [31:0] FetchError = 32'h2;
  static const bit [31:0] CplError = 32'h4;
  static const bit [31:0] TableValid = 32'h8;
  static const bit [31:0] EnableRefused = 32'h10;
endclass

typedef enum bit [7:0] {
  StatusOk = 0,
  StatusInvalid = 1,
  StatusTableFull = 2,
  StatusNoTable = 3,
  StatusOutputFull = 4,
  StatusCountMismatch = 5,
  StatusMemError = 6
} fx_hj_status_e;

// Descriptor and completion with byte 0 in the low bits, as in memory
typedef struct packed {
  bit [127:0] reserved_tail;
  bit [63:0]  table_base;
  bit [31:0]  reserved_word;
  bit [31:0]  capacity;
  bit [63:0]  output_base;
  bit [31:0]  skip;
  bit [31:0]  count;
  bit [63:0]  input_base;
  bit [31:0]  user_tag;
  bit [7:0]   shift;
  bit [7:0]   bits;
  bit [7:0]   flags;
  bit [7:0]   opcode;
} fx_hj_desc_t;

typedef struct packed {
  bit [95:0] reserved_tail;
  bit [31:0] bytes_written;
  bit [31:0] next_records;
  bit [31:0] tuples;
  bit [7:0]  reserved_byte;
  bit [7:0]  phase;
  bit [7:0]  status;
  bit [7:0]  opcode;
  bit [31:0] user_tag;
} fx_hj_cpl_t;

typedef struct {
  bit [47:0] lo;
  bit [47:0] hi;
} fx_hj_range_t;

function automatic bit [511:0] fx_hj_pack_desc(fx_hj_desc_t d);
  return d;
endfunction

function automatic fx_hj_cpl_t fx_hj_unpack_cpl(bit [255:0] data);
  return data;
endfunction

function automatic bit [255:0] fx_hj_pack_cpl(fx_hj_cpl_t c);
  return c;
endfunction

function automatic string fx_hj_cpl_string(fx_hj_cpl_t c);
  return $sformatf("tag 0x%08h op %0d status %0d phase %0d tuples %0d next %0d bytes %0d", c.user_tag,
                   c.opcode, c.status, c.phase, c.tuples, c.next_records, c.bytes_written);
endfunction

function automatic string fx_hj_desc_string(fx_hj_desc_t d);
  return $sformatf("op %0d flags 0x%02h bits %0d shift %0d tag 0x%08h in 0x%0h count %0d skip %0d out 0x%0h cap %0d table 0x%0h",
                   d.opcode, d.flags, d.bits, d.shift, d.user_tag, d.input_base, d.count, d.skip,
                   d.output_base, d.capacity, d.table_base);
endfunction

// Byte-addressed memory kept as 32-byte beats
class fx_hj_mem_image;
  bit [255:0] beats[bit [42:0]];

  function bit [255:0] get_beat(bit [47:0] addr);
    return beats.exists(addr[47:5]) ? beats[addr[47:5]] : '0;
  endfunction

  function void set_beat(bit [47:0] addr, bit [255:0] data);
    beats[addr[47:5]] = data;
  endfunction

  function void write_strobed(bit [47:0] addr, bit [255:0] data, bit [31:0] strobe);
    bit [255:0] beat;
    if (strobe == 0) return;
    beat = get_beat(addr);
    for (int b = 0; b < 32; b++) if (strobe[b]) beat[8*b +: 8] = data[8*b +: 8];
    set_beat(addr, beat);
  endfunction

  function bit [7:0] get_byte(bit [47:0] addr);
    return get_beat(addr)[8*addr[4:0] +: 8];
  endfunction

  function void set_byte(bit [47:0] addr, bit [7:0] value);
    bit [255:0] beat = get_beat(addr);
    beat[8*addr[4:0] +: 8] = value;
    set_beat(addr, beat);
  endfunction

  // A tuple or a half record sits in one half of a beat
  function bit [127:0] get_tuple(bit [47:0] addr);
    return get_beat(addr)[128*addr[4] +: 128];
  endfunction

  function void set_tuple(bit [47:0] addr, bit [127:0] value);
    bit [255:0] beat = get_beat(addr);
    beat[128*addr[4] +: 128] = value;
    set_beat(addr, beat);
  endfunction

  function bit [63:0] get_u64(bit [47:0] addr);
    return get_beat(addr)[64*addr[4:3] +: 64];
  endfunction

  function void set_u64(bit [47:0] addr, bit [63:0] value);
    bit [255:0] beat = get_beat(addr);
    beat[64*addr[4:3] +: 64] = value;
    set_beat(addr, beat);
  endfunction

  function void copy_range(fx_hj_mem_image from, bit [47:0] lo, bit [47:0] hi);
    for (bit [47:0] a = lo; a < hi; a++) begin
      if (a[4:0] == 0 && a + 32 <= hi) begin
        set_beat(a, from.get_beat(a));
        a += 31;
      end else begin
        set_byte(a, from.get_byte(a));
      end
    end
  endfunction
endclass

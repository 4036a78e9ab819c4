// One job as software posts it, with what the memory port saw of it

class fx_hj_job;
  fx_hj_desc_t desc;
  int unsigned slot;
  longint unsigned serial;

  // Input change applied at the first beat of the partition table write
  bit [47:0] change_addr[$];
  bit [127:0] change_tuple[$];
  bit changed;
  bit lost;

  // Memory port events, in cycles
  longint unsigned fetch_last_beat;
  longint unsigned first_read = 0;
  longint unsigned last_read_beat;
  longint unsigned table_first_aw = 0;
  longint unsigned pass2_first_read = 0;
  longint unsigned last_pass1_beat;
  longint unsigned first_write_beat = 0;
  longint unsigned last_write_beat;
  longint unsigned cpl_aw;
  int unsigned reads;
  int unsigned read_beats;
  longint unsigned beats_asked;
  int unsigned writes;
  int unsigned write_beats;
  int unsigned table_beats_pending;
  bit table_seen;
  bit read_error_seen;
  int unsigned reads_behind_error;
  bit write_error_seen;

  // Completion as written
  bit cpl_seen;
  bit [255:0] cpl_data;
  bit cpl_error;
  longint unsigned cpl_number;
  bit [47:0] cpl_addr;
  int unsigned cq_log;

  fx_hj_outcome outcome;

  function new(fx_hj_desc_t desc);
    this.desc = desc;
  endfunction

  // Byte ranges the job may write with strobes set
  function void write_regions(ref fx_hj_range_t regions[$]);
    fx_hj_range_t r;
    if (desc.opcode == 1) begin
      r.lo = desc.output_base[47:0];
      r.hi = r.lo + 64'(desc.count) * 16;
      regions.push_back(r);
      r.lo = desc.table_base[47:0];
      r.hi = r.lo + (64'd8 << desc.bits[3:0]);
      regions.push_back(r);
    end else if (desc.opcode == 3) begin
      r.lo = desc.output_base[47:0];
      r.hi = r.lo + desc.capacity;
      regions.push_back(r);
    end
  endfunction

  function bit in_table_lines(bit [47:0] addr);
    bit [47:0] lo = desc.table_base[47:0];
    bit [47:0] hi = lo + (((64'd8 << desc.bits[3:0]) + 63) & ~64'd63);
    return desc.opcode == 1 && addr >= lo && addr < hi;
  endfunction
endclass

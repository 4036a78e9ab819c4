// Transaction-level model of the engine's jobs

// Address ranges that answer with an error response, [lo, hi)
class fx_hj_error_rules;
  fx_hj_range_t input_reads[$];
  fx_hj_range_t output_writes[$];
  fx_hj_range_t fetch_reads[$];
  fx_hj_range_t cpl_writes[$];

  static function bit overlaps(fx_hj_range_t list[$], bit [47:0] lo, bit [47:0] hi);
    foreach (list[i]) if (lo < list[i].hi && hi > list[i].lo) return 1;
    return 0;
  endfunction

  static function fx_hj_range_t range(bit [47:0] lo, bit [47:0] hi);
    fx_hj_range_t r;
    r.lo = lo;
    r.hi = hi;
    return r;
  endfunction

  function void clear();
    input_reads.delete();
    output_writes.delete();
    fetch_reads.delete();
    cpl_writes.delete();
  endfunction
endclass

// What a job must report and leave in memory
class fx_hj_outcome;
  fx_hj_cpl_t cpl;
  fx_hj_range_t exact[$];
  fx_hj_range_t undefined[$];
  bit touches_memory;
endclass

class fx_hj_ref_model;
  static const bit [63:0] Polynomial = 64'h42f0_e1eb_a9ea_3693;
  static const int unsigned TableTuples = 8192;

  bit [63:0] crc_table[256];
  bit [63:0] inverse_pivot_value[64];
  bit [63:0] inverse_pivot_key[64];

  // Table: build payloads of each key in build order
  bit table_valid;
  bit [63:0] table_payloads[bit [63:0]][$];
  int unsigned table_tuples;

  fx_hj_error_rules rules;

  function new(fx_hj_error_rules rules);
    this.rules = rules;
    for (int b = 0; b < 256; b++) begin
      bit [63:0] crc = 64'(b) << 56;
      for (int i = 0; i < 8; i++) crc = crc[63] ? (crc << 1) ^ Polynomial : crc << 1;
      crc_table[b] = crc;
    end
    build_inverse();
  endfunction

  // CRC-64/ECMA-182 of the key's bytes in memory order, most significant bit first
  function bit [63:0] crc64(bit [63:0] key);
    bit [63:0] crc = 0;
    for (int i = 0; i < 8; i++) crc = (crc << 8) ^ crc_table[crc[63:56] ^ key[8*i +: 8]];
    return crc;
  endfunction

  function bit [63:0] crc_bytes(byte unsigned data[$]);
    bit [63:0] crc = 0;
    foreach (data[i]) crc = (crc << 8) ^ crc_table[crc[63:56] ^ data[i]];
    return crc;
  endfunction

  // The CRC is linear over GF(2), so we keep a reduced basis of (crc, key)
  // pairs and read a key for any wanted hash off it.
  local function void build_inverse();
    bit [63:0] value[64];
    bit [63:0] key[64];
    bit used[64];
    for (int i = 0; i < 64; i++) begin
      key[i] = 64'd1 << i;
      value[i] = crc64(key[i]);
      used[i] = 0;
    end
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      int pick = -1;
      for (int i = 0; i < 64; i++) if (!used[i] && value[i][bit_index]) begin pick = i; break; end
      if (pick < 0) $fatal(1, "CRC-64 is not invertible at bit %0d", bit_index);
      used[pick] = 1;
      for (int i = 0; i < 64; i++)
        if (i != pick && value[i][bit_index]) begin
          value[i] ^= value[pick];
          key[i] ^= key[pick];
        end
      inverse_pivot_value[bit_index] = value[pick];
      inverse_pivot_key[bit_index] = key[pick];
    end
  endfunction

  function bit [63:0] key_for_crc(bit [63:0] hash);
    bit [63:0] remaining = hash;
    bit [63:0] key = 0;
    for (int b = 63; b >= 0; b--)
      if (remaining[b]) begin
        remaining ^= inverse_pivot_value[b];
        key ^= inverse_pivot_key[b];
      end
    return key;
  endfunction

  function bit [11:0] bucket_of(bit [63:0] key);
    bit [63:0] h = crc64(key);
    return h[63:52];
  endfunction

  // Known answers of the CRC and of its inverse
  function int unsigned self_check();
    int unsigned bad = 0;
    byte unsigned ascii[$] = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    bit [63:0] keys[4] = '{64'h0, 64'h1, 64'h0123_4567_89ab_cdef, 64'hffff_ffff_ffff_ffff};
    bit [63:0] crcs[4] = '{64'h0, 64'h6e4d_3e59_3561_ee88, 64'h8014_0022_c009_4b49, 64'hfcac_bebd_5931_a992};
    if (crc_bytes(ascii) != 64'h6c40_df5f_0b49_7347) begin
      bad++;
      fx_hj_report::error($sformatf("model CRC of 123456789 is 0x%016h", crc_bytes(ascii)));
    end
    foreach (keys[i]) if (crc64(keys[i]) != crcs[i]) begin
      bad++;
      fx_hj_report::error($sformatf("model CRC of 0x%016h is 0x%016h, not 0x%016h", keys[i], crc64(keys[i]), crcs[i]));
    end
    repeat (64) begin
      bit [63:0] h = {$urandom, $urandom};
      if (crc64(key_for_crc(h)) != h) begin
        bad++;
        fx_hj_report::error($sformatf("model CRC inverse fails for 0x%016h", h));
      end
    end
    return bad;
  endfunction

  function void reset();
    table_valid = 0;
    table_payloads.delete();
    table_tuples = 0;
  endfunction

  static function int unsigned record_bytes(fx_hj_desc_t d);
    return d.flags[2:1] == 0 ? 32 : 16;
  endfunction

  // The input base is 16-byte aligned, the output and table bases 64-byte
  static function bit addr_bad(bit [63:0] addr, int unsigned align = 64);
    return (addr & 64'(align - 1)) != 0 || addr[63:48] != 0;
  endfunction

  // Checks made from the descriptor alone, in the order of precedence
  static function fx_hj_status_e decode_status(fx_hj_desc_t d);
    case (d.opcode)
      1: begin
        if (addr_bad(d.input_base, 16) || addr_bad(d.output_base) || addr_bad(d.table_base)) return StatusInvalid;
        if (d.bits < 1 || d.bits > 8 || int'(d.shift) + int'(d.bits) > 64) return StatusInvalid;
      end
      2: begin
        if (addr_bad(d.input_base, 16)) return StatusInvalid;
        if (d.count > TableTuples) return StatusTableFull;
      end
      3: begin
        if (addr_bad(d.input_base, 16) || addr_bad(d.output_base)) return StatusInvalid;
        if (d.flags[2:1] == 3 || d.capacity < record_bytes(d)) return StatusInvalid;
      end
      default: return StatusInvalid;
    endcase
    return StatusOk;
  endfunction

  // Beats that hold tuples [first, first + count) of the job's input
  static function fx_hj_range_t tuple_beats(fx_hj_desc_t d, longint unsigned first, longint unsigned count);
    fx_hj_range_t r;
    bit [47:0] lo = d.input_base[47:0] + 16 * first;
    r.lo = lo & ~48'h1f;
    r.hi = count == 0 ? r.lo : (lo + 16 * count + 31) & ~48'h1f;
    return r;
  endfunction

  static function fx_hj_range_t input_beats(fx_hj_desc_t d);
    return tuple_beats(d, 0, d.count);
  endfunction

  function bit [7:0] partition_of(fx_hj_desc_t d, bit [63:0] key);
    bit [63:0] h = d.flags[0] ? crc64(key) : key;
    h = h >> d.shift;
    return 8'(h & ((64'd1 << d.bits) - 1));
  endfunction

  // Records of one probe tuple, before skip and capacity
  function int unsigned records_of(fx_hj_desc_t d, bit [63:0] key);
    int unsigned found = table_payloads.exists(key) ? table_payloads[key].size() : 0;
    case (d.flags[2:1])
      0: return found;
      1: return found != 0;
      default: return found == 0;
    endcase
  endfunction

  function bit [255:0] record(fx_hj_desc_t d, bit [127:0] probe, int unsigned index);
    if (d.flags[2:1] == 0) return {64'd0, probe[127:64], table_payloads[probe[63:0]][index], probe[63:0]};
    return {128'd0, probe};
  endfunction

  // Runs one job against memory image mem, which it updates with the job's
  // defined writes. The input change of a COUNT_MISMATCH run is applied
  // between the passes.
  function fx_hj_outcome run(fx_hj_desc_t d, fx_hj_mem_image mem, bit [47:0] change_addr[$] = {},
                            bit [127:0] change_tuple[$] = {});
    fx_hj_outcome e = new();
    fx_hj_status_e status = decode_status(d);
    fx_hj_range_t in = input_beats(d);
    bit read_error = d.count != 0 && fx_hj_error_rules::overlaps(rules.input_reads, in.lo, in.hi);

    e.cpl = '0;
    e.cpl.user_tag = d.user_tag;
    e.cpl.opcode = d.opcode;
    if (d.opcode == 3 && status == StatusOk && !table_valid) status = StatusNoTable;
    if (d.opcode == 2 && status != StatusOk) reset();
    e.cpl.status = status;
    if (status != StatusOk) return e;
    e.touches_memory = 1;

    case (d.opcode)
      1: run_partition(d, mem, e, read_error, change_addr, change_tuple);
      2: begin
        reset();
        if (read_error) begin
          e.cpl.status = StatusMemError;
        end else begin
          for (int unsigned i = 0; i < d.count; i++) begin
            bit [127:0] t = mem.get_tuple(d.input_base + 16 * i);
            table_payloads[t[63:0]].push_back(t[127:64]);
          end
          table_tuples = d.count;
          table_valid = 1;
          e.cpl.tuples = d.count;
        end
      end
      3: run_probe(d, mem, e, read_error);
    endcase
    return e;
  endfunction

  local function void run_partition(fx_hj_desc_t d, fx_hj_mem_image mem, fx_hj_outcome e, bit read_error,
                                    bit [47:0] change_addr[$], bit [127:0] change_tuple[$]);
    int unsigned parts = 1 << d.bits;
    int unsigned counts[256];
    int unsigned starts[256];
    int unsigned placed[256];
    int unsigned sum = 0;
    int unsigned total = 0;
    bit mismatch = 0;
    fx_hj_range_t out = fx_hj_error_rules::range(d.output_base, d.output_base + 64'(d.count) * 16);
    fx_hj_range_t table_range = fx_hj_error_rules::range(d.table_base, d.table_base + 8 * parts);
    bit write_error = fx_hj_error_rules::overlaps(rules.output_writes, out.lo, out.hi) ||
                      fx_hj_error_rules::overlaps(rules.output_writes, table_range.lo, table_range.hi);

    if (read_error || write_error) begin
      e.cpl.status = StatusMemError;
      e.undefined.push_back(out);
      e.undefined.push_back(table_range);
      foreach (change_addr[i]) mem.set_tuple(change_addr[i], change_tuple[i]);
      return;
    end

    // First pass and table
    for (int unsigned i = 0; i < d.count; i++) begin
      bit [7:0] p = partition_of(d, mem.get_u64(d.input_base + 16 * i));
      counts[p]++;
    end
    for (int p = 0; p < parts; p++) begin
      starts[p] = sum;
      sum += counts[p];
      mem.set_u64(d.table_base + 8 * p, {counts[p], starts[p]});
    end
    e.exact.push_back(table_range);

    foreach (change_addr[i]) mem.set_tuple(change_addr[i], change_tuple[i]);

    // Second pass
    for (int unsigned i = 0; i < d.count; i++) begin
      bit [127:0] t = mem.get_tuple(d.input_base + 16 * i);
      bit [7:0] p = partition_of(d, t[63:0]);
      if (placed[p] < counts[p]) begin
        mem.set_tuple(d.output_base + 16 * (starts[p] + placed[p]), t);
        placed[p]++;
        total++;
      end else begin
        mismatch = 1;
      end
    end
    e.cpl.tuples = total;
    if (mismatch) begin
      e.cpl.status = StatusCountMismatch;
      e.undefined.push_back(out);
    end else begin
      e.exact.push_back(out);
    end
  endfunction

  // A PROBE uses its tuples up to the one it stops at, so an error on a
  // read of the tuples after that one is ignored
  local function void run_probe(fx_hj_desc_t d, fx_hj_mem_image mem, fx_hj_outcome e, bit read_error);
    int unsigned size = record_bytes(d);
    longint unsigned written = 0;
    fx_hj_range_t buffer = fx_hj_error_rules::range(d.output_base, d.output_base + d.capacity);
    fx_hj_range_t wrote;
    fx_hj_range_t used;
    fx_hj_range_t unused;
    bit [47:0] record_addr[$];
    bit [255:0] record_data[$];
    bit stopped = 0;

    for (int unsigned i = 0; i < d.count && !stopped; i++) begin
      bit [127:0] t = mem.get_tuple(d.input_base + 16 * i);
      int unsigned n = records_of(d, t[63:0]);
      int unsigned first = (i == 0) ? ((d.skip < n) ? d.skip : n) : 0;
      for (int unsigned r = first; r < n; r++) begin
        if (written + size > d.capacity) begin
          e.cpl.status = StatusOutputFull;
          e.cpl.tuples = i;
          e.cpl.next_records = r;
          stopped = 1;
          break;
        end
        record_addr.push_back(d.output_base + written);
        record_data.push_back(record(d, t, r));
        written += size;
      end
    end
    if (!stopped) e.cpl.tuples = d.count;
    e.cpl.bytes_written = written;

    // Read errors
    if (read_error) begin
      used = tuple_beats(d, 0, stopped ? e.cpl.tuples + 1 : d.count);
      unused = tuple_beats(d, stopped ? e.cpl.tuples + 1 : d.count, stopped ? d.count - e.cpl.tuples - 1 : 0);
      read_error = fx_hj_error_rules::overlaps(rules.input_reads, used.lo, used.hi);
      // A burst can hold the last used tuple and later ones, so a test keeps
      // an ignored error out of that tuple's 4 KiB page
      if (!read_error && unused.hi > unused.lo &&
          fx_hj_error_rules::overlaps(rules.input_reads, unused.lo, (used.hi + 4095) & ~48'hfff))
        fx_hj_report::error($sformatf("PROBE tag 0x%08h: a read error after its stop shares a 4 KiB page with the last tuple used",
                                      d.user_tag));
    end

    wrote = fx_hj_error_rules::range(d.output_base, d.output_base + written);
    if (read_error || written != 0 && fx_hj_error_rules::overlaps(rules.output_writes, wrote.lo, wrote.hi)) begin
      e.cpl = '0;
      e.cpl.user_tag = d.user_tag;
      e.cpl.opcode = d.opcode;
      e.cpl.status = StatusMemError;
      e.undefined.push_back(buffer);
      return;
    end

    foreach (record_addr[i])
      if (size == 32) mem.set_beat(record_addr[i], record_data[i]);
      else mem.set_tuple(record_addr[i], record_data[i][127:0]);
    e.exact.push_back(buffer);
  endfunction

  // Every record of a PROBE from its first tuple, with no skip and no capacity
  function void all_records(fx_hj_desc_t d, fx_hj_mem_image mem, ref bit [255:0] records[$]);
    for (int unsigned i = 0; i < d.count; i++) begin
      bit [127:0] t = mem.get_tuple(d.input_base + 16 * i);
      int unsigned n = records_of(d, t[63:0]);
      for (int unsigned r = 0; r < n; r++) records.push_back(record(d, t, r));
    end
  endfunction
endclass

// Models and pass descriptions of the stream unit testbench
package tb_fx_hj_stream_pkg;
  import fx_hj_pkg::*;

  localparam int unsigned BeatBytes = 32;
  localparam int unsigned PageBytes = 4096;

  typedef enum int {
    PASS_NORMAL,
    PASS_ERROR,
    PASS_ABORT,
    PASS_RESET
  } pass_kind_e;

  // One input word of the memory model: a mix of its address and the salt
  function automatic logic [63:0] memory_word(logic [HjAddrWidth-1:0] addr, logic [63:0] salt);
    logic [63:0] z;
    z = {16'd0, addr[HjAddrWidth-1:3], 3'd0} ^ salt;
    z = z + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Keys repeat from a small set now and then, so equal keys meet equal hashes
  function automatic hj_tuple_t memory_tuple(logic [HjAddrWidth-1:0] addr, logic [63:0] salt);
    hj_tuple_t tuple;
    logic [63:0] key_word;
    key_word = memory_word(addr, salt);
    tuple.key = (key_word[63:60] == 4'hF) ? {56'd0, key_word[7:0]} : key_word;
    tuple.payload = memory_word(addr + 8, salt);
    return tuple;
  endfunction

  function automatic logic [HjDataWidth-1:0] memory_beat(logic [HjAddrWidth-1:0] addr,
                                                         logic [63:0] salt);
    return {memory_tuple(addr + 16, salt), memory_tuple(addr, salt)};
  endfunction

  // Bitwise CRC-64/ECMA-182 over a byte string, most significant bit first
  function automatic logic [63:0] crc64_bytes(byte unsigned data[]);
    logic [63:0] crc;
    logic feedback;
    crc = '0;
    foreach (data[index]) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        feedback = crc[63] ^ data[index][bit_index];
        crc = crc << 1;
        if (feedback) crc = crc ^ HjCrcPolynomial;
      end
    end
    return crc;
  endfunction

  function automatic logic [63:0] crc64_key(logic [63:0] key);
    byte unsigned data[];
    data = new[8];
    for (int index = 0; index < 8; index++) data[index] = key[8*index+:8];
    return crc64_bytes(data);
  endfunction

  // Expected hash fields of one tuple
  function automatic hj_hashed_t expected_hashed(hj_tuple_t tuple, logic hash_mode,
                                                 logic [3:0] bits, logic [5:0] shift, logic last);
    hj_hashed_t hashed;
    logic [63:0] crc;
    logic [63:0] source;
    crc = crc64_key(tuple.key);
    source = hash_mode ? crc : tuple.key;
    hashed.tuple = tuple;
    hashed.partition = HjPartitionWidth'((source >> shift) & ((64'd1 << bits) - 1));
    hashed.bucket = crc[63:52];
    hashed.tag = crc[51:36];
    hashed.last = last;
    return hashed;
  endfunction

  // One pass and its environment
  class stream_pass;
    rand int unsigned count;
    rand int unsigned base_page;
    rand int unsigned base_block;
    rand int unsigned base_tuple;
    rand bit hash_mode;
    rand int unsigned bits;
    rand int unsigned shift;
    rand pass_kind_e kind;
    rand int unsigned error_beat;
    rand int unsigned stop_cycle;
    rand int unsigned ar_ready_pct;
    rand int unsigned out_ready_pct;
    rand int unsigned beat_gap_pct;
    rand int unsigned latency_extra;
    rand int unsigned size_roll;
    rand int unsigned base_roll;
    rand int unsigned kind_roll;
    rand int unsigned ready_roll;
    logic [63:0] salt;

    // Weighted choices go through a roll, which every solver handles
    constraint c_rolls {
      size_roll < 100;
      base_roll < 100;
      kind_roll < 100;
      ready_roll < 100;
    }
    constraint c_count {
      (size_roll < 3) -> count == 0;
      (size_roll >= 3 && size_roll < 7) -> count == 1;
      (size_roll >= 7 && size_roll < 37) -> count inside {[2 : 40]};
      (size_roll >= 37 && size_roll < 82) -> count inside {[41 : 600]};
      (size_roll >= 82) -> count inside {[601 : 3000]};
    }
    constraint c_base {
      base_page < 1 << 20;
      base_block < 64;
      base_tuple < 4;
      (base_roll < 50) -> base_block >= 56;
    }
    constraint c_hash {
      bits inside {[1 : 8]};
      shift < 64;
      shift + bits <= 64;
    }
    constraint c_kind {
      (kind_roll < 70) -> kind == PASS_NORMAL;
      (kind_roll >= 70 && kind_roll < 82) -> kind == PASS_ERROR;
      (kind_roll >= 82 && kind_roll < 94) -> kind == PASS_ABORT;
      (kind_roll >= 94) -> kind == PASS_RESET;
      (kind != PASS_NORMAL) -> count >= 2;
      (kind == PASS_ERROR) -> error_beat < (count + base_tuple % 2 + 1) / 2;
      stop_cycle < 4 * count + 100;
    }
    constraint c_environment {
      ar_ready_pct inside {[30 : 100]};
      out_ready_pct inside {[20 : 100]};
      (ready_roll < 30) -> out_ready_pct == 100;
      beat_gap_pct inside {[0 : 40]};
      latency_extra inside {[0 : 40]};
    }

    function void post_randomize();
      salt = {$urandom(), $urandom()};
    endfunction

    // The base is 16-byte aligned, so the first tuple can sit in the high
    // half of its beat
    function logic [HjAddrWidth-1:0] base();
      return HjAddrWidth'(base_page) * PageBytes + base_block * 64 + base_tuple * HjTupleBytes;
    endfunction

    function logic [HjAddrWidth-1:0] first_beat();
      return base() & ~HjAddrWidth'(BeatBytes - 1);
    endfunction

    // Beats that hold the bytes from the base to the end of the last tuple
    function int unsigned beats();
      logic [HjAddrWidth-1:0] last_byte;
      if (count == 0) return 0;
      last_byte = base() + HjAddrWidth'(count) * HjTupleBytes - 1;
      return int'((last_byte / BeatBytes) - (base() / BeatBytes)) + 1;
    endfunction

    // Tuples that lie in the beats before the given one
    function int unsigned tuples_before(int unsigned beat);
      int unsigned tuples;
      if (beat == 0) return 0;
      tuples = 2 * beat - int'(base() % BeatBytes) / HjTupleBytes;
      return (tuples > count) ? count : tuples;
    endfunction
  endclass

  // An accepted read and the cycle its first beat may return
  typedef struct {
    logic [HjAddrWidth-1:0] addr;
    int unsigned beats;
    longint unsigned due;
  } read_burst_t;

endpackage

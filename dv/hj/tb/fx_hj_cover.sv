// Cover points of the verification plan as the testbench classes see them

typedef enum bit [7:0] {
  CoverSharedBlock = 1,
  CoverFetchDuringJob,
  CoverDoorbellDuringJob,
  CoverHeadWriteFullRing,
  CoverClearMeetsSet,
  CoverDisableDuringFetch,
  CoverEnableRefused,
  CoverBuildFullTable,
  CoverProbeExactFill,
  CoverTupleOverBuffer,
  CoverSkipPastRecords,
  CoverPartitionMaxBits,
  CoverPartitionTopBit,
  CoverCountZero,
  CoverSubmissionFull,
  CoverCompletionFull,
  CoverPhaseWrap,
  CoverReadBurstMax,
  CoverWriteBurstMax,
  CoverReadPageEnd,
  CoverWritePageEnd,
  CoverSizeClamped,
  CoverFullThenError,
  CoverInputHighHalf
} fx_hj_cover_e;

class fx_hj_cover;
  static fx_hj_cover points;

  bit [7:0] cases[$];
  bit [7:0] pairs[$];
  longint unsigned hits[bit [7:0]];

  // Blocks written by the running job: strobes of each 64-byte block and
  // the burst that last wrote it
  bit [63:0] block_strobes[bit [41:0]];
  longint unsigned block_burst[bit [41:0]];
  bit job_running;
  longint unsigned burst;
  int unsigned fetches;

  static function fx_hj_cover shared();
    if (points == null) points = new();
    return points;
  endfunction

  static function void hit(fx_hj_cover_e what);
    fx_hj_cover c = shared();
    c.cases.push_back(what);
    if (c.hits.exists(what)) c.hits[what]++;
    else c.hits[what] = 1;
  endfunction

  static function void pair(bit [7:0] opcode, bit [7:0] status);
    fx_hj_cover c = shared();
    bit [3:0] op = (opcode >= 1 && opcode <= 3) ? opcode[3:0] : 4'd0;
    c.pairs.push_back({op, status[3:0]});
  endfunction

  // Job boundaries as the memory port shows them
  static function void job_begins();
    fx_hj_cover c = shared();
    c.job_running = 1;
    c.block_strobes.delete();
    c.block_burst.delete();
  endfunction

  static function void job_ends();
    fx_hj_cover c = shared();
    c.job_running = 0;
  endfunction

  static function void fetches_now(int unsigned count);
    fx_hj_cover c = shared();
    c.fetches = count;
  endfunction

  static function bit running();
    return shared().job_running;
  endfunction

  // A job beat whose strobes meet no strobe of another burst in its block
  static function void job_beat(bit [47:0] addr, bit [31:0] strobe, bit first);
    fx_hj_cover c = shared();
    bit [41:0] block = addr[47:6];
    bit [63:0] mask = addr[5] ? {strobe, 32'd0} : {32'd0, strobe};
    if (first) c.burst++;
    if (strobe == 0) return;
    if (c.block_strobes.exists(block)) begin
      if (c.block_burst[block] != c.burst && (c.block_strobes[block] & mask) == 0) hit(CoverSharedBlock);
      c.block_strobes[block] |= mask;
    end else begin
      c.block_strobes[block] = mask;
    end
    c.block_burst[block] = c.burst;
  endfunction

  static function void report();
    fx_hj_cover c = shared();
    int unsigned missed = 0;
    for (int what = CoverSharedBlock; what <= CoverInputHighHalf; what++)
      if (!c.hits.exists(what)) missed++;
    $display("cover points of the plan hit in this run: %0d of %0d", CoverInputHighHalf - missed,
             CoverInputHighHalf);
  endfunction
endclass

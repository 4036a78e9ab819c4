Hash-join engine verification
=============================

The top-level testbench drives the hash-join engine only through its ports.
Register accesses go through an AXI4-Lite driver, and every transaction of the
memory port is answered by a memory model that holds host memory in a sparse
array of 32-byte beats. Software is played by a ring agent, which writes
descriptors into the submission ring, rings the doorbell, finds completions by
their phase bit and hands entries back through ``CQ_HEAD``. Expected results
come only from a transaction-level reference model written from the
interface specification, so no value is taken from the design.

The testbench is written in plain SystemVerilog classes and lives in
``dv/hj/tb``. ``dv/hj/tb/tb.f`` lists its files, the top is ``tb_fx_hj_top``
and the test is chosen with ``+TEST=<name>``. ``make hj-top-<name>`` runs a
test on each seed of ``TOP_SEEDS`` (1 and 2) and leaves its logs in
``build/hj/top/<name>``. A run passes when the simulator exits with 0 and the
log holds a line that starts with ``PASSED``. The log ends with ``FAILED`` and
the error and assertion counts otherwise, and a cycle watchdog (3,000,000
cycles, ``+MAX_CYCLES``) fails a run that hangs.

Components
----------

.. list-table::
   :header-rows: 1

   * - Class
     - File
     - Role
   * - ``fx_hj_axi_mem``
     - ``fx_hj_axi_mem.sv``
     - AXI4 subordinate and host memory, error injection, the port rules of
       each job, event times for the target runs
   * - ``fx_hj_axil_driver``
     - ``fx_hj_axil_driver.sv``
     - Register reads and writes, one at a time, response checked
   * - ``fx_hj_ring_agent``
     - ``fx_hj_ring_agent.sv``
     - Ring set-up and enable, posting, doorbells, completion pick-up by
       phase, ``CQ_HEAD`` return, optional hold of ``CQ_HEAD``
   * - ``fx_hj_ref_model``
     - ``fx_hj_ref_model.sv``
     - CRC-64, decode and statuses, PARTITION, BUILD and PROBE
   * - ``fx_hj_scoreboard``
     - ``fx_hj_scoreboard.sv``
     - Completion checks in completion order, the expected memory image and
       its comparison with host memory
   * - ``fx_hj_job``
     - ``fx_hj_job.sv``
     - A posted job, the memory events seen for it, its completion
   * - ``fx_hj_env``, tests
     - ``fx_hj_env.sv``, ``fx_hj_tests*.sv``
     - Reset, buffer allocation, relations, the final verdict
   * - port bundles
     - ``fx_hj_tb_if.sv``
     - Concurrent assertions on both ports

Memory model
------------

The memory answers after a fixed latency that stands for 150 ns at 400 MHz.
Random extra delays, ready and valid gaps and error ranges are set per test.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Read latency
     - 60 cycles from the AR handshake to the first beat of the burst
   * - Write response latency
     - 60 cycles from the last W beat to ``bvalid``
   * - Extra delay
     - 0 to ``extra_delay_max`` cycles on a share ``extra_delay_pct`` of
       transactions (random mix: up to 80 cycles on up to 40%)
   * - Backpressure
     - ``arready``, ``awready`` and ``wready`` each high with probability
       ``*_ready_pct``, and ``rvalid`` and ``bvalid`` offered with the same
       probability (random mix: 40% to 95%, or none in a quarter of rounds)
   * - Order across IDs
     - Each read beat and each write response is taken from an ID chosen at
       random among those whose head is due, so responses on IDs 0 and 1 are
       reordered and read data of the two IDs interleave
   * - Error injection
     - Byte ranges for input reads, job writes, descriptor fetches and
       completion writes. A read burst that overlaps one answers ``SLVERR`` on
       every beat, and a write burst that overlaps one is not stored and
       answers ``SLVERR``
   * - Reset
     - Everything outstanding is dropped while the block is in reset, so no
       response crosses a reset

Target runs keep the latency and turn every delay and gap off.

Reference model
---------------

The model takes each job in completion order and runs it on its own copy of
host memory, which starts with every byte the test wrote and then receives
each job's defined writes. It keeps these parts:

- CRC-64/ECMA-182 from its definition in the specification, computed a byte
  at a time. Each run first checks it against the specification's check value
  and its table of keys. Because the CRC is linear, the model also keeps a
  reduced basis of (CRC, key) pairs, which gives the key for any wanted hash.
  Tests use it to put keys into one bucket, one tag or one partition.
- Decode, with the INVALID rules, then TABLE_FULL or NO_TABLE, in the
  specification's order of precedence.
- PARTITION as a count, a prefix sum and a stable scatter, with the table
  entries as (start, count). An input change between the passes is applied
  to the model's copy between its two passes.
- BUILD into an associative array from key to the queue of its payloads in
  build order, and the table-valid rule.
- PROBE over that array for INNER, SEMI and ANTI, with skip, capacity,
  ``tuples``, ``next_records`` and ``bytes_written``.
- MEM_ERROR where a job's input beats overlap a read error range, or its
  defined writes overlap a write error range. A PROBE that stops OUTPUT_FULL
  uses only the beats up to the tuple it stops at, so an error range beyond
  them leaves it OUTPUT_FULL.

Checks
------

Every completion is checked in full against the model: user tag, opcode,
status, phase, the three counts and the reserved bytes, and its slot in the
completion ring. After each completion the scoreboard compares host memory
with the model's copy over the job's output array, partition table or result
buffer and 256 bytes either side. Where the specification leaves bytes
undefined (the output of COUNT_MISMATCH and MEM_ERROR, and the outputs of a
job cut off by reset), the model takes them from host memory, and the 256
bytes either side are still compared. At the end of
the run every beat that either copy holds is compared, so a stray write
anywhere is found.

The memory model checks each job's traffic as it happens:

- every read of ID 0 lies inside the beats that hold the running job's input
  tuples, and a job rejected at decode reads nothing;
- every descriptor fetch is a 2-beat burst of the next posted slot;
- every strobed byte of ID 0 lies in the running job's output array and
  partition table, or its result buffer;
- a completion is one beat with every strobe set, at the next slot of the
  completion ring, only while the ring has a free entry, and only when no
  input read is outstanding and every job write has its response;
- a descriptor fetch starts only while the entries written and not yet
  returned, plus one if a job is held, are fewer than the ring's entries;
- a job's first read comes only when every write of the job before has its
  response, and a second pass reads only after the last beat of the
  partition table has been sent;
- ``wlast`` marks the last beat of each burst.

The port bundles carry concurrent assertions: size 5, INCR, cache ``0011``,
prot 0, beat-aligned bursts that never cross 4 KiB, IDs 0 and 1 only, valid
held with a stable payload until ready, no manager valid and no register
ready while the block is in reset, ``rready`` high out of reset, and no X on
valids and readies.

The units' bound checkers in ``dv/hj/checkers`` run in every unit and
top-level simulation. A failing assertion makes the simulator exit with an
error, which fails the run even when the log ends with ``PASSED``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - Test
     - What it drives and checks
     - Covers
   * - ``smoke``
     - A BUILD with repeated keys, PROBEs of each join kind, two PARTITIONs
     - every job
   * - ``partition_boundaries``
     - Twelve PARTITIONs of 2 and 3 bits with 0 to 9 tuples per partition,
       so partitions start and end inside 64-byte blocks
     - partial lines, shared blocks
   * - ``partition_one``
     - Every tuple in one partition, in RADIX (8 bits and 1 bit at shift 63)
       and in HASH mode
     - counters, one long partition
   * - ``partition_empty``
     - 256 partitions with 37 tuples, a count of 0 and a count of 3
     - empty partitions, table of zeros
   * - ``counts``
     - Counts 0, 1, 2, 3, 17 and 999 for every job and join kind
     - odd counts, beats past the end
   * - ``odd_base``
     - Every job and join kind with bit 4 of the input base set and counts
       0, 1, 2, 3, 33 and 999, then with the first tuple in the last 16 bytes
       of a 4 KiB page and counts 1, 2 and 77, and each job with bits 3:0 of
       the input base set at counts 0 and 5
     - 16-byte input bases, INVALID
   * - ``hash_modes``
     - RADIX and HASH with bits 1, 3, 4 and 8 and shifts 0 to 63
     - partition index
   * - ``count_mismatch``
     - The input is changed when the first beat of the partition table write
       is seen: tuples moved into partition 0, keys changed within their
       partition (which ends OK with the new tuples), and tuples moved to the
       next partition. A clean PARTITION follows at once.
     - COUNT_MISMATCH, writes confined to the output
   * - ``bucket_overflow``
     - 40 keys in one bucket (five directory lines), some repeated, 12 keys
       that share bucket and tag, and probes that share bucket and tag
       without matching
     - overflow chains, tag and key compare
   * - ``many_matches``
     - 8,192 copies of one key, PROBEs of that key into a 64 KiB and a
       32,000-byte buffer resumed in place until they finish, every record
       checked once against the model's full list, and 16-byte INNER and SEMI
       buffers
     - H4
   * - ``small_buffer``
     - Capacities 0, 1, 15, 16, 31 and 32 for each join kind, a skip past
       every record, and the specification's worked example resumed one
       record at a time
     - INVALID, one-record buffers
   * - ``no_table``
     - PROBEs after reset, after a BUILD of 8,193, after a misaligned BUILD
       and after a BUILD with a read error, and against an empty table, with
       ``STATUS.TABLE_VALID`` read each time
     - H1, NO_TABLE
   * - ``table_full``
     - A BUILD of 8,193 (no read), then 8,192 and PROBEs against it
     - TABLE_FULL, full table
   * - ``stale_buckets``
     - A BUILD of 8,192 keys, 300 BUILDs of two keys in buckets the first
       never used, then INNER, SEMI and ANTI PROBEs of all 8,192 keys
     - H1
   * - ``read_error``
     - Read errors in mid-input of a PROBE, a BUILD and a PARTITION, each with
       reads outstanding and the next job already in the ring, twice
     - H2, MEM_ERROR
   * - ``write_error``
     - Write errors in mid-output of an INNER PROBE and of a PARTITION's lines
       or table, each followed at once by the next job
     - H2, MEM_ERROR
   * - ``output_full``
     - OUTPUT_FULL in mid-stream for each join kind, another PROBE behind it in
       the ring, then the jobs resumed in place until done, records checked
       once
     - H2, resume
   * - ``full_then_error``
     - PROBEs of each join kind that stop OUTPUT_FULL at tuple 3, 11 or 23,
       the last tuple of its 4 KiB page, with read errors on the next two
       pages of input, and an INNER one that also has a write error on its
       41st and 42nd records. The run fails if no error response reached
       the job.
     - errors after OUTPUT_FULL
   * - ``reset``
     - Reset of the block alone during a BUILD, a PARTITION and a PROBE. A
       register read and write are presented before release and must be
       taken in the first cycle after it, then the ring is set up, enabled and
       rung back to back, and the jobs that follow must see no table.
     - reset alone, first cycle
   * - ``invalid``
     - Every INVALID case, INVALID ahead of TABLE_FULL and NO_TABLE, and fields
       of other jobs and reserved bytes ignored
     - decode
   * - ``enable_refused``
     - ENABLE to 0 during a job (the job completes, nothing more is fetched),
       ENABLE to 1 while BUSY refused with every pointer kept, then accepted
     - enable rule
   * - ``fetch_error``
     - A descriptor fetch error: the ring stops with ``SQ_HEAD`` at the
       descriptor, no completion for it, ``FETCH_ERROR``, ``INT_STATUS.ERROR``
       and ``irq``, then the restart
     - fetch errors
   * - ``cpl_error``
     - A completion write error: ``CPL_ERROR``, ``CQ_TAIL`` past the entry,
       no ``INT_STATUS.COMPLETION`` and no count in ``JOBS_DONE`` for it, no
       further fetch, then the restart. Then two jobs posted together with
       the first completion failing: the second runs and completes if it was
       fetched before the failure, and is never fetched otherwise.
     - completion errors
   * - ``cq_full``
     - A completion ring of two entries held full, then freed two at a time
     - credits
   * - ``interrupt``
     - ``INT_STATUS``, ``INT_ENABLE``, write-1-to-clear, ``irq`` level and
       ``JOBS_DONE``
     - interrupt
   * - ``registers``
     - ID, reset values, unlisted offsets, ignored base bits, ignored byte
       strobes, read-only registers, ring indexes kept modulo the ring, a
       ring size of 0 acting as 1, rings of 4,096 (one set as 15), sizes
       read back as written, and ``CQ_HEAD`` writes on a ring of four held
       full (head 1, then 3, then 3 again, equal to ``CQ_TAIL``), each
       followed by exactly the completions it makes room for
     - registers, credits
   * - ``requests_meet``
     - ENABLE to 0 while a descriptor's fetch is in flight, which must still
       run, then write-1-to-clear of ``INT_STATUS.COMPLETION`` back to back
       while forty small PROBEs complete, and ``COMPLETION`` set after one
       more job
     - requests that meet
   * - ``table_write_stall``
     - PARTITIONs into 256 partitions with ``wready`` high on 8% of cycles,
       then one with the port free
     - partition table lines waiting for room
   * - ``random_mix``
     - 30 rounds of one to eight random jobs each (sizes up to 2,500 tuples,
       every mode, some BUILDs above 8,192, some small buffers and skips, two
       inputs in five at a base with bit 4 set, and a few with bits 3:0 set)
       through a 4-slot submission ring and a 4-entry
       completion ring, with OUTPUT_FULL jobs resumed in the next round and
       random backpressure and delays
     - everything together
   * - ``random_errors``
     - 30 rounds as in ``random_mix``, where about a third of the jobs get a
       read error on one line of their input or a write error on one line of
       their output, and one round in five resets the block alone at a
       random point, sets the rings up again and goes on
     - errors and reset under traffic

Cover points
------------

The testbench records the cases below, where requests meet or a limit of
the specification is reached, and the covergroup module
``fx_hj_cover_points`` counts them. Each is seen at the ports or in the
testbench classes, except the clear that meets a set, which is only visible
inside the register block. ``make hj-coverage`` fails if any bin is not hit
in the merged data of its runs. The last column names two of the tests that
hit each bin on seed 1 under Verilator.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Bin
     - Case
     - Hit by
   * - ``shared_block``
     - Two write bursts of one job write disjoint bytes of one 64-byte block
     - ``partition_boundaries``, ``counts``
   * - ``fetch_during_job``
     - A descriptor fetch issued while a job has reads out
     - ``random_errors``, ``reset``
   * - ``doorbell_during_job``
     - A ``SQ_TAIL`` write while a job runs
     - ``requests_meet``, ``random_mix``
   * - ``head_write_full_ring``
     - A ``CQ_HEAD`` write while every completion entry is in use
     - ``cq_full``, ``registers``
   * - ``clear_meets_set``
     - A write-1-to-clear of ``INT_STATUS.COMPLETION`` in the cycle the
       engine sets it
     - ``requests_meet``
   * - ``disable_during_fetch``
     - A write of ``ENABLE`` 0 while a descriptor fetch is in flight
     - ``requests_meet``
   * - ``enable_refused``
     - ``ENABLE_REFUSED`` read as 1 after an enable while busy
     - ``enable_refused``
   * - ``build_full_table``
     - A BUILD of exactly 8,192 tuples that ends OK
     - ``table_full``, ``stale_buckets``
   * - ``probe_exact_fill``
     - A PROBE whose records fill its buffer exactly and end OK
     - ``small_buffer``, ``many_matches``
   * - ``tuple_over_buffer``
     - A resumed PROBE that stops OUTPUT_FULL again inside its first tuple
     - ``many_matches``
   * - ``skip_past_records``
     - A PROBE whose ``skip`` is at or above its first tuple's records
     - ``small_buffer``, ``random_mix``
   * - ``partition_max_bits``
     - A PARTITION with ``bits`` 8 that ends OK
     - ``partition_empty``, ``hash_modes``
   * - ``partition_top_bit``
     - A PARTITION with ``shift + bits`` equal to 64 that ends OK
     - ``partition_one``, ``hash_modes``
   * - ``count_zero``
     - A job with a count of 0 that ends OK
     - ``counts``, ``partition_empty``
   * - ``submission_full``
     - A doorbell with ``2^SQ_SIZE - 1`` descriptors posted and not fetched
     - ``registers``, ``random_mix``
   * - ``completion_full``
     - A completion that takes the last free entry of its ring
     - ``cq_full``, ``registers``
   * - ``phase_wrap``
     - A completion written with phase 0
     - ``counts``, ``cq_full``
   * - ``read_burst_max``, ``write_burst_max``
     - A 16-beat input read, and a 16-beat job write
     - ``counts``, ``many_matches``
   * - ``read_page_end``, ``write_page_end``
     - An input read, and a PROBE's record burst, cut short at a 4 KiB
       boundary
     - ``counts``, ``many_matches``
   * - ``size_clamped``
     - A ring size written as 0 or above 12
     - ``registers``
   * - ``full_then_error``
     - A PROBE that ends OUTPUT_FULL after a read error response on its input
     - ``full_then_error``
   * - ``input_high_half``
     - A job with bit 4 of its input base set that ends OK
     - ``odd_base``, ``output_full``

A second coverpoint, ``cp_op_status``, has one bin for each opcode and
status pair the specification allows, 14 in all: PARTITION with OK,
INVALID, COUNT_MISMATCH and MEM_ERROR, BUILD with OK, INVALID, TABLE_FULL
and MEM_ERROR, PROBE with OK, INVALID, NO_TABLE, OUTPUT_FULL and MEM_ERROR,
and an unknown opcode with INVALID. Only completions that match the model
are sampled. ``JOBS_DONE`` wrapping at 2^32 has no bin, because no
simulation runs four billion jobs.

Random start state
------------------

``make hj-random-state`` runs ``smoke`` on seeds 1 and 2 with every flop of
``fx_hj_top`` starting at a random value drawn from the seed, instead of X.
The testbench holds ``rst_n`` low from time 0 as in every other run, so the
run shows that reset alone brings every control flop to a known state. It is
part of ``make hj-test``.

Verilator
---------

Line and branch coverage of the block is measured with Verilator, so the
same testbench also builds there, with the same file lists as ``make
hj-top``::

   verilator --binary --timing -Wno-fatal --top-module tb_fx_hj_top \
     -f rtl/hj/fx_hj.f -f dv/macros/macros.f -f dv/hj/checkers/checkers.f \
     -f dv/hj/tb/tb.f

The test is chosen with ``+TEST=<name>`` and the seed with
``+verilator+seed+<n>``. Verilator stops a run at its first ``$error``
unless ``+verilator+error+limit`` is raised, so the make target raises it and
a failing run still ends with the usual summary. ``make hj-verilator-smoke``
builds the binary in ``build/hj/verilator`` without coverage and runs
``smoke`` and ``random_mix`` on seeds 1 and 2, outside CI. ``make
hj-coverage`` builds its own binary with coverage.

Two things changed in the testbench for Verilator. It rejects an empty
queue literal (``{}``) as a task argument, so a relation at an offset is
made by its own function (``relation_at_offset``) instead of an extra
argument after an empty payload list. It warns that an associative array
index with a function call may be evaluated twice, so the model's partition
count takes the index into a variable first. The remaining warnings are
width warnings in the testbench and the bound checkers, which
``-Wno-fatal`` lets through. The same seed draws different jobs in the two
simulators, because their random generators differ. A task that a test
forks keeps only a copy of the test's local variables under Verilator, so a
flag that stops a forked loop is a member of the test class.

Target runs
-----------

Each run prints a line that starts with ``RATE``, ``RECORDS`` or ``LATENCY``,
gives the figure, the target and the make target, and fails when the target
is missed. Windows are measured at the memory port.

.. list-table::
   :header-rows: 1

   * - Figure
     - Window
     - Target
     - Make target
   * - PARTITION of 65,536 tuples into 256 partitions, HASH, pass 1
     - first input read issued to the first partition table write, which can
       only follow the last tuple's count
     - at least 0.9 tuples per cycle
     - ``make hj-top-rate_partition``
   * - the same, pass 2
     - first read of the second pass to the last line write beat
     - at least 0.9 tuples per cycle
     - ``make hj-top-rate_partition``
   * - BUILD of 8,192 distinct keys
     - first input read to the completion write
     - at least 0.9 tuples per cycle
     - ``make hj-top-rate_build``
   * - PROBE of 65,536 tuples against 8,192 distinct keys, half matching,
       INNER
     - first input read to the last record write beat
     - at least 0.9 probe tuples per cycle
     - ``make hj-top-rate_probe``
   * - INNER records of one probe tuple with 8,192 matches
     - record write beats over the cycles from the first to the last
     - at least 1 record per cycle
     - ``make hj-top-rate_matches``
   * - Idle PROBE of one matching tuple
     - last beat of the descriptor fetch to the completion's AW handshake
     - at most 200 cycles
     - ``make hj-top-latency_probe``

Results
-------

Every test of ``make hj-top`` passed on seeds 1 and 2 on the design as it
stands, and so did ``make hj-random-state`` (``smoke`` from a random start
state of every design flop). Every run of ``make hj-targets`` passed on both
seeds, and ``HJ_KNOWN_FAILING`` is empty. The testbench pads each buffer by
a random multiple of 64 bytes, so ``rate_matches`` meets a different
alignment on each seed, and it was also run on seeds 3 to 8. Seed 1 puts
the result buffer 14 beats below a 4 KiB boundary and seed 8 puts it 4
beats below one. On all eight seeds the 8,192 record beats took 8,192
cycles. Before the 16-byte input base was specified, ``random_mix`` and
``random_errors`` also passed on seeds 3 to 26 with ``+ROUNDS=60``
(``random_errors`` met 490 read errors, 364 write errors and 311 resets in
4,729 jobs). Those longer runs were not repeated on the current design.

``full_then_error`` first failed on the read-error rule, because the stream
reads ahead of the table and a failed read came back before the PROBE
stopped OUTPUT_FULL. The specification now places a read error where its
beat stands in the input, and the front end acts on it only once the tuples
before it have been taken.

Under Verilator, every unit test and top-level test passes on seed 1 in
``make hj-coverage``.

The target runs measured these figures, the same on both seeds unless two
are given:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Make target
   * - PARTITION pass 1
     - 0.996 tuples per cycle
     - at least 0.9
     - ``make hj-top-rate_partition``
   * - PARTITION pass 2
     - 0.992 tuples per cycle
     - at least 0.9
     - ``make hj-top-rate_partition``
   * - BUILD
     - 0.984 tuples per cycle
     - at least 0.9
     - ``make hj-top-rate_build``
   * - PROBE, INNER, half matching
     - 0.984 probe tuples per cycle
     - at least 0.9
     - ``make hj-top-rate_probe``
   * - INNER records of one probe tuple
     - 1.000 records per cycle (8,192 beats in 8,192 cycles)
     - at least 1
     - ``make hj-top-rate_matches``
   * - Idle PROBE latency
     - 154 cycles
     - at most 200
     - ``make hj-top-latency_probe``

The checks themselves were seen to fail on faults planted in a copy of a
behavioral stand-in of the block kept outside the repository (a payload bit
flipped in the partition output, one input beat too many read, a strobe one
byte too wide), and target runs against that slow stand-in reported their
misses.

Planted faults
--------------

The table ``dv/hj/mutants.tsv`` lists 30 deliberate test bugs, one-line
faults drawn by ``dv/mutants/draw.sh`` from the units' RTL, half in control
logic. ``make hj-mutants`` plants each one in its own copy of the tree under
``build/hj/mutants`` and runs the test named in its row on seed 1. A fault
counts as caught only when that test fails on a check or on the cycle
watchdog. A build error or a wall-clock time-out is not a catch. A fault that
survives must have an equivalence proof under ``dv/hj/mutants/equiv`` or a
written waiver, and at most two rows may be waived. The shared runner prints
its own count first, with every survivor as a failure, and the last line
gives the result after the proofs and waivers.

On the current design all 30 rows were run with ``MUTANT_JOBS=3``, and
``make hj-mutants`` passed in 8 minutes 25 seconds, most of it the M01
proof. With the cover points, the new checkers and the new tests in place
it was run again with ``MUTANT_JOBS=2`` on a loaded machine and passed with
the same count in 1,546 s:

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
     - Caught
   * - ``hj-unit-table``
     - M01 to M08
     - 6
   * - ``hj-unit-partition``
     - M09 to M14
     - 5
   * - ``hj-unit-frontend``
     - M15 to M20
     - 6
   * - ``hj-unit-stream``
     - M21 to M24 (stream and hash units)
     - 4
   * - ``hj-unit-output``
     - M25 to M28
     - 4
   * - ``hj-top-random_mix``
     - M29 and M30 (memory unit)
     - 1

M15 was first reported as a build error, because the front-end testbench
failed its checks and then read a missing plan entry, and the simulator's
message for that matched the build-error pattern. The testbench now stops
with a fatal error at the start of a job it never planned, so the fault is
counted as caught.

Three survivors were proved equivalent with eqy (``make hj-mutants-equiv``
runs the proofs). Each proof plants the fault from the table in a gate copy
of ``rtl``, keeps the gold copy as it is, starts both from reset through a
small harness and proves the sequential equivalence with ABC's PDR engine.
The RAM macros are empty boxes, so their read data are shared free inputs
and their write ports are compared.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Why no test can see it
     - Proof scope
   * - M01
     - ``pair_valid_q`` of the tuple store leaves reset at 1
     - A lone tuple is written only in the FLUSH mode, reached only through
       a BUILD start, which clears the register. ``pair_pending`` goes
       nowhere but the lint sink.
     - ``fx_hj_table`` and the store, the other parts boxed
   * - M08
     - ``buffer_write_q`` of the table leaves reset at 1
     - A tuple enters the input buffer only in the BUILD or PROBE mode, and
       the start of either job (or an abort) clears both buffer pointers.
     - ``fx_hj_table``, all its parts boxed
   * - M09
     - The merge registers of the write-combining lines load on
       ``place_valid || place_closes``
     - ``merge_valid_q`` still needs both, so a valid line always carries
       the same tuple, places and address.
     - ``fx_hj_partition_lines``, with the line shown only while
       ``line_valid`` is high

M01 and M08 need no assumption beyond the start from reset. M09 assumes
that the line is a don't-care while ``line_valid`` is low, which holds
because the partition unit pushes a line into its FIFO only with
``line_valid`` or as a table line that replaces every field. As a check on
the flow, the M09 harness was run with M14's fault and the M08 harness
with M02's, and both proofs failed as they should.

M30 is waived. It sets ``aw_prefer_cpl_q`` to 1 out of reset, which only
changes whether the output unit or the completions win the first AW
collision after reset. The memory unit's contract leaves that order open
and both orders keep the W beats of each burst behind its AW, so a test
would have to require an order the documents do not give. It is not
equivalent at the unit's ports, and a proof over the whole block, where the
two requesters may never meet, was not attempted.

Line and branch coverage
------------------------

``make hj-coverage`` measures line and branch coverage of ``rtl/hj`` with
Verilator, through the same script as the index engine's ``make coverage``
(see the code coverage document for how points are counted and merged). It
builds the five unit testbenches and the top-level testbench with coverage,
runs each unit testbench on seed 1 and every test of ``HJ_TOP_TESTS`` and
``HJ_TARGET_TESTS`` on seed 1, and merges the passing runs. Only points in
``rtl/hj`` count. The RAM wrappers and the reset synchronizer that the block
shares with the index engine are counted by ``make coverage``. The target
fails when a build or run fails, when either total is under 90%, when an
exclusion matches nothing, or when a cover-point bin is not hit. Its output
is in ``build/hj/coverage``.

Files are counted under the unit their name gives (``fx_hj_frontend_csr.sv``
under ``frontend``, for example), and ``fx_hj_top.sv`` and the package under
``common``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - frontend
     - 360/360 (100.0%)
     - 158/158 (100.0%)
   * - stream
     - 103/103 (100.0%)
     - 46/46 (100.0%)
   * - hash
     - 35/35 (100.0%)
     - 16/16 (100.0%)
   * - partition
     - 247/247 (100.0%)
     - 86/86 (100.0%)
   * - table
     - 320/320 (100.0%)
     - 137/137 (100.0%)
   * - output
     - 131/131 (100.0%)
     - 54/54 (100.0%)
   * - memory
     - 92/92 (100.0%)
     - 52/52 (100.0%)
   * - common
     - 2/2 (100.0%)
     - 2/2 (100.0%)
   * - Total
     - 1290/1290 (100.0%)
     - 551/551 (100.0%)

All 38 cover-point bins were hit. The run took 149 s to build and 19 s to
run with ``COVERAGE_JOBS=3`` on a machine shared at a load of 10 to 20 on
eight cores. Before ``requests_meet`` and ``table_write_stall`` were added, the figures were 100.0% of lines and
99.8% of branches: the only branch not taken was the wait of the partition
table's sum stage for a line credit, which ``table_write_stall`` now
reaches.

Exclusions live in ``dv/hj/coverage_exclusions.tsv``:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - The function ``crc_matrix`` in ``fx_hj_hash.sv``, its three loops
       and its ``if``
     - The function runs only at elaboration, where it builds the constant
       CRC matrix, so no simulation run can count it.
   * - ``default`` arm of the job state case in ``fx_hj_frontend_job.sv``
     - The job state is reset and only ever loaded with its seven named
       states, so the eighth encoding of the three-bit register never
       occurs. The arm keeps the case complete.

Formal proofs
-------------

Three units carry bounded proofs with SymbiYosys: the stream unit, the
output unit in PROBE jobs and the front end's job sequencing. Each harness
in ``dv/hj/formal`` resets its unit in the first cycle, drives every input
freely within the rules below and checks the properties with immediate
assertions. Each property is also a concurrent assertion in a bound
checker, except where the tables below say otherwise, so every unit and
top-level simulation checks it at full size. ``make hj-formal`` runs the
proofs in ``formal/hj``, one make target each (``make hj-formal-stream``
and so on), and a task passes only when SymbiYosys ends with ``DONE
(PASS``. On the current design ``make -j3 hj-formal`` took 112 s of
wall-clock time on a machine shared at a load of 10 to 20 on eight cores.
The longest task, the output unit's ``bmc``, took 104 s of that, of which
SymbiYosys reports 89 s of processor time.

.. list-table::
   :header-rows: 1

   * - Run
     - Harness and size
     - Engine
     - Kind
     - Result
   * - ``formal/hj/stream.sby``, task ``bmc``
     - ``fx_hj_stream_formal``, FIFO of 32 beats, passes of 0 to 5 tuples
       at any 16-byte base below 8 KiB
     - abc bmc3
     - bounded, 16 cycles after reset
     - pass
   * - ``formal/hj/stream.sby``, task ``cover``
     - the same
     - smtbmc yices
     - reachability, up to 16 cycles
     - every cover reached
   * - ``formal/hj/output.sby``, task ``bmc``
     - ``fx_hj_output_formal``, FIFO of 4 beats, 2 queued bursts, flush
       after 2 cycles without a record, buffers of up to 255 bytes at a
       64-byte base below 8 KiB
     - abc bmc3
     - bounded, 14 cycles after reset
     - pass
   * - ``formal/hj/output.sby``, task ``cover``
     - the same
     - smtbmc yices
     - reachability, up to 14 cycles
     - every cover reached
   * - ``formal/hj/frontend_job.sby``, task ``bmc``
     - ``fx_hj_frontend_job_formal``, the module as built
     - abc bmc3
     - bounded, 24 cycles after reset
     - pass
   * - ``formal/hj/frontend_job.sby``, task ``cover``
     - the same
     - smtbmc yices
     - reachability, up to 24 cycles
     - every cover reached

The covers show that the bounds hold whole jobs. A clean pass of five
tuples goes idle at cycle 13, four INNER records are written and answered
by cycle 11, and a PARTITION, whose reports the harness may give early,
completes at cycle 4. The stream and output proofs run the RAMs as flops
(``memory_map``) so that only the data bits the assertions read stay in the
problem.

Stream unit
~~~~~~~~~~~

The harness models host memory so that the tuple at byte address ``a`` has
the low 8 bits of ``a / 16`` as its key and their inverse as its payload.
A tuple from the wrong beat, the wrong half or a second time shows up as a
wrong key. The inputs follow these rules:

- a command holds until it is taken, with a count of at most 5,
- a beat returns only while a requested beat is still owed, in order,
- abort, the error bit of each beat, ``arready`` and the hash unit's ready
  are free in every cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker assertion
   * - Every read lies in the pass, starts at the next beat not yet asked
       for and is at most 16 beats, so the reads cover the pass's beats in
       order and each once.
     - ``assert_read_in_order``
   * - Every tuple handed on is the pass's next tuple, with ``last`` on
       exactly the pass's last, never one more than the count, none after an
       abort, and none from a beat at or after the first error beat.
     - ``assert_tuple_of_pass``, except the tuple's contents, which the
       testbenches compare with their models
   * - A pass with no abort and no error ends idle only after all its beats
       were asked for and all its tuples handed on.
     - ``assert_pass_complete``
   * - An error pulse comes once for a pass whose error beat met no abort in
       its cycle or the next, and never otherwise.
     - ``assert_error_source`` (pulse follows an error beat)
   * - Once every beat of a clean pass is back, no more than four cycles
       with the hash unit ready pass without a tuple or the end of the pass.
     - ``assert_tuple_bound``

Output unit
~~~~~~~~~~~

Record ``k`` of a job carries ``k + 1`` in the low byte of each of its
16-byte halves. The harness keeps the AWs it has taken, works out the
address of every W beat from them and marks each 16-byte half of the buffer
as it is written. The inputs follow these rules:

- a PROBE starts only while the unit is idle and no record is offered,
- records are offered only between the start and an abort, and an offered
  record stays until it is taken,
- a write response comes only for a burst whose last W beat has gone,
- ``awready``, ``wready``, the response's error bit and abort are free.

Partition lines are not driven, so the proof covers the record path only.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker assertion
   * - Every strobed half is whole, lies in the records taken so far,
       carries the number of the record at its place and is written once.
     - ``assert_record_bytes_once``, except the contents and whole halves,
       which the testbenches compare with their models
   * - Whenever the unit is idle, every half of every record taken has been
       written, and ``out_fe_bytes`` equals the bytes taken.
     - ``assert_record_bytes_all``
   * - ``out_table_full`` is high exactly when the room left is below one
       record.
     - ``assert_full_exact``
   * - W beats follow their AW, and ``last`` marks each burst's last beat.
     - ``assert_w_after_aw``, ``assert_w_last``
   * - With no record offered, both channels ready and every owed response
       given, the unit goes idle within 8 cycles.
     - none, the simulations stall the port at random

Job sequencing
~~~~~~~~~~~~~~

The harness decodes each descriptor by the specification's rules on its own
and keeps a record of the job in progress. The inputs follow these rules:

- a buffered descriptor holds until it is taken,
- a completion response comes only for a completion that was issued,
- a pass report comes only after its stream command (or, for a PARTITION of
  count 0, the second report may come before the second command), and a
  table report comes once per BUILD or PROBE after its command,
- the stream unit takes a command only while idle and not aborting,
- every idle flag, error flag, result, ``out_fe_bytes`` and
  ``table_fe_valid`` is free.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker assertion
   * - A descriptor is taken only with every unit idle, after the last
       job's completion was issued and its response came.
     - ``assert_take_after_completion``
   * - Each taken descriptor gets exactly one completion, with its own tag
       and opcode, before the next is taken.
     - ``assert_completion_of_taken``
   * - A descriptor that the rules accept starts the units once, and a
       rejected one never, and completes INVALID, TABLE_FULL or NO_TABLE.
     - ``assert_start_once``, ``assert_started_before_completion``,
       ``assert_rejected_status``
   * - Each stream command carries the job's base and count, there is one
       per pass, and a PARTITION's second follows its first pass report.
       A job that was not aborted sends all of them and gets all its
       reports before its completion.
     - ``assert_command_of_job``, ``assert_every_pass``
   * - Once the reports are in and every unit is idle, the completion is
       issued within four cycles.
     - ``assert_completion_bound``

Planted faults
~~~~~~~~~~~~~~

Each fault below was put into a copy of the unit in the build folder and run
with its proof as a bounded run of 14 cycles, and in the top-level
testbench on seed 1 with the checkers bound. These are deliberate test bugs
and are not part of the design.

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Simulation
   * - Stream: a base in the high half adds no beat for an even count
     - completion assertion at cycle 9
     - ``odd_base``: ``assert_pass_complete``, then the watchdog
   * - Output: a flush does not write a waiting half record
     - fails at cycle 4, the flushed burst going out with a stale address
     - ``output_full``: ``assert_record_bytes_once``,
       ``assert_w_strobe_partial_only_at_ends``, then the watchdog
   * - Output: a SEMI or ANTI record in the high half is written with every
       strobe
     - written-once assertion at cycle 9
     - ``output_full``: ``assert_record_bytes_once``,
       ``assert_record_bytes_all``
   * - Front end: a job leaves its wait for the completion response at once
     - ``assert_take_after_completion``'s counterpart at cycle 4
     - ``smoke``: ``assert_take_after_completion``

The register block's checker asserts that an interrupt status bit set by
the engine in the cycle of its write-1-to-clear stays set
(``assert_set_wins``) and that a clear with no set clears it
(``assert_clear_takes``). ``requests_meet`` makes the clear meet the set.

What is not proved
~~~~~~~~~~~~~~~~~~

- Every proof is bounded: 16 cycles for the stream unit, 14 for the output
  unit and 24 for the front end. A fault that needs more cycles, such as
  one in a second pass after a long first one, is left to simulation. A
  k-induction of the front end's harness at depth 8 (smtbmc with yices)
  failed its induction step. The invariants it would need were not
  written.
- The sizes are small: passes of at most five tuples, a 32-beat FIFO, a
  4-beat staging FIFO with two queued bursts and buffers below 256 bytes.
  The output unit's burst lead is capped at the FIFO depth, so the proof
  holds a burst's first beat until the FIFO is full, not until it holds 20
  beats. The unit testbench checks the lead at full size.
- The partition lines of the output unit, the partition unit's scatter and
  the table's build and probe have no proof. Their records and lines are
  checked in simulation against the reference model.
- Only the low 8 bits of each key and record number are compared, which is
  enough to tell apart every tuple and record of a proof.

Readings of the specification
-----------------------------

Where the specification leaves a point open, the testbench takes the reading
below. Each one is a question to settle in the specification.

- A read burst can hold the tuple a PROBE stops at and tuples after it. An
  error on such a burst is an error on a read of tuples that are used, so
  the tests place an error meant to be ignored in a later 4 KiB page, and
  the model flags a test that does not.
- Only the error on a read of tuples after the stop is ignored, whether its
  response arrives before or after the stop.
- A descriptor whose fetch is in flight when ``ENABLE`` is written 0 counts
  as fetched, so it runs and writes its completion.
- ``BUSY`` stays set until the last completion's write response, so
  software reads ``STATUS`` until ``BUSY`` is 0 before it changes a base or
  size and sets ENABLE again.
- After a completion write error the engine fetches nothing more, even a
  descriptor posted afterwards.
- The register port takes an access in the cycle that ends at the third
  clock edge after ``rst_n`` rises. The ring needs its base and size
  registers before ENABLE, so the first access after reset is a base write,
  and the enable and the doorbell follow with no idle cycle.

Not checked
-----------

- Reads of job data issued by the next job before the previous completion
  are only found when the two inputs differ, because the memory model gives
  every read to the oldest job not yet completed. Every test uses a separate
  input buffer for each job that runs next to another.
- Reads beyond the point where a PROBE stops OUTPUT_FULL are not flagged as
  long as they lie inside its input.
- Partial-strobe beats are checked byte by byte, but the number of bursts
  and beats of a job is not.
- Only ``smoke`` starts from a random state of the design.

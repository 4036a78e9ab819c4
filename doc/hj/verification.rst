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
builds the binary in ``build/hj/verilator`` and runs ``smoke`` and
``random_mix`` on seeds 1 and 2. It is not part of CI yet.

Two things changed in the testbench for Verilator. It rejects an empty
queue literal (``{}``) as a task argument, so a relation at an offset is
made by its own function (``relation_at_offset``) instead of an extra
argument after an empty payload list. It warns that an associative array
index with a function call may be evaluated twice, so the model's partition
count takes the index into a variable first. The remaining warnings are
width warnings in the testbench and the bound checkers, which
``-Wno-fatal`` lets through. The same seed draws different jobs in the two
simulators, because their random generators differ.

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

Every test of ``make hj-top`` and every run of ``make hj-targets`` passed on
seeds 1 and 2 on the design as it stands, and so did ``make hj-random-state``
(``smoke`` from a random start state of every design flop). The list of
known-failing tests (``HJ_KNOWN_FAILING``) is empty. Before the 16-byte
input base was specified, ``random_mix`` and ``random_errors`` also passed
on seeds 3 to 26 with ``+ROUNDS=60`` (``random_errors`` met 490 read errors,
364 write errors and 311 resets in 4,729 jobs). Those longer runs were not
repeated on the current design.

``full_then_error`` first failed on the read-error rule, because the stream
reads ahead of the table and a failed read came back before the PROBE
stopped OUTPUT_FULL. The specification now places a read error where its
beat stands in the input, and the front end acts on it only once the tuples
before it have been taken.

Under Verilator, ``make hj-verilator-smoke`` builds the same testbench and
runs ``smoke`` on seeds 1 and 2 and ``random_mix`` on seed 1. It is not part
of CI.

The target runs measured these figures, the same on both seeds:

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
     - 0.983 probe tuples per cycle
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
- Line and branch coverage is not measured yet. The testbench builds and
  runs under Verilator, but only ``smoke`` and ``random_mix`` have been run
  there.
- Only ``smoke`` starts from a random state of the design.
- The block's bound checkers are not part of this testbench. Their file list
  is built with it.

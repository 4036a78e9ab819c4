Join table
==========

``fx_hj_table`` holds the build side of a join and answers probes against
it. A BUILD clears the per-bucket state, then stores each tuple in the tuple
store in build order and files its index and tag in a slot of its bucket's
directory line, one tuple per cycle. A PROBE looks up each probe tuple in
order: it reads the bucket line and any overflow lines, reads the store for
every slot whose tag matches, compares the full keys and sends INNER, SEMI
or ANTI records. The bucket and tag come with each tuple from the hash unit
(bits 63:52 and 51:36 of the CRC-64), so the table never hashes.

The unit is split into these files:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_hj_table_pkg.sv``
     - RAM layouts and the records between the parts
   * - ``fx_hj_table.sv``
     - Job mode, input buffer, the table's valid flag and the results
   * - ``fx_hj_table_bucket.sv``
     - Bucket state register files and their clear
   * - ``fx_hj_table_build.sv``
     - Build pipeline with the state read-modify-write and its forwarding
   * - ``fx_hj_table_directory.sv``
     - Eight slot banks and the link RAM
   * - ``fx_hj_table_store.sv``
     - Tuple store and the pair register
   * - ``fx_hj_table_probe.sv``
     - Probe pipeline, join kinds, skip and the output-full stop

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Shape
     - Wrapper and macros
     - Contents
   * - Tuple store
     - 4,096 x 256
     - ``fx_ram_sp``, 16 of 256x256
     - Two build tuples per row, even index in the low half
   * - Slot banks
     - 8 x 5,120 x 32
     - ``fx_ram_sp`` with ``NarrowMacros``, 8 x 20 of 256x32
     - Slot ``s`` of every line: tuple index (bits 12:0), tag (28:13), 3
       spare bits written as zero
   * - Link RAM
     - 1,024 x 10
     - ``fx_ram_sp`` with ``NarrowMacros``, 4 of 256x32
     - For each overflow line, the overflow line after it
   * - Bucket state
     - 8 x 128 x 136
     - ``fx_ram_1r1w``, 8 x 3 of 128x64
     - Four buckets per row, 34 bits each

Lines 0 to 4,095 of the directory are the bucket lines and lines 4,096 to
5,119 the overflow lines. Bucket ``b`` lives in register file ``b[4:2]``,
row ``b[11:5]``, place ``b[1:0]``.

.. list-table::
   :header-rows: 1

   * - Bucket state field
     - Bits
     - Meaning
   * - ``count``
     - 14
     - Tuples in the bucket, 0 to 8,192
   * - ``first``
     - 10
     - First overflow line, valid when ``count`` is above 8
   * - ``last``
     - 10
     - Last overflow line, valid when ``count`` is above 8

The fill of the last line and the line count follow from ``count``. The
slot of the next tuple is ``count mod 8`` and the bucket has
``ceil(count / 8)`` lines.

We keep the link of the bucket line in the bucket state and only the links
of overflow lines in a RAM of their own. The spare bits of a slot are too
few for a line index, and a link can only be written once the line after it
exists, when every slot of the line before is already written. The link
RAM is written in the cycle the new overflow line gets its first slot.

Overflow lines are taken from a counter that restarts at every BUILD. A
bucket of ``m`` tuples takes ``floor((m - 1) / 8)`` overflow lines, so a
build of 8,192 tuples takes at most 1,023 of them however its keys fall.
8,192 copies of one key fill the bucket line and 1,023 overflow lines.

BUILD
-----

At the start pulse of a BUILD the bucket state is cleared, one row of every
register file per cycle for 128 cycles, with ``table_hash_ready`` low. The
table has no other state that a later job can read, because every walk is
bounded by ``count``, so a bucket that the build never touches reads as
empty whatever an older build left in the directory.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Buffer
     - Two-entry input buffer. Its ready is a flop. The state row of the
       head tuple is read as it leaves.
   * - Read
     - The row is forwarded from the two writes ahead of it when the row
       address matches (compared a cycle early). The slot, line, new state
       and any new overflow line are formed.
   * - Write
     - State row write, one slot bank write, at most one link write, and the
       store write of an odd tuple.

A one-read one-write register file returns old data for a read in the
cycle of a write, so the tuple right behind needs the row in the write
stage and the one after it the row written a cycle before. Both are kept
and compared. Build never stalls, so it takes one tuple per cycle.

The store macro has no write mask. An even tuple waits in the pair
register and is written together with the next one. A BUILD with an odd
count writes the last tuple alone, with a zero upper half, in a flush cycle
before ``table_fe_done``. We chose the flush over a forward from the pair
register into the probe's store read, because no PROBE can start before the
BUILD is done, so no probe ever reads a row that the register still holds.

``table_fe_done`` pulses after the last write with ``tuples`` equal to the
job count. ``table_fe_valid`` is set by ``fe_table_commit`` and cleared by
``fe_table_invalidate``, and is low after reset. With the flag low, a PROBE
that starts anyway sees every bucket as empty.

PROBE
-----

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Cycles per probe tuple
   * - Buffer
     - Two-entry input buffer, bucket state read as the head leaves
     - 1
   * - State
     - Count and first overflow line of the bucket
     - 1
   * - Issue
     - Directory line read with its link, one line per cycle
     - one per line, at least 1
   * - Tag
     - Eight tag compares against the slots in use
     - one per line
   * - Match
     - Store read of the lowest matching slot per cycle
     - one per tag match, at least 1 on the last line
   * - Key
     - Half select and 64-bit key compare
     - as Match
   * - Record
     - Join kind, skip, output-full stop, record out
     - as Match

The first line is the bucket line, the second comes from ``first`` and every
later one from the link read with the line before it. The link RAM still
holds that link when the next line is issued, because no read comes in
between. The issue stage walks exactly ``ceil(count / 8)`` lines, and the
last one uses only ``count mod 8`` slots (8 when that is 0).

The stages pass data by valid and ready. A stage that holds RAM read data
(state, tag and key) blocks the read of its RAM until it moves on, so the
macros keep their outputs and we need no copy of a whole line. The pipeline
stalls only while one probe tuple has more than one directory line or more
than one tag match, and then it runs one line or one store read per cycle.

Records are formed in the last stage:

.. list-table::
   :header-rows: 1

   * - Join
     - Record sent
     - ``inner``
     - Bytes
   * - INNER
     - For every key match: key (bytes 0-7), build payload (8-15), probe
       payload (16-23), zero (24-31)
     - 1
     - 32
   * - SEMI
     - The probe tuple, at its first key match
     - 0
     - 16
   * - ANTI
     - The probe tuple, at its last item, when it had no key match
     - 0
     - 16

The first ``skip`` records of the job's first probe tuple are counted but not
sent. When a record is due and ``out_table_full`` is high, the unit pulses
``table_fe_done`` with ``output_full`` set, ``tuples`` equal to the probe
tuples finished and ``next_records`` equal to the records of the current
tuple counted so far, skipped ones included. ``table_out_record_valid`` is
never raised while ``out_table_full`` is high, so a record that is not
taken never has to be withdrawn. Otherwise ``table_fe_done`` follows the
last record of the last tuple with ``tuples`` equal to the job count. After
its done pulse, and while ``fe_unit_abort`` is high, the unit empties its
pipeline and accepts and drops every tuple until the next start.

Note that a probe tuple with no record (an INNER or SEMI miss, an ANTI hit)
is finished as soon as it leaves the last stage, so a stop at the next
record counts it in ``tuples``.

Timing
------

Each stage has at most one of these in its longest path: a RAM output
through the wrapper's row select, a 3:1 row mux and 14-bit increment (build
read stage), eight 16-bit compares (tag stage), a 64-bit compare (key
stage), or the valid and ready chain of seven stages into the RAM enables.
``out_table_full`` and ``out_table_record_ready`` reach
``table_out_record_valid`` and the RAM enables through logic, so the output
unit should drive both from flops and never make them depend on the record
valid.

We expected the longest path to be the link RAM output through the line
address mux into the 160 slot-bank macros. In synthesis of the whole block
(``make hj-synth``) every path of the unit, those into its 204 macros
included, meets the clock with at least 405 ps of slack, and the worst one
runs from the front end's job state into the skip counter of the record
stage. The slot-bank address and enables are not duplicated, because
synthesis builds their buffer trees and they are not near the limit. The
table's idle output feeds the front end's job register enables, and that
path is the closest to the clock in the layout estimate of the same run.

Assertions
----------

``fx_hj_table_checker`` is bound into ``fx_hj_table`` and asserts:

- ``table_fe_valid`` is low after reset and after an invalidate, and rises
  only after a commit;
- the input holds while not ready, a record holds while not taken (unless an
  abort ends the job), no record is valid while ``out_table_full`` is high,
  outside a PROBE or while idle, and ``table_fe_done`` is a single pulse;
- a BUILD has at most 8,192 tuples, the input is closed during the clear
  (unless an abort opens it to drop tuples), the state RAM is not read or
  written by the build while it clears, no bucket passes 8,192 tuples and
  no overflow line is taken past the 1,024th;
- an odd store write pairs with the even tuple of the same row in the pair
  register, and the directory is never read and written in one cycle;
- every overflow line a probe reads was allocated by the current build;
- no stage that holds RAM read data sees a new read of that RAM.

Testbench
---------

``make hj-unit-table`` runs ``tb_fx_hj_table`` on seeds 1, 2 and 3. The
testbench drives the table as the front end, hash and output units would,
with random gaps on the input and random ready on the record channel, and
checks every record and every done result against its own model (the build
tuples as ordered lists per key). Bucket and tag come either from the
CRC-64 of the key or straight from key bits, which forces keys into a few
buckets with equal tags. It covers builds of 0, 1, 8,192 distinct keys and
8,192 copies of one key, colliding buckets with overflow, forty small
BUILDs after a large one in buckets it never touched followed by probes of
its keys, a PROBE after reset with no table, all join kinds, skips of 0,
within and past the first tuple's records, capacities that are random,
exact and one record short, resumed PROBEs until done, and aborts of BUILD
and PROBE. The testbench also builds and runs under Verilator
(``verilator --binary --timing --assert``).

Rates measured by ``make hj-unit-table`` with no backpressure and no input
gaps (the lowest of seeds 1, 2 and 3):

.. list-table::
   :header-rows: 1

   * - Run
     - Rate
   * - BUILD of 8,192 distinct keys, clear included
     - 0.984 tuples per cycle
   * - PROBE of 65,536 tuples, half matching, INNER
     - 0.998 probe tuples per cycle
   * - One probe tuple with 8,192 matches
     - 0.998 INNER records per cycle

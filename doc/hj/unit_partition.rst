Partition unit
==============

``fx_hj_partition`` runs the PARTITION job. It sees the input twice through
the hash unit. In the first pass it counts the tuples of each partition in a
register file. A prefix sum over those counts then gives every partition its
start, which is written back to the same file as the partition's write
pointer, and the partition table goes out as line writes. In the second pass
each tuple is placed at its partition's pointer, collected in that
partition's 64-byte write-combining line, and sent to the output unit when
the line is full or the partition has no more tuples.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_hj_partition.sv``
     - Phases, input, count and pointer pipeline, prefix sum, partition table,
       FIFO credits and results
   * - ``fx_hj_partition_lines.sv``
     - The four line banks, the bank access of each placed tuple and the
       merge of a closing tuple into its line
   * - ``fx_hj_partition_fifo.sv``
     - Line FIFO towards the output unit

Phases
------

A job start with opcode PARTITION moves the unit through the phases below.
``N`` is ``2^bits``. Partition indices are masked to ``bits`` bits on entry,
so only the first ``N`` rows of each RAM are ever used, and the clear and the
prefix sum walk only those.

.. list-table::
   :header-rows: 1

   * - Phase
     - Length
     - Work
   * - clear
     - ``N`` cycles
     - Counter rows 0 to ``N - 1`` are written with zero. ``part_hash_ready``
       is low.
   * - count
     - ``count`` tuples
     - One tuple per cycle. Each tuple adds one to its partition's counter.
   * - sum
     - ``N`` cycles, four more to drain, plus FIFO stalls
     - Row ``p`` is read, its start (the running total) is written back as
       the write pointer, start and end go into the bounds file, and the
       table entry goes into the current table line.
   * - table
     - until the FIFO is empty
     - The last table lines drain. When the output unit has taken the last
       one, ``part_fe_pass_done`` pulses.
   * - place
     - ``count`` tuples
     - One tuple per cycle while the FIFO has room. After the last tuple and
       its line have left, ``part_fe_pass_done`` pulses again with
       ``part_fe_result``.

The table holds entry ``p`` at ``table_base + 8 * p``, start in bytes 0 to 3
and count in bytes 4 to 7. Eight entries share a line, so the table takes
``max(1, N / 8)`` line writes whose strobes cover exactly ``8 * N`` bytes.
With ``bits`` 1 the only table line has strobes on bytes 0 to 15 and zeros
elsewhere.

Second pass pipeline
--------------------

Every tuple that is accepted runs down a fixed pipeline with no stall. This
is what makes the forwarding simple: a stage always knows which tuple is one
and two cycles ahead of it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - accept
     - none
     - Handshake with the hash unit. A FIFO credit is taken.
   * - 1
     - ``in_1_q``
     - Reads the pointer of the tuple's partition and its bounds (start and
       end). Compares the partition with the tuples that will be in stages
       3 and 4 next cycle.
   * - 2
     - ``in_2_q``, ``forward_stage3_2_q``, ``forward_stage4_2_q``
     - Pointer forwarded from stage 3 or 4 if either holds the same
       partition. Position, next pointer, drop, last and the first place of
       the line are formed.
   * - 3
     - ``placed_3_q``
     - Next pointer written back. Bank write of an open tuple, or bank read
       of a closing one. Line address ``output_base + 64 * (position / 4)``.
       A tuple that sends no line returns its credit.
   * - 4
     - ``merge_*_q``
     - Bank data and the closing tuple are merged with strobes and pushed
       into the line FIFO.

The first pass uses stages 1 to 3 with the counter in place of the pointer.
It adds one in every case and touches no bank.

The pointer file has one cycle of read latency, and a read does not see the
write made in the same cycle. A tuple in stage 2 therefore misses the writes
of the two tuples ahead of it, which sit in stages 3 and 4, and takes the
pointer from the younger of the two that matches its partition. Runs of one
partition (AAAA) use stage 3 forwarding, and patterns like ABAB use stage 4.
Because the pipeline never stalls, the two tuples that will sit in stages 3
and 4 are the ones in stages 2 and 3 while a tuple is in stage 1. The
partition compares are made there and registered as
``forward_stage3_2_q`` and ``forward_stage4_2_q``, so stage 2 only selects.

A tuple is dropped when its partition's pointer already equals the
partition's end, which can only happen when the input changed between the
passes. A dropped tuple leaves the pointer where it is, touches no bank, sets
``mismatch`` and is not counted in ``tuples``.

Write-combining lines
---------------------

Each partition owns row ``p`` in four one-port banks, one bank per place
(tuple slot) of its current 64-byte line. The place of a tuple is bits 1:0 of
its position. A tuple closes its line when its place is 3 or it is the last
tuple of its partition.

- An open tuple writes its own bank at its place.
- A closing tuple is not written. In its stage 3 cycle the banks of the
  earlier places held by its partition are read, and stage 4 merges the tuple
  itself in from its pipeline register.

Each bank therefore sees either one write or one read per cycle, never both.
The banks need no forwarding: the open tuples of a line are written in
earlier cycles than the closing tuple's read, and a one-port RAM returns data
written in the cycle before.

The strobes cover the places from the line's first place to the closing
tuple's place. The first place is bits 1:0 of the partition's start when the
start lies in this line, and 0 otherwise. Every place in that range was
written by a tuple of this partition earlier in the same pass, so stale bank
contents from an earlier job or another line never reach a strobed byte.
Places outside the range are sent as zeros.

For example, with partition 4 starting at position 6 and holding three
tuples, the first tuple (position 6, place 2) writes bank 2 and the second
(position 7, place 3) closes the line at ``output_base + 64``. It reads bank
2, merges itself in at place 3 and goes out with strobes on bytes 32 to 63.
The third tuple (position 8, place 0) is its partition's last and goes out
alone with strobes on bytes 0 to 15 of the next line. Partition 3, which ends
at position 5, wrote bytes 0 to 31 of the line at ``output_base + 64`` with
its own line write.

Flow control
------------

The line FIFO has six entries. A credit counter starts at six and counts
the entries that are neither filled nor promised. Every second-pass tuple and
every table entry that closes a table line takes a credit when it is issued.
A tuple that ends up sending no line gives its credit back in stage 3, and a
line gives its credit back when the output unit takes it. ``part_hash_ready``
in the second pass is high while a credit is left, so the output unit's ready
never reaches the pipeline and the FIFO can never overflow. A credit is held
for four cycles by an open tuple and about six by a closing one. Six
entries carry one tuple per cycle at full output rate, and the FIFO stays
below the 4,096 bits above which an array must be a RAM macro.

Job ends and aborts
-------------------

The second ``part_fe_pass_done`` comes at least two cycles after the first,
so a front end that registers the first pulse cannot miss the second, even
for a job of zero tuples.

While ``fe_unit_abort`` is high the unit takes and drops every tuple, clears
its pipeline valids, flushes the FIFO, returns to idle and sends no further
line. ``part_out_line_valid`` drops in the cycle the abort rises, because
the output unit takes no more lines of an ended job. No pass done follows an
abort.

If the input changed between the passes, a partition that received fewer
tuples than it counted never gets its last tuple, so its last open line is
not sent. The output array is undefined after COUNT_MISMATCH and no byte
outside it or the table is written, as the interface requires.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Wrapper and macros
     - Use
   * - counters and pointers
     - 256 x 32 bits
     - ``fx_ram_1r1w``, two 128x64 register files
     - Count in the first pass, write pointer in the second
   * - bounds
     - 256 x 64 bits
     - ``fx_ram_1r1w``, two 128x64 register files
     - Start and end of each partition, written by the prefix sum
   * - line banks
     - 4 x 256 x 128 bits
     - ``fx_ram_sp`` with ``NarrowMacros``, four 256x128 SRAMs
     - One bank per place of the write-combining lines
   * - line FIFO
     - 6 x 624 bits
     - flops
     - Line writes towards the output unit

The bounds file is read-only in the second pass. Keeping start and end apart
from the pointer lets stage 2 find drop, last and the first place with
compares instead of an add.

Timing
------

The longest path of the unit is the pointer loop of stage 2: a registered
forward select, the 3:1 pointer select, a 32-bit increment, and the drop
compare that picks between the pointer and its increment. The drop and last
compares run beside the increment, because last compares the pointer with
the end minus one, which comes from the bounds file's read data alone. The
48-bit line address add has stage 3 to itself, and the merge in stage 4 is a
2:1 select per place from the bank outputs into the FIFO.

With the partition compares in stage 2, in front of the pointer select,
synthesis of the whole block missed the clock on this loop by 332 ps, and
moving them to stage 1 took the unit to 273 ps of slack. The synthesis
document gives the block's figures.

The prefix sum reads a count, registers it, and adds it to the running total
in two 16-bit halves one stage apart, with the carry registered between
them. Each half is a loop of its own, so the sum still takes one partition
per cycle. With the whole 32-bit add in one stage, straight from the
register file's row select, synthesis missed the clock on that loop by up to
135 ps.

Assertions
----------

``fx_hj_partition_checker`` is bound to the unit. It checks that:

- a line on offer holds until taken, unless an abort or a start ends the job;
- every line is 64-byte aligned, has a strobe set, and strobes only bytes of
  the table or of the output array (``output_base`` to
  ``output_base + 16 * count``);
- lines before the second pass are table lines, and second-pass lines carry
  one run of whole tuples;
- no line is offered during an abort or while the unit reports idle;
- tuples are taken only in a pass, and every tuple is taken during an abort;
- credits plus FIFO entries never pass the FIFO depth, the FIFO never
  overflows or underflows, and an idle unit holds all its credits;
- the clear, the prefix sum and the tuple pipeline never share the counter
  file's write port;
- at most one bank is written per cycle, a closing tuple writes no bank and
  an open tuple writes exactly one;
- a pointer advances by one per placed tuple and stays put on a dropped one;
- the forward selects registered in stage 1 agree, in stage 2, with the
  partitions and valids of stages 3 and 4;
- pass done is a one-cycle pulse with the pipeline and the FIFO empty.

Testbench
---------

``make hj-unit-partition`` runs ``tb_fx_hj_partition`` on seeds 1, 2 and 3.
The testbench drives hashed tuples with partition indices it chooses, random
input gaps and random backpressure on ``out_part_line_ready``. Its model
computes the table lines and the second pass's line writes from the job
alone, as a stable scatter, and every line the unit sends is compared in
order for address, strobes and the bytes under the strobes. Every strobe is
also checked to fall inside the table or the output array. The result and
the order of the pass done pulses are checked too.

The directed jobs are: a count of 0, a count of 1, every tuple in one
partition, odd counts with empty partitions between them, partitions of 0 to
3 tuples so that most 64-byte blocks hold several partitions, a sparse job at
8 bits, 1 bit, the ABAB, AAB and ABCAAB patterns for the two forwarding
distances, long runs, 70,001 tuples so that starts and ends pass 16 bits and
the prefix sum's carry between its halves is used, two mismatch jobs (moved tuples, and tuples sent to an
empty partition), a BUILD start, an abort in each of the first pass, the
table and the second pass with lines waiting in the FIFO, and a reset in the
second pass. Each abort and the reset is followed at once by a clean job.
Fourteen random jobs follow, with 1 to 8 bits, up to 4,000 tuples and a
mismatch in about one job in four.

The rate job places 65,536 tuples into 256 partitions with no input gap and
the output always ready. ``make hj-unit-partition`` measured 1.000 tuples
per cycle in each pass on every seed, against the 0.9 of the specification.
This is the unit alone. The figure at the top level, with the stream and
output units and the memory model, is the top-level rate test's.

The testbench also builds and runs under Verilator
(``verilator --binary --timing``), which the coverage run uses.

Hash-join engine interface specification
========================================

The hash-join engine splits relations in host memory into partitions and
joins a partition of one relation against a partition of another. Software
posts 64-byte job descriptors into one submission ring and reads 32-byte
completions from one completion ring. Jobs run one at a time in ring order,
and each job sees the memory that the jobs before it left.

A relation is an array of 16-byte tuples, each a 64-bit key in bytes 0 to 7
and a 64-bit payload in bytes 8 to 15, little-endian. Keys are unsigned and
compared as 64-bit values.

Ports
-----

The block has one clock and one reset. All ports are synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset. Assertion is asynchronous. Release is synchronized
       inside the block and takes effect two clock edges after ``rst_n``
       rises.
   * - ``s_axil_*``
     - subordinate
     - 8-bit address, 32-bit data
     - AXI4-Lite registers. ``awprot`` and ``arprot`` are ignored.
   * - ``m_axi_*``
     - manager
     - 48-bit address, 256-bit data, 4-bit ID
     - AXI4 to host memory. Only INCR bursts of 32-byte beats are issued
       (``awsize`` and ``arsize`` are 5), no burst crosses a 4 KiB boundary,
       ``awcache`` and ``arcache`` are ``0011`` and ``awprot`` and ``arprot``
       are zero. There are no ``lock``, ``qos``, ``region`` or user signals.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

Memory transactions
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ID
     - Use
   * - read 0
     - Input relation, bursts of up to 16 beats
   * - read 1
     - Descriptor fetch, one 2-beat burst per descriptor
   * - write 0
     - Job output: partitioned tuples, partition table and result records
   * - write 1
     - Completion entries, one beat each

Responses on one ID must keep AXI order. Responses on different IDs may come
back in any order, and read data of different IDs may interleave.
``m_axi_rready`` and ``m_axi_bready`` rise at the first clock edge after the
synchronized reset is released and stay high until the next reset. A response with
``SLVERR`` or ``DECERR`` is an error.

The engine reads only the 32-byte beats that hold input tuples. It writes
only bytes inside a job's output array and, for a PARTITION, its partition
table, with byte strobes on partial beats. A beat may be written with no
strobe set.

Registers
---------

Registers are 32 bits wide at the offsets below. A read of an unlisted
offset returns 0 and a write to it is ignored. Both get an OKAY response.
Byte strobes are ignored, so every write writes the whole register.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00
     - ``ID``
     - RO
     - ``0x484A0001``.
   * - 0x04
     - ``CTRL``
     - RW
     - Bit 0 ``ENABLE``. See below.
   * - 0x08
     - ``STATUS``
     - RO
     - Bit 0 ``BUSY``: a descriptor has been fetched and the write response
       of its completion has not yet arrived. Bit 1 ``FETCH_ERROR``: a descriptor fetch failed and the
       ring has stopped. Bit 2 ``CPL_ERROR``: a completion write failed and
       the ring has stopped. Bit 3 ``TABLE_VALID``: a table is built.
       Bit 4 ``ENABLE_REFUSED``: the last write of ``CTRL.ENABLE`` from 0 to
       1 was refused.
   * - 0x0C
     - ``INT_STATUS``
     - RW1C
     - Bit 0 ``COMPLETION``: a completion entry was written. Bit 1
       ``ERROR``: ``FETCH_ERROR`` or ``CPL_ERROR`` was set. Writing 1 clears
       a bit.
   * - 0x10
     - ``INT_ENABLE``
     - RW
     - Bits 1:0 enable the bits of ``INT_STATUS`` onto ``irq``.
   * - 0x14
     - ``JOBS_DONE``
     - RO
     - Completions written since reset, wrapping at 2^32.
   * - 0x20
     - ``SQ_BASE_LO``
     - RW
     - Submission ring base, bits 31:0. Bits 5:0 are ignored and read 0.
   * - 0x24
     - ``SQ_BASE_HI``
     - RW
     - Submission ring base, bits 47:32 in bits 15:0.
   * - 0x28
     - ``SQ_SIZE``
     - RW
     - Bits 3:0: the ring holds ``2^SQ_SIZE`` descriptors, 1 to 12. Other
       values are taken as the nearest of 1 and 12, and the register reads
       back as written.
   * - 0x2C
     - ``SQ_TAIL``
     - RW
     - Doorbell: index of the next slot software will fill, bits 11:0.
   * - 0x30
     - ``SQ_HEAD``
     - RO
     - Index of the next descriptor the engine will fetch.
   * - 0x40
     - ``CQ_BASE_LO``
     - RW
     - Completion ring base, bits 31:0. Bits 5:0 are ignored and read 0.
   * - 0x44
     - ``CQ_BASE_HI``
     - RW
     - Completion ring base, bits 47:32 in bits 15:0.
   * - 0x48
     - ``CQ_SIZE``
     - RW
     - Bits 3:0: the ring holds ``2^CQ_SIZE`` entries, 1 to 12, taken as
       for ``SQ_SIZE``.
   * - 0x4C
     - ``CQ_HEAD``
     - RW
     - Index of the next completion software will consume, bits 11:0.
       Writing it returns entries to the engine.
   * - 0x50
     - ``CQ_TAIL``
     - RO
     - Index of the next completion the engine will write.

All reset values are 0. Indexes count modulo the ring size, so only their
low ``SQ_SIZE`` or ``CQ_SIZE`` bits are kept.

Enable
~~~~~~

``CTRL.ENABLE`` starts and stops the ring. A write that sets it from 0 to 1
sets ``SQ_HEAD``, ``SQ_TAIL``, ``CQ_HEAD`` and ``CQ_TAIL`` to 0, the phase to
1, and clears ``FETCH_ERROR``, ``CPL_ERROR`` and ``ENABLE_REFUSED``. Such a
write while ``STATUS.BUSY`` is 1 is refused: ``ENABLE`` stays 0, nothing
else changes, and ``ENABLE_REFUSED`` is set. A write of 0 is always
accepted. It stops the fetch of further descriptors, and a job already
fetched still runs and writes its completion. A descriptor whose fetch is in
flight at the write of 0 also runs, unless a restart comes before its beats
return, which drops it.

The base and size registers, ``SQ_TAIL`` and ``CQ_HEAD`` can be written at
any time, but base and size must be changed only while ``ENABLE`` is 0 and
``BUSY`` is 0, because a job in progress uses them.

Submission ring
~~~~~~~~~~~~~~~

The ring is ``2^SQ_SIZE`` slots of 64 bytes at ``SQ_BASE``. Head equal to
tail means empty, so at most ``2^SQ_SIZE - 1`` descriptors can be posted.
The engine fetches the descriptor at ``SQ_HEAD`` when ``ENABLE`` is 1, no
error bit is set, ``SQ_HEAD`` differs from ``SQ_TAIL`` and the completion
ring has a free entry. ``SQ_HEAD`` advances when the fetch completes. The
engine may fetch the next descriptor while a job runs, so job outputs must
not overlap the rings.

Completion ring
~~~~~~~~~~~~~~~

The ring is ``2^CQ_SIZE`` entries of 32 bytes at ``CQ_BASE``, and all of
them can be used. The engine counts the entries it has written and software
has not yet returned, and fetches a descriptor only while that count, plus
one for a job in progress, is below ``2^CQ_SIZE``. Software returns entries
by writing ``CQ_HEAD``. A write returns every written entry before the new
head, and a head equal to ``CQ_TAIL`` returns every written entry, even on a
full ring. Software therefore writes ``CQ_HEAD`` only after it has read the
entries that the write returns.

Each entry carries a phase bit, 1 on the first pass around the ring after
enable, 0 on the second, and so on, so software finds new entries by their
phase. ``CQ_TAIL`` advances when the entry's write is issued.
``INT_STATUS.COMPLETION`` is set and ``JOBS_DONE`` counts when its write
response arrives without an error.

Jobs
----

Jobs run one at a time in ring order. A job ends when every read it issued
has returned, its pipeline holds nothing, and every write it issued has its
response. Its completion is written after that, and the next job issues its
first read only after that too. So no tuple of one job reaches the next,
even when a job ends early.

.. list-table::
   :header-rows: 1

   * - Job
     - Opcode
     - Reads
     - Writes
   * - PARTITION
     - 1
     - the input relation, twice
     - the partitioned relation and the partition table
   * - BUILD
     - 2
     - the build relation
     - nothing, it fills the on-chip table
   * - PROBE
     - 3
     - the probe relation
     - result records

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Use
   * - 0
     - ``opcode``
     - 1, 2 or 3
   * - 1
     - ``flags``
     - Bit 0 ``HASH``: the partition index is taken from the CRC-64 of the
       key (1) or from the key itself (0), PARTITION only. Bits 2:1
       ``JOIN``: 0 INNER, 1 SEMI, 2 ANTI, PROBE only. Other bits are
       ignored.
   * - 2
     - ``bits``
     - Partition index width, 1 to 8, PARTITION only
   * - 3
     - ``shift``
     - Lowest hash bit of the partition index, PARTITION only
   * - 4-7
     - ``user_tag``
     - Returned in the completion
   * - 8-15
     - ``input_base``
     - Address of the input relation, 16-byte aligned
   * - 16-19
     - ``count``
     - Tuples in the input relation
   * - 20-23
     - ``skip``
     - Records of the first probe tuple not to write, PROBE only
   * - 24-31
     - ``output_base``
     - Address of the output array (PARTITION) or result buffer (PROBE),
       64-byte aligned
   * - 32-35
     - ``capacity``
     - Result buffer size in bytes, PROBE only
   * - 40-47
     - ``table_base``
     - Address of the partition table, 64-byte aligned, PARTITION only
   * - 36-39, 48-63
     - reserved
     - Ignored

Fields marked for one job are ignored by the others.

Completion
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0-3
     - ``user_tag``
     - From the descriptor
   * - 4
     - ``opcode``
     - From the descriptor
   * - 5
     - ``status``
     - See below
   * - 6
     - ``phase``
     - Bit 0 is the phase, the other bits are 0
   * - 7
     - reserved
     - 0
   * - 8-11
     - ``tuples``
     - PARTITION: tuples placed in the output. BUILD: tuples stored. PROBE:
       probe tuples finished.
   * - 12-15
     - ``next_records``
     - PROBE ended OUTPUT_FULL: records of the next probe tuple written in
       all, the skip included where that tuple is the job's first.
       Otherwise 0.
   * - 16-19
     - ``bytes_written``
     - PROBE: bytes of result records written. Otherwise 0.
   * - 20-31
     - reserved
     - 0

For INVALID, TABLE_FULL, NO_TABLE and MEM_ERROR the three counts are 0.

Statuses
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - The job finished.
   * - 1
     - INVALID
     - The descriptor breaks a rule below. Nothing is read or written.
   * - 2
     - TABLE_FULL
     - A BUILD of more than 8,192 tuples, rejected before any read.
   * - 3
     - NO_TABLE
     - A PROBE while no table is valid, rejected before any read.
   * - 4
     - OUTPUT_FULL
     - A PROBE stopped because its next record did not fit.
   * - 5
     - COUNT_MISMATCH
     - The second pass of a PARTITION met more tuples of a partition than
       the first pass counted.
   * - 6
     - MEM_ERROR
     - A read or write of the job's data had an error response.

A descriptor is INVALID when its opcode is not 1, 2 or 3, when an address
that the job uses is not aligned as the descriptor table gives (16 bytes for
``input_base``, 64 bytes for ``output_base`` and ``table_base``) or has a bit
above 47 set, when a
PARTITION has ``bits`` outside 1 to 8 or ``shift + bits`` above 64, or when a
PROBE has ``JOIN`` equal to 3 or a ``capacity`` below one record of its join
kind (32 bytes for INNER, 16 for SEMI and ANTI). The checks are made in this
order of precedence: INVALID, then TABLE_FULL or NO_TABLE. They are made
whatever the count, and a count of 0 is valid for every job.

Hash
----

HASH mode and the table use the CRC-64 of the key with the ECMA-182
polynomial ``0x42F0E1EBA9EA3693``, not reflected, starting from 0 and with
no final inversion. The message is the key's eight bytes in memory order
(bits 7:0 first), each byte taken most significant bit first. This is the
CRC-64/ECMA-182 of the common catalogues, whose check value for the ASCII
string ``123456789`` is ``0x6C40DF5F0B497347``. A few keys and their CRC:

.. list-table::
   :header-rows: 1

   * - Key
     - CRC-64
   * - ``0x0000000000000000``
     - ``0x0000000000000000``
   * - ``0x0000000000000001``
     - ``0x6E4D3E593561EE88``
   * - ``0x0123456789ABCDEF``
     - ``0x80140022C0094B49``
   * - ``0xFFFFFFFFFFFFFFFF``
     - ``0xFCACBEBD5931A992``

The CRC is a bijection on 64-bit keys.

The table indexes its buckets by bits 63:52 of the CRC and tags entries with
bits 51:36. A partitioning step before a join should therefore take its
partition bits below bit 36 of the CRC (``shift + bits`` at most 36 in HASH
mode), so that the tuples of one partition spread over all buckets. Any
split still gives correct results, only slower.

PARTITION
---------

The partition index of a tuple is ``(h >> shift) mod 2^bits``, where ``h``
is the key in RADIX mode and its CRC-64 in HASH mode. The first pass counts
the tuples of each partition. The engine then writes the partition table:
``2^bits`` entries of 8 bytes at ``table_base``, entry ``p`` holding the
start (bytes 0 to 3) and count (bytes 4 to 7) of partition ``p``, where the
start is the sum of the counts of partitions below ``p``. The second pass
issues its first read only after the last beat of the table's writes has
been sent.

The second pass writes each tuple to ``output_base + 16 * i``, where ``i``
is its partition's start plus the number of tuples of that partition before
it in the input. So partitions are contiguous in index order and keep their
input order. For example, with ``bits`` 1 in RADIX mode and keys 4, 3, 2, 1,
partition 0 holds 4 and 2 and partition 1 holds 3 and 1, the table reads
(0, 2) and (2, 2), and the output is 4, 2, 3, 1.

If the input changes between the passes so that the second pass meets more
tuples of a partition than the first counted, the extra tuples are dropped,
the job ends COUNT_MISMATCH after the second pass, and ``tuples`` reports
the tuples placed. The table keeps the first pass's counts. The contents of
the output array are then undefined, but no byte outside it and the table is
written.

A read error in either pass ends the job MEM_ERROR. The table may then be
written or not, and the output array is undefined.

BUILD and PROBE
---------------

A BUILD stores up to 8,192 tuples in an on-chip table in input order. The
table is valid from a BUILD that ends OK until the next BUILD, whatever that
BUILD's status, or until reset. A BUILD that ends with any other status
leaves no valid table. A BUILD of 0 tuples builds a valid empty table.

A PROBE reads its relation in order and, for each probe tuple, finds the
build tuples with an equal key. It writes records into the result buffer at
``output_base``, one after another with no gaps, in probe order, and the
records of one probe tuple in build order.

.. list-table::
   :header-rows: 1

   * - Join
     - Record
     - Bytes
   * - INNER
     - one per matching build tuple: key, build payload, probe payload, 8
       zero bytes
     - 32
   * - SEMI
     - the probe tuple, once, if it has a match
     - 16
   * - ANTI
     - the probe tuple if it has no match
     - 16

The first ``skip`` records of the job's first probe tuple are not written. A
``skip`` at or above that tuple's record count writes none of them.

When the next record would pass ``capacity`` bytes, the job stops with
OUTPUT_FULL. ``tuples`` reports the probe tuples whose records were all
written, and ``next_records`` the records of the next probe tuple written so
far, the skip included where it is the job's first tuple. A job whose last
record exactly fills the buffer ends OK. Software resumes with a PROBE of
the same table from tuple ``tuples`` (``input_base + 16 * tuples``, ``count
- tuples``) with ``skip`` set to ``next_records``, and sees every record
exactly once, even when one probe tuple has more records than a buffer
holds.

For example, with a build of keys 5 (payload a), 7 (b) and 5 (c), an INNER
PROBE of keys 5 (x) and 6 (y) and 7 (z) writes (5, a, x), (5, c, x) and
(7, b, z). With ``capacity`` 32 it writes (5, a, x) and ends OUTPUT_FULL
with ``tuples`` 0 and ``next_records`` 1. The resumed PROBE of all three
tuples with ``skip`` 1 writes (5, c, x) and ends OUTPUT_FULL with
``tuples`` 2 and ``next_records`` 0, because key 6 has no record and so
finishes at once. The PROBE resumed from key 7, at ``input_base + 32``,
writes (7, b, z) and ends OK.

The table stays valid across PROBE jobs, so one build can serve several
probe relations. A read or write error ends a PROBE MEM_ERROR and leaves the
table valid. The contents of the result buffer are then undefined, and no
byte outside its ``capacity`` bytes is written. A read error takes effect
where its beat stands in the input: the tuples before the failed beat are
still processed, and a PROBE that stops OUTPUT_FULL on one of them ends
OUTPUT_FULL, because no tuple of the failed beat would be used. Otherwise a
read error ends the PROBE MEM_ERROR. A write error on its records always
ends it MEM_ERROR. A read error ends a BUILD MEM_ERROR and leaves no valid
table.

Errors
------

A read error on a descriptor fetch stops the ring. ``STATUS.FETCH_ERROR``
and ``INT_STATUS.ERROR`` are set, ``SQ_HEAD`` stays at the descriptor that
failed, and no completion is written for it. A write error on a completion
entry stops the ring the same way with ``STATUS.CPL_ERROR``, and
``CQ_TAIL`` has already advanced past the entry, which sets no
``INT_STATUS.COMPLETION`` and is not counted in ``JOBS_DONE``. A descriptor
already fetched when the ring stops, by an error or by a write of
``ENABLE`` 0, still runs and writes its completion. Software restarts the
ring by writing ``CTRL.ENABLE`` 0 and then 1.

A read or write error on a job's data ends that job MEM_ERROR once every
write it issued has its response, as for any job end.

Where requests meet
-------------------

Jobs never overlap, so no two jobs meet on a tuple, a table entry or an
output byte. Within a job, each output byte is written by at most one line
or record, except that two partitions can write disjoint halves of one
64-byte block. Those writes use one ID and so land in issue order, and
their strobes never overlap.

The descriptor fetch of a later job can be in flight while a job runs. Its
read meets no write of the running job, because job outputs must not
overlap the rings.

A register write and the engine can meet on ``CQ_HEAD``, ``SQ_TAIL`` or
``CTRL``. A doorbell write that lands in the cycle the engine compares head
and tail is seen in the next cycle. A ``CQ_HEAD`` write frees entries from
the next cycle. ``INT_STATUS`` bits set by the engine in the cycle of a
write-1-to-clear of the same bit stay set.

Reset
-----

While the synchronized reset is asserted, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low and no valid is high on the
manager port. The register port accepts an access in the first cycle after
the synchronized reset is released. Reset clears every register, every
pointer, the phase and the table, so no table is valid afterwards. The
memory port's subordinate must be reset together with the block: no
response to a transaction issued before reset may arrive after it. Writes in
flight at reset may or may not reach memory, and a job in progress at reset
writes no completion.

Output unit
===========

``fx_hj_output`` is the only writer of job data. In a PROBE it packs result
records into 32-byte beats at ``output_base`` upward and writes them in
bursts. In a PARTITION it writes each line from the partition unit as one
two-beat burst. Every beat goes through a staging FIFO, and a burst's AW is
queued only once all of its beats are staged, so the AW always goes out
ahead of its W beats and the W beats of a burst follow each other with no
gap. While records arrive every cycle, the first beat of each burst also
waits for a lead of staged beats behind it, so that consecutive bursts
follow each other with no gap as well.

Records
-------

An INNER record fills a beat. SEMI and ANTI records are 16 bytes, so the
first of two waits in a half-beat register until the second completes the
beat. The unit keeps the next record address, the room left in the buffer and
the bytes written (``out_fe_bytes``), all set at the job's start.
``out_table_full`` is high while the room left is below one record of the
job's kind, and ``out_table_record_ready`` is low then, or while the staging
FIFO or the burst queue has no room.

A burst is open from its first beat. It closes when it reaches 16 beats,
when its beat is the last one of a 4 KiB page, or when it is flushed. A
flush happens four cycles after the last record if nothing follows, and at
once when the buffer is full or the job is aborted, because then no record
follows. A flush writes a waiting half beat with its low strobes only. The
next record then goes into the high half of that beat, which starts a new
burst with its high strobes only. For example, three SEMI records followed
by a pause are written as one burst of two beats, the second with strobes
15:0, and a fourth record is later written as a 1-beat burst with strobes
31:16 at the same address.

Partition lines
---------------

A line is taken only in a PARTITION job and only when no record burst is
open. Its low beat is written to the FIFO in the cycle of the handshake and
its high beat in the next, with their strobes, and the line's AW (length 1)
is queued then. A line is taken every second cycle at most, which is the
whole W port.

Write channels
--------------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Built from
   * - staging FIFO
     - 64 x 288 bits (data and strobes)
     - ``fx_ram_1r1w``, five 64x64 register file macros
   * - burst queue
     - 8 x (48-bit address, 8-bit length)
     - flops

The burst queue has a write pointer, an issue pointer for AW and a done
pointer for W. An entry is freed when the last W beat of its burst is sent.
The head beat of the FIFO waits in the RAM's output register and drives
``out_mem_w`` directly. It is valid once the AW of its burst has gone, and
``last`` comes from a beat counter compared with the queued length. The next
RAM read is made in the cycle the head beat is taken, unless that read is
the first beat of a burst held back for the lead below.

Every AW taken raises an 8-bit response counter and every write response
lowers it. AW is held back while the counter is at 255. ``out_fe_error`` is
set by a response with an error and cleared at the next job start.
``out_fe_idle`` is high when nothing is staged or open, the burst queue is
empty and every write has its response. An abort does not drop anything, so
every write that the unit accepted is issued and answered.

Burst lead
~~~~~~~~~~

A burst's length is fixed only when its last beat is staged or a flush
closes it, so a 16-beat burst cannot send its first beat until 16 cycles
after that beat was staged. Two cases would leave W idle between bursts
while records arrive every cycle:

- The first burst of a stream is short because the buffer starts just
  below a page end. A buffer 14 beats below a 4 KiB boundary starts with a
  14-beat burst, which is sent before the 16-beat burst behind it is
  staged, and W would wait two cycles for that burst's AW.
- The last burst of a stream is not full, so its AW waits for the flush
  four cycles after the last record, while the full burst ahead of it may
  already be sent.

We avoid both with a lead. While a record was taken in the previous cycle
(the pause counter is 0), the first beat of a burst is read from the FIFO
only when the FIFO holds at least 20 beats, which is 16 beats for the next
burst and four for the flush delay. Later beats of a burst are read
without waiting, and once the records pause, a first beat is read as soon
as it is staged. The lead is capped at the FIFO depth.

With records every cycle a beat therefore spends about 20 cycles in the
FIFO, and W carries a beat in every cycle from the first record beat to the
last, whatever the buffer's alignment. The lead adds latency, not
throughput.

Timing
------

The record and line payloads pass through one 3:1 select into the RAM's
write port, and the readies come from flops. The RAM's read enable is the
W handshake gated by a compare of the FIFO level with a constant. The
widest arithmetic is the 32-bit room and byte counters and the 48-bit
record address, each stepped by a constant, and the record address
increment is also the unit's worst path in ``make hj-synth``, with 338.6 ps
to spare. With INNER records always offered and the write channel always
ready, the unit took 1.000 records per cycle over 4,096 records
(``make hj-unit-output``).

Checks
------

The bound checker ``fx_hj_output_checker`` asserts that AW and W hold while
they wait, that every burst is beat aligned, at most 16 beats long and inside
one page, that every W beat follows its AW and ``last`` marks the burst's
last beat, that only the first and last beats of a PROBE burst have partial
strobes, that ready is low while full, that the bytes written never pass the
capacity, that records match the job's kind, that lines are 64-byte aligned,
that the FIFO level and queue use stay within their sizes, that no response
arrives unasked and that idle means quiet.

The testbench ``tb_fx_hj_output`` (``make hj-unit-output``, seeds 1 to 3)
drives records and lines with random gaps, random AW and W ready, error
responses and aborts, and compares every byte written with the records and
lines sent. It checks that no byte outside them is written, that
``out_fe_bytes`` matches, and that a job stops only when the next record no
longer fits. It also runs INNER jobs with a record every cycle and the write
channel always ready from each of the 64 places of a 64-byte-aligned buffer
in a page, with 192 to 255 records so that the last burst takes every
length from 1 to 16 beats, and checks that W carries a beat in every cycle
from the job's first beat to its last.

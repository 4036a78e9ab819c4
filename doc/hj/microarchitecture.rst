Hash-join engine microarchitecture
==================================

The engine runs one job at a time. The front end fetches a descriptor,
decodes it and holds the decoded job (``fe_unit_job``) stable for the whole
job. It then starts the units with a one-cycle ``fe_unit_job_start`` and
hands the stream unit one command per pass over the input. Tuples flow from
the stream unit through the hash unit into either the partition unit or the
table, and whatever those produce goes through the output unit to memory.
Every stage passes tuples by valid and ready, so a full write channel stalls
the whole chain back to the input FIFO.

::

   AXI4-Lite --> fx_hj_frontend --(job, pass commands)--+----------------+
     irq <----   ring fetch,                            |                |
                 decode, jobs,                          v                v
                 completions              fx_hj_stream --> fx_hj_hash --> fx_hj_partition --+
                    ^                      reads, FIFO,     CRC-64,    \   counts, lines    |
                    |                      unpacking        fields      \                   v
                    |                          ^                         +-> fx_hj_table --> fx_hj_output
                    |                          |                             build, probe    records, lines,
                    +------------------- fx_hj_memory <-----------------------------------------+  responses
                                          AXI4 manager --> AXI4

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - RAMs
   * - ``fx_hj_frontend``
     - Registers, ring fetch, decode, job sequencing, completion writes,
       interrupt
     -
   * - ``fx_hj_stream``
     - Input addresses, 16-beat reads with four or more in flight, beat to
       tuple unpacking in order, drop of beats after an abort
     - tuple FIFO
   * - ``fx_hj_hash``
     - CRC-64 in two stages, partition, bucket and tag fields
     -
   * - ``fx_hj_partition``
     - Counters, prefix sum, partition table, write pointers, write-combining
       lines
     - lines 4 x 256 x 128 bits, counters and pointers in 1R1W files
   * - ``fx_hj_table``
     - Bucket state clear, build into store and directory, probe, key
       compare, join kinds, resume skip
     - store 4,096 x 256 bits, directory 5,120 lines of eight slots, bucket
       state in 1R1W files
   * - ``fx_hj_output``
     - Records into write bursts, capacity check, partition line writes,
       write responses per job
     - staging FIFO
   * - ``fx_hj_memory``
     - AXI4 manager, read and write arbitration, IDs, response routing
     -

The RAMs sit behind the common wrappers ``fx_ram_sp`` and ``fx_ram_1r1w``,
and the reset synchronizer ``fx_rst_sync`` is the common one. All three are
shared with the index engine.

Unit interfaces
---------------

Signals are named source, destination and meaning. The records are the
packed structs of ``fx_hj_pkg``. Every channel with a ``ready`` transfers in
a cycle where valid and ready are both high, and valid with its data holds
until then.

Job control
~~~~~~~~~~~

``fe_unit_job`` is valid from the cycle of ``fe_unit_job_start`` until the
next start and does not change in between. Each unit clears its per-job
state at the start pulse.

``fe_unit_abort`` is a level, raised when the front end ends the job early
(a read error, a write error, or the table's OUTPUT_FULL) and dropped at the
next start. While it is high, the stream unit issues no new read and drops
every returning beat, and the hash, partition and table units accept and
drop every tuple offered to them and produce no further output. The output
unit still writes what it has already accepted, so that every issued write
gets its response.

``fe_table_invalidate`` pulses for every decoded BUILD, before its start and
also for a BUILD that is rejected. ``fe_table_commit`` pulses when a BUILD
ends with status OK. ``table_fe_valid`` is high from a commit to the next
invalidate, and low after reset.

Each unit reports idle (``*_fe_idle``) when it holds no tuple, no pending
line or record and, for the stream and output units, no outstanding memory
transaction. The front end ends a job only when every unit is idle.

Stream unit
~~~~~~~~~~~

A command (``fe_stream_cmd``, base and tuple count) is one pass. The base is
16-byte aligned, so the first tuple can sit in the high half of its beat.
The stream unit reads the 32-byte beats that hold the bytes ``base`` to
``base + 16 * count - 1`` in INCR bursts of up to 16 beats that never cross a
4 KiB boundary, with up to four or more bursts outstanding. It reserves FIFO
space for a whole burst before it issues it, so returning beats are always
accepted. It sends the ``count`` tuples in order to the hash unit and raises
``stream_hash_last`` with the last one. A count of 0 reads nothing and sends
nothing. ``stream_fe_cmd_ready`` is high only while the unit is idle.

A beat with a read error raises ``stream_fe_error`` for one cycle. The unit
still sends the tuples of earlier beats, sends no tuple from that beat or
any later beat of the pass, and keeps dropping beats until every issued read
has returned. The front end raises the abort only once every unit is idle,
so a PROBE that stops OUTPUT_FULL before the failed beat keeps that status.

Hash unit
~~~~~~~~~

The hash unit computes the CRC-64 of the key in two pipeline stages and
then forms the fields of ``hj_hashed_t``. The partition index is
``((hash_mode ? crc : key) >> shift)`` masked to ``bits`` bits. The bucket is
``crc[63:52]`` and the tag ``crc[51:36]``, whatever the mode. ``last`` is
carried through. The top steers the hashed tuple to the partition unit in a
PARTITION job and to the table otherwise.

Partition unit
~~~~~~~~~~~~~~

At the start pulse the unit clears its counters, holding
``part_hash_ready`` low until that is done. The first pass counts the job's
``count`` tuples. The unit then forms the prefix sum and sends the partition
table as 64-byte line writes with byte strobes that cover exactly
``8 * 2^bits`` bytes from ``table_base``. It pulses ``part_fe_pass_done``
when the output unit has accepted the last table line, and the front end
then starts the second pass.

The second pass places each tuple at its partition's write pointer and sends
a line write when a tuple fills the last place of its line or is the last
tuple of its partition. A tuple that would pass its partition's count is
dropped and sets ``mismatch``. After ``count`` tuples the unit pulses
``part_fe_pass_done`` again with ``part_fe_result`` (tuples placed and the
mismatch flag), once its last line write has been accepted. A count of 0
still writes the table and pulses twice, and its second pulse can come
before the front end has sent the second command.

Table unit
~~~~~~~~~~

A BUILD clears the bucket state at its start, holding ``table_hash_ready``
low meanwhile, then stores its ``count`` tuples and pulses ``table_fe_done``
with ``tuples`` equal to the number stored.

A PROBE sends records (``hj_record_t``, ``inner`` set for a 32-byte INNER
record, clear for a 16-byte SEMI or ANTI record in the low 128 bits) in
probe order, and the matches of one probe tuple in build order. The first
``skip`` records of the job's first probe tuple are not sent. When
``out_table_full`` is high while a record is ready to go, the unit stops and
pulses ``table_fe_done`` with ``output_full`` set, ``tuples`` the number of
probe tuples finished and ``next_records`` the records of the next probe
tuple sent in all, the skip included where that tuple is the job's first.
Otherwise it pulses ``table_fe_done`` after the last probe tuple with
``tuples`` equal to ``count`` and ``next_records`` zero. After its done pulse
it accepts and drops tuples until the next start.

Output unit
~~~~~~~~~~~

The output unit writes records contiguously from ``output_base`` and counts
their bytes in ``out_fe_bytes``. ``out_table_full`` is high while the byte
count plus one record of the job's kind would pass ``capacity``, and
``out_table_record_ready`` is low while it is high. Records are packed into
beats and bursts of up to 16 beats that never cross a 4 KiB boundary, with
byte strobes on partial beats, and staged data is written once the record
stream pauses. Each partition line goes out as one two-beat burst at its
address with its strobes. ``out_fe_error`` is high from a write response
with an error to the next start, so it can still be high in the start
cycle, and the front end takes unit errors only from the cycle after it.

Memory unit
~~~~~~~~~~~

Reads: the front end's descriptor fetches use ID 1 and the stream unit's
reads ID 0, so each stream's data comes back in order. ``m_axi_rready`` is
high out of reset, because both receivers always accept. Writes: the output
unit uses ID 0 and completion writes ID 1. The W beats of each burst follow
its AW in the order the AWs were granted, and write responses are routed by
ID. The unit never holds a valid on the manager port during reset.

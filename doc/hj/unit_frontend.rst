Hash-join front end
===================

``fx_hj_frontend`` owns the registers, the submission and completion rings
and the order of jobs. It fetches one descriptor at a time into a
one-descriptor buffer, decodes it, runs the job by starting the units and
handing the stream unit one command per pass, and writes the job's
completion once every unit reports idle. Only one job is ever in progress,
but the next descriptor can be fetched while a job runs, so that its decode
can follow the previous completion's response at once.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fx_hj_frontend_csr``
     - AXI4-Lite port, registers, enable and restart, error bits, interrupt,
       ``JOBS_DONE``
   * - ``fx_hj_frontend_fetch``
     - Fetch issue, the 2-beat read, the descriptor buffer, ``SQ_HEAD``
   * - ``fx_hj_frontend_job``
     - Decode, job sequencing, abort, results and the completion entry
   * - ``fx_hj_frontend_cpl``
     - Completion write, ``CQ_TAIL``, ``CQ_HEAD``, phase and the credit
   * - ``fx_hj_frontend``
     - Connects the four

Registers
---------

A write is taken in the cycle where both ``awvalid`` and ``wvalid`` are high
and the B register is free or being emptied, and it is answered on B in the
next cycle. A read is taken whenever the R register is free or being
emptied and answered in the next cycle. ``awready``, ``wready`` and
``arready`` are gated by the reset, so none is high in reset, and an access
that waits through reset is taken in the first cycle after it. Address bits
1:0 are ignored, so a register is decoded by its word.

``SQ_SIZE`` and ``CQ_SIZE`` read back the four bits written, and the clamped
value (1 to 12) is kept beside them for use. ``SQ_TAIL`` and ``CQ_HEAD``
keep only their low ``SQ_SIZE`` or ``CQ_SIZE`` bits when written.

A write of ``CTRL.ENABLE`` from 0 to 1 is a restart when ``STATUS.BUSY`` is
0. The restart is combinational from the write, so the pointers in the fetch
and completion logic, the phase and the error bits all change at the same
edge as ``ENABLE``. ``BUSY`` is high while the descriptor buffer holds a
descriptor or a job is in progress, which lasts until its completion's write
response. A fetch still in flight at a restart is not a job yet. It is
dropped when its beats return, and no new fetch is issued until then.

Descriptor fetch
----------------

The fetch logic issues a read of the descriptor at ``SQ_HEAD`` when
``ENABLE`` is 1, no error bit is set, ``SQ_HEAD`` differs from ``SQ_TAIL``,
no fetch is in flight, the buffer is empty and the completion ring has a
credit. The request is registered (ID 1, two beats, address
``SQ_BASE + 64 * SQ_HEAD``). The first beat fills the low half of the buffer
and the second the high half. If either beat has an error, the buffer stays
empty, ``SQ_HEAD`` does not move and ``FETCH_ERROR`` and ``INT_STATUS.ERROR``
are set. Otherwise ``SQ_HEAD`` advances with the second beat.

The credit counts the completion entries written and not yet returned by
software, plus one for a job that holds a descriptor and has not issued its
completion yet. A fetch needs that sum below ``2^CQ_SIZE``. So a descriptor
is fetched only if its completion will have an entry, whatever the job
before it does. With a ring of two entries and no consumption, for example,
two jobs run and ``SQ_HEAD`` stops at 2.

A ``CQ_HEAD`` write returns every written entry before the new head. We
keep the occupancy as a 13-bit count, so all ``2^CQ_SIZE`` entries can be
used, and on a head write we compute the gap ``(CQ_TAIL - head)`` modulo the
ring. When the gap is at most the count, the head lies among the written
entries and the gap is what stays. Otherwise the head lies outside them and
every entry is returned. A head equal to the tail gives a gap of 0, so it
returns every entry, even on a full ring where the tail has come round to
the old head. An entry whose address goes out in the same cycle as the
head write is counted on top.

For example, with four entries, eight completions written and five
returned, the entries kept are slots 1 to 3 and ``CQ_TAIL`` is 0. A head
of 2 leaves a gap of 2 (slots 2 and 3), a head of 0 returns all three, and a
head of 1 leaves a gap of 3, which keeps all three and returns nothing.

Decode
------

The job logic takes the buffered descriptor when it is idle and every unit
reports idle, and decodes it in that cycle from the buffer's flops. The
checks below are in the specification's order of precedence. The first
that fails sets the status, and the job does not start.

.. list-table::
   :header-rows: 1

   * - Status
     - Condition
   * - INVALID
     - Opcode not 1, 2 or 3
   * - INVALID
     - PARTITION: ``input_base`` with a bit in 3:0 or above 47,
       ``output_base`` or ``table_base`` with a bit in 5:0 or above 47,
       ``bits`` outside 1 to 8, ``shift + bits`` above 64 (9-bit sum)
   * - INVALID
     - BUILD: ``input_base`` with a bit in 3:0 or above 47
   * - INVALID
     - PROBE: ``input_base`` with a bit in 3:0 or above 47, ``output_base``
       with a bit in 5:0 or above 47, ``JOIN`` of 3, ``capacity`` below 32
       (INNER) or 16 (SEMI, ANTI)
   * - TABLE_FULL
     - BUILD with ``count`` above 8,192
   * - NO_TABLE
     - PROBE with ``table_fe_valid`` low

``fe_table_invalidate`` pulses in the decode cycle for every BUILD, rejected
or not. An accepted job is loaded into ``fe_unit_job`` at the same edge, and
the start pulse and the first stream command follow in the next cycle. A
rejected job does not touch ``fe_unit_job`` and goes to its completion in
the next cycle.

Job sequencing
--------------

.. list-table::
   :header-rows: 1

   * - State
     - Leaves when
   * - ``JobIdle``
     - A descriptor is buffered and every unit is idle (decode)
   * - ``JobStart``
     - Always, after one cycle with ``fe_unit_job_start`` high
   * - ``JobRun``
     - Abort, the last ``part_fe_pass_done`` or ``table_fe_done`` (to
       ``JobDrain``), or the first ``part_fe_pass_done`` (to ``JobBetween``)
   * - ``JobBetween``
     - ``out_fe_idle``, with the second stream command (to ``JobRun``, or
       to ``JobDrain`` if the second pass is already reported), or abort
   * - ``JobDrain``
     - Every unit idle and the stream command taken, with the completion
   * - ``JobReject``
     - Always, with the completion of a rejected job
   * - ``JobWait``
     - The completion's write response

A PARTITION waits between its passes until the output unit is idle. That
makes sure the second pass's first read goes out after the table's last
write beat, as the specification asks, at the cost of one write response
time per PARTITION. A PARTITION of no tuples can report its second pass
while it waits here, because the partition unit does not need the second
command for it. The report is kept, the second command is still sent, and
the job drains once the stream unit has taken it.

``fe_unit_abort`` rises in the cycle after ``out_fe_error``, a
``table_fe_done`` with ``output_full``, or a read error that has come due,
and falls at the next decode of an accepted job, so it is low in the start
cycle. Errors are taken from the cycle after the start, because the output
unit clears ``out_fe_error`` at the start pulse and it can still be high in
the start cycle. A stream command that is pending at an abort stays valid
until it is taken, and the stream unit drops it.

A ``stream_fe_error`` is held as pending rather than acted on at once. The
stream unit still sends every tuple of the beats before the failed one, so
we wait until the stream, hash, partition and table units are all idle,
which means those tuples have been taken. The error then comes due and ends
the job MEM_ERROR, unless the table has reported ``output_full`` by then. In
that case no tuple of the failed beat would have been used and the job ends
OUTPUT_FULL, whichever came first at the ports. An ``out_fe_error`` is
always counted, so a record write that fails after OUTPUT_FULL still ends
the job MEM_ERROR.

Completion
----------

The completion entry is built in the cycle the job leaves ``JobDrain`` or
``JobReject`` and loaded, with its phase and slot address
(``CQ_BASE + 32 * CQ_TAIL``), into the AW and W registers. Both are offered
at once, the AW with ID 1 and length 0, the W as one beat with every strobe
and ``last`` set.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``status``
     - Rejected: its decode status. Otherwise MEM_ERROR if an output error
       or a counted stream error was seen, else OUTPUT_FULL, else
       COUNT_MISMATCH, else OK.
   * - ``tuples``
     - PARTITION: ``part_fe_result.tuples`` of the second pass. BUILD and
       PROBE: ``table_fe_result.tuples``. Zero for a rejected job or
       MEM_ERROR.
   * - ``next_records``
     - ``table_fe_result.next_records`` for OUTPUT_FULL, otherwise zero
   * - ``bytes_written``
     - ``out_fe_bytes`` for a PROBE that did not end MEM_ERROR, otherwise
       zero

``CQ_TAIL`` advances, and the phase flips when it wraps to 0, when the AW is
taken. ``fe_table_commit`` pulses in the cycle after a BUILD leaves
``JobDrain`` with status OK. When the write response comes back, an OKAY
sets ``INT_STATUS.COMPLETION`` and counts ``JOBS_DONE``, and an error sets
``CPL_ERROR`` and ``INT_STATUS.ERROR`` instead and counts nothing. The job
then returns to ``JobIdle``, and only after that can the next job's
decode and first read happen.

A completion error or a fetch error stops further fetches. A descriptor that
was already fetched still runs and writes its completion, as after a write
of ``ENABLE`` to 0.

Timing
------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Last descriptor beat at the front end to ``fe_unit_job_start``, with
       the front end and every unit idle
     - 2
   * - Every unit idle to ``fe_mem_cpl_aw_valid``
     - 1
   * - ``fe_mem_cpl_aw_valid`` to ``m_axi_awvalid`` (memory unit slice)
     - 1
   * - Last descriptor beat to a rejected job's ``fe_mem_cpl_aw_valid``
     - 3

The first two rows are measured by ``make hj-unit-frontend``, which prints
them as ``LATENCY`` lines and fails if either passes 4 cycles. Every
register output leaves a flop except the AXI4-Lite readies, which are gates
of the valids and the reset. The longest internal paths are the 43-bit slot
address add into the completion's AW register and the credit sum into the
fetch issue, each one adder deep.

Assertions
----------

``fx_hj_frontend_checker`` is bound to the front end.

.. list-table::
   :header-rows: 1

   * - Group
     - Properties
   * - AXI4-Lite
     - No ready or response valid in reset, ``awready`` equal to
       ``wready``, a write taken only with both valids, B and R held with
       stable payload until taken, OKAY responses, ``arready`` high
       whenever R is empty, ``irq`` equal to the enabled status bits
   * - Fetch
     - Request held with stable payload, two beats at a 64-byte address,
       one fetch at a time, the second beat marked last, no fetch while the
       buffer is full
   * - Completion
     - AW and W held with stable payload, length 0 at a 32-byte address,
       one beat with every strobe, at most one completion in flight, a
       response only when one is owed, issued only after every unit was
       idle, the credit count never above the ring size, a ``CQ_HEAD`` write
       never raising the count except by an entry issued with it
   * - Jobs
     - Start only with every unit idle and abort low, ``fe_unit_job`` stable
       outside the start cycle, invalidate in the cycle before every BUILD
       start and never with start or commit, commit only for a BUILD in
       progress, stream command held and only within a job, restart only
       when not busy

Testbench
---------

``make hj-unit-frontend`` runs ``tb_fx_hj_frontend`` on seeds 1, 2 and 3.
The front end and the memory unit are joined as in the top level, with an
AXI4 memory model at the manager port (random latency, ready and response
order within an ID, SLVERR and DECERR injection) and responders for the
stream, hash, partition, table and output units that follow the unit
interfaces of the microarchitecture document. The expected completions come
from the testbench's own decode of each descriptor and from the faults it
plans for the job, in ring order, and are checked at the memory port with
their slot address and phase.

The run covers the register map and its masks, every INVALID rule with the
valid edges beside it, TABLE_FULL and NO_TABLE and their precedence, the
pass sequence of each opcode, input bases at every 16-byte offset in a line,
read and write errors, OUTPUT_FULL alone, with a write error and with a read
error up to two cycles after the table's done, COUNT_MISMATCH, random jobs
on random ring sizes with lazy consumption, a full completion ring, each
kind of ``CQ_HEAD`` write (equal to the tail on a full ring, at the oldest
entry, part of the entries, and outside them) with the completion count
checked against the model after each, a fetch error and restart, a
completion write error with ``INT_STATUS`` and ``JOBS_DONE`` checked, a
descriptor fetched before a write of ``ENABLE`` 0 and before a failed
completion that still runs, a refused enable, the interrupt, and a reset in
mid-job with a register read and write waiting across the release. The same
testbench also builds and passes under Verilator
(``verilator --binary --timing``).

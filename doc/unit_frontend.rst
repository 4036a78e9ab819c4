Front end
=========

The front end owns the register port, the eight submission and completion
rings, descriptor fetch, decode with key composition, and the completion
writes. It is built from four blocks under ``fx_frontend``:

.. list-table::
   :header-rows: 1

   * - Block
     - Contents
   * - ``fx_frontend_csr``
     - AXI4-Lite subordinate, global and ring registers, interrupt status,
       tree table staging, fatal causes and ``STATUS.IDLE``.
   * - ``fx_frontend_fetch``
     - Fetch scheduling, the 32-entry descriptor pool, per-ring order queues,
       ``SQ_HEAD`` and fetch errors.
   * - ``fx_frontend_decode``
     - Ring selection, owed result registers, key composition, command checks
       and the queue to the dispatcher.
   * - ``fx_frontend_cpl``
     - Retirement, result registers, completion slots, ``CQ_TAIL``, the phase
       and the completion output register with its skid entry.

Normal operation
----------------

A doorbell write moves ``SQ_TAIL``. Every cycle the fetch block works out,
for each ring, the largest burst it may issue now and that burst's address
(the ring's base plus its fetch pointer). The burst is bounded by
the posted descriptors, the ring's wrap, the next 4 KiB boundary, 16
descriptors, the ring's limit of 16 pool entries and the free pool space. The
next cycle one ring is chosen round robin, its fetch pointer moves on and the
burst's entries are reserved. A cycle later the request goes to the memory
unit. A ring can have several bursts outstanding, because entries are
reserved at issue and not at drain, so a single ring covers the fetch latency
with up to 16 descriptors in flight.

Beats of one ring arrive in order. Beat 0 of a descriptor takes the lowest
free pool entry and beat 1 lands in the same entry. The entry then joins the
ring's order queue. Descriptors stay invisible to decode until the last beat
of their burst has arrived without error, and at that point ``SQ_HEAD``
advances by the burst's length.

Decode works in two stages. In the select stage a ring is eligible when its
oldest committed descriptor has a completion slot and reads no result
register that an older command of the same ring still owes. One eligible
ring is chosen round robin, the slot is reserved, the pool entry is read and
freed, and the owed count of the register the command writes goes up. Each
ring's head entry, read mask and result register are kept in registers that
follow the read pointer, so the free takes one index after the ring choice
and the eligibility check reads no queue. The
owed count rises at select rather than at the dispatcher handshake, so a
younger command one stage behind still sees it. In the compose stage the key
is built and the command is checked, and the result goes into a three-entry
queue whose head drives ``fe_disp_op_valid``. The queue's read and write
pointers are one-hot over the three entries, so no index can point past
them. The select stage only fires
when the queue and the stage behind it have room, and never in a cycle where
a fetch beat writes the pool.

The select stage also stops while a flush runs (the flush busy that
``CTRL.FLUSH`` reads), and fetching goes on. We do this because the free
stack refuses pops until limbo is empty, and a DELETE started in the flush
can put a node into limbo that only an INSERT's pass lets out, while that
INSERT waits for a pop. A flush starts only while the engine is idle, so the
queue to the dispatcher is empty when the gate closes.

At the retire handshake the completion block writes the result register when
``result_write`` is set, builds the completion entry with the ring's phase and
puts it in the output register with the address of the ring's ``CQ_TAIL``
slot. The slot address is the ring's ``CQ_BASE`` plus ``CQ_TAIL`` times 32.
Each ring keeps it in a register beside ``CQ_TAIL``, so the handshake only
selects a register. The register is loaded with ``CQ_BASE`` when the ring is
enabled and when the tail wraps, and counts up with the tail otherwise, which
is enough because the base may change only while the ring is disabled. An
add at the handshake would put the select by the retiring ring, which comes
from the dispatcher's output register, ahead of a 59-bit add, and that does
not fit in the cycle. The write
response from the memory unit sets the ring's completion interrupt bit and
ends the command.

A skid entry sits behind the output register. ``fe_disp_retire_ready`` is
high exactly when the skid entry is empty, so it comes straight from a flop,
and ``mem_fe_cpl_ready`` only ends at the enables of the two entries. A retire
that finds the output register free, or being taken in the same cycle, goes
straight into it, so with nothing stalled a completion still reaches
``fe_mem_cpl_valid`` one cycle after the retire handshake. When the memory
unit holds the output register, the next retire is parked in the skid entry
and the ready drops until the skid entry has moved up. For example, with the
memory unit's ready held low and a retire offered every cycle, two retires
are taken, the third waits at the port, and the entries leave in retire
order once the ready returns.

A completion in either entry counts as in flight. Its ring's command count
only drops at the write response, so an enable of the ring is refused while
it waits, and ``STATUS.IDLE`` stays low, which also keeps a flush from
starting.

Latency
-------

With the engine idle the front end meets these figures:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``mem_fe_fetch_beat_valid`` with ``last``
     - ``fe_disp_op_valid``
     - 3
   * - ``disp_fe_retire`` handshake
     - ``fe_mem_cpl_valid``
     - 1

Decode passes one command per cycle when the pool holds descriptors of
several rings. Fetch bursts leave the issue logic at most every third cycle,
which is well ahead of the memory port because every burst carries at least
two beats.

Descriptor pool
---------------

The pool holds 32 entries. Beat 0 and beat 1 sit in two one-port RAMs of 64
rows by 256 bits, side by side, so a descriptor is read in one cycle. Only
rows 0 to 31 are used, because the RAM wrapper addresses its 64-row macro
with six address bits and needs a depth of at least 64. The composition
fields are copied into flops when beat 1 arrives, with the shift already
folded into one rotation and the field checks done. The compose stage
therefore waits for the pool read only in its final merge.

Each entry also records the ring whose descriptor took it, so that a
restart can give back every entry of that ring in one cycle.

Each ring keeps two entries for itself, and the remaining 16 are shared. A
ring may take a new entry when its count is below two, or when the shared
part has room. The shared count is the sum over rings of the entries above
two. Two rings whose completion rings are full can therefore hold at most
all 16 shared entries plus their own four, and every other ring still has
its two.

Key composition
---------------

A composition field takes bits ``s`` to ``s + w - 1`` of a result register
half and places them at bit ``d``. We do this as one rotation right by
``s - d`` (modulo 64) followed by a mask of bits ``d`` to ``d + w - 1``.
Fields are merged in order 0 to 3, so a later field wins. As an example, a
field with ``s = 8``, ``d = 0`` and ``w = 16`` takes bits 23:8 of the source
into bits 15:0 of the key and leaves bits 63:16 of the descriptor's key in
place.

Commands that complete INVALID still go to the dispatcher with ``invalid``
set, and only ``ring``, ``tag``, ``opcode``, ``result_write`` and
``result_index`` are meaningful in them. The checks are:

.. list-table::
   :header-rows: 1

   * - Commands
     - INVALID when
   * - every command
     - the opcode is not one of 0x01 to 0x0C, or a composition field is bad
   * - SEARCH, INSERT, DELETE, PRED, SUCC, MIN, MAX, COUNT, SCAN
     - ``tree_a`` is 64 or more
   * - UNION, INTERSECT, DIFFERENCE
     - ``tree_a``, ``tree_b`` or ``tree_out`` is 64 or more, or ``tree_out``
       equals ``tree_a`` or ``tree_b``

The opcodes of this build are listed in one function, ``opcode_in_build``, in
the decode block, and every command of the interface specification is now in
it. For example, a UNION of trees 3 and 4 into tree 3 completes INVALID and
names no tree.

Completion slots
----------------

Each ring counts the slots it has reserved and not yet seen returned, and
decode may reserve while that count is below ``2^CQ_SIZE``. Software returns
slots by writing ``CQ_HEAD``. We read the new head relative to ``CQ_TAIL``:
the written entries from the head up to the tail are unread and every other
written entry is returned. A head equal to the tail therefore returns every
written entry, which is what software means after it has drained a full ring.
A write of an unchanged head while the ring is full of unread entries would
be taken the same way, so software must write ``CQ_HEAD`` only after it has
read entries.

Errors, enable and reset
------------------------

An error beat stops the ring's fetching and sets ``FETCH_ERROR`` and
``INT_STATUS`` bit ``8 + n``. Entries already taken by the failed burst are
freed at once, its reservations and those of any later burst are dropped, and
every beat still owed to the ring is discarded as it arrives. ``SQ_HEAD``
stays at the first descriptor of the failed burst. Descriptors of earlier
bursts still decode and complete. The ring fetches again only after a 0 to 1
transition of its enable and after the discarded beats have all arrived.

A 0 to 1 transition of ``RING_CTRL.ENABLE`` clears ``SQ_TAIL`` and
``CQ_HEAD`` at the write and, one cycle later, the fetch pointer, ``SQ_HEAD``,
``CQ_TAIL``, the phase (to 1), the fetch error and the ring's four result
registers. That restart pulse also discards every descriptor the ring holds.
Each pool entry that the ring owns is freed, whether its burst has finished
or not, the order queue is emptied and the ring's entry count goes to zero.
The reservations of fetches still outstanding are dropped and their beats,
including one in the cycle of the pulse, are discarded until all have
arrived, as after an error but without setting ``FETCH_ERROR``. Only then
does the ring fetch again, from slot 0. In the cycle of the pulse the ring's
head is hidden from decode, because its entry is being freed at that edge.

The write is refused instead when a command of the ring has been selected by
decode and its completion write has not been answered. The completion block
counts these commands from the select to the write response, and a select of
the ring in the very cycle of the write counts too, because the count shows
it only one cycle later. Every descriptor fetched before a taken restart has
therefore either completed before the write or is discarded by the pulse, so
no old command completes into the restarted ring and no late beat is taken
as one of its first slots. For example, when the last beat of a
one-descriptor fetch arrives in the cycle of the write, the descriptor is
committed at that edge and freed by the pulse without reaching decode. When
the beat arrived one cycle earlier, decode selects the descriptor in the
cycle of the write and the write is refused.

A write of 0 to ``RING_CTRL.ENABLE`` gates only fetching. Descriptors
already fetched still decode and complete until a restart discards them, so
``RING_STATUS.ACTIVE`` falls once a disabled ring has drained.
``CTRL.ENABLE`` gates fetching and decode for all rings.

A pulse on ``mem_fe_fatal`` sets ``FATAL_CAUSE``, ``STATUS.FATAL`` and
``INT_STATUS`` bit 16 and raises ``fe_disp_halt``. Fetch issue and decode
stop, while retirement and completion writes continue. Only reset clears the
cause.

The register port holds its ready signals and responses low while reset is
asserted, and its ready signals are gated by the reset input, so an access
is taken in the first cycle after release.

Register details
----------------

The register map is the one in the interface specification. These points are
left open there and are fixed as follows:

.. list-table::
   :header-rows: 1

   * - Register
     - Behaviour
   * - ``SQ_SIZE``, ``CQ_SIZE``
     - Bits 7:0 are stored. A value outside 1 to 12 in either register stops
       fetching for the ring, and a bad ``CQ_SIZE`` also gives no completion
       slots.
   * - ``SQ_TAIL``, ``CQ_HEAD``
     - Bits 11:0 are stored and used modulo the ring size.
   * - ``POOL_SIZE``
     - All 32 bits are stored.
   * - ``POOL_BASE_LO``, ``POOL_BASE_HI``, ``POOL_SIZE``,
       ``FREE_LIST_BASE_LO``, ``FREE_LIST_BASE_HI``
     - Taken only while idle, like ``BUMP``, ``STACK_DEPTH`` and
       ``TREE_CMD``. A write with any byte strobed while busy sets
       ``REG_REJECT``. The memory unit reads the pool base at every request
       and a changed ``POOL_SIZE`` stops its reservations for two cycles.
   * - ``TREE_SEL``
     - Bits 5:0.
   * - ``TREE_ROOT``, ``TREE_INFO`` staging
     - Reset to root ``0xFFFFFFFF``, height 0 and pin 1.
   * - ``CTRL.FLUSH``
     - Reads 1 for two cycles after the start pulse and then follows
       ``cache_fe_flush_busy``, so it never reads 0 before the cache has
       answered.
   * - ``BUMP``
     - A partial write merges the strobed bytes into the current allocator
       value.
   * - ``STATUS``
     - A write clears ``REG_REJECT`` or ``TREE_FAULT`` only when byte 0 is
       strobed.

``STATUS.TREE_FAULT`` is set by a one-cycle pulse on ``search_fe_tree_fault``
from the search pipeline, which gives one pulse per command that gives up its
descent. When a pulse arrives in the very cycle that a write of 1 to bit 4 is
taken, the pulse wins and the bit stays set, because otherwise software would
clear a fault it has never seen. A pulse one cycle after the clear sets the bit
again, and one cycle before it is cleared with the rest.
At the top level the input is the OR of the search pipeline's pulse and the
update engine's pulse for a second pass that gives up.

``STATUS.IDLE`` is the front end holding no descriptor, reservation,
outstanding fetch, command in flight or pending completion write, with
``disp_fe_idle``, ``mem_fe_idle`` and no flush.

Synthesis
---------

``make synth-frontend`` with ``SYNTH_THREADS=2`` gave these figures at the
slow corner. The budget is 13,000 registers and the 2,500 ps clock.

.. list-table::
   :header-rows: 1

   * - Instance
     - Registers
     - Worst slack (ps)
   * - ``fx_frontend``
     - 13,776
     - 286.2
   * - ``u_cpl``
     - 5,157
     - 286.2
   * - ``u_csr``
     - 1,331
     - 809.9
   * - ``u_decode``
     - 4,271
     - 564.8
   * - ``u_fetch``
     - 3,017
     - 375.8

The unit is 776 registers over its budget. The ring owner of each pool entry
accounts for 96 of them, and the same run on the tree just before it gave
13,680 registers, so the rest of the excess was already there. The worst
path runs from ``disp_fe_retire`` into the completion block's tail address
(``u_cpl/tail_addr_q``). The refusal of an enable waits for decode's ring
choice, so the register block's worst path now runs from ``CQ_SIZE``
through the select into ``SQ_TAIL``, with 809.9 ps to spare.

Assertions
----------

A checker bound into ``fx_frontend`` asserts the following. The AXI4-Lite
ready signals and responses stay low in reset. ``STATUS.TREE_FAULT`` follows
the rule above, with the clear decoded from the register port. The decode
queue's pointers stay one-hot. Every valid with a ready, on
either side, stays high with a stable payload until it is taken. Fetch
bursts have an even beat count of at most 32, are 64-byte aligned and stay
inside one 4 KiB page. A retirement that writes a result register finds that
register owed. The pool holds at most 32 entries, at most 16 per ring and at
most 16 shared. Each ring's reserved completion slots stay within
``2^CQ_SIZE`` and cover its written entries. No command is offered to the
dispatcher while a flush runs, the pool configuration does not change in a
cycle after one where the engine was busy, and a restart of a ring that is
still owed beats leaves it dropping them. A restart pulse finds no command of
the ring selected and not completed, comes with no select of the ring, and
leaves the ring with no pool entry, a zero count and no head for decode.

For the completion stage the checker asserts that ``fe_disp_retire_ready``
is the inverse of the skid entry's valid flop, that the skid entry is only
full behind a full output register, holds its entry while the memory unit
refuses and moves it up unchanged when the output register is taken, and
that a retire which finds the output register free is at the port in the
next cycle. It also keeps its own queue of the retires not yet written, and
every completion handshake must carry the ring, tag, key, value and status
of the oldest one, with the queue's depth equal to the stage's full entries.

Verification
------------

The unit testbench drives the register port, models the memory unit and the
dispatcher, and checks every command against a reference model written from
the interface specification. The memory model answers fetches from a host
memory image with random latency, interleaves the rings' beats, can put an
error on one beat, and answers completion writes after a random delay. The
dispatcher model applies random backpressure, retires in ring order with
random results and delays, and records results so that the model composes
later keys from them. Each seed runs these parts in order:

- reset, with an access offered during reset and taken in the first cycle
  after release
- the register map, byte strobes, unmapped offsets, tree registers, bump,
  flush and ``REG_REJECT``, with each pool and free-list register written
  while busy and kept
- ``TREE_FAULT`` set, sticky, cleared by a write of 1, left alone by a clear
  of ``REG_REJECT`` and the reverse, and a pulse one cycle before, in and one
  cycle after the cycle of its clear
- idle latency of decode and of completion issue
- two rings with full two-entry completion rings and 24 posted descriptors
  each, while a third ring must complete 10 commands
- at least 3,000 random commands over all eight rings with random ring
  sizes, bases near page boundaries, random composition and INVALID cases,
  among them set operations whose ``tree_b`` or ``tree_out`` is out of range
  or equal to an input, with a tree fault pulse in about one cycle in 500
  and ``TREE_FAULT`` checked afterwards
- a fetch error on one ring while another keeps running, then re-enable
- a restart of one ring while a fetch of six descriptors is outstanding,
  then five new descriptors that must each complete once
- restarts of one ring swept over every cycle from four cycles before the
  first beat of a one- and a three-descriptor fetch to ten cycles after its
  last beat, with the ring disabled while the fetch is outstanding. The
  write must be refused when a command of the ring has reached the
  dispatcher, or reaches it within two cycles of the write, and its
  completion response had not arrived before the write. After a taken write
  no earlier command may reach the dispatcher or complete, and two new
  descriptors must complete from slot 0 with phase 1. Both outcomes must
  occur in the sweep.
- a restart of a ring whose four-entry completion ring is full and not
  returned, with six more descriptors fetched and waiting for slots. The
  write must be taken, and only the three descriptors posted after it may
  complete
- completion backpressure, with the memory unit's ready following each of
  the 16 patterns of period four and then stall runs of one to eight
  cycles, while 12 commands a pattern go through one ring. The retire port
  must have been held by a full skid entry in at least 16 separate runs.
- two completions held by the memory unit and a third retire waiting at the
  port. A flush and an enable of that ring must be refused, an enable of
  another idle ring must be taken, and the three completions must then be
  written in order
- interrupt status against the responses sent, and the ``irq`` level
- a fatal cause, after which no fetch or command may appear

A run passes only with no error, at least the minimum number of completions
(``+MIN_OPS``, 3,000 by default), and both valid set operations and set
operations that are INVALID for their trees alone.

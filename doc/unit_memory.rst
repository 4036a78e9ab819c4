Memory unit
===========

``fx_memory`` is the only manager on the AXI4 port. It reads nodes for the
cache's miss slots and descriptors for the front end, writes completion
entries and dirty nodes, and keeps the allocator counters. It is split into
four parts, each in its own file, with two small helpers.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fx_memory_read``
     - Miss stage, AR arbitration, read data routing, fill pairing and the
       fill queue
   * - ``fx_memory_wbuf``
     - Write-back buffer, forwarding of misses and the node write queue
   * - ``fx_memory_write``
     - AW arbitration, W beats and write responses
   * - ``fx_memory_alloc``
     - Bump pointer, reservations and the available count
   * - ``fx_memory_skid``
     - Two-entry register slice used on AR and AW
   * - ``fx_memory_fifo``
     - Flop FIFO

Reads
-----

A miss is registered in a miss stage together with its node address and the
result of a compare against the write-back buffer. A miss that matches goes to
the buffer's forward engine. Every other miss competes with descriptor fetches
for the AR slice, and we alternate between the two when both wait. The slice
takes one request per cycle, so reads issue back to back, and its input ready
comes from a flop.

Read data is routed by RID. A fetch beat (ID 32 to 39) is registered once and
handed to the front end in the next cycle with its own response as ``error``.
A node beat (ID 0 to 31) advances a four-bit beat counter of its slot. An even
beat is written into a staging RAM at the slot's address, and the following
odd beat reads it back, so the pair leaves one cycle later as one 64-byte fill
word with bank equal to the beat index over two. The staging array is 32 x 256
bits, above the flop limit, so it sits in one 64x256 macro behind the RAM
wrapper with the upper half unused. A single port is enough because each beat
needs exactly one access, a write for an even beat and a read for an odd one.

``error`` on a fill word is the OR of the error responses of the read so far,
so on the last word (bank 7) it covers all 16 beats. The slot's error bit is
cleared with the last beat.

Fill words wait in a four-entry queue. ``m_axi_rready`` is high only while the
queue has room for every word that beats already in the pipeline can still
produce, so when the cache stops taking fills the unit stops taking read data
and never drops it. Fetch beats are held back as well in that case, which only
delays them.

Forwarding and the write-back buffer
------------------------------------

The buffer holds four nodes in a RAM of 32 rows of 512 bits (two 64x256
macros, upper half unused). A row is exactly one fill word and two W beats, so
forwarding needs one read per word and node writes run at the full W rate. A
64 x 256 layout would need two reads per fill word and would leave the W
channel at half rate while a node is being copied in.

A write-back is taken into a 4096-bit staging register when an entry is free
and the register is empty, and is copied into the RAM one row per cycle. The
entry is then queued for its node write (ID ``56 + entry``). The RAM serves one
access per cycle with this priority: W rows, copies, forward reads.

Each entry keeps its node id and four flags:

.. list-table::
   :header-rows: 1

   * - Flag
     - Meaning
   * - valid
     - Holds a node
   * - newest
     - No later write-back of the same id is in the buffer
   * - filled
     - All eight rows are in the RAM
   * - done
     - The write response has arrived

A miss matches an entry that is valid, newest and not done. A write-back taken
in the same cycle as a miss of the same id counts as older than the miss, so
the miss is forwarded from the new entry. The forward engine reads the eight
rows in bank order once the entry is filled, and its words enter the fill queue
in cycles without a word from the read pipeline. An entry leaves the buffer one
cycle after its response, but not while the miss stage or the forward engine
still points at it.

Two entries can hold the same node (for example a node written back, missed,
changed and written back again). Writes on different IDs may complete in any
order, so we let a node write issue only after every older entry of the same
id has its response. Node writes issue in arrival order, so the later write of
a node can hold up the writes behind it for one round trip. This is rare and
keeps the order simple.

Writes
------

Completion entries and node writes share the AW slice, with the same
alternation as on AR. A completion taken while the slice is empty is on
``m_axi_awvalid`` in the next cycle. Its data waits in a four-entry queue
until its AW handshake. W jobs are queued at the AW handshake, so W always
follows AW order and no W beat is sent before its address. A two-slot beat
queue feeds the W channel, with one row (two beats) per slot for a node and one
beat with ``wlast`` for a completion. Strobes are always full.

Write responses are registered once and routed by BID. IDs 40 to 47 give
``mem_fe_cpl_done`` for ring ``BID - 40``. AXI keeps responses of one ID in
order, so done responses are in order within a ring. IDs 56 to 59 mark the
buffer entry done. An error response sets ``cpl_write_error`` or
``node_write_error`` in ``mem_fe_fatal`` for one cycle, and a completion's done
is still reported with ``error`` set. ``modify_read_error`` is driven low,
because the unit cannot tell which node reads belong to an update's second
pass.

Allocator
---------

Only the bump part is built. ``stack_depth`` and ``limbo_count`` read as zero.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - Reserve of ``n``
     - ``mem_upd_reserve_ok`` in the same cycle if ``n`` is at most the
       available count, which then drops by ``n``
   * - Unreserve of ``n``
     - Available count and reservations move back by ``n``
   * - Allocation
     - Returns ``BUMP`` as the id, ``BUMP`` increments and one reservation is
       used. Ready needs ``BUMP`` below the pool size and a reservation
   * - ``BUMP`` write or pool size change
     - The available count is recomputed as pool size minus ``BUMP`` minus
       reservations, clamped at zero

The available count is a register moved by reserves and unreserves, so a
reserve costs one 32-bit compare. After a ``BUMP`` write or a pool size change
it is recomputed in the next cycle. Reserves are refused in the cycle of the
change and the one after it, and allocations in the cycle after it. Both changes happen only
while the engine is idle, so no update engine request is refused in practice.

Idle and reset
--------------

``mem_fe_idle`` is high when no miss, fetch, completion or write-back is
queued inside the unit, no AXI transaction is open and the buffer is empty. It
is built from flops only. The unit counts open reads and writes in seven-bit
counters. The front end holds at most 32 descriptors and the cache has 32
slots, so at most 64 reads and 36 writes can be open.

Every control flop has an asynchronous active-low reset. ``m_axi_arvalid`` and
``m_axi_awvalid`` come from the slices, ``m_axi_wvalid`` from the beat queue,
and ``m_axi_rready`` and ``m_axi_bready`` are gated by a flop that is low in
reset, so all five are low while ``rst_n`` is low.

Verification
------------

The checker ``fx_memory_checker`` is bound to ``fx_memory``. It checks
stability of every AXI channel and of the fill, miss and fetch handshakes,
4 KiB pages on AR, AW and fetch requests, burst lengths per ID range, full
strobes, ``wlast`` against the AW lengths in order, one open read per node
slot, bank order of fills, buffer occupancy of at most four, the available
count never above 2^26 (it would wrap if it went negative), open transaction
bounds and quiet outputs in reset.

The unit testbench drives the cache and front end ports with random traffic
against an AXI4 memory model with 60 to 80 cycles of read latency, random
interleaving of read data across IDs, responses out of order across IDs,
random ready and valid gaps on every channel, and errors injected by address.
The model commits write data when it issues the write response, so two writes
on different IDs can land in either order. Expected values come from the
model. A fill must equal the newest write-back of its node taken before the
miss, or memory when there is none. The run covers a random phase, a reset in
the middle of traffic, a forwarding phase on eight nodes, and a bandwidth
phase with all 32 slots busy at 60 cycles of latency, in which the read
channel ran at 100% in every seed tried. The error flag on fill words other
than the last is not checked.

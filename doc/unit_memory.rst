Memory unit
===========

``fx_memory`` is the only manager on the AXI4 port. It reads nodes for the
cache's miss slots and descriptors for the front end, writes completion
entries, scan output and nodes, and hands out node ids to the update and scan
engines. Freed ids wait in a limbo
until no reader can still hold them and then return to a free stack, whose
lower part lives in the free-list region in memory. The unit is split into
seven parts, each in its own file, with three small helpers.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fx_memory_read``
     - Miss stage, AR arbitration, read data routing, fill pairing and the
       fill queue
   * - ``fx_memory_wbuf``
     - Write-back buffer for the cache and the scan engine, forwarding of
       misses and the node write queue
   * - ``fx_memory_write``
     - AW arbitration, W beats and write responses
   * - ``fx_memory_alloc``
     - Bump pointer, reservations of both engines and the available count
   * - ``fx_memory_limbo``
     - Freed ids, their context masks, line invalidation and limbo
       reservations
   * - ``fx_memory_inval``
     - Invalidation queue of ids the set engine writes, and the cache's
       invalidation port shared with limbo
   * - ``fx_memory_stack``
     - Free stack, spills to and refills from the free-list region, flush
   * - ``fx_memory_skid``
     - Two-entry register slice used on AR and AW
   * - ``fx_memory_fifo``
     - Flop FIFO
   * - ``fx_memory_sum``
     - Multi-operand sum: carry-save steps and a Kogge-Stone adder

Reclaim ports
-------------

These ports come on top of those in the microarchitecture document.

.. list-table::
   :header-rows: 1

   * - Signals
     - Payload
     - Rule
   * - ``fe_mem_stack_write_valid``
     - depth
     - Register write of ``STACK_DEPTH``, sent only while the engine is idle.
       The spilled part of the stack is taken to hold that many ids and the
       on-chip part is emptied.
   * - ``fe_mem_flush_start``, ``mem_fe_flush_busy``
     - pulse, level
     - The ``CTRL.FLUSH`` start that the cache also sees. Busy until limbo is
       empty, the whole on-chip stack is spilled and the last spill has its
       write response.
   * - ``upd_mem_free_valid``, ``mem_upd_free_ready``
     - node id
     - A dead node enters limbo. Its context mask is the set of contexts in
       ``search_mem_pass_active`` whose ``search_mem_pass_tree`` equals
       ``upd_mem_free_tree`` in the cycle of the handshake. Each free spends
       one limbo reservation, and ready is low without one.
   * - ``search_mem_pass_active``
     - one bit per context
     - High while that context is in a traversal pass. A limbo mask bit
       clears in every cycle in which its context bit is low.
   * - ``search_mem_pass_tree``
     - tree id per context
     - Tree of that context's pass, read only for a free.
   * - ``upd_mem_limbo_reserve_valid``, ``mem_upd_limbo_reserve_ok``
     - count
     - Answered a cycle after the request, as node reserves are. Succeeds
       and reserves if the empty limbo entries less reservations cover the
       count.
   * - ``upd_mem_limbo_unreserve_valid``
     - count
     - Returns unused limbo reservations.
   * - ``mem_cache_inval_valid``, ``cache_mem_inval_ready``
     - node id
     - The cache drops the node's line, dirty or not, at the handshake. Any
       write-back of the line must be on ``cache_mem_wb`` or taken by then.
       Requests come from limbo and from the set engine's node writes (see
       `Invalidation of set-engine nodes`_).

Reads
-----

A miss is registered in a miss stage together with its node id and the
result of a compare against the write-back buffer. The node address
(``POOL_BASE + 512 * id``) is summed from the stage, because the id comes
from the head of the cache's miss queue late in the cycle. The address and
every other wide sum of the unit (write-back addresses, the free-list region
addresses, the spilled count, the reservations and the available count) go
through ``fx_memory_sum``. Synthesis builds a plain ``+`` as a ripple chain,
which left these paths with 1 to 130 ps of the cycle. The helper folds the
operands through carry-save steps, late inputs last, and adds the final pair
with a prefix tree. A miss that matches goes to
the buffer's forward engine. Every other miss competes with descriptor fetches
for the AR slice, and we alternate between the two when both wait. The slice
takes one request per cycle, so reads issue back to back, and its input ready
comes from a flop.

Read data is routed by RID. A fetch beat (ID 32 to 39) is registered once and
handed to the front end in the next cycle with its own response as ``error``.
A refill beat (ID 48) goes to the free stack. A node beat (ID 0 to 31) advances a four-bit beat counter of its slot. An even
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

A write-back is copied into the RAM straight from its port, one row per
cycle, while the port holds it. Nodes come from two ports, ``cache_mem_wb``
and the set operations' ``scan_mem_node``, and we alternate between them when
both wait. A copy starts when an entry is free and no other copy runs, and
sticks to its port and entry. The handshake follows in the cycle after the
last row is written, so the port sees ``ready`` only from flops, and the node
is taken whole, already in the RAM. The entry is claimed only at the
handshake, and nothing else can claim a free entry, so the one chosen at the
start is still free. A node therefore holds its port for at least nine
cycles, and longer while W rows take the RAM. We gave up a 4096-bit staging
register for this. It let the port go after one cycle, but a node still
needed eight cycles of RAM writes before the next one could be staged, so
the buffer's rate is the same. Both ports are handled the same way from the
handshake on, so a miss on a node that a set operation wrote is forwarded
and writes to one id stay in order whichever port they came from. The entry
is then queued for its node write (ID ``56 + entry``). The RAM serves one
access per cycle with this priority: W rows, copies, forward reads.

Each entry keeps its node id, the node's byte address and five flags. The
address is summed from ``POOL_BASE`` when the write-back is taken, so the
write issue only chooses an entry. Note that a node taken before a change of
``POOL_BASE`` is therefore written at the old base, where the issue used to
read the register. The pool base is meant to be written only while the engine
is idle, and then no node is buffered.

The flags are these:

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
   * - scan
     - The node came from ``scan_mem_node``

A miss matches an entry that is valid, newest and not done. A write-back taken
in the same cycle as a miss of the same id counts as older than the miss, so
the miss is forwarded from the new entry. The forward engine reads the eight
rows in bank order once the entry is filled, and its words enter the fill queue
in cycles without a word from the read pipeline. An entry leaves the buffer one
cycle after its response, but not while the miss stage or the forward engine
still points at it.

``mem_scan_node_idle`` is low while any valid entry has scan set and done
clear, or while an id waits in the invalidation queue (see below). An entry is
valid in the cycle after its handshake, so idle falls one cycle after it. It
rises two cycles after the last write response (one for the response register
and one for the done flag) or one cycle after the last invalidation handshake,
whichever is later. The scan engine uses it to publish an output tree only
once every node of the tree is in memory and no cache line holds an older
copy of any of them.

Two entries can hold the same node (for example a node written back, missed,
changed and written back again). Writes on different IDs may complete in any
order, so we let a node write issue only after every older entry of the same
id has its response. Node writes issue in arrival order, so the later write of
a node can hold up the writes behind it for one round trip. This is rare and
keeps the order simple.

Invalidation of set-engine nodes
--------------------------------

The set engine writes its output nodes straight to ``scan_mem_node``, around
the cache. An id it allocates can still have a line in the cache, for example
when a tree handed in against the rules links to a node of no tree that a
lookup has read, and lookups of the output would then read that old copy. So
every set-engine node that the buffer takes also puts its id into a
four-entry invalidation queue in ``fx_memory_inval``, and the queue asks the
cache to drop the line. The handshake of the node waits while the queue is
full, which only the set engine's own nodes can fill.

The queue and limbo share the cache's invalidation port. When both wait they
take turns, and a request keeps the port from its first cycle until the
cache's ready, because the cache registers the id in that first cycle. The
ready goes back to the owner only.

The rule that makes this safe is that a set-engine node counts as answered
only once it has its write response and its id has left the queue, which is
what ``mem_scan_node_idle`` reports. The scan engine publishes the output
tree after idle, and the tree-writer hazard keeps every other command off the
output until the publish, so no lookup can read a line of one of its ids that
is older than the node. A
lookup that misses after the invalidation is served from the buffer or from
memory, both of which hold the new node.

The invalidation drops a dirty line without writing it back, but the cache
may already have evicted that line and put it on ``cache_mem_wb``. Such a
write-back is older than the set engine's node and must never land after it.
A write-back whose id is in the queue is therefore not copied. It is answered
in the next cycle from a flop (``wb_drop_q``) and thrown away, so a
write-back is dropped if and only if it waited on the port in a cycle in which
its id was queued. The cache holds an invalidation back while a write-back of
the same id is pending, so the id stays queued until the drop, but the port
rule above allows the two to meet in one cycle and the drop covers that case
as well. On well-formed trees no line of an id is dirty when the set engine
allocates it, so drops happen only on trees handed in against the rules and
in the unit testbench.

Writes
------

Completion entries, scan output beats and node writes share the AW slice.
They take turns in a fixed rotation (completion, node, scan), and the one
after the last served goes first. A stack spill, when one waits, goes ahead
of all three, and so does a refill on AR. Both are rare. A completion taken while the slice is empty is on
``m_axi_awvalid`` in the next cycle. Its data waits in a four-entry queue
until its AW handshake. Completions are the one kind of write with no bound
of its own, because software can return completion slots before their write
responses arrive, so we take a completion only while fewer than 64 writes
are open. The open-write count has seven bits and would otherwise wrap under
slow write responses. A scan beat is one 32-byte write (ID 49, ``awlen``
0) at the beat's aligned address, and its data and strobes wait in a queue of
their own, also four entries. We take a scan beat only while fewer than 16
are open between their handshake and their response, which bounds the open
writes without limiting the scan engine's throughput at the usual latency. W jobs are queued at the AW handshake, so W always
follows AW order and no W beat is sent before its address. A two-slot beat
queue feeds the W channel, with one row (two beats) per slot for a node or a
spill and one beat with ``wlast`` for a completion or a scan beat. Strobes
are full except on scan beats, which carry the engine's own. The job queue
has 16 entries, enough for four completions, four scan beats, four nodes and
a spill.

Write responses are registered once and routed by BID. IDs 40 to 47 give
``mem_fe_cpl_done`` for ring ``BID - 40``. AXI keeps responses of one ID in
order, so done responses are in order within a ring. ID 49 gives
``mem_scan_out_done_valid``, and ``mem_scan_out_done_error`` is set for
``SLVERR`` or ``DECERR``. Scan beats share one ID, so their done responses
come in order. IDs 56 to 59 mark the buffer entry done and ID 48 closes a
spill. An error response sets
``cpl_write_error`` or ``node_write_error`` in ``mem_fe_fatal`` for one cycle,
and a completion's done is still reported with ``error`` set. A scan beat
error is not fatal, because the scan engine completes that scan MEM_ERROR. A
node write error is fatal whichever port the node came from. The unit cannot
tell which node reads belong to an update's second pass, so
``modify_read_error`` only reports refill read errors. The cause register has
no bit for the free-list region, and we count a spill write error as a node
write error. Either way the engine halts, because ids may have been lost.

Allocator
---------

An allocation takes a never-used id from ``BUMP`` while ``BUMP`` is below the
pool size, and after that the id on top of the free stack. The update and
scan engines have ports of the same form and share one available count, but
each engine has its own reservation count, and every allocation spends one
reservation of its engine.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - Reserve of ``n``
     - Granted if ``n`` is at most the available count, which then drops by
       ``n``. ``mem_upd_reserve_ok`` follows in the next cycle
   * - Reserve of ``m`` by the scan engine
     - Granted if ``m`` is at most what the update engine's reserve of the
       same cycle leaves. Both can succeed in one cycle.
       ``mem_scan_reserve_ok`` follows in the next cycle
   * - Unreserve of ``n``
     - Available count and reservations move back by ``n``
   * - Allocation
     - Returns ``BUMP`` and increments it, or pops the stack. Ready needs a
       reservation of the engine and either ``BUMP`` below the pool size or
       an id on chip. ``mem_scan_alloc_ready`` is also low in a cycle in
       which the update engine takes an id
   * - Id pushed on the stack
     - Available count and ``STACK_DEPTH`` go up by one
   * - ``BUMP`` or ``STACK_DEPTH`` write, pool size change
     - The available count is recomputed as pool size minus ``BUMP`` plus
       ``STACK_DEPTH`` minus the reservations of both engines, clamped at
       zero

The reserve counts come from registers in both engines, but the scan
engine's unreserve count is a subtraction in that engine, and the grants
depend on our own compares. None of them would reach the counters in time in
the cycle they arrive, so the granted amounts of both engines and the scan
engine's unreserve are registered first and added to the counters in the next
cycle. The available count, the reservations of each engine and the
decisions of that next cycle are the registers corrected by these pending
amounts, so every decision is the same as if the counters had moved at once.
The update engine's unreserve comes from a register and moves the counters in
its own cycle.

The decisions themselves are registered too, and ``mem_upd_reserve_ok`` and
``mem_scan_reserve_ok`` leave those registers. The compare and the engines'
logic behind the answer did not fit one period together, and with the
register each side gets a whole cycle. A grant counts from the decision, not
from the answer, so a reserve in the cycle between them already sees it.

Each reserve compare is the sign of one sum of the available register, the
pending amounts and the requested count (or both counts), with the counts
added last so that they pass the fewest gates. The update engine's reserve is
checked against the available count and the scan engine's against what the
update engine's reserve of the cycle leaves, so the two together never take
more than is available. A count of zero always fits.

Allocation readiness and ``mem_upd_pool_quiet`` need to know whether an
engine's reservations are zero, and the allocation ready goes on to the stack
pop in the same cycle. For the update engine both the register and the
pending grant must be zero. For the scan engine the register plus the grant
must equal the pending unreserve, and we test that without a carry chain: a
sum ``a + b`` equals ``c`` exactly when every bit of ``a ^ b ^ c`` equals the
carry that the bit below would pass on, ``(a & b) | ((a ^ b) & ~c)``.
The stack pops one id per cycle, so both engines cannot allocate in one cycle,
and the update engine has priority. An update allocates only a few ids, so
the scan engine is held back only briefly.

For example, with 100 ids available, a reserve of 60 by the update engine and
of 50 by the scan engine in the same cycle grants the update engine only, and
both answers arrive in the next cycle. An update engine reserve of 50 in
that next cycle is refused as well, because the 60 count from the decision. A reserve
of 30 and 10 would grant both and leave 60. After a register write or a pool size
change it is recomputed in the next cycle. Reserves are refused in the cycle
of the change and the one after it, and allocations in the cycle after it, so
no grant is pending when the recount runs. These changes happen only while
the engine is idle, so no update engine request is refused in practice. A
``BUMP`` above the pool size is a configuration error, and the clamp only
keeps the count from wrapping. The recount is stored unclamped and the clamp
is applied to the corrected count, so a scan engine unreserve in the cycle of
the recount still counts as it did before the change.

The dispatcher gets a free count and a bit, both from flops.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Value
     - Reset
   * - ``mem_disp_pool_free``
     - 9 (``PoolFreeWidth``)
     - the available count of the cycle before, saturated at 511
     - 0
   * - ``mem_disp_pool_quiet``
     - 1
     - ``mem_upd_pool_quiet`` of the cycle before
     - 1

The saturation sits after the available sum and before the flop, so the free
count lags the available count by one cycle. A reserve decided in cycle t
reaches the available count in cycle t+1, through the pending grant, and the
free count in cycle t+2. Returns are late as well, which only makes the count
low. The dispatcher needs at most 297 nodes for its earmarks (nine for
each of 32 contexts and one more), so the saturation never changes a
let-go. The quiet bit resets high because nothing is reserved or in limbo in
reset. The dispatcher document explains how the two order the pool users.

Limbo
-----

Limbo has 64 entries in flops, each with a valid bit, a node id, a 32-bit
context mask and two flags: invalidation sent and line invalidated. A free
takes the lowest empty entry and copies into the mask the contexts of
``search_mem_pass_active`` whose pass is on the freed node's tree, because no
other context can reach the node. A long scan of one tree therefore never
holds the nodes that merges free in another. In every later cycle the mask is ANDed with ``search_mem_pass_active``,
so a bit clears once its context leaves the pass it was in. A context that
starts a new pass without a low cycle in between keeps its bit, which only
delays the id.

Once the mask is empty, a priority encoder picks the entry for the
invalidation register in front of the cache, one id per cycle at most. After
the handshake the entry is invalidated, and a second priority encoder loads
it into a check stage. There the id is compared with the four write-back
buffer entries that have no write response yet and with a write-back waiting
on ``cache_mem_wb``. With no match the id is pushed on the stack and the entry
is freed. With a match the entry is parked and the stage takes the next
candidate, so one dead image in the buffer holds up no other id. Every write
response of a buffer entry clears all park bits. At most one id leaves per
cycle.

We keep a reservation count and a room register equal to 64 minus occupancy
minus reservations. A reserve compares its count with the room only, and a
free turns one reservation into one occupied entry, so it never waits on
reclaim. ``LIMBO_COUNT`` reads the occupancy.

A limbo reserve is decided in the cycle of its request and answered from a
register in the next cycle, as node reserves are, because the compare with
the room and the update engine's slot logic behind the answer did not fit one
period together. The granted and returned amounts are registered as they come
and reach both counters in the next cycle. Until then the room and the
reservation count seen by a reserve, by the free handshake and by the checker
are the registers corrected by the pending amounts, so the decisions are
those of counters that moved at once.

Free stack
----------

Stack position ``p`` is kept at ``FREE_LIST_BASE + 4 * p`` when it is in
memory and in on-chip slot ``p mod 128`` when it is on chip. The 128 slots
are flops and the on-chip part is a window over the top of the stack, so a
spill or refill moves no ids inside the chip. The stack keeps these counters.

.. list-table::
   :header-rows: 1

   * - Counter
     - Meaning
   * - spilled
     - Ids in the region below the window, not counting a refill in flight
   * - on chip
     - Ids in the window, 0 to 128
   * - top
     - Slot of the next push
   * - depth
     - ``STACK_DEPTH``, spilled plus refill in flight plus on chip
   * - unread
     - Spilled groups whose W rows have not been read yet
   * - open spills
     - Spills without a write response, at most seven

Pushes come from limbo and pops from the allocator. A push and a pop in the
same cycle return the old top and write the new id in its slot. A push is
refused while the slots in use (on chip, 32 per unread spill group and the
size of a refill in flight) would pass 128.

Above 96 ids on chip we spill the 32 lowest as one 128-byte burst (ID 48,
four beats) to ``FREE_LIST_BASE + 4 * spilled``, which is 128-byte aligned,
so no burst crosses a 4 KiB page. The counters move when the AW is granted,
and the W feeder reads the group two beats at a time, one cycle after the
request, like a buffer row. Only the row number is registered, and the row
is selected from the slots in the next cycle. This is safe because the slots
of a group whose rows are unread take no push and no refill. Below 32 ids on chip, and once every open spill
has its write response, we refill the group just below the window
(``FREE_LIST_BASE + 128 * ((spilled - 1) / 32)``). A refill always reads the
most recently spilled group, so waiting for every spill is the same as
waiting for the spill of those lines. A refill writes its beats straight
into the slots, and the window grows when the last beat lands. Only one
refill is in flight, and no spill starts until it has landed, because AXI
does not order a read and a write to the same lines.

A depth written through ``STACK_DEPTH`` need not be a multiple of 32. The
next refill then reads the aligned group that holds the top and keeps only
the ids below the depth. A refill of an unaligned top is wanted at any
on-chip count, and no spill starts until the top is aligned again. For
example, after a write of 70 the refill reads positions 64 to 95 and lands
ids 64 to 69 in slots 64 to 69, leaving any pushed ids in slots 70 and up
untouched.

The region addresses are registered one cycle after the spilled count moves,
and no spill or refill starts in that cycle. Allocation from the stack has no
throughput target. With 32 ids left at the refill threshold and 60 to 80
cycles of read latency, a burst of allocations can still drain the window and
wait for the refill.

Flush
~~~~~

A flush stops pops and refills at the threshold and spills the window group
by group. The last, partial group goes only once limbo is empty, so no push
can follow it. The garbage slots of a partial group are written too, above
the new depth. Busy falls when limbo is empty, nothing is on chip and the
last spill has its response. If the top is unaligned when a flush starts with
ids on chip, the partial group below is refilled first.

Idle and reset
--------------

``mem_fe_idle`` is high when no miss, fetch, completion or write-back is
queued inside the unit, no AXI transaction is open, the buffer and the
invalidation queue are empty, the stack wants no spill or refill and no flush
runs. Limbo may still hold ids.
It is built from flops only. The unit counts open reads and writes in
seven-bit counters. The front end holds at most 32 descriptors, the cache has
32 slots, the buffer four nodes, 16 scan beats, one refill and seven spills
can be open, so at most 65 reads and 59 writes can be open.

``mem_upd_pool_quiet`` is high when neither engine holds a node reservation
and limbo is empty. Limbo reservations do not count. It is built from
registers only, through the sums of the pending grants and unreserves, with
no path from an input. The dispatcher's copy, ``mem_disp_pool_quiet``, and
``mem_disp_pool_free`` leave flops.

Reset clears the limbo, the on-chip stack and every allocator counter. To keep
the free stack across a reset, software flushes first and then writes
``BUMP`` and ``STACK_DEPTH`` back, and the stack refills from the region.

Every control flop has an asynchronous active-low reset. ``m_axi_arvalid`` and
``m_axi_awvalid`` come from the slices, ``m_axi_wvalid`` from the beat queue,
and ``m_axi_rready`` and ``m_axi_bready`` are gated by a flop that is low in
reset, so all five are low while ``rst_n`` is low.

Timing and size
---------------

Synthesis of the unit alone at the slow corner (``make synth-memory``) gives
16,047 registers and meets the 2.5 ns clock with 204 ps of worst setup slack,
on the path from the pending scan unreserve through the reserve compare to
``mem_scan_reserve_ok``. Of the registers, limbo holds 4,070, the free stack
4,290, the read side 2,963 (mostly the fill queue), the write side 3,557
(mostly its data queues), the allocator 262 and the write-back buffer 905
beside its two macros. The unit has not been laid out again since the
pending reservation registers were added.

In ``make synth`` of the whole design the unit's worst path has 169 ps, from
a pending grant to the available count. The paths from the update engine's
slots into the limbo counters and from the scan engine's plan and build
counts into the available count, which missed the clock before these
registers were added, are no longer among the thousand worst endpoints of
that run (229 ps and less).

Three choices keep the count down. The write-back buffer copies from its
ports instead of staging a node (see above). The spill row is selected from
the stack slots a cycle after the request instead of being registered. Limbo
keeps 26 bits of each id, because ``POOL_SIZE`` is at most 2^26, and the
checker asserts that every freed id is below 2^26.

The invalidation queue (four node ids, three counters and a few flags) was
added after these runs. Its outputs to the cache are a two-way select after
flops, and the write-back drop answers the cache from a flop.

On the current unit, with the registered reserve answers, the invalidation
queue and the dispatcher's free count and quiet flops, ``make synth-memory``
with ``SYNTH_THREADS=2`` gives 16,203 registers and meets the clock with
209.2 ps of worst setup slack, on the path from a pending update grant to
the available count. The free
count is taken from the sum beside the clamp, so that it adds no load to the
clamped count on that path. No free count flop is among the 1,000 worst
endpoints. ``make synth`` of the whole design has
not been run on it.

Verification
------------

The checker ``fx_memory_checker`` is bound to ``fx_memory``. It checks
stability of every AXI channel and of the fill, miss, fetch, write-back and
invalidation handshakes (the buffer copies a write-back from its port before
the handshake), 4 KiB pages on AR, AW and fetch requests, burst lengths per ID
range, full strobes on every write but scan beats, aligned scan beat
addresses, ``wlast`` against the AW lengths in order, one open read
per node slot, bank order of fills, buffer occupancy of at most four, the
available count never above 2^26 (it would wrap if it went negative) and open
transaction bounds. On the bus it checks that a refill (AR with ID 48) starts
only with no spill open and no other refill open, and a spill only with no
refill open. Inside the unit it checks limbo occupancy of at most 64,
reservations plus occupancy of at most 64, the room, no pending grant in
the cycle of a recount, at most 128
ids on chip and 128 slots in use, a ``STACK_DEPTH`` write only with no refill
or spill open, and an empty limbo and no open spill when a flush ends. It also
checks the update engine's side: a held free and an unreserve that does not
give back a reservation a free in the same cycle spends. On the scan engine's
side it checks held and stable scan beats and nodes, ``mem_scan_node_idle``
low in the cycle after a node handshake, every scan done matched by an open
beat and at most 16 open, no cycle in which both engines take an id, and no
scan allocation or unreserve beyond the scan engine's reservations.

For the three reserve ports the checker asserts that ``ok`` is high only in
the cycle after a request, and that the amount counted as pending in that
cycle is the one answered (zero for a refusal). The limbo answer must equal
the limbo decision of the cycle before. It also asserts the requesters' side
of the rule: the scan engine sends no reserve or unreserve in the cycle after
its reserve, and an update engine unreserve returns no more than the
reservations already in the register, which excludes a grant still being
answered. At every grant of a nonzero count, the reservations of both
engines, pending ones included, plus the counts granted must not exceed the
never-used ids below the pool size plus ``STACK_DEPTH``. A limbo grant must
leave reservations plus occupancy at 64 or below. ``mem_disp_pool_free``
must equal the available count of the cycle before, saturated at 511, and
``mem_disp_pool_quiet`` must equal ``mem_upd_pool_quiet`` of the cycle
before.

For the set engine's invalidations the checker keeps its own count of every
id taken on ``scan_mem_node`` and not yet invalidated. It checks that every
invalidation that limbo did not ask for is of such an id, that its count
equals the queue's occupancy, that ``mem_scan_node_idle`` is never high while
the count is not zero, that a node is taken only with room in the queue, and
that a write-back is dropped exactly when it waited on the port while its id
was in the count.

The unit testbench drives the cache and front end ports with random traffic
against an AXI4 memory model with 60 to 80 cycles of read latency, random
interleaving of read data across IDs, responses out of order across IDs,
random ready and valid gaps on every channel, and errors injected by address.
The model commits write data when it issues the write response, so two writes
on different IDs can land in either order. Expected values come from the
model. A fill must equal the newest write-back of its node taken before the
miss, or memory when there is none.

The allocator driver keeps a model of the pool in which every id is exactly
one of never used, held, in limbo or on the stack. It drives frees with random
limbo reservations, random pass bits for 32 contexts and random invalidation
readiness, and the cache driver sends dead images of limbo ids until their
invalidation. The model checks:

- every status field in every cycle, and every reserve answer, node and
  limbo, which must come exactly one cycle after its request and never
  otherwise. The model counts a grant from the decision, and while a recount
  settles it takes the unit's answer and counts it on arrival.
- an invalidation only for a limbo id whose model mask is empty
- a push on the stack (watched inside the unit) only for an invalidated limbo
  id with an empty mask and no write-back pending
- every allocation against ``BUMP`` or the top of the model stack, so a spill
  and refill that lose or reorder ids fail, and no id handed out twice
- a refill read of lines whose spill has not landed, in the memory model
- the balance of the pool after each phase

A scan driver sends 32-byte beats, mostly to consecutive addresses, with
full, empty and random strobes. The memory model applies the strobes per
byte and injects errors by address. At each done, in order, the beat must be
in memory merged with the old contents as the strobes say, and the error
flag must match the model. The cache driver also sends set operation nodes
on ``scan_mem_node`` for ids that are not free or being freed. Every node
write on the bus must match the oldest accepted write of its id, from either
port, so writes that land out of order fail. The model takes an invalidation
of an id with a set-engine write that it has not seen invalidated as that
write's, and any other invalidation must meet the limbo rule above. The cache
driver also writes back random images of such ids, which the model expects to
be dropped, so one that reaches memory fails the order check.
``mem_scan_node_idle`` is checked in every cycle against the model, in which
a scan node is open from the cycle after its handshake until the later of the
cycle after its write response and the cycle of its invalidation handshake.
Misses on scan nodes must be forwarded with the scan node's data. A run fails
if no set-engine invalidation or no dropped write-back happened.

The scan engine's allocator ports get the same random mix as the update
engine's. The model decides a scan reserve from what the update engine's
reserve of the cycle leaves, expects the scan engine not ready in a cycle in
which the update engine takes an id, and checks ``mem_upd_pool_quiet`` in
every cycle, and the dispatcher's two bits against its own available count
and quiet state of the cycle before, with the threshold computed from the
context count and the tree height limit. The drivers keep to the requester's side of the rule: the scan
driver sends nothing in the cycle after its reserve, and neither driver
returns or allocates against a grant whose answer has not arrived. A directed
sequence has both engines reserve together, once with too little left for
the scan engine and once with enough for both, and allocate together until
both reservations are spent. Around the last free node it then has both
engines take exactly what is free in one cycle and be refused one more node
each, the update engine take the last node beside a scan reserve of one, a
scan reserve in the cycle of an update unreserve (refused, since the return
counts from the next cycle) and again after it, and each engine take the
last node one cycle before the other asks for one.

A free count sequence brings the available count to two nodes above 511
with one reserve, lowers it one node at a time by reserves to three below,
and raises it again by returns one at a time. It then does the same around
27, the need of three earmarks. The model checks the free count in every
cycle, the count must have stood at 511 and at 510, and it must read three
below each edge after the reserves, 511 after the first returns and 29 after
the second.

The run covers a directed allocator sequence, the free count sequence, the two-engine sequence, a refill held back for 300
cycles by a spill response that the memory model delays, 25,000 cycles in
which free-heavy and allocation-heavy turns alternate so the stack crosses
both thresholds many times and the pool runs out and recovers, a flush whose
region must hold the model stack in order, a reset, ``BUMP`` and
``STACK_DEPTH`` written back and the whole stack allocated again through
refills while frees land next to a partial refill, a reset in the middle of
traffic, a forwarding phase on eight nodes, and a bandwidth phase with all 32
slots busy at 60 cycles of latency, in which the read channel ran at 100% in
every seed tried. A run fails if any class of reclaim event never happened, and likewise for
scan beats (with errors and partial strobes), forwarded scan nodes, scan
reserves refused because of the update engine's share, cycles in which both
engines reserved successfully or asked to allocate, pool quiet both high
and low, and the free count both saturated and below saturation.
The error flag on fill words other than the last is not checked, and no
error is injected on the free-list region.

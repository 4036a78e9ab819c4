Node cache
==========

``fx_nodecache`` holds 512 nodes in 64 sets of 8 ways, indexed by bits 5:0
of the node id. The data array is eight banks of 512 words of 512 bits, each
a one-port RAM wrapper, so a whole node is read or written in one access.
Bank ``b`` holds bytes ``64b`` to ``64b+63`` of every node and the line index
is ``{set, way}``. Tags (id bits 31:6), the valid, filling, dirty and pinned
bits, the tree and level of each line and a 7-bit tree pseudo-LRU per set are
all flops, so one pipeline stage can read and write a set in the same cycle.

The unit is split into these files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fx_nodecache``
     - Slot choice, bank access, output and write-back stages, flush walk,
       invalidation, miss queue
   * - ``fx_nodecache_hold``
     - Holding registers of one count-add and one node write
   * - ``fx_nodecache_decide``
     - Tag compare stage: stage 1 registers, hit, victim choice, line and
       miss-slot changes
   * - ``fx_nodecache_tags``
     - Tags, line state and young bits in flops
   * - ``fx_nodecache_mshr``
     - 32 miss slots with an id CAM
   * - ``fx_nodecache_data``
     - Eight data banks
   * - ``fx_nodecache_tree``
     - Tree table and path cache
   * - ``fx_nodecache_fifo``
     - Flop FIFO for fill words and misses

Access pipeline
---------------

Every operation takes one slot of a single pipeline, and a slot is granted
each cycle. A node request accepted in cycle ``t`` is answered in cycle
``t+4``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - slot choice
     - request registered
   * - t+1
     - tag compare
     - tag and miss-slot compare, victim choice, every line and miss-slot
       state change
   * - t+2
     - bank access
     - read or write of the eight banks
   * - t+3
     - data register
     - bank data registered, victims captured for write-back
   * - t+4
     - output
     - ``cache_search_rsp_valid``

Because hits, merges into a miss slot, allocations and installs all happen in
the tag compare stage, there is no window between them. A request that misses
while the fill for its node is in flight finds the miss slot and merges into
it. A request after the install finds the tag.

The slot goes, in this order, to the write half of a count-add, to a fill
word, to a count-add or node write (older first), to a flush read, to an
invalidation and last to a node request. ``cache_search_req_ready`` is low
when any of the others takes the slot. It is computed from flops only, which
is why fill words first pass through a two-entry FIFO, count-adds and node
writes through one-entry holding registers and invalidations through a
request register.

Misses and wakes
----------------

A node request that misses gets one of three outcomes.

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - A miss slot already fetches the node
     - ``RspParked``, requester added to that slot's waiters
   * - A free slot and a victim way exist, and the victim is clean or the
       write-back register is free
     - ``RspParked``, new slot, victim marked filling
   * - Otherwise
     - ``RspRetry``

The victim is the first invalid way that is neither pinned, filling nor
young, or else the pseudo-LRU choice among those ways. A dirty victim is read in the
same slot and goes to the memory unit on ``cache_mem_wb``. Misses wait in a
queue of slot numbers and are not shown on ``cache_mem_miss`` while a victim
is still between the banks and the memory unit, so a later miss on the
victim's id is always served from the write-back buffer.

A line is young from its install until the second tick of a free-running
counter that ticks every 8 cycles, so for 9 to 16 cycles. Young ways are not
victims. We need this because in a crowded set the newly filled way is often
the only one that is neither pinned nor filling, and without the window the
next miss in the set evicts it before the woken requesters return, which can
repeat without end. The window covers the wake latency of three cycles and a
few cycles of arbitration in the requester. A set whose ways are all pinned,
filling or young answers ``RspRetry``.

Each fill word takes a slot and writes one bank. The header word (bank 0)
records the tree and level in the miss slot. The last word installs the tag,
sets the pin state, frees the slot and wakes every waiter. The wake travels
down the pipeline and leaves in the output stage, so it always follows the
``RspParked`` of a requester that merged just before the install. A request
issued in the cycle after the wake hits unless the line was evicted again. A
fill with ``error`` set wakes its waiters with ``error`` and leaves the way
invalid.

Pinning
-------

A line is pinned when its tree has the pin bit set and ``level + 2 >=
height``. At most four ways of a set are pinned. The pin state is set at
install and recomputed on every access from the tree and level kept with the
line, so a change of height or pin bit takes effect at the next access.
Pinned ways are never victims.

Count-add and node write
------------------------

A count-add reads the line in one slot, leaves the next slot empty and writes
bank 0 and the entry's bank (``(entry + 2) / 4``) two slots after the read,
from the data register. The empty slot keeps any other access to the line
from reading the banks before the write. The line is marked dirty at the read.

A node write writes all eight banks in one slot. On a miss it takes a clean
victim and installs the line directly. A dirty victim is first written back in
a slot of its own and the write is tried again.

When the node is not resident and a miss slot already fetches it, the
count-add or node write parks in its holding register on that slot and is
replayed after the install. A count-add to a node nobody fetches allocates a
miss slot with no waiters and parks on it, so the add is applied to the node
once it arrives. While a count-add or node write waits to enter the pipeline,
node requests are held back, so a read accepted after a count-add or node
write always sees it. The younger of a count-add and a node write to the same
node does not enter the pipeline while the older is parked.

Tree table and path cache
-------------------------

The tree table is 64 entries of flops, reset to root none, height 0,
version 0, busy 0 and pin 1. A tree read in cycle ``t`` returns, in cycle
``t+2``, the table entry as it stands in cycle ``t+1`` and the path entry of
the tree. Path entries (version and three levels, 505 bits) are kept in a
64-entry RAM, and a valid bit per tree is kept in flops. A path with its valid
bit clear is returned as all zeros.

.. list-table::
   :header-rows: 1

   * - Input
     - Effect
   * - ``fe_cache_tree_write_valid``
     - Writes root, height and pin, increments the version, clears the path
   * - ``upd_cache_tree_update_valid`` with ``set_root``
     - Writes root and height
   * - ``begin_change``
     - Increments version and busy, clears the path
   * - ``end_change``
     - Decrements busy
   * - ``search_cache_path_write_valid``
     - Stores the path if the version equals ``start_version``,
       ``start_busy`` is clear and busy is zero

A path write in the same cycle as a tree read is dropped, because the RAM has
one port and a path is only a hint. A clear only touches the valid bit and is
never lost, and a clear in the same cycle as a store wins.
``cache_fe_tree_read`` shows the current entry of the tree selected in the
previous cycle.

Invalidation
------------

The memory unit invalidates a freed node when it leaves limbo.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``mem_cache_inval_valid``
     - in
     - Request, held with its id until ready
   * - ``mem_cache_inval_id``
     - in
     - Node id
   * - ``cache_mem_inval_ready``
     - out
     - One-cycle pulse once the line is gone

The request is registered and takes a slot after flush reads and before node
requests. In the tag compare stage a resident line of the id is made invalid,
clean and unpinned, and a dirty line's data is dropped because the node is
dead. Ready rises in the next cycle, so every access accepted after the
handshake misses on the id. The slot does nothing and the request waits when
a miss slot for the id is open (until that slot's last fill word) or when any
write-back is between the banks and ``cache_mem_wb`` (until that write-back
has been taken), so the handshake never happens while the node can still come
back from memory or leave towards it. Invalidations are accepted at most one
every four cycles.

Flush
-----

``fe_cache_flush_start`` starts a walk over the 64 sets. In each set the
dirty ways are read one at a time through the write-back register and their
dirty bits cleared. ``cache_fe_flush_busy`` stays high until the walk has
passed the last set and the last write-back has been taken. Lines made dirty
behind the walk are not written, so a flush is only meaningful while the
engine is idle. A flush read takes its slot only when the slot before it is
not a flush read, and it checks again in the tag compare stage that the line
is dirty and the write-back register is free.

Verification
------------

The unit testbench drives 32 requesters (contexts and four requesters above
31), count-adds, node writes, tree table and path traffic and a memory model
with random latency, interleaved fills, read errors and backpressure. The
requesters are served oldest access first, as in the search unit. The memory
model also holds write-backs back for stretches of up to 64 cycles, so that a
miss shown before its victim's write-back reads the stale image. Hits
are compared with a reference image of every node that includes the
count-adds and node writes accepted before the read. After the random phase
the test flushes the cache and compares memory with the reference image, and
a second flush must write nothing.

The testbench keeps, for every node, the images of the count-adds and node
writes accepted since its last write-back. A write-back must match one of
them, and a write-back of a node with none fails. Because equal images of two
changes leave open which one was written, the changes after the last match
stay certainly unwritten, and a flush that leaves such a change fails. Every
requester must finish an access (a hit or a wake with ``error``) within 2,000
cycles of random traffic.

The invalidation test makes twelve lines resident, dirties eight of them with
a node write or a count-add, and invalidates all twelve. The next read of
each must miss and return the memory image. It then invalidates four nodes
while a miss on each is open, and four while a flush write-back of each is
held by the memory model. The bound checker asserts that an invalidation is
never taken while a miss slot for the id is open or a write-back of the id is
shown. The bound checker asserts the response
latency, one wake per parked response, unique miss slot ids, the pinned-way
limit, stable handshakes and the invalidation rules above. The testbench
also checks that no pinned or young way is chosen as a victim.

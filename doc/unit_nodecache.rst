Node cache
==========

``fx_nodecache`` holds 512 nodes in 64 sets of 8 ways, indexed by bits 5:0
of the node id. The data array is eight banks of 512 words of 512 bits, each
a one-port RAM wrapper, so a whole node is read or written in one access.
Bank ``b`` holds bytes ``64b`` to ``64b+63`` of every node and the line index
is ``{set, way}``. The tag (id bits 31:6), tree and level of the eight ways
of a set form one 280-bit row of a 64-deep register file behind the
one-read one-write RAM wrapper. The valid, filling, dirty, pinned and young
bits and a 7-bit tree pseudo-LRU per set are flops.

The unit is split into these files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fx_nodecache``
     - Instances and the wiring between them
   * - ``fx_nodecache_port``
     - Node request ports of the search, update and scan engines, their
       round robin, wait counters and the routing of responses
   * - ``fx_nodecache_slot``
     - Slot choice of stage 0, flush walk, invalidation request register
   * - ``fx_nodecache_hold``
     - Holding registers of one count-add and one node write, inside
       ``fx_nodecache_slot``
   * - ``fx_nodecache_decide``
     - Tag compare stage: stage 1 registers, hit, victim choice, line and
       miss-slot changes
   * - ``fx_nodecache_tags``
     - Row RAM of tags, trees and levels with its bypasses, line state and
       young bits in flops
   * - ``fx_nodecache_mshr``
     - 32 miss slots with an id CAM
   * - ``fx_nodecache_guard``
     - Eviction guard of lines whose fill woke requesters
   * - ``fx_nodecache_bank``
     - Bank access, data register, output, write-back and wake stages
   * - ``fx_nodecache_data``
     - Eight data banks
   * - ``fx_nodecache_queues``
     - Fill word queue and miss queue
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
     - request registered, miss-slot CAM of the granted id
   * - t+1
     - tag compare
     - tag compare, victim choice, every line and miss-slot state change
       decided
   * - t+2
     - bank access
     - read or write of the eight banks, line and miss-slot changes
       written
   * - t+3
     - data register
     - bank data registered, victims captured for write-back
   * - t+4
     - output
     - response valid of the port that made the request

The data register is built three times. The search port and the count-add
write take the node from the first, and the update and scan ports each from a
copy of their own. A copy has only its port's pins as load, so that layout can
place it at the die edge, since the receivers of these two ports leave the
node cache little of the period.

Because hits, merges into a miss slot, allocations and installs are all
decided in the tag compare stage, there is no window between them. A request
that misses while the fill for its node is in flight finds the miss slot and
merges into it. A request after the install finds the tag.

The decisions are written one cycle after the tag compare stage makes them,
because fanning them out to every set and every miss slot in the same cycle
does not fit the clock. The row update of a set (state bits, pseudo-LRU,
young bits, and the whole row of tags, trees and levels) waits in a register
inside ``fx_nodecache_tags``, and the next slot reads it in place of the
set's state when it names the same set. A flag registered in stage 0 says
whether it does, so the bypass needs no set compare. The state bits are read
through a one-hot set select as an AND-OR over the 64 rows.

The row RAM is read in stage 0 with the set of the granted slot, so its data
is there for the tag compare. A read does not return the row written in the
same cycle, so the row written during the read is kept for one more cycle,
with a flag set in stage 0 when it is the same set. The tag compare stage
takes the pending update first, then that row, then the RAM data. For
example, slots A, B and C on set 5 in three cycles in a row: C reads the RAM
while A's update is written, and takes B's pending update. Had B named
another set, C would take A's row from the hold register. An allocation or merge waits
in a register inside ``fx_nodecache_mshr`` in the same way. The lookup of the
next slot counts a pending allocation as an open slot with its id, the free
slot choice skips it, and the wake of a last fill word includes a pending
merge. The miss queue is pushed when the allocation is written.

The miss-slot CAM runs in stage 0. It compares the node request's id and the
id of the held count-add, node write or invalidation that the slot choice
would take, each on its own, and registers the matches of the granted one.
A slot released by the last fill word in that cycle is left out, and an
allocation decided in that cycle is caught by a compare of the granted id
with the id in the tag compare stage.

The slot goes, in this order, to the write half of a count-add, to a fill
word, to a count-add or node write (older first), to a flush read, to an
invalidation and last to a node request. The slot is free for node requests
only when none of these wants it, or once a request port has waited out its
limit (see below). Whether it is free is computed from flops
only, which is why fill words first pass through a two-entry FIFO, count-adds
and node writes through one-entry holding registers and invalidations through
a request register.

Node requests
-------------

Three engines read nodes through ports of their own. They all have the same
payload and the same outcomes, and their wakes share ``cache_wake``.

.. list-table::
   :header-rows: 1

   * - Port
     - Requesters
     - Signals
   * - update
     - 32 to 39, ``AccessLatchedRead``
     - ``upd_cache_req_valid``, ``upd_cache_req``, ``cache_upd_req_ready``,
       ``cache_upd_rsp_valid``, ``cache_upd_rsp``
   * - scan
     - 48 to 63
     - ``scan_cache_req_valid``, ``scan_cache_req``, ``cache_scan_req_ready``,
       ``cache_scan_rsp_valid``, ``cache_scan_rsp``
   * - search
     - contexts 0 to 31
     - ``search_cache_req_valid``, ``search_cache_req``,
       ``cache_search_req_ready``, ``cache_search_rsp_valid``,
       ``cache_search_rsp``

Each port has a class for the free slot. A port that has waited out its
limit (see below) is in class 2, a latched read of the update engine
(``AccessLatchedRead``) in class 1 and every other request in class 0. The
valid port of the highest class takes the slot, and within a class the port
served least recently. A served port goes behind the other two, whatever the
class it was served in, so a port passed over for another in its class is
served before that one again. A port is ready when the slot is free and no
valid port comes before it, and its class and order come from registers and
its own payload, so no ready depends on the port's own valid. Note that the
ready of each port therefore depends on the other two engines' valids in the
same cycle, which those engines should drive from flops.

Every read of the update engine comes from a slot that holds a tree latch,
and the rest of the engine's work on that tree waits for it, so its reads go
first. A search or scan read that has waited out its limit still goes ahead
of them, which keeps the bound below for all three ports. For example, the
update port shows a latched read in every cycle while search context 7 waits
for node 0x243 and the scan port for node 0x0b1. Both wait until they reach
32 cycles, and then each takes one of the next free slots in the order of
their last service, and the update port follows.

Free slots alone do not bound the wait, because the cache's own operations
come first and the update engine can keep the count-add and node write
holding registers full. Each port therefore counts the cycles in which it
shows a request and is not served. The count restarts when the port is
served or drops its request (the search pipeline may offer a different
context from cycle to cycle, so the count belongs to the port, not to the
request). Once a port has waited 32 cycles, the slot choice serves node
requests right after the write half of a count-add and the hold-back of a
released count-add or node write. Fill words, held count-adds and node
writes, flush reads and invalidations wait. Fill words wait even for a slot
that no request takes, which keeps the request grant out of the id select of
stage 0. When the fill queue is full, ``cache_mem_fill_ready`` goes low and
the memory unit waits. The limit lasts only until the waiting port is
served, which takes at most four cycles.

.. list-table::
   :header-rows: 1

   * - Cycles after the port's limit is reached
     - Slots that can go elsewhere
   * - 0 and 1
     - The empty slot and the write half of a count-add read just before,
       or the hold-back cycle of a parked operation released by the last
       fill word granted just before
   * - up to 2 more
     - The other two ports, if they have waited out their limit as well

A port that keeps a valid request is therefore granted within 36 cycles.
The checker asserts this bound for each of the three ports.

Passing a held count-add or node write could break the order of accesses to
one node. A node request that is accepted while a count-add or node write of
the same node waits for its slot is answered ``RspRetry`` and changes
nothing, and the requester issues it again after the held operation has gone
in. In normal operation this cannot happen, because a waiting held operation
takes the slot before any request.

For example, the update and scan engines keep their ports busy and the
update engine refills the count-add register as soon as it drains, while
search context 7 waits for node 0x243. After 32 cycles the search port has
waited out its limit. The count-add for node 0x155 stays in its register,
and the slot goes to the search port, unless the scan port has waited out
its limit as well and was served less recently. Had the count-add been for
node 0x243, context 7 would have been answered ``RspRetry`` and the count-add
would have gone in before its next try.

A two-bit port tag follows each accepted request down the pipeline, and the
response leaves on the port that made the request exactly four cycles after
its handshake. The responses of the three ports share one payload bus, so at
most one response valid is high in a cycle. The kind of an access is used
only for the class of the update port.

A woken requester still waits for its turn inside its own engine, which can
take longer than the young window (see below). The eviction guard keeps
such a line until the requester has issued again, so this wait does not make
it miss again. The guard stays as a second line of defence behind the port
bound.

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
queue of slot numbers. A miss is first shown on ``cache_mem_miss`` only while
no victim is between the banks and the memory unit, and a miss already shown
stays until it is taken, so a later miss on the victim's id is always served
from the write-back buffer.

A line is young from its install until the second tick of a free-running
counter that ticks every 8 cycles, so for 9 to 16 cycles. Young ways are not
victims. We need this because in a crowded set the newly filled way is often
the only one that is neither pinned nor filling, and without the window the
next miss in the set evicts it before the woken requesters return, which can
repeat without end. The window covers the wake latency of three cycles and a
few cycles of arbitration in the requester. A set whose ways are all pinned,
filling or young answers ``RspRetry``.

Eviction guard
--------------

A young window alone does not cover a requester that waits long for its
turn, whether at the port or inside its own engine.
When the last fill word installs a line and wakes requesters, the line takes
one of eight guard entries, which holds the line index, the woken mask and a
timer of 256 cycles. Every node request accepted on any port clears its
requester's bit in every entry. An entry is freed, and its line released,
when the mask is empty, when the timer runs out or when an invalidation drops
the line. A line with an entry is held and is not a victim, in the same way
as a young line. An install that finds all eight entries busy gets only the
young window.

For example, contexts 3 and 17 park on node 0x243 and are woken by its fill.
Context 3 issues again two cycles later and hits. Context 17 waits 200 cycles
behind older contexts of the search pipeline while misses keep evicting the
other lines of the set.
The line of 0x243 stays, and context 17's request frees the entry and hits.

An entry is claimed a cycle after the install, once it is known whether the
fill woke anyone, and the held bit of a line is written a cycle after the
entry is claimed or freed. The young bit covers the line in these cycles,
and an invalid way is never held, so the line that an invalidation drops is a victim again
at once.

Fill words
----------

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
from the data register. The header count and the entry's count are picked
from the bank data when the data register is loaded, so the cycle of the
write holds only the two adders. The empty slot keeps any other access to the line
from reading the banks before the write. The line is marked dirty at the read.

A node write writes all eight banks in one slot. On a miss it takes a clean
victim and installs the line directly. A dirty victim is first written back in
a slot of its own and the write is tried again.

When the node is not resident and a miss slot already fetches it, the
count-add or node write parks in its holding register on that slot and is
replayed after the install. A count-add to a node nobody fetches allocates a
miss slot with no waiters and parks on it, so the add is applied to the node
once it arrives. While a count-add or node write waits to enter the pipeline,
node requests are held back, and while a port has waited out its limit, a
request for the node of the waiting operation is answered ``RspRetry``. A
read accepted after a count-add or node write therefore always sees it. The
last fill word of a parked operation's miss slot holds node requests back for
one cycle, so the released operation enters ahead of them. The younger of a
count-add and a node write to the same node does not enter the pipeline while
the older is parked.

The cache holds one count-add at a time and takes the next only after the
last has been applied. It raises ``cache_upd_count_add_done`` for one cycle
in the cycle of each count-add's write half, so the update engine knows when
the add of each of its slots has reached the line, also for one that waited
for a fill.

Tree table and path cache
-------------------------

The tree table is 64 entries of flops, reset to root none, height 0,
version 0, busy 0 and pin 1. It has three read ports, one each for the search,
update and scan engines, and all three can read in the same cycle. A tree
read in cycle ``t`` returns, in cycle ``t+2``, the table entry as it stands in
cycle ``t+1`` and the path entry of the tree. Path entries (version and three
levels, 505 bits) are kept in a 64-entry RAM, and a valid bit per tree is kept
in flops. A path with its valid bit clear is returned as all zeros.

.. list-table::
   :header-rows: 1

   * - Read port
     - Result
     - Path returned
   * - ``search_cache_tree_read_valid``, ``search_cache_tree_read_tree``
     - ``cache_search_tree_read``
     - always
   * - ``upd_cache_tree_read_valid``, ``upd_cache_tree_read_tree``
     - ``cache_upd_tree_read``
     - when the search engine neither reads a tree nor offers a path write
       in cycle ``t``
   * - ``scan_cache_tree_read_valid``, ``scan_cache_tree_read_tree``
     - ``cache_scan_tree_read``
     - as for the update port, and only if the update port does not read in
       cycle ``t``

The update and scan engines do not use the path, so we give them the RAM only
when the search engine leaves it idle and return the path as all zeros
otherwise. Their table entry is always exact. For example, a scan read of
tree 3 in a cycle with a search path write of tree 9 returns tree 3's entry
and a zero path, even if the write is refused.

.. list-table::
   :header-rows: 1

   * - Input
     - Effect
   * - ``fe_cache_tree_write_valid``
     - Writes root, height and pin, increments the version, clears the path
   * - ``upd_cache_tree_update_valid`` or ``scan_cache_tree_update_valid``
       with ``set_root``
     - Writes root and height
   * - ``begin_change``
     - Increments version and busy, clears the path
   * - ``end_change``
     - Decrements busy
   * - ``search_cache_path_write_valid``
     - Stores the path if the version equals ``start_version``,
       ``start_busy`` is clear and busy is zero

The scan engine publishes the output tree of a set operation on
``scan_cache_tree_update_valid``, and its record is applied like one from the
update engine. Both can change the table in the same cycle when they name
different trees. The dispatcher's hazards keep them from naming the same
tree in one cycle, and the checker asserts this.

A path write in the same cycle as a search tree read is dropped, because the
RAM has one port and a path is only a hint. A clear only touches the valid bit and is
never lost, and a clear in the same cycle as a store wins.
``cache_fe_tree_read`` shows the current entry of the tree selected in the
previous cycle.

Invalidation
------------

The memory unit invalidates a freed node when it leaves limbo, and every node
that the set engine writes around the cache. The cache treats both the same
way.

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
requests, and waits while a port has waited out its limit. In the tag compare stage a resident line of the id is made invalid,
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
not a flush read and no port has waited out its limit, and it checks again in the tag compare stage that the line
is dirty and the write-back register is free.

Timing and size
---------------

Synthesis of the unit alone (``make synth-nodecache``) at the slow corner
meets the 2.5 ns clock with 254 ps to spare. The unit has 29,989 registers,
32 256x256 macros for the data banks, five 64x64 register file macros for
the row RAM of tags, trees and levels, and two macros for the path cache.
Three choices keep the clock:

* The eviction guard takes the line of a waking fill from the stage 1
  registers and registers its entry claim, so the wake decision reaches no
  held bit in the same cycle.
* Stage 1 loads its node id, set select and requester every cycle, so the
  late grant of a node request is not their enable.
* The winning request is picked from the port valids, classes and service
  order alone, and fill words wait while a port has waited out its limit, so the
  id select of stage 0 does not wait for the grant.

Verification
------------

The unit testbench drives 32 requesters on the three node request ports at
once: contexts 0 to 23 on the search port, requesters 32, 35, 37 and 39 on
the update port and 48, 53, 58 and 63 on the scan port. It also drives
count-adds, node writes, tree table and path traffic on all three read ports,
updates and publishes, and a memory model with random latency, interleaved
fills, read errors and backpressure. The requesters of each port are served
oldest access first, as in the search unit, and the update and scan ports
hold a request until it is taken. Every requester pauses up to 5 cycles
after a hit, so the update and scan ports want a slot almost every cycle.
The memory
model also holds write-backs back for stretches of up to 64 cycles, so that a
miss shown before its victim's write-back reads the stale image. Hits
are compared with a reference image of every node that includes the
count-adds and node writes accepted before the read.

A directed phase of 6,000 cycles follows the random phase. The update and
scan requesters read resident nodes back to back with no pause, count-adds
come in half and node writes in a fifth of the cycles, and half of them are
for the node that the search port shows at that moment. The search contexts
keep their random traffic. The phase requires the update and scan ports to
show a request in at least 90% of its cycles, at least 200 search accesses to
finish and at least one request to be answered ``RspRetry`` behind a waiting
count-add or node write of its node. The test then flushes the cache and
compares memory with the reference image, and a second flush must write
nothing.

The testbench keeps, for every node, the images of the count-adds and node
writes accepted since its last write-back. A write-back must match one of
them, and a write-back of a node with none fails. Because equal images of two
changes leave open which one was written, the changes after the last match
stay certainly unwritten, and a flush that leaves such a change fails. Every
requester must finish an access (a hit or a wake with ``error``) within 2,000
cycles of random traffic. The reads of the invalidation test repeat an access
that was woken with ``error`` until it hits.

Each response must come on the requester's own port exactly four cycles after
its handshake. The testbench checks that a cycle where some port shows a
request and none is taken is one where the cache keeps the slot (an internal
operation in the tag compare stage in the next cycle, the empty slot behind a
count-add read, or the hold-back while a parked count-add or node write is
released), that a port passed over for another is served before that one is
served again, and that no port waits more than 36 cycles. It prints the
longest wait of each port. The three tree read results are
compared, cycle by cycle, with a tree model that applies updates and
publishes, including cycles where both change the table, and that follows the
path rule of the update and scan ports.

The invalidation test makes twelve lines resident, dirties eight of them with
a node write or a count-add, and invalidates all twelve. The next read of
each must miss and return the memory image. It then invalidates four nodes
while a miss on each is open, and four while a flush write-back of each is
held by the memory model. The bound checker asserts that an invalidation is
never taken while a miss slot for the id is open or a write-back of the id is
shown. The bound checker asserts the response
latency of each port, one grant per cycle, a ready only for a free slot, a
free slot never left to a waiting request, the round robin, the 36-cycle
wait bound of each port, stable update and scan requests,
their requester ranges, distinct trees for an update and a publish in one
cycle, one wake per parked response, unique miss slot ids, the pinned-way
limit, stable handshakes and the invalidation rules above. The testbench
also checks that no pinned, young or held way is chosen as a victim.

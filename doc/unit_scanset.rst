Scan and set engine
===================

``fx_scanset`` runs SCAN, UNION, INTERSECT and DIFFERENCE, one at a time.
Two input streams read leaf chains through the node cache, a merge combines
their heads at one entry per cycle, and the merged entries go either to the
scan output packer or to the right-edge builder of a set operation's output
tree. Other starts wait at ``scan_disp_start_ready``. The dispatcher's
hazards keep writers off the input trees and everybody off the output tree,
so the engine never has to cope with a tree that changes under it.

The unit is split into these files, listed in compile order:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_scanset_pkg.sv``
     - Sizes, leaf record and the state encodings
   * - ``fx_scanset_fetch.sv``
     - Request register to the cache, descent and right-link walk of both
       streams, node checks, wake handling
   * - ``fx_scanset_stream.sv``
     - Current and prefetched leaf of one stream, head register, trim of a
       scan's first leaf
   * - ``fx_scanset_merge.sv``
     - Head compare, pop and emit decision, merge output register
   * - ``fx_scanset_pack.sv``
     - Scan output beats and their write responses
   * - ``fx_scanset_plan.sv``
     - Node counts per level from the counting pass, height and total
   * - ``fx_scanset_build.sv``
     - Right-edge builder with the level RAM
   * - ``fx_scanset.sv``
     - Tree table reads, operand checks, the control sequence and the result

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signals
     - Payload
     - Use
   * - ``disp_scan_start_valid``, ``scan_disp_start_ready``
     - ``fx_start_t``
     - Ready only while no operation runs.
   * - ``scan_disp_result_valid``, ``disp_scan_result_ready``
     - ``fx_result_t``
     - One result per start, with the start's ``ctx``.
   * - ``scan_cache_tree_read_valid``, ``scan_cache_tree_read_tree``
     - tree id
     - ``tree_a`` for a scan, then ``tree_b`` and ``tree_out`` for a set
       operation, on consecutive cycles.
   * - ``scan_cache_tree_update_valid``
     - ``fx_tree_update_t``
     - ``set_root`` with the output's root and height, once per set
       operation that built a tree.
   * - ``scan_cache_req_valid``, ``cache_scan_req_ready``
     - ``fx_node_req_t``
     - ``AccessRead`` from requester 48 (``tree_a``) or 49 (``tree_b``).
   * - ``cache_scan_rsp_valid``, ``cache_wake_valid``
     - ``fx_node_rsp_t``, ``fx_wake_t``
     - Response four cycles after each accepted request. Wake bits 48 and 49.
   * - ``scan_mem_out_valid``, ``mem_scan_out_ready``
     - ``fx_scan_write_t``
     - One beat of scan output.
   * - ``mem_scan_out_done_valid``, ``mem_scan_out_done_error``
     - level
     - One write response per beat, in order. At most 127 beats may wait
       for theirs (the memory unit keeps 16 open).
   * - ``scan_mem_node_valid``, ``mem_scan_node_ready``
     - ``fx_writeback_t``
     - One output node.
   * - ``mem_scan_node_idle``
     - level
     - No node write of this port waits for its response or for the
       invalidation of its id in the node cache.
   * - ``scan_mem_reserve_valid``, ``mem_scan_reserve_ok``
     - count
     - Reserves the output's exact node count. The valid is a register,
       high for one cycle, and the answer comes in the next.
   * - ``scan_mem_unreserve_valid``
     - count
     - Returns the nodes not allocated after a failed second pass.
   * - ``scan_mem_alloc_valid``, ``mem_scan_alloc_ready``
     - ``mem_scan_alloc_id``
     - One reserved node id per handshake.
   * - ``scan_fe_fatal``
     - ``fx_fatal_t``
     - ``modify_read_error`` for one cycle when a second pass that has
       allocated nodes ends in a read error.
   * - ``scan_fe_tree_fault``
     - level
     - One cycle with a MEM_ERROR result whose failing merge step needed an
       input that ended in a failed node check. The top level ORs it into
       ``STATUS.TREE_FAULT``.

Streams
-------

A stream starts at the root and issues one node access at a time. At an
internal node it takes entry 0 for a set operation, and for a scan the last
entry whose key is not above ``key`` (entry 0 always qualifies). The 30 key
compares run on the response and are registered, and the next cycle selects
the child where the run of ones ends, as in the lookup pipeline. A response
at level 0 is written straight into the stream's current leaf, or into its
prefetch register when the current leaf is still in use.

Once a leaf has arrived the stream fetches its right neighbour as soon as the
prefetch register is free, so one leaf is always in flight or waiting while
the current one is consumed. ``RspRetry`` issues the same access again, and
``RspParked`` waits for the stream's wake bit, which may arrive in the same
cycle as the response. A wake with ``error`` ends the stream's fetching, and
the stream still hands out the leaves it already holds. Only when both of
its leaf registers are empty does it raise ``failed`` instead of ``ended``.

The head register holds the next entry of the current leaf, so the merge
compares registered keys and the stream only has to mux entry ``index+1`` in
parallel with the compare. At the end of a leaf the prefetched leaf moves in
one cycle. The first leaf of a scan can hold keys below ``key``, so the
stream compares all of them in one cycle and selects the first remaining
entry in the next, instead of popping them one by one.

Node checks
-----------

Every node a stream reads is checked as the interface specification lists
under "Read errors in scans and set operations". The stream keeps its tree
id, the level it expects and, along the right links, the high fence of the
leaf before, so the header checks need no more than that and the node. In
the response cycle the fetch also compares every key with its neighbour
and with the high fence, and entry 0 with the low fence (60 compares of 64
bits). The compares and the header result are registered, so no path runs
from a compare into the leaf registers.

A fence whose infinity flag is set is never compared, because software may
leave any bytes in it. The check that the low fence lies below the high
fence therefore holds whenever either flag is set. For example, a leftmost
leaf with ``low_inf``, all ones in its low fence field and a high fence of
1500 passes.

A leaf therefore reaches the stream in two steps. Its entries are written
into the current or prefetch register in the response cycle, and the next
cycle brings the checked fill, which is the number of entries before the
first bad one, or 0 after a failed header. Only then does the leaf count as
held. A stream has a single leaf in flight and its prefetch register is
empty when that leaf arrives, so the entries can go to the current
register exactly when it is empty, and ``arrival_ahead_q`` remembers which
register took them. The one-cycle delay only costs a bubble when a leaf
arrives just as the current one runs out.

A failed check ends the stream's fetching exactly like a wake with
``error``, and ``fault`` remembers the cause. The entries before a bad
entry are still handed out, and a scan's trim works on them as usual. Keys
that the stream hands out strictly increase, because keys within a leaf do,
a leaf's keys lie within its fences and the fences chain. A leaf with
``high_inf`` ends the stream whatever its right link holds, and a leaf
without it and with no right link fails the stream once its entries are
used. The high fences of the leaves a stream accepts strictly increase, so
a right-link cycle is cut at the first leaf that comes round again, and
every stream ends.

For example, with leaves A, B and C, where C's right link points back to
A, the stream reads A, B and C, then A again. A's low fence is minus
infinity or at least below C's high fence, so the chain check fails and
the stream fails after C's entries.

Both leaf registers of a stream are 3,848 bits (30 entries and the fill) and
sit in flops. A shared RAM for the four of them would need 16 macros of
64x256 for four rows, and it would add a port conflict between an arriving
leaf and a leaf moving in.

Merge
-----

Each cycle the merge compares the two head keys and decides from the
operation which heads to pop and whether to emit:

.. list-table::
   :header-rows: 1

   * - Operation
     - Emits
     - Finishes when
   * - SCAN
     - head A while its key is not above ``upper_key``
     - A ends, the key passes ``upper_key`` or ``max_count`` pairs were
       emitted
   * - UNION
     - the smaller head, and A's entry when the keys are equal
     - both end
   * - INTERSECT
     - A's entry when the keys are equal
     - either ends
   * - DIFFERENCE
     - A's head when it is below B's or B has ended
     - A ends

An entry is emitted into the merge output register only when that register
is free or being read, so a stalled consumer stalls the merge. When the merge
finishes early (a scan past its range, an intersection) the streams are
stopped. A stopped stream issues nothing new, lets its accesses in flight
answer and waits for any wake it is owed, and only then is the operation
allowed to complete, so that no response or wake of this operation can reach
the next one.

A read error is reported only for a node that the result depends on. A
failed stream raises ``failed`` once it has nothing left, and the merge turns
that into ``merge_error_q`` in a step that can neither finish nor go on
without the failed stream's head. The merge waits until every head that the
step uses is present, ended or failed before it raises the error, and sets
``merge_fault_q`` when any failed one ended in a node check. Without that
wait, a read error on one input could end the merge before the other
input's failed check shows, and whether the tree fault is reported would
depend on timing. The wait also lets an intersection finish cleanly when
the other input ends in that step. The step can finish without it, for
example an intersection whose other input has ended, or a scan whose head
already lies above ``upper_key``. The error then stays unreported, even
though the failed leaf was read ahead. Every step of the merge waits for
each head that is neither present nor ended, so a step that cannot finish
needs every failed stream. The merge then finishes with the error flag set,
and the engine treats it like the end of the merge, so the streams are
stopped and drained as above. The outcome depends only on the keys, never
on when the failing read came back.

SCAN
----

The packer places pair ``j`` at ``out_addr + 16 j``, key in the low eight
bytes, and fills 32-byte beats two pairs at a time. The first pair goes to
the upper half of its beat when ``out_addr`` bit 4 is set, and the last beat
may hold one pair. The strobe is therefore ``0x0000ffff``, ``0xffff0000`` or
all ones. A finished beat moves to an output register, so packing goes on
while the memory unit holds ``mem_scan_out_ready`` low.

The scan completes after the merge has finished, the streams are quiet and
every beat has its write response. The result is:

.. list-table::
   :header-rows: 1

   * - Case
     - Status
     - Key
     - Value
   * - ``key > upper_key``, ``max_count`` of 0 or an empty tree
     - OK
     - 0
     - 0
   * - pairs written
     - OK
     - last key written, 0 if none
     - pairs written
   * - any write response with an error, or a node read error
     - MEM_ERROR
     - 0
     - 0

Set operations
--------------

The engine checks the operands first. A ``tree_out`` equal to ``tree_a`` or
``tree_b`` completes INVALID without reading the tree table, and a
``tree_out`` with a height other than 0 completes OUTPUT_NOT_EMPTY. Both
inputs are then merged twice.

The first pass only counts. Every merged key enters a chain of counters, one
per level: level 0 counts keys, and level ``l+1`` gains one when level ``l``
starts a new node, which a 5-bit phase counter that wraps at 30 tells. After
the pass, counter ``l+1`` holds ``ceil(m_l / 30)``, the node count of level
``l``, with no divider. A walk of up to eight cycles sums the node counts up
to the first level that has a single node, which gives the total and the
height. A count of 0 completes OK with value 0 and ``changed`` clear, and the
output stays empty. Otherwise the total is reserved. The reserve state drives
the request from a register in its first cycle, and in its second it reads
the answer, starting the second pass when it was granted and completing
NO_SPACE with nothing changed when it was refused. Nothing else is sent to
the allocator in between.

The second pass restarts both streams and feeds the builder. Because every
level's item count is now known, the builder sizes each node when it opens
it, from the items still to come at that level (``r``):

.. list-table::
   :header-rows: 1

   * - Items left ``r``
     - Node size
   * - ``r <= 30``
     - ``r`` (the last node)
   * - ``30 < r <= 60``
     - ``ceil(r / 2)``, so the last two nodes share ``r``
   * - ``r > 60``
     - 30

For example, 75 keys give leaves of 30, 23 and 22, and one root with three
entries. The second to last node takes the extra key when ``r`` is odd, so 31 items
give nodes of 16 and 15.

Building
--------

The open leaf is built in the node register, one key per cycle. A node is
closed when the entry that starts its right neighbour arrives, because that
entry's key is the node's high fence. Closing a node takes these steps:

1. Allocate the right neighbour's id if the level has more nodes to come,
   otherwise the right link is none.
2. For an internal node, copy its entries from the level RAM into the node
   register.
3. Write the node with its fences, count, fill, level, tree id and
   infinity flags.
4. Hand the node's low fence, id and count to the parent level as a pending
   entry.

A pending entry at level ``l`` is added to the open node of that level, which
may first have to be closed, and so on upwards. The builder always works on
the highest pending level, so a cascade finishes before the leaf under it
opens again. When the input ends, the levels are closed from the leaves up
with an infinite high fence, and the root is the last node closed.

The leftmost node of a level gets ``low_inf`` and a low fence of 0, and the
rightmost gets ``high_inf`` and a high fence of all ones. Other leaves have
their first key as the low fence, and an internal entry's key is its child's
low fence. The entries of the open internal nodes (up to seven levels of 30
entries of 128 bits) are kept in one ``fx_ram_sp`` of 256 rows, row
``{level, index}``, because they exceed 4,096 bits. Only the scalar state
of each level (id, fill, size, items left, count, low fence) is in flops.

After the root is written, the engine waits until ``mem_scan_node_idle`` has
been high for two cycles after the last node handshake, so that an idle level
taken from registered state in the memory unit cannot hide the last write.
It then publishes the root and height and completes OK with the key count as
value and ``changed`` set.

The nodes go around the node cache, so the cache can still hold a line of an
id that the builder allocated. On well-formed trees that cannot happen, but a
tree handed in against the rules can link to a node of no tree, which a
lookup or the first pass may have read into the cache before the builder
allocates that id. The memory unit therefore invalidates the line of every id
written on ``scan_mem_node`` and keeps ``mem_scan_node_idle`` low until it
has, and a dirty copy of such an id is dropped instead of written back over
the new node. Waiting for idle before the publish is thus what keeps stale
lines away from lookups of the output, and no lookup can reach the output
before the publish because of its tree-writer hazard. The second pass of a
set operation still reads its inputs through the cache, so on such a tree it
can read either the old copy or the new node, depending on whether the
invalidation came first (see the interface specification, section Read errors
in scans and set operations).

Errors
------

A node read error or failed node check that the merge needs (see Merge) in
the first pass completes MEM_ERROR once the streams are quiet. With a failed
check among its causes, ``scan_fe_tree_fault`` comes with the result. The
checks depend only on the nodes and the path to them, and the inputs do not
change between the passes, so a failed check that the result needs always
ends the first pass. The second pass can only meet one when an input links
to a node that the pass itself allocates and writes, which the hand-in
rules forbid, and that case is handled like a read error below. In the second pass the builder finishes the step it is in, the engine
returns the reserved nodes that were not allocated, and completes MEM_ERROR
without publishing. If the builder had allocated any node by then, the engine
also pulses ``scan_fe_fatal.modify_read_error`` with the result, which halts
the engine like a read error in an update's second pass.

We halt because the kept nodes cannot be found again on chip. The builder
keeps only the open node of each level, and the ids of closed nodes live in
their left neighbours' right links and their parents, which are in memory.
Giving them back would take a walk of every level's chain through the cache,
an invalidation of the lines it brought in, a free port into limbo, and a
second way out for a read error during that walk. The first pass reads every
node the second pass needs, so only a node that failed after reading cleanly
once can cause the halt. The restore procedure is in the interface
specification, under Set operations.

Timing and size
---------------

Synthesis of the unit alone at the slow corner (``make synth-scanset``)
meets the 2.5 ns clock with 219 ps of worst setup slack, on a path from the
builder's allocation count to the unreserve count port. The fetch's worst
path, from the node response into the child compare, has 386 ps, so the
node checks beside it are not the limit. Before the node checks the same
run gave 91 ps on a path inside the builder, which did not change, so the
difference is run to run variation of synthesis. The layout of the unit
has not been redone since the checks were added. The trim compare of a scan's first leaf (a 64-bit compare into
``trim_below_q``) used to be the latest path. The packer counts beats and
write responses one cycle after their handshakes, and its count of open
beats is 7 bits wide, because a 32-bit one was built as a ripple chain that
missed the clock. The plan walk registers each level's count before adding
it for the same reason.

The unit has 25,383 registers (``make synth-scanset``), of which each stream
holds 7,928 for its two leaves and head, and one 256x256 macro for the
level RAM. The node checks added 187 registers, most of them the two
streams' last high fences and the registered compares, and about 10,000
cells, most of them the fetch's compares. Only the streams'
leaf registers could shrink the count by much, and a leaf arrives from the
cache whole in one cycle. Holding
the two read-ahead leaves in a RAM would take a RAM as wide as a leaf, which
the wrapper builds from 16 macros of 64x256 (about 24,900 square microns for
two rows in use, several times the flops it replaces). A narrow RAM would
need a staging register per stream for the arrival, which leaves the count
where it is unless the current leaf moves into the RAM instead and is read
two entries per row. That is a larger rework of the stream, and it is not
done.

Verification
------------

The checker asserts the handshake rules of every port, one operation at a
time with one result per start, the four-cycle response timing, beat
alignment and strobes, that a stream never receives a leaf it has no room
for, that merged keys strictly increase in both passes, that the second pass
hands exactly the counted keys to the builder, that allocations stay within
the reservation, and that the root is published only with the node port idle
and every reserved node allocated. For the reserve it asserts a one-cycle
request with no other allocator request in the cycle after it, and that the
engine leaves the reserve state exactly one cycle after the request, to the
second pass on a grant and to the result on a refusal. It also checks that the fatal pulse comes
exactly with the MEM_ERROR result of a second pass that allocated nodes,
that a failed stream receives no further leaf, raises ``failed`` only while
empty, and that the merge's error flag rises only with a failed stream. For
the node checks it asserts that a leaf's checked fill follows its entries
by one cycle and never exceeds 30, that each stream pops strictly
increasing keys, that the high fences of the leaves a stream accepts
strictly increase and none follows a leaf with ``high_inf``, that the
fault flag rises only with a failed stream that ended in a check, and that
``scan_fe_tree_fault`` comes exactly with a MEM_ERROR result whose merge
fault flag is set.

The unit testbench builds its own trees (heights 0 to 4, fills of 15 to 30
below the root, exact counts, fences anywhere between neighbouring keys, and
0, all ones, ``INT64_MIN``, ``INT64_MAX`` or a random value in a fence whose
infinity flag is set) and keeps a reference map per tree. Its cache model parks, retries and stalls at
random, sends wakes of other requesters, and fails chosen nodes. The memory
models add backpressure, response delay and output write errors, and the
allocator has a limited pool. Every scan output byte is compared with the
reference, and every output tree is walked from the published root and
checked against the tree rules and the reference result, including the fill
of every node but the last two of each level. Directed parts cover empty,
single-leaf and identical inputs, disjoint and nested key ranges, outputs of
one to three levels, INVALID, OUTPUT_NOT_EMPTY, NO_SPACE with one node too
few and an exact fit, and read errors in either pass. The allocator model
answers a reserve from a register one cycle after the request. In four
directed unions it also serves an update engine reserve of the same cycle
first, as the memory unit does, so that the scan engine's reserve is refused
when the update engine's one node leaves one too few, granted when both fit
exactly, refused when the update engine's two nodes leave one too few, and
granted when the update engine's reserve is itself refused.

The testbench decides whether a read error must be reported with its own
merge of the inputs' key lists, cut at the first entry in or after the
failing node, as the interface specification's rule says. Expected and
actual status must agree in both directions. Directed parts fail the leaf
after the one that holds a scan's ``upper_key`` and leaves 0 to 5 of
``tree_b`` in intersections and differences with small ``tree_a``, and the
leaf of ``tree_b`` after the one that holds the last key of ``tree_a``. The
run fails unless some scan and some set operation read a failing node that
they did not need and completed OK.

Read errors armed at the reservation hit the root of ``tree_a`` or its leaf
0, 1, 2, 7, 15 or last, in unions of a height-three tree with a small one and
of two larger trees. After every MEM_ERROR of a set operation the testbench
checks that the reservation equals the nodes allocated plus those returned,
that the available count dropped by exactly the nodes kept, that no more
nodes were kept than the output needs, that one fatal pulse came if and only
if a node was kept, that nodes were kept exactly when the model's merge
produced an entry before the error, and that every written kept node carries ``tree_out`` and
a level of the output. The run fails unless both outcomes occurred.

The testbench's stream model walks a tree as the interface specification
defines, with the node checks, the order and fence checks of the entries
and the end at ``high_inf``, and its merge model gives the result entries
and whether a failed check is among the causes of a MEM_ERROR. Every
operation compares the ``scan_fe_tree_fault`` pulses with it. A damage
part changes one or two nodes of an input tree in one of nine ways: a right
link back to the same or an earlier leaf, another tree's id or leaf, a
wrong level, the dead flag, a broken fence chain, keys out of order or
outside the fences, a fill of 0, a fill above 30, and a missing right link
or a low fence not below the high fence. It then runs three scans and four
or five set operations on that tree and restores it. Scans and set
operations on damaged trees take their expected pairs from the model, and
a set operation that fails must keep no node and raise no fatal pulse. A
further part fails a check on the first leaf of one input together with a
read error on the other input's root, so the tree fault must be reported
whichever failure shows first. The run fails unless every kind of damage
led to a tree fault and some operation completed past the damage.

Forssa-IDX interface specification
==================================

Forssa-IDX is an ordered key-value index engine. It keeps up to 64 B+trees of
64-bit unsigned keys and 64-bit values in host memory and executes commands
that software posts as 64-byte descriptors in eight submission rings. Each
command produces one 32-byte completion in the completion ring paired with its
submission ring. Results are those of a serial execution of all commands in
commit-sequence order, and commands of one ring on one tree take effect in ring
order.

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
       inside the block and takes effect two clock edges after ``rst_n`` rises.
   * - ``s_axil_*``
     - sub
     - 12-bit address, 32-bit data
     - AXI4-Lite subordinate for registers and doorbells. ``awprot`` and
       ``arprot`` are ignored.
   * - ``m_axi_*``
     - man
     - 48-bit address, 256-bit data, 6-bit ID
     - AXI4 manager to host memory. Only INCR bursts of full 32-byte beats are
       issued (``awsize`` and ``arsize`` are 5), ``awcache`` and ``arcache``
       are ``0011`` and ``awprot`` and ``arprot`` are zero. There are no
       ``lock``, ``qos``, ``region`` or user signals.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

Memory transactions
~~~~~~~~~~~~~~~~~~~

The manager port uses its IDs as follows. Read data may interleave between
IDs and responses on different IDs may come back in any order. Responses on
one ID must keep AXI order.

.. list-table::
   :header-rows: 1

   * - ID
     - Transaction
   * - 0 to 31
     - Node reads, 16 beats (one 512-byte node), one per cache miss slot.
   * - 32 to 39
     - Descriptor fetches of ring ``ID - 32``, 2 to 32 beats.
   * - 40 to 47
     - Completion writes of ring ``ID - 40``, one beat each with a 32-byte
       strobe.
   * - 48
     - Free-list refills and spills.
   * - 49
     - Scan output writes.
   * - 56 to 59
     - Node writes from the write-back buffer, 16 beats.

No burst crosses a 4 KiB boundary. An ``SLVERR`` or ``DECERR`` response counts
as an error, with the effect listed under `Errors`_. The manager may hold
``rready`` low for a few cycles while an internal buffer is full.

Registers
---------

Registers are 32 bits wide at word-aligned offsets. Byte strobes are honoured
on every read-write register. Reads of unmapped offsets return zero and writes
to them are ignored, both with an ``OKAY`` response. The software header
in ``include/`` gives the same map.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x46580001``.
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 0 ``ENABLE``: the engine takes new commands from enabled rings. A
       write of 0 stops fetching and decode. Up to two fetches that the engine
       had already chosen can still be issued after it, and their descriptors
       wait until ``ENABLE`` is set again. Bit 1 ``FLUSH``: writing 1 starts a flush (ignored unless ``STATUS.IDLE``),
       reads 1 while the flush runs. A flush writes every dirty node back to
       the pool and spills the on-chip part of the free stack to the
       free-list region. While ``STATUS.FLUSH_BUSY`` is set the engine keeps
       fetching descriptors but starts no command, so commands posted
       during a flush start once it has ended. Reset value 0.
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 ``IDLE``: no descriptor fetched and not completed, no command in
       flight, no memory transaction outstanding and no flush running. Bit 1
       ``FATAL``. Bit 2 ``FLUSH_BUSY``. Bit 3 ``REG_REJECT``: sticky, set when
       a write that needs ``IDLE`` arrived while not idle, cleared by writing 1
       to it. Bit 4 ``TREE_FAULT``: sticky, set when a command gave up its
       descent after 64 failed node checks in one pass or a SCAN or set
       operation completed MEM_ERROR at a node that failed its checks,
       cleared by writing 1 to it. Bits 3 and 4 are the only writable bits of this register.
   * - 0x00C
     - ``FATAL_CAUSE``
     - RO
     - Bit 0 node write error, or an error on a spill write to the
       free-list region. Bit 1 completion write error. Bit 2 node read error
       in an update's second pass or modification, node read error in a set
       operation's second pass after it allocated an output node (see
       `Set operations`_), or an error on any beat of a refill read from the
       free-list region. Cleared only by reset.
   * - 0x010
     - ``INT_STATUS``
     - RW1C
     - Bits 7:0 completion posted on ring n. Bits 15:8 fetch error on ring n.
       Bit 16 fatal error.
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - Same bit positions as ``INT_STATUS``. Reset value 0.
   * - 0x020
     - ``POOL_BASE_LO``
     - RW
     - Bits 31:9 of the node pool base address. Bits 8:0 read as zero.
       Writes are taken only while ``STATUS.IDLE``, otherwise they set
       ``REG_REJECT``.
   * - 0x024
     - ``POOL_BASE_HI``
     - RW
     - Bits 47:32 of the node pool base address in bits 15:0.
       Writes are taken only while ``STATUS.IDLE``, otherwise they set
       ``REG_REJECT``.
   * - 0x028
     - ``POOL_SIZE``
     - RW
     - Number of nodes in the pool, at most 2^26. Node ``i`` lives at
       ``POOL_BASE + 512 * i``. Writes are taken only while ``STATUS.IDLE``,
       otherwise they set ``REG_REJECT``.
   * - 0x02C
     - ``BUMP``
     - RW
     - The allocator's next never-used node id. Writes are taken only while
       ``STATUS.IDLE``, otherwise they set ``REG_REJECT``.
   * - 0x030
     - ``AVAILABLE``
     - RO
     - Nodes that can still be allocated, less reservations.
   * - 0x034
     - ``STACK_DEPTH``
     - RW
     - Free node ids on the free stack, on chip and spilled. Writes are taken
       only while ``STATUS.IDLE``, otherwise they set ``REG_REJECT``. A write
       sets the depth of the spilled stack in the free-list region and
       empties the on-chip part.
   * - 0x038
     - ``LIMBO_COUNT``
     - RO
     - Freed node ids waiting for their readers to finish.
   * - 0x03C
     - ``FREE_LIST_BASE_LO``
     - RW
     - Bits 31:7 of the free-list region base. Bits 6:0 read as zero.
       Writes are taken only while ``STATUS.IDLE``, otherwise they set
       ``REG_REJECT``.
   * - 0x040
     - ``FREE_LIST_BASE_HI``
     - RW
     - Bits 47:32 in bits 15:0. Writes are taken only while ``STATUS.IDLE``,
       otherwise they set ``REG_REJECT``.
   * - 0x060
     - ``TREE_SEL``
     - RW
     - Tree id (bits 5:0) that the next four registers address.
   * - 0x064
     - ``TREE_ROOT``
     - RW
     - Reads the root node id of the selected tree (all ones for an empty
       tree). Writes go to a staging register.
   * - 0x068
     - ``TREE_INFO``
     - RW
     - Bits 3:0 height, bit 8 pin, bits 31:16 structure version (read only).
       Reads return the selected tree. Writes go to staging registers. The
       reset value of pin is 1 for every tree.
   * - 0x06C
     - ``TREE_CMD``
     - WO
     - Writing bit 0 copies the staged root, height and pin into the selected
       tree, increments its structure version and clears its cached path.
       Taken only while ``STATUS.IDLE``, otherwise it sets ``REG_REJECT``.
       Only a write with byte 0 strobed and bit 0 set is a command. Any other
       write does nothing, even while busy.
   * - 0x070
     - ``TREE_CSN``
     - RO
     - Commit sequence number of the selected tree.

Ring registers
~~~~~~~~~~~~~~

Ring ``n`` (0 to 7) has its registers at ``0x100 + 0x40 * n``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``SQ_BASE_LO``
     - RW
     - Bits 31:6 of the submission ring base. Bits 5:0 read as zero.
   * - 0x04
     - ``SQ_BASE_HI``
     - RW
     - Bits 47:32 in bits 15:0.
   * - 0x08
     - ``SQ_SIZE``
     - RW
     - Log2 of the number of entries, 1 to 12. Other values disable fetching.
   * - 0x0C
     - ``SQ_TAIL``
     - RW
     - Doorbell. Index of the slot after the last posted descriptor, modulo
       the ring size.
   * - 0x10
     - ``SQ_HEAD``
     - RO
     - Index of the next descriptor the engine will read. Slots before it
       have been read and can be reused.
   * - 0x14
     - ``CQ_BASE_LO``
     - RW
     - Bits 31:5 of the completion ring base. Bits 4:0 read as zero.
   * - 0x18
     - ``CQ_BASE_HI``
     - RW
     - Bits 47:32 in bits 15:0.
   * - 0x1C
     - ``CQ_SIZE``
     - RW
     - Log2 of the number of entries, 1 to 12.
   * - 0x20
     - ``CQ_HEAD``
     - RW
     - Index of the next completion software will consume. Software writes it
       after it has read entries, which returns their slots to the engine.
   * - 0x24
     - ``CQ_TAIL``
     - RO
     - Index of the next completion the engine will write.
   * - 0x28
     - ``RING_CTRL``
     - RW
     - Bit 0 ``ENABLE``. A 0 to 1 transition sets ``SQ_HEAD``, ``SQ_TAIL``,
       ``CQ_HEAD`` and ``CQ_TAIL`` to 0, the phase to 1 and clears the ring's
       fetch error. Descriptors of a fetch still outstanding at the
       transition are discarded as they arrive, and the ring fetches again
       from slot 0 only after all of them have arrived. A taken transition
       also discards the ring's descriptors that have been fetched and not
       dispatched, and none of them completes. A 0 to 1 write while
       commands of the ring have been dispatched and have not yet written
       their completions is refused: ``ENABLE`` stays 0, no pointer, phase
       or error changes, and ``RING_STATUS.ENABLE_REFUSED`` is set. Those
       commands complete into the completion ring as it was, so software
       sees each completion once. A write of 0 is always accepted and stops
       fetching. Up to two fetches that the engine had already chosen can
       still be issued after the write, once the read address channel takes
       them, and their descriptors complete like those fetched before it. A
       write while ``RING_STATUS.ACTIVE`` reads 0
       is never refused. Base and size
       registers must be written only while the ring is disabled and
       ``RING_STATUS.ACTIVE`` is 0.
   * - 0x2C
     - ``RING_STATUS``
     - RO
     - Bit 0 ``FETCH_ERROR``: a descriptor fetch of this ring failed and the
       ring has stopped fetching. Bit 1 ``ACTIVE``: the ring has a descriptor
       fetch outstanding, or descriptors fetched and not yet completed. Bit 2
       ``ENABLE_REFUSED``: the last 0 to 1 write of ``RING_CTRL.ENABLE`` was
       refused. It clears when a later one is accepted.

A ring holds ``2^SQ_SIZE`` slots, so at most ``2^SQ_SIZE - 1`` descriptors can
be posted at once (head equal to tail means empty). The engine fetches while
the ring is enabled, ``CTRL.ENABLE`` is set, no fatal error is present and
``SQ_HEAD`` differs from ``SQ_TAIL``.

Completion ring
~~~~~~~~~~~~~~~

The completion ring holds ``2^CQ_SIZE`` entries and all of them can be used.
The engine writes entry ``CQ_TAIL`` and advances it. Entry ``i`` carries the
phase of the pass in which it was written: 1 on the first pass after the ring
is enabled, 0 on the second, and so on. Software finds new entries by their
phase and returns slots by writing ``CQ_HEAD``. A write returns every written
entry before the new head, and a head equal to ``CQ_TAIL`` returns every
written entry, even on a full ring. Software therefore writes ``CQ_HEAD``
only after it has read the entries that the write returns. The engine starts a command
only when it holds a free completion slot for it, which it reserves, so
retirement never waits for completion ring space. A full completion ring
stalls only its own ring.

The completion interrupt bit of a ring is set when the write response of one
of its completion entries arrives, so an entry is in memory before software
is told of it. Completions of one ring are written in ring order.

Memory formats
--------------

All multi-byte fields are little-endian. Byte 0 of a structure is at the
lowest address and at bits 7:0 of the first AXI beat.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-7
     - ``key``
   * - 8-15
     - ``upper_key`` (COUNT and SCAN)
   * - 16-23
     - ``value`` (INSERT)
   * - 24-31
     - ``out_addr``, the scan output buffer, 16-byte aligned, bits 63:48 zero
   * - 32-33
     - ``tag``, returned in the completion
   * - 34
     - ``opcode``
   * - 35
     - flags: bit 0 write the result register, bits 2:1 result register
       index, bits 7:3 ignored
   * - 36
     - ``tree_a``, the tree of single-tree commands and the first input of
       set operations
   * - 37
     - ``tree_b``, the second input of set operations
   * - 38
     - ``tree_out``, the output of set operations
   * - 39
     - ignored
   * - 40-43
     - ``max_count`` (SCAN)
   * - 44-47
     - ignored
   * - 48-63
     - four key composition fields of 32 bits, field 0 at bytes 48-51

Fields a command does not use are ignored.

Key composition
~~~~~~~~~~~~~~~

Each ring has four 128-bit result registers. Register ``r`` holds a key half
(bits 63:0) and a value half (bits 127:64). A command that sets flag bit 0
writes its completion's result key and value into its ring's register
``flags[2:1]`` when it retires, whatever its status. Result registers are
zero after reset and after a 0 to 1 transition of the ring's enable.

A composition field has this layout:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - enable
   * - 2:1
     - source register
   * - 3
     - source half (0 key, 1 value)
   * - 9:4
     - source bit offset ``s``
   * - 15:10
     - destination bit offset ``d``
   * - 22:16
     - width ``w``, 1 to 64
   * - 31:23
     - ignored

The key starts as the descriptor's ``key``. Enabled fields are applied in
order 0 to 3, so a later field overwrites bits placed by an earlier one. With
``m = 2^w - 1`` a field does::

    bits = (half >> s) & m
    key  = (key & ~(m << d)) | (bits << d)

A field with ``w`` of 0 or over 64, ``s + w`` over 64, or ``d + w`` over 64
makes the command INVALID. Only ``key`` is composed.

A command that reads register ``r`` waits until every older command of its
ring that writes ``r`` has retired, so it always sees the newest result. Only
that ring waits.

Completion
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-7
     - result ``key``
   * - 8-15
     - result ``value`` or count
   * - 16-17
     - ``tag``, copied from the descriptor
   * - 18
     - ``opcode``, copied from the descriptor
   * - 19
     - bits 3:0 ``status``, bit 4 ``replaced``, bits 6:5 zero, bit 7 phase
   * - 20-23
     - ``csn_a``, commit sequence number of ``tree_a``
   * - 24-27
     - ``csn_b``, of ``tree_b`` (set operations, else zero)
   * - 28-31
     - ``csn_out``, of ``tree_out`` (set operations, else zero)

Node
~~~~

A node is 512 bytes at ``POOL_BASE + 512 * id``. Node id ``0xFFFFFFFF`` means
none. The first 32 bytes are the header and 30 entries of 16 bytes follow.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-7
     - low fence key, inclusive
   * - 8-15
     - high fence key, exclusive
   * - 16-19
     - subtree count, the number of keys in this subtree
   * - 20-23
     - right link, the next node at the same level, or none at the right edge
   * - 24
     - level, 0 for a leaf
   * - 25
     - fill, 0 to 30
   * - 26
     - flags: bit 0 low fence is minus infinity, bit 1 high fence is plus
       infinity, bit 2 dead
   * - 27
     - tree id
   * - 28-31
     - zero
   * - 32 + 16i
     - entry ``i``: key, then 8 bytes that hold the value in a leaf, or the
       child id in bits 31:0 and the child's subtree count in bits 63:32 in an
       internal node

A well-formed tree obeys these rules, which the testbench's tree checker
enforces:

- Keys in a node strictly increase and lie within the node's fences.
- In an internal node entry ``i``'s key equals the low fence of child ``i``,
  and child ``i``'s high fence is entry ``i+1``'s key, or the node's high
  fence for the last entry. The leftmost node of each level has a low fence
  of minus infinity and the rightmost one a high fence of plus infinity.
  Where child 0's low fence is minus infinity, entry 0 may hold any key below
  entry 1's.
- Every leaf is at level 0 and the root is at level ``height - 1``.
- Every node except the root holds at least 15 entries. A root holds at least
  one entry, and an internal root at least two.
- Each node's subtree count is exact, and so is the child count in each
  internal entry. A leaf's count equals its fill.
- Right links chain each level from left to right, and each node is reached
  exactly once from the root.

A fence whose infinity flag is set may hold any bytes, because no check or
step reads them, and the engine writes 0 into entry 0 of every internal node
it writes with a low fence of minus infinity.

A tree with height 0 is empty and its root is none. Trees handed in through
``TREE_CMD`` must obey these rules, must lie inside the pool and must use node
ids below ``BUMP`` that are not on the free stack.

The node cache keeps nodes across commands and does not see what software
writes to the pool. Node ids that software gives the engine, in a tree it
hands in or on the free stack it sets up (``STACK_DEPTH`` and the free-list
region), must therefore not have been read or written by the engine since
the last reset. Ids that software moved ``BUMP`` past without the engine
allocating them meet this, and so does every id right after a reset. To give
the engine a node that it has held before, for example to hand in a changed
copy of a tree, software keeps its trees across a reset as `Reset`_
describes and gives the node after the reset.

Commands
--------

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Result when found (status OK)
     - Otherwise
   * - 0x01
     - SEARCH ``key``
     - key and its value
     - NOT_FOUND, key echoed, value 0
   * - 0x02
     - INSERT ``key``, ``value``
     - OK, key echoed, previous value and ``replaced`` set if the key
       existed, else value 0
     - NO_SPACE, tree unchanged
   * - 0x03
     - DELETE ``key``
     - OK, key echoed, the removed value
     - NOT_FOUND, key echoed, value 0
   * - 0x04
     - PRED ``key``
     - largest key below ``key`` and its value
     - NOT_FOUND, key echoed, value 0
   * - 0x05
     - SUCC ``key``
     - smallest key above ``key`` and its value
     - NOT_FOUND, key echoed, value 0
   * - 0x06
     - MIN
     - smallest key and its value
     - NOT_FOUND on an empty tree, key 0, value 0
   * - 0x07
     - MAX
     - largest key and its value
     - NOT_FOUND on an empty tree, key 0, value 0
   * - 0x08
     - COUNT ``key`` to ``upper_key``
     - OK, key 0, value the number of keys ``k`` with
       ``key <= k <= upper_key`` (0 when ``key > upper_key``)
     -
   * - 0x09
     - SCAN ``key`` to ``upper_key``
     - OK, key the last key written (0 if none), value the number of pairs
       written to ``out_addr``, at most ``max_count``
     - MEM_ERROR on an output write error
   * - 0x0A
     - UNION into ``tree_out``
     - OK, key 0, value the output count
     - see `Set operations`_
   * - 0x0B
     - INTERSECT into ``tree_out``
     - as UNION
     -
   * - 0x0C
     - DIFFERENCE into ``tree_out``, keys of ``tree_a`` not in ``tree_b``
     - as UNION
     -

INSERT and the set operations take nodes from one pool that all trees
share, and DELETE gives nodes back to it. Their outcomes follow retirement
order like every other result.

A set operation runs alone among these three commands: it starts only after
every INSERT, DELETE and set operation taken before it has retired, and none
taken after it starts before it retires. An INSERT taken while a set
operation is in flight runs alone in the same way, and a DELETE taken then
starts only after that set operation has retired.

Every other INSERT and DELETE runs its lookup at once, and is let go to its
second pass (the part that can change the tree) in the order the commands
were taken. A second pass that is let go starts once its lookup has ended. Each of them earmarks nine nodes from the cycle its second pass is let
go: an INSERT for a split on each of eight levels and a new root, the most it
can take, until that pass ends, and a DELETE for the most it can give back,
until it retires, because the nodes it frees can return to the pool before
its place in retirement order. A DELETE is let go as soon as every INSERT and
DELETE taken before it has been let go, unless a command taken before it that
runs alone has not retired yet. An INSERT's second pass is let go once
``AVAILABLE`` covers nine nodes for it and nine for every earmark still held.
Until then it waits, and so does the second pass of every INSERT and DELETE
taken after it. The pool therefore always holds what the earmarked INSERTs can
still need, without a node that an unretired DELETE gave back, and none of
them completes NO_SPACE.

An INSERT that ``AVAILABLE`` cannot cover with no earmark held runs alone: its
second pass is let go only after every INSERT, DELETE and set operation taken
before it has retired, and no INSERT or DELETE taken after it starts its second
pass before it retires.

A command that runs alone completes NO_SPACE only when the free nodes cannot
hold the nodes it needs while no node reservation is held and no freed node
waits in limbo. Those free nodes are then exactly the ones that a serial
execution in retirement order leaves it, so both NO_SPACE and OK match that
execution. An INSERT that finds the pool short while limbo is not empty waits
until limbo drains and tries again, and a set operation starts only once
limbo is empty. For example, with one node free, an INSERT of ring 0 whose
leaf needs it and an INSERT behind it whose leaf needs it too complete OK and
NO_SPACE in that order, whichever of the two leaves is read first.

The order costs time only on a short pool or beside a set operation. With 32
commands in flight an INSERT never waits for the pool while ``AVAILABLE`` is
288 or more, and with ``n`` INSERTs in their second pass it waits only while
``AVAILABLE`` is below ``9 * (n + 1)``, where ``n`` also counts the DELETEs
let go and not yet retired. The second passes of the INSERTs and
DELETEs taken behind a waiting INSERT wait with it, and the commands of their
rings wait behind them to retire in ring order. While fewer than nine nodes
are available every INSERT runs alone. A set operation in flight holds back
every INSERT and DELETE taken after it whatever the pool size.

Keys compare as unsigned 64-bit numbers. Any other opcode, a tree id of 64 or
more in a field the command uses, or a bad composition field completes
INVALID with key 0, value 0 and all commit sequence numbers 0, and touches no
tree. NO_SPACE, OUTPUT_NOT_EMPTY and MEM_ERROR completions carry key 0 and
value 0. ``replaced`` is zero for every command but INSERT.

SCAN writes 16-byte pairs (key, then value) in increasing key order from
``out_addr``. In UNION, INTERSECT and DIFFERENCE a key present in both inputs
takes its value from ``tree_a``.

Set operations
~~~~~~~~~~~~~~

A set operation whose ``tree_out`` equals ``tree_a`` or ``tree_b`` completes
INVALID. One whose output tree is not empty completes OUTPUT_NOT_EMPTY. If the
nodes that the output needs cannot be reserved it completes NO_SPACE. In all
three cases no tree changes. ``tree_a`` may equal ``tree_b``. An empty result
leaves the output tree empty and does not count as a change.

A set operation merges its inputs twice. The first pass counts the result and
reserves the ``N`` nodes of the output, and the second pass builds the output
from the left, allocating each node as it opens it. A node read error in the
first pass completes MEM_ERROR and changes nothing. In the second pass the
outcome depends on how many result entries the pass had produced when it
needed the failed node:

.. list-table::
   :header-rows: 1

   * - Entries produced before the error
     - Outcome
   * - none
     - MEM_ERROR. No node was allocated, the whole reservation is returned
       and nothing changes.
   * - one or more
     - MEM_ERROR and a fatal halt with ``FATAL_CAUSE`` bit 2. The operation
       keeps the ``n`` nodes it allocated (``1 <= n <= N``) and returns the
       other ``N - n`` of its reservation.

In both cases ``tree_out`` stays empty and its CSN does not change. After a
halt, ``BUMP`` and ``STACK_DEPTH`` stand as after the ``n`` allocations, and
``AVAILABLE`` is ``n`` lower than before the operation. The kept nodes are
below ``BUMP``, on no tree and not free. Every kept node but at most one per
level of the full output (the node that level had open) has been written
with tree id ``tree_out``, and the others keep their old contents in memory.
The engine cannot give the kept nodes back itself, because their ids are held
only in the written nodes.

A verifier therefore checks the pool balance after such a halt as

``POOL_SIZE = reachable + STACK_DEPTH + LIMBO_COUNT + (POOL_SIZE - BUMP) + n``

where ``reachable`` counts the nodes of every tree and ``n`` must lie in
``1 .. N``. At most ``height`` of the kept nodes (the output's full height)
may lack the ``tree_out`` header.

To recover the kept nodes, software waits for ``STATUS.IDLE``, flushes, and
reads the tree table, ``BUMP``, ``STACK_DEPTH`` and the free-list region. The
kept ids are those below ``BUMP`` that no tree reaches and that are not among
the first ``STACK_DEPTH`` ids of the region. Software then resets the block,
writes the tree table and ``BUMP`` back, stores the kept ids in the region
after the stack and writes ``STACK_DEPTH`` as the old depth plus ``n``.

Commit sequence numbers
-----------------------

Each tree has a 32-bit commit sequence number (CSN), zero after reset, that
wraps. A command that changed a tree increments that tree's CSN when it
retires and reports the new value. Every other command reports the tree's
current CSN at its retirement. A failed write (NO_SPACE, or NOT_FOUND on a
DELETE) does not increment. An INSERT that finds its key counts as a change
whatever the old value. ``TREE_CMD`` leaves the CSN unchanged.

Ordering
--------

Each command belongs to one class per tree it names:

.. list-table::
   :header-rows: 1

   * - Class
     - Commands
   * - point reader
     - SEARCH
   * - point writer
     - INSERT, DELETE
   * - tree reader
     - PRED, SUCC, MIN, MAX, COUNT, SCAN, the inputs of a set operation
   * - tree writer
     - the output of a set operation

Two commands on one tree conflict when both are point commands on one key and
either writes, when one is a tree reader and the other writes, or when either
is a tree writer. An INVALID command names no tree.

Retirement is the linearization point. The engine guarantees:

- Conflicting commands take effect in the order they were taken from the
  rings, and commands are taken from one ring in ring order. Commands of one
  ring on one tree are therefore ordered, conflicting or not, in the sense
  that their CSNs never decrease in ring order.
- Commands of one ring retire and complete in ring order.
- For every tree, replaying the completed commands in CSN order, with commands
  of equal CSN in any order among themselves, reproduces every result. A
  command that reports CSN ``c`` on a tree saw exactly the writes numbered 1
  to ``c``.
- Commands of different rings that do not conflict may run and retire in any
  order. The order of two non-conflicting commands of different rings is
  free, and so is the order of two readers.
- The node pool is seen in retirement order. An INSERT or a set operation
  completes NO_SPACE exactly when the nodes left free by the commands that
  retired before it cannot hold what it needs. For this, INSERTs, DELETEs
  and set operations also wait for one another whenever one of them runs
  alone, as `Commands`_ describes, even on different trees and rings.

Two commands with results that depend on the same key always observe writes
in the same order. A reader never sees a write that has not retired.

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - Effect
   * - Unknown opcode, tree id of 64 or more, bad composition field
     - The command completes INVALID.
   * - Error response on a descriptor fetch
     - The ring stops fetching, sets ``RING_STATUS.FETCH_ERROR`` and
       ``INT_STATUS`` bit ``8 + n``. Descriptors fetched earlier still
       complete. Up to two fetches that the engine had already chosen can
       still be issued after the error beat, and their beats are discarded.
       ``SQ_HEAD`` stays at the first descriptor of the failed fetch.
       Re-enabling the ring clears the error.
   * - Error response on a node read for a lookup, PRED, SUCC, MIN, MAX,
       COUNT or the first pass of an INSERT or DELETE
     - That command completes MEM_ERROR. Other commands waiting for the same
       node also complete MEM_ERROR. The node is not cached.
   * - Error response on a node read for a SCAN or a set operation input
     - The command completes MEM_ERROR only if its result depends on the
       node, as `Read errors in scans and set operations`_ defines. The node
       is not cached.
   * - Error response on a node read in an update's second pass or
       modification, or in a set operation's second pass after it produced
       a result entry (see `Set operations`_), on any node write or on any
       completion write
     - Fatal. The engine stops taking commands from every ring, sets
       ``STATUS.FATAL``, the cause bit and ``INT_STATUS`` bit 16. Commands
       already in flight may complete. Only reset clears it. The node cache
       can still write dirty nodes back after the halt, for commands in
       flight and for a flush. Memory is therefore not a valid image of a
       tree that the failed command was changing, and nodes of that tree
       written back before the halt can already hold part of the change.
   * - Error response on a scan output write
     - That scan completes MEM_ERROR.
   * - A descent that fails its node checks (tree id, level, dead flag,
       fences) 64 times in one pass, which only a tree that breaks the
       hand-in rules can cause. A sibling that an update's second pass reads
       to borrow from or merge with is checked in the same way (tree id,
       level, dead flag and the fence it shares with the node), and a failed
       check counts as one of that pass.
     - That command completes MEM_ERROR and ``STATUS.TREE_FAULT`` is set.
       Commands on other trees go on. No key, value, fence, link or fill
       changes, the tree table is not written and no node is allocated or
       freed. A lookup, a first pass or an overwrite writes no node at all.
       An INSERT of a new key or a DELETE that gives up in its second pass
       may already have added its +1 or -1 to internal nodes on its path,
       to the subtree count and to the child count of the entry toward the
       key, once for every descent that reached a node below them that the
       change could not split or merge. On that tree those counts can
       therefore be off by as much as 64. A lookup (SEARCH, PRED, SUCC, MIN,
       MAX or COUNT) on such a tree whose descent reaches the right leaf by
       right links fails no check and completes as on a well-formed tree
       with the same keys and counts.
   * - A node of a SCAN or set operation input that fails its checks, which
       only a tree that breaks the hand-in rules can cause
     - Handled as an error response on the read of that node, as `Read
       errors in scans and set operations`_ defines, and ``STATUS.TREE_FAULT``
       is set when the command completes MEM_ERROR because of it. No retry
       is made.

Read errors in scans and set operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SCAN and the set operations read each input as a sequence of entries in key
order. For a SCAN the input is the pairs of ``tree_a`` at or above ``key``,
read from the root down to the leaf that holds ``key`` and then along the
right links. For a set operation each input is all pairs of its tree, read
from the root down the leftmost path and then along the right links. The
engine may read one leaf of each input ahead of what it needs.

At an internal node a SCAN's descent takes entry ``i``, where entry ``i+1``
is the first entry whose key is above ``key``, or the last entry (``fill -
1``) when there is none. A set operation takes entry 0. A leaf with the
plus-infinity flag ends its input, whatever its right link holds.

A failed read of one of these nodes makes the input unavailable from the
first entry in or after that node (position 0 for a node above the first
leaf). An input that is unavailable at its current position has not ended
there, even if no entry follows. The engine then steps through the inputs
as a serial merge would, with a current position in each:

- SCAN stops at once when ``key`` is above ``upper_key``, and once
  ``max_count`` pairs are written. Otherwise it looks at
  ``tree_a``, stops if it has ended or its entry is above ``upper_key``, and
  else writes the entry and moves on.
- UNION stops once both inputs have ended. Otherwise it looks at both, takes
  the smaller entry (``tree_a``'s on equal keys) and moves past it in each
  input that holds the key.
- INTERSECT stops once either input has ended. Otherwise it looks at both,
  takes ``tree_a``'s entry on equal keys and moves past the smaller key
  (both on equal keys).
- DIFFERENCE stops once ``tree_a`` has ended. Otherwise it looks at both,
  takes ``tree_a``'s entry when it is below ``tree_b``'s or ``tree_b`` has
  ended, and moves as INTERSECT does.

The command completes MEM_ERROR exactly when a step looks at an input that
is unavailable at its current position. A failed read of any other node,
among them a leaf read ahead that no step looked at, changes nothing. For
example, a SCAN of keys 10 to 20 whose last pair in range is also the last
entry of its leaf must look at the next leaf to learn that its first key is
above 20, so a failure of that leaf is reported. With ``max_count`` reached
at that pair instead, the same failure is not reported. A set operation runs
the merge twice (see `Set operations`_), and an error in the second run can
halt the engine.

Every node read for an input is checked, and a node that fails any check is
handled exactly as a node whose read got an error response. The checks are:

.. list-table::
   :header-rows: 1

   * - Check
     - Nodes
   * - The tree id (bits 5:0 of byte 27) is the input's tree.
     - every node
   * - The level (bits 2:0 of byte 24) is ``height - 1`` at the root, one
       less at each step down, and 0 along the right links.
     - every node
   * - The dead flag is clear and the fill is 1 to 30.
     - every node
   * - The low fence is below the high fence, unless the high fence is plus
       infinity.
     - every node
   * - The start key lies within the fences. It is ``key`` for a SCAN and
       minus infinity for a set operation, which only a low fence of minus
       infinity holds.
     - the root, the nodes of the descent and the leaf it reaches
   * - The minus-infinity flag is clear and the low fence equals the high
       fence of the leaf before.
     - every leaf reached by a right link

A leaf without the plus-infinity flag whose right link is none makes its
input unavailable after its last entry, as a failed read of the next leaf
would.

The entries of a leaf that passes these checks are checked in order. Entry
0 must not lie below the low fence, each later entry must lie above the
entry before it, and every entry must lie below the high fence unless that
is plus infinity. The first entry that fails makes the input unavailable
from the first of its entries at or after that entry's position in the
leaf. For example, a SCAN from ``key`` 10 whose first leaf holds 12, 5 and
20 writes 12, and its input is unavailable from the position where 20
stands. The same leaf holding 5, 3 and 20 makes the input unavailable at
position 0.

When the step that looks at an unavailable input (and so completes the
command MEM_ERROR) finds that any input it looks at was made unavailable by
a failed check, ``STATUS.TREE_FAULT`` is set. Because the dispatcher keeps
writers off the inputs, both passes of a set operation read the same nodes
along the same path and the checks give the same results, so a failed check
that the result depends on ends the first pass with MEM_ERROR and nothing
changes. Only an input that links to a node of no tree, which the hand-in
rules forbid, can fail a check in the second pass alone, because the second
pass may allocate that node and write it as part of the output. Such a
failure is handled as a read error in the second pass (see `Set
operations`_), so it can halt the engine, and ``STATUS.TREE_FAULT`` is set.
The second pass may also read the copy there and pass its check. Either way,
once a set operation completes OK every command on its output reads the nodes
it wrote, and no node that the engine read or changed at one of those ids
before is read or written back afterwards.
The checks make every SCAN and set operation end. Fences strictly increase
along the right links that pass, so no leaf is reached twice.

Reset
-----

The block has one clock domain and one reset. Reset clears every command in
flight, every ring pointer and register, every tree table entry, every cache
line and every allocator counter. Nodes that were dirty in the cache are lost,
so every tree reads as empty after reset. To keep trees across a reset,
software stops the rings, waits for ``STATUS.IDLE``, flushes, reads the tree
table, ``BUMP`` and ``STACK_DEPTH``, resets the block and writes back the
tree table, then ``BUMP``, then ``STACK_DEPTH``. The order matters because the
``STACK_DEPTH`` write starts a refill read of the free stack, which clears
``STATUS.IDLE``, and the tree table and ``BUMP`` writes need ``STATUS.IDLE``.
The free stack then continues from the free-list region.

While the synchronized reset is asserted, ``s_axil_awready``, ``s_axil_wready``
and ``s_axil_arready`` are low, ``s_axil_bvalid`` and ``s_axil_rvalid`` are
low, and ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``,
``m_axi_rready`` and ``m_axi_bready`` are low. The register port accepts an
access in the first cycle after the synchronized reset is released.

The block forgets every AXI transaction it had outstanding when reset is
asserted. It must therefore be reset only together with the memory path, or
after software has stopped every ring and waited for ``STATUS.IDLE``, which
guarantees that no transaction is outstanding. A reset while transactions
are outstanding and the memory path keeps running is outside this
specification.

Latency and throughput
----------------------

These figures are the targets that the testbench measures at the ports.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
   * - Idle SEARCH in a resident tree of height four, from the handshake of
       the last read beat of its descriptor to the first cycle of
       ``m_axi_awvalid`` for its completion
     - at most 48 cycles
   * - Resident random SEARCH with 32 commands in flight, from one ring and
       from eight
     - at least one completion per 6 cycles
   * - 70/30 SEARCH and INSERT mix at full load with splits, from the
       handshake of the last read beat of each descriptor to the first
       cycle of ``m_axi_awvalid`` for its completion. Full load is 32
       commands posted and not completed, four on each of the eight rings.
       Every command counts, including those on trees that nothing has
       read yet.
     - no command over 600 cycles
   * - SEARCH on a tree eight times the node cache with 150 ns memory latency
     - at least 70% of AXI read bandwidth

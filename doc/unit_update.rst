Update engine
=============

``fx_update`` runs the second pass of INSERT and DELETE. Each op that the
dispatcher hands over takes one of eight slots and makes a latched descent
from its tree's anchor to the leaf. Wherever a node is safe and the node
reservation covers the worst case below it, the slot releases its latched
ancestors, each with a count-add of the op's count delta. An edit that stays
inside its leaf goes from the leaf read straight into the node datapath in
``fx_update_edit``, and edits of different slots overlap there one per cycle.
Every other change reserves its exact need at the leaf and runs in
``fx_update_modify``, one slot at a time. The rules of the protocol model are
followed as they stand there.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_update.sv``
     - Slot and unit instances, the pass mask and the fatal pulse
   * - ``fx_update_slot.sv``
     - State machine and registers of one slot
   * - ``fx_update_slot_path.sv``
     - Path record of one slot, its exact need and its sibling
   * - ``fx_update_slot_decide.sv``
     - Port wants, safety, reservation goal and latch try of one slot
   * - ``fx_update_ports.sv``
     - Slot age, arbitration of the shared ports, the tree read pipe, the
       node request, count-add and result registers, the latch try and
       release registers, reservations and the structural engine token
   * - ``fx_update_latch.sv``
     - Latch table of ten entries per slot, parking and hand-off
   * - ``fx_update_visit.sv``
     - Check of each latched node read and choice of the entry on the path
   * - ``fx_update_modify.sv``
     - Structural modification of one slot at a time
   * - ``fx_update_edit.sv``
     - Leaf edits, the datapath instance and the node write port

The file order for a build is ``fx_update_latch.sv``, ``fx_update_visit.sv``,
``fx_update_modify.sv``, ``fx_update_edit.sv``, ``fx_update_ports.sv``,
``fx_update_slot_path.sv``, ``fx_update_slot_decide.sv``,
``fx_update_slot.sv`` and ``fx_update.sv``, after ``fx_pkg.sv``,
``fx_update_pkg.sv`` and the datapath files.

Slots
-----

An op keeps its slot from the start handshake to its result. The count delta
follows from ``found`` at pass one: +1 for a new key, 0 for an overwrite and
-1 for a delete. A slot moves through these states.

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - anchor try
     - Latch the tree's anchor (entry 0)
   * - tree read
     - Read root and height. A delete whose limbo reservation is below the
       height drops the anchor, reserves the height in limbo and starts
       again. An empty tree goes straight to the leaf step.
   * - node try, read
     - Latch the next node (entry 1 + level), then read it
   * - reserve
     - At a safe node, set the node reservation to the worst case below
       (the node's level for a new key, zero otherwise), then release the
       ancestors
   * - leaf
     - Reserve the exact need and continue, or decide NO_SPACE, or release
       everything and wait for a quiet pool
   * - sibling try
     - Latch the sibling (entry 9) of an underflowing node while its parent
       is held, left first
   * - edit read, edit wait, edit run
     - Read the latched leaf for a leaf edit, offer it to the datapath and
       wait for its write
   * - modify wait, modify
     - Wait for the modification engine, then let it run
   * - release
     - Release the latches named in two masks, plain or with a count-add
   * - unreserve, result
     - Return what is left of both reservations, then report

A node is safe for a new key when its fill is below 30, for a delete when it
is above 15, and always for an overwrite. A root leaf is safe for a delete
from fill 2 and an internal root from fill 3. The exact need of a new key is
the number of full nodes from the leaf up, plus one more when every level is
full, because the root then splits. An empty tree needs one node.

Descents of all slots interleave. Each shared port is given to the oldest
slot that wants it, using an age matrix written when a slot starts. The
ports that have a ready (node requests, count-adds, results) go through
registers, so a request never changes while it waits.

Latches
-------

The latch table holds, per slot, a valid bit and a 33-bit key for the
anchor, eight path levels and the sibling. An anchor key is the tree id with
bit 32 set, so it never matches a node id. A try compares its key with all 80
entries. A free key is granted at once. A held key parks the slot on that key.

Tries and releases reach the table from registers, which keeps the slot
arbitration out of the table's compare and handoff logic. A try is picked in
one cycle and presented in the next, and that cycle is the slot's grant. A
slot asks for the try of the level below in the cycle in which it steps down,
so a descent loses no cycle and only anchor and sibling tries take one more.

Releases go through one port, one per cycle. A release gives the latch
straight to the oldest slot parked on the key, so a parked slot never has to
retry. A try that arrives in the cycle of the matching release takes part in
that choice, which closes the window between a park and the release it waits
for. A count-add is released in the cycle after the cache accepts it, and
plain releases take the port in other cycles. A slot counts as releasing
until its count-add has left the register, so it never moves on while the
table still shows one of its latches.

The released key is read from the table when the release is picked and is
registered with the slot and entry. The entry stays held until the release
has left the register, so the key cannot change in between. The table then
compares that register with the parked keys and the try register only, and
writes the key into the chosen slot's parked entry. A try on the released key
needs no table lookup to take part in the choice, because the released entry
is still held in that cycle. A release and its hand-off run as follows
(cycle 0 is the cycle in which the cache accepts the count-add, or in which
the plain release wins the port).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Release port
     - Latch table
   * - 0
     - Pick the slot and entry, read the entry's key
     - Unchanged
   * - 1
     - Slot, entry and key in the release register
     - Compare the key with every parked key and the try, pick the oldest
       waiter, raise ``latch_slot_handoff_valid`` for a parked one or grant
       the try
   * - 2
     - Next release, if any
     - Released entry clear, the waiter's entry held with the key. The
       handed-off slot is in the state after its try.

A parked slot therefore continues two cycles after the release was picked,
and a try that meets the release in cycle 1 is granted in that cycle, as a
try on a free key would be.

The table's ports are listed below. The engine's own ports are described
in the microarchitecture document.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``slot_latch_try_valid``, ``_slot``, ``_entry``, ``_key``
     - in
     - A try from the try register: slot, entry (0 anchor, 1 + level, 9
       sibling) and 33-bit key
   * - ``latch_slot_try_granted``
     - out
     - The try holds the latch at the end of this cycle, otherwise the slot
       is parked
   * - ``slot_latch_release_valid``, ``_slot``, ``_entry``, ``_key``
     - in
     - A release from the release register, with the key of the released
       entry
   * - ``slot_latch_older``
     - in
     - Age matrix of the slots, bit ``[t][s]`` set when slot ``t`` is older
   * - ``latch_slot_handoff_valid``, ``latch_slot_handoff_slot``
     - out
     - The release goes to this parked slot
   * - ``latch_slot_held``
     - out
     - Valid bit of every entry, for the release masks and the structural
       engine
   * - ``latch_slot_key``
     - out
     - Key of every entry, read by the release register

Node reads
----------

Every node read of a descent is checked in the cycle after the response:
tree id, level, dead flag, fences around the key and a fill of 1 to 30. The
same stage compares the key with the 30 entries, picks the last entry at or
below the key and registers its child, its sibling's id and the fill. The
sibling is the left neighbour, or the right one when the entry is the
first, which is the node that a borrow or merge at the level below takes.
The slot keeps one sibling id per level, because only that one is ever
latched.
The model shows that this check never fails under latches. We keep it, and a
failure releases every latch and starts again from the anchor.

A ``RspRetry`` issues the read again, and a ``RspParked`` waits for the
slot's wake bit. A wake with ``error`` is handled under Read errors below.

Leaf edits
----------

Most changes stay inside one leaf: an overwrite, an insert into a leaf with
fewer than 30 entries, and a delete from a non-root leaf with more than 15.
None of them allocates, frees or touches the tree table. The leaf visit of
the descent already has the image, so ``fx_update_edit`` registers the
response for one cycle and offers the edit in the next, together with the
visit's check. An accepted edit makes the slot release its ancestors (with
count-adds for a new key or a delete) while the edit is in the datapath, and
only the leaf stays latched until its write. This is the release that a safe
leaf makes anyway. One response register is enough because every captured
image is offered exactly once.

An edit that finds the datapath stalled is dropped, and the slot continues
as before: it reserves at the leaf, reads the latched leaf again (edit read)
and offers the edit once more. A retry or a park of that read is handled as
in the descent.

The datapath carries the slot number through its six stages, and a mask of
slots with an edit inside tells an edit result from a result of the
structural engine. The result at the output owns the node write port, so the
two never write at once. Edits take the datapath ahead of the structural
engine. While the structural engine offers a command, no edit read is
issued and no leaf visit goes to the datapath, so it waits for at most the
edits already between response and offer.

Structural modification
-----------------------

One slot at a time owns the structural engine. It rereads every image it
needs under the slot's latches, so the slots keep only ids, entry indexes
and fills. Each level runs one datapath command, and its images are written
in the datapath's order before the next level starts.

.. list-table::
   :header-rows: 1

   * - Case
     - Writes and table changes
   * - Overwrite or leaf edit
     - The leaf
   * - Split, parent has room
     - New right node, parent, left node
   * - Split, parent full
     - New right node now. The parent's command follows at the next level,
       and the left node is written on the way down.
   * - Root split
     - New right node, new root, ``set_root`` with the height plus one, old
       root
   * - Borrow
     - Receiving node, parent, donor
   * - Merge
     - Left node, parent, dead right node, then its free
   * - Root collapse
     - Merged node, ``set_root`` to the remaining child, dead old root, dead
       right node, then both frees
   * - Emptied root leaf
     - ``set_root`` to none, the dead leaf, its free
   * - Insert into an empty tree
     - New leaf, then ``set_root`` with height 1

For a cascade the datapath writes image 0 of each split level on the way up
and keeps the separator, both counts and the new id. On the way down each
level's command is issued again on the unchanged image it holds under its
latch, which gives the same left image, and only image 2 is written. This
keeps the write order of the datapath without a store of left images. Every
change of structure has ``begin_change`` before its first write and
``end_change`` after its last.

A delete that merges and leaves a non-root parent with 14 entries gives the
engine back after that level's writes. The slot releases the merged node and
the sibling, latches the parent's sibling and waits for the engine again, so
the engine never waits on a latch. At the end the slot releases the written
levels, the sibling and the anchor plainly and the latched ancestors above
them with a count-add.

Reservations
------------

A delete reserves limbo entries equal to the height, checked under the
anchor. A free spends one entry, and the rest is returned at the end.

The reserve and unreserve requests are driven from registers. A reserve is
picked in one cycle and answered by the allocator in the next, which is the
slot's grant. Its count cannot change in between, because a slot in the
reserve or leaf state changes its goal and held count only on that answer.
An unreserve is granted when it is picked and reaches the allocator a cycle
later, so the pool looks busy for one more cycle.

At a safe node the node reservation is set to the worst case below, and a
reservation that fails leaves the ancestors latched. So a reservation is
below the exact need at the leaf only when no node on the path was safe, and
then no count-add has been applied. If the reserve fails while
``mem_upd_pool_quiet`` is high, the op releases its latches and completes
NO_SPACE. If it fails while the pool is not quiet, the slot releases its
latches and its reservation, leaves its pass and waits for a quiet pool
before it starts again from the anchor.

Read errors
-----------

A node read in pass two or in a modification that ends in a wake with
``error`` halts the op where it stands, because its tree may be half
changed. A slot that waits for a descent or leaf read goes to its halt
state, and the structural engine, whose reads carry the requester of the
slot it serves, goes to its own halt state and stops that slot with
``mod_slot_read_error``. Either way ``upd_fe_fatal.modify_read_error`` is
high for one cycle, one cycle after the wake. The front end turns it into
the fatal status and interrupt and stops dispatch.

After the halt the op writes no node, changes no tree table entry, applies
no count-add, allocates and frees nothing and reports no result. Each level
of a modification reads all its images before it writes any, so a halted
modification stops between two levels and never inside one level's writes.
The writes of the levels below, and the open ``begin_change``, stay as they
are. The
halted slot keeps its latches, its reservations and its pass bit, and a
halted structural engine keeps the token, so no later structural change
starts. Other slots go on as far as they can, which the interface
specification allows for commands already in flight: a leaf edit that
needs no latch of the halted op completes, and an op that waits for one of
its latches waits until reset.

Pass mask
---------

Bit ``c`` of ``upd_mem_pass_active`` is set from the tree table read of the
slot serving context ``c`` until its last latch is released after the
modification, so an overwrite keeps it until its leaf write is done. It is
low while a slot waits for limbo entries or for a quiet pool.

Size and timing
---------------

``make synth-update`` synthesizes the engine alone against the 2,500 ps
clock, with the port delays of the Synthesis document (Constraints). On
the tree that carries the released key with the release, it gave these
figures per instance.

.. list-table::
   :header-rows: 1

   * - Instance
     - Registers
     - Worst slack (ps)
   * - ``g_slot[0]`` to ``g_slot[7]`` (``fx_update_slot``)
     - 914 each
     - 558.2 (the worst of the eight)
   * - ``u_latch``
     - 3,024
     - 471.1
   * - ``u_ports``
     - 471
     - 395.5
   * - ``u_visit``
     - 85
     - 355.8
   * - ``fx_update`` itself
     - 1
     - 549.7
   * - ``u_modify``
     - 13,431
     - 762.0
   * - ``u_edit`` with the datapath
     - 79,458
     - 134.8

The engine holds 103,782 registers, 10,893 of them outside ``u_modify``
and ``u_edit``. The worst latch path now starts at the release key
register and ends at a key of the table. Before the key was carried, the
same run gave the latch table 43.1 ps, through the 80-to-1 read of the
released key. The whole design was not synthesized again with this change.

What is serialized
------------------

Only structural changes are serialized. Descents, latch waits,
reservations, releases and leaf edits of all slots run together, and a leaf
edit takes the datapath for one cycle. A split level holds the structural
engine for about 25 cycles and a cascade through three levels for about 150,
but under random inserts only about one insert in twenty splits. A cache
miss during a structural change stalls that engine for the fill, while leaf
edits go on. Ops on one leaf serialize on its latch, and the inserts of one
tree serialize on its anchor and root latches, which every descent holds for
about one node read each.

Verification
------------

The unit testbench in ``dv/units/update`` drives the engine from models
written from the port rules: a node store behind a cache model that answers
every request four cycles later with a hit, a park followed by a wake after
5 to 25 cycles, or a retry, and applies count-adds and writes in order, a
tree table with busy counts, an allocator with a limited pool and a limbo of
64 entries with context masks. A dispatcher model issues INSERT and DELETE
from a queue, never two ops on one key at a time, with ``found`` and the old
value taken from a reference map when the op is issued. Each result is
compared with the reference.

After every batch the testbench walks every tree and checks the rules of the
node format section of the interface specification (ordered keys within
fences, level, fill, exact counts, right links, one visit per node), that
every node in use is reachable, that no tree has a change in progress and
that every reservation has been returned. It then compares the keys and
values with the reference.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it covers
   * - 31 inserts into an empty tree
     - Insert into an empty tree, root split
   * - 200 overwrites, delete of every key
     - Overwrite, borrow, merge, root collapse, deleting the last key
   * - 8000 ascending inserts into one tree
     - Split cascades through three levels, height 4
   * - Random mixes on four trees
     - Borrows and merges on both sides, parking and hand-off
   * - Inserts into a pool of six free nodes
     - NO_SPACE with the tree unchanged while an insert into a non-full leaf
       succeeds
   * - Two trees on a short pool, then an insert with every free node in limbo
     - The wait for a quiet pool, and success once limbo drains
   * - Sixteen trees of two leaves (15 and 16 keys), each with a delete in
       both leaves and, 0 to 30 cycles later, an overwrite of the right
       leaf's smallest key
     - Borrow or leaf edit followed by a merge with root collapse while the
       overwrite descends, and height 1 afterwards
   * - A merge that frees two nodes, a root split of another tree, then the
       same race on a third tree
     - The race on nodes that the pool has handed out again
   * - A root leaf of 30 keys on another tree, then a wake with ``error``
       for the first read of an insert's pass two
     - The halt of a slot in its descent
   * - An insert into that full root, with a wake with ``error`` for the
       first read of the structural engine
     - The halt of the structural engine

The test fails unless each structure step, a root split, a collapse, an
emptied tree, a split at level 2 and leaf edits both from the visit and
after a second read were reached, and unless every merge race collapsed its
root. Each read error must give exactly one ``modify_read_error`` pulse,
and in the 2,000 cycles after it the engine, with only the halted ops in
flight, must show no node write, tree table change, count-add, allocation,
free or result. The halt after an edit read of the latched leaf is not
injected on its own. The bound checker asserts stable handshakes, latch exclusivity,
releases only of held latches and with the key of the released entry, the count-add deltas and the NO_SPACE
payload. It also asserts these rules of the structural engine and the
slots:

- When the structural engine takes its result from the datapath, every
  image that the step writes and the datapath marks for writing has been
  written, and so has the ``set_root`` of a root collapse or an emptied
  root.
- No latch of the slot that owns the structural engine is released while
  the engine is busy.
- A slot parked on a latch waits on a key that a busy slot holds.
- A free slot, a slot that reports its result and a slot that waits for
  limbo entries hold no latch.

Each of the first and last rules was checked to fail on a copy of the RTL
with the fault put in (the parent write of a collapse left out, and the
sibling latch kept after a structural step).

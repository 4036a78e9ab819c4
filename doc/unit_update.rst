Update engine
=============

``fx_update`` runs the second pass of INSERT and DELETE. Each op that the
dispatcher hands over takes one of eight slots and asks for its tree's latch,
which has a shared, a local and an exclusive mode. Under the shared latch the slot
descends without node latches, latches only the leaf and edits it in
``fx_update_edit``, where edits of different slots overlap one per cycle.
Where pass one's own path is still good, the slot skips the descent and
latches the leaf that pass one found. The count delta then goes to every
ancestor as a count-add from the saved path. A leaf that the edit would
overflow or drain sends the op to a structural mode, where it reserves its
exact need and runs in ``fx_update_modify``, one slot at a time across all
trees. A split whose parent has room takes the local mode, which names the
parent, so splits under different parents of one tree wait for the engine
side by side. A shared request names the level-1 node of pass one's path
when it has one, so leaf edits under other parents go on beside those
splits. Every other structural change takes the exclusive mode. The
rules of the protocol model are followed as they stand there, and the model
has no local mode yet.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_update.sv``
     - Slot and unit instances, the pass mask with each context's tree and
       the fatal pulse
   * - ``fx_update_slot.sv``
     - State machine and registers of one slot
   * - ``fx_update_slot_path.sv``
     - Path record of one slot, its exact need and its sibling
   * - ``fx_update_pass_load.sv``
     - Load of pass one's path from the search pipeline into the slots
   * - ``fx_update_slot_decide.sv``
     - Port wants, leaf safety, reservation goal and the next count-add of
       one slot
   * - ``fx_update_ports.sv``
     - Slot age, arbitration of the shared ports, the tree read pipe, the
       node request, count-add and result registers, the leaf latch try and
       release registers, reservations and the structural engine token
   * - ``fx_update_tree_latch.sv``
     - Tree latches in shared, local and exclusive mode, one grant decision per
       cycle
   * - ``fx_update_latch.sv``
     - Leaf latch table, one entry per slot, with parking and hand-off
   * - ``fx_update_visit.sv``
     - Check of each node read and choice of the entry on the path
   * - ``fx_update_modify.sv``
     - Structural modification of one slot at a time, with the sibling sweep
   * - ``fx_update_modify_check.sv``
     - Sibling check of one level and whether a merge cascade goes on
   * - ``fx_update_edit.sv``
     - Leaf edits, the datapath instance and the node write port

The file order for a build is ``fx_update_tree_latch.sv``,
``fx_update_latch.sv``, ``fx_update_visit.sv``, ``fx_update_modify.sv``,
``fx_update_edit.sv``, ``fx_update_ports.sv``, ``fx_update_slot_path.sv``,
``fx_update_slot_decide.sv``, ``fx_update_pass_load.sv``,
``fx_update_slot.sv`` and ``fx_update.sv``,
after ``fx_pkg.sv``, ``fx_update_pkg.sv`` and the datapath files.

Slots
-----

An op keeps its slot from the start handshake to its result. The count delta
follows from ``found`` at pass one: +1 for a new key, 0 for an overwrite and
-1 for a delete. Every op first tries the shared mode, because pass one does
not hand its leaf's fill to the engine. A slot moves through these states.

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - latch ask
     - Request the tree latch in the slot's mode and wait for the grant. A
       first attempt raises its request once pass one's path has been
       loaded. The slot holds nothing here.
   * - tree read
     - Read root, height, structure version and the change-in-progress
       count. Under the shared latch an empty tree sends the op to the
       exclusive mode. Under the exclusive latch a delete whose limbo
       reservation is below the height plus one lets go and reserves more.
       A slot whose pass one path is still valid goes straight to its leaf.
       A structural attempt whose own path is still valid goes straight to
       the reservation, or resumes its descent below the root (see Path
       reuse). A local attempt whose path does not serve descends from the
       root, or asks for the exclusive mode if the tree is down to height 2.
       A named shared holder on a tree of height 2 or less asks again
       without a name.
   * - read
     - Read the next node of the descent, without a latch. A named shared
       descent whose level-2 node leads to another level-1 node asks again
       without a name.
   * - leaf try
     - Shared mode: latch the leaf, or park on it
   * - edit read, edit wait, edit run
     - Read the leaf, check it, offer the edit to the datapath and wait for
       its write
   * - leaf
     - Local or exclusive mode: reserve the exact need, then edit the leaf or start
       the modification. A failed reservation decides NO_SPACE, or lets go
       of the latch to wait for a quiet pool.
   * - limbo, quiet
     - Reserve limbo entries, or wait for a quiet pool, holding nothing
   * - modify wait, modify
     - Wait for the structural engine, then let it run. An insert issues
       its count-adds while its last level is written.
   * - release
     - Release the leaf latch, issue the count-adds and wait until each one
       is applied, then release the tree latch in the last cycle
   * - unreserve, result
     - Return what is left of both reservations, then report

Every exit from a latched phase goes through the release state, a restart
and a switch to another mode included. That is the one place where the
tree latch is released, and the slot leaves it only when its leaf latch is
gone, its count-add mask is empty and the node cache has applied its last
count-add.

Descents of all slots interleave. Each shared port is given to the oldest
slot that wants it, using an age matrix written when a slot starts, and node
reads go to local and exclusive holders first. The ports that have a ready (node
requests, count-adds, results) go through registers, so a request never
changes while it waits.

Tree latches
------------

``fx_update_tree_latch`` keeps, per slot, whether it holds a tree latch, in
which mode, on which tree and, for the local mode and a named shared latch,
on which level-1 node. A local latch names a level-1 node that is not the
root. Two latches of one tree conflict when either is exclusive, when one is
local and the other shared without a name, and when one is local and the
other local or named shared on the same node. Shared latches never conflict
with each other, and neither do latches on different level-1 nodes.

.. list-table::
   :header-rows: 1

   * - Request
     - Granted when its tree has
   * - shared
     - no local or exclusive holder, and no older local or exclusive waiter
   * - shared named Q
     - no exclusive holder, no local holder on Q, and no older waiter that
       is exclusive or local on Q
   * - local on parent P
     - no exclusive holder, no unnamed shared holder, no local or named
       shared holder on P, and no older waiter that is exclusive, unnamed
       shared, or local or named shared on P
   * - exclusive
     - no holder and no older waiter of any mode

Each slot in the latch ask state has a standing request, and all grants of a
cycle are decided together from the registered holders and the slots' age.
A holder that releases in the cycle no longer counts as a holder, so its
waiter is granted on the same edge. A slot whose release leads straight back
to the latch ask state (a switch of mode or a restart) counts as a waiter in
its next mode in that cycle, so a younger waiter cannot overtake it there.
So every waiter that conflicts with no older one and no holder is granted in
its cycle, two grants of one cycle never conflict, and a wait is bounded by
the slots ahead of it. The parent takes 32 bits per slot in the table, and
the grant decision adds one 32-bit compare per pair of slots beside the tree
compare. The first request of an op whose pass one left a path is raised
only once that path has been loaded, so it carries its name from its first
cycle. A first request granted before the load ended would hold an unnamed
shared latch and keep every local change of the tree out until it let go.

A slot asks for the exclusive mode for an insert into an empty tree and
after it has found its leaf unsafe under the shared latch, unless the local
mode fits. It keeps that mode through restarts and quiet-pool waits of the
same op.

An INSERT of a new key whose leaf holds 30 entries asks for the local mode
when the tree's height is at least 3 (so the leaf's parent is not the root)
and the parent has fewer than 30 entries by the slot's own descent. A slot
that took pass one's path knows the parent's id but not its fill, and asks
for the local mode all the same. The split then writes the leaf, a fresh
right node and the parent, and adds its count to levels 2 and up. Two local
changes on parents P1 and P2 therefore touch disjoint nodes: each parent has
its own leaves, the new nodes come from the pool, and the levels that
receive count-adds are never written by a local change. The leaf keeps its
id, so a neighbour's right link stays good. A shared holder under the same
parent is kept out, because its count-add to the parent could be lost in the
split's rewrite and its leaf could be the one split.

A shared holder under another level-1 node Q writes only its own leaf and
count-adds to Q and the levels above, which no local change writes. So the
first shared request of an op names Q, taken from pass one's level-1 row
once the load has ended, and is granted beside local holders on other
parents. A pass that saw a change in progress gives a name as well, because
the descent checks it. A request
without one (a later attempt, a pass that began below the root, a tree of
height 2 at pass one) keeps the unnamed rule. At its tree
read a named holder takes pass one's path when the version rule allows it,
and that path leads through Q. Otherwise it descends from the root, and the
level-2 node it reads must lead to Q, or it lets go and asks again without a
name. A tree now of height 2 or less has no level-1 node below the root, so
it lets go there as well. While it holds, no local latch on Q is granted, no
node at level 2 or up is written, and Q and its leaves see only leaf edits
under leaf latches, so the descent and the edit see a tree that no running
change touches. A change in progress at its tree read is a local one under
another parent. It keeps pass one's path from being taken, but not the path
of the slot's own descent, which the change cannot write. For example, two inserts into full leaves under P1 and P2 hold local
latches and wait for the structural engine, while an overwrite under Q
descends, edits its leaf and issues its count-adds beside them.

Under the local latch the slot checks its path as under the exclusive latch
(see Path reuse), with one difference: a change in progress on the tree at
its tree read belongs to a local change under another parent, which writes
no node of the slot's path, so only the change flag of its own descent
counts. Nodes at level 2 and up are not written while the slot holds its
latch, and its parent and the parent's leaves are written by nobody else. A
slot whose own path does not serve, and a slot that took pass one's path,
descends from the root instead. The attempt gives up the local mode, lets go
and asks for the exclusive mode when:

- the descent's level-2 node leads to a level-1 node other than the named
  parent (the parent split or merged since the slot's descent),
- the parent, read again, holds 30 entries, so the split would cascade,
- the tree is down to height 2, or a node check fails.

A leaf that is no longer full is edited under the local latch, as under the
exclusive one, and its count-adds reach the parent, which only this slot
changes. For example, two inserts into one full leaf under parent P both ask
for the local mode on P. The older one splits the leaf. The younger one is
granted after it, rereads P (written by the split), finds its key's leaf
with 16 or 15 entries and edits it without a split. Inserts into full leaves
under P and Q are granted together and queue for the structural engine.

Local holders wait only for the structural engine, the node cache and the
pool, never for a latch, so the latches stay free of deadlock.

Leaf latches
------------

A slot takes at most one node latch, on its leaf, and only under the shared
tree latch. ``fx_update_latch`` holds one valid bit and one 32-bit node id
per slot. A try compares its id with the eight entries. A free id is granted
at once, and a held id parks the slot on that id. Two edits of one leaf
therefore serialize on its latch, and the second reads the leaf after the
first has written it.

Tries and releases reach the table from registers, which keeps the slot
arbitration out of the table's compare and hand-off logic. A try is picked
in one cycle and presented in the next, and that cycle is the slot's grant.
A release gives the latch straight to the oldest slot parked on the id, so a
parked slot never has to retry. A try that arrives in the cycle of the
matching release takes part in that choice, which closes the window between
a park and the release it waits for. The released id is read from the table
when the release is picked and travels with the release, and the entry
stays held until the release has left its register.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Release port
     - Latch table
   * - 0
     - Pick the slot, read its leaf id
     - Unchanged
   * - 1
     - Slot and id in the release register
     - Compare the id with every parked id and the try, pick the oldest
       waiter, raise ``latch_slot_handoff_valid`` for a parked one or grant
       the try
   * - 2
     - Next release, if any
     - Released entry clear, the waiter's entry held with the id

The tree latch of a slot is released in the same cycle as its leaf latch at
the earliest, so a leaf latch is never held outside a shared tree latch.

Node reads
----------

Every node read of a slot is checked in the cycle after the response: tree
id, level, dead flag, fences around the key and a fill of 1 to 30. The same
stage compares the key with the 30 entries, picks the last entry at or below
the key and registers its child, its sibling's id and the fill. Entry 0 of an
internal node is taken without a compare, as in the search pipeline, because
a leftmost node handed in by software may hold any key there (for example the
tree's first key, with smaller keys inserted later). The sibling
is the left neighbour, or the right one when the entry is the first, which
is the node that a borrow or merge at the level below takes. Under the
unnamed shared and the exclusive latches no structural change can run on the
tree, and under the local and named shared latches only local changes under
other parents run, which write no node that the slot reads before it gives
up its latch. So the check never
fails on a well-formed tree. We keep it because a tree handed in
against the rules can still fail it. A failure releases everything and
starts again from the latch ask state, and the 64th failure of one op ends
it, as described under Tree faults below.

A ``RspRetry`` issues the read again, and a ``RspParked`` waits for the
slot's wake bit. A wake with ``error`` is handled under Read errors below.

Every update read carries the latched kind, and the node cache serves it
ahead of search and scan reads, as its own document describes. Inside the
engine, reads of the structural engine go first, then reads of local and
exclusive holders, then the oldest slot.

Leaf edits
----------

Most changes stay inside one leaf: an overwrite, an insert into a leaf with
fewer than 30 entries, a delete from a non-root leaf with more than 15, and a
delete from a root leaf with at least 2. Under the shared latch the slot
latches the leaf and reads it. ``fx_update_edit`` registers the response for
one cycle and offers the edit in the next, and the edit goes ahead only if
the visit passed its checks, the key's presence in the leaf matches pass one
(absent for a new key, present otherwise) and the leaf is still safe for it.
A presence that does not match counts as a failed check, which only a tree
handed in against the rules can cause. The edited
image is written from one image register, and the slot learns that the edit
is done when the write is accepted.

A leaf that another edit has filled or drained since pass one is no longer
safe. The slot then releases its leaf latch and its shared latch and asks for
the exclusive latch, after a limbo reservation if the op is a delete. An
edit that finds the image register taken is dropped, and the slot reads the
leaf again. Under the local and exclusive latches the same edit path is used
without a leaf latch, for a leaf that turned out safe after all.

The datapath carries the slot number through its six stages, and a mask of
slots with an edit inside tells an edit result from a result of the
structural engine. Edits take the datapath ahead of the structural engine.
While the structural engine offers a command, no edit read is issued, so it
waits for at most the edits already between response and offer.

Count-adds
----------

After a leaf edit of a new key or a delete the slot owes one count-add per
ancestor, levels 1 to height minus 1, each to the entry that its descent
took. The mask of owed levels is released lowest level first through the
count-add register. The node cache holds one count-add at a time, parks it
on the miss slot of its line when it misses, applies it when the line fills
and reports each one applied on ``cache_upd_count_add_done``. The ports keep
the slot of the count-add in the cache, and the slot counts as busy until
that report, so the shared latch is released, and the op reports, only once
every count-add of the op has been applied. Counts are exact at retirement,
because count-adds commute and the dispatcher keeps tree readers out of a
tree while a writer of it is in flight.

After a structural change the slot owes a count-add for every level of its
path that the change did not rewrite. A delete that cascades owes none until
its last level. An insert takes that mask from the structural engine in the
first write cycle of its last level, when every read of the change has been
made and checked, and its count-adds are applied while the images are
written rather than after the change, under the same latch. A
delete takes its mask when the change ends.

Path reuse
----------

Pass one already walked the tree, so we keep its path. The search pipeline
writes the node id and chosen entry of every level of an INSERT or DELETE
lookup into a side table indexed by context and level, together with the
structure version and change flag of the pass's tree read, whether the pass
began at the root and the root's level (see the search pipeline's section on
pass one paths). The dispatcher is not involved, because the context, and
with it the table's rows, stays with the op until it retires.

When a slot starts, ``fx_update_pass_load`` reads the op's rows into the
slot's path record, leaf first, one row per cycle for all slots in round
robin. It stops after the leaf row when the pass did not begin at the root.
A pass that saw a change in progress is loaded for the name of the shared
request (see Tree latches), but its path is not taken. The slot holds its tree read back until the
load is over, which takes two cycles per level and normally ends while the
slot still waits for its latch. At its first tree read under the shared
latch the slot takes pass one's path when all of these hold:

- The pass began at the root and took no right step.
- No change was in progress when the pass read the tree table, and none is
  in progress now.
- The tree's structure version is the one the pass read, and the height
  matches the pass's root level.

The slot then goes straight to its leaf latch with pass one's leaf id. The
leaf read still checks tree id, level, dead flag, fences and key presence,
and the count-adds go to the ancestors and entries of pass one's path.
Every structure change increments the version before its first write and
after its last, so a path read before or during a change is never taken.
For example, an insert whose pass one read version 12 of a height-3 tree
and finds version 12 and no change in progress under its shared latch skips
two node reads. One that finds version 14 descends again.

A path is offered once, at the slot's first tree read. A slot that restarts,
or that turns structural, descends again. Pass one records no siblings or
fills, so the structural change does not use its path.

A slot that reached its leaf by its own descent under the shared latch and
found it unsafe keeps that path, with the leaf's fill from its edit read, for
the local or exclusive attempt. Under split load the tree's version almost always
moves before that grant, so the engine tells which levels moved
instead. Every node write of the engine (leaf edits and structural writes)
is registered for one cycle and compared with the path of every slot, the
leaf by its id and the levels above by the ids below the height. A match
marks that level as written, and the marks are cleared at the slot's next
shared tree read.

A node's entries, fill and fences change only when that node is written,
and a structural change of a child always writes its parent: a split adds an
entry, a borrow changes a separator and a merge removes an entry. A root
split, a collapse and an emptied root write the old root, and a node is
written dead before it is freed. So a level whose parent was not written
still leads to the same node. At the tree read of a local or exclusive
attempt the slot checks that the root and height are those of its descent
and that no change is in progress (under the local latch, none at its
descent). A change in progress at a named shared descent does not count,
because it is a local change under another level-1 node. Then:

- with no level written, it goes straight to the reservation with the
  recorded fills and reads no node;
- otherwise it resumes the descent at the highest written level and reads
  from there down.

A resumed descent stops early when a node it reads leads to the child it
recorded and no level below has been written. The visits recorded below
still hold, so the slot goes straight to the reservation from there.

For example, in a height-3 tree a slot whose leaf was filled by another edit
rereads only the leaf. One whose parent gained an entry from another slot's
split rereads the parent, finds its own leaf under it again and reads
nothing more. If that split was of its own leaf, the leaf is marked as well
and is read again. A write of the root sends it back to the root. Pass one's
path keeps the version rule, because it was read without a latch. A writer
releases its latch only after its last write has been accepted, and a new
holder's tree read answers at least three cycles after its grant, so the
one-cycle delay of the compare is covered. Under the local latch, local
changes under other parents go on while the slot checks its path, so their
writes can land after its tree read. None of them can meet a path that was
still good at the grant, because they write other level-1 nodes, the leaves
under those nodes and fresh nodes, and the slot's leaf has only its own
parent above it. The marks are read only at that
tree read and in the descent that follows it, before the slot owns the
structural engine, so the path record of the slot that runs a structural
change, which its count-adds use, is never cleared by its own writes.

Structural modification
-----------------------

A slot owns the structural engine only while it holds its tree's latch
exclusively, and it has reserved its exact need before it asks for the
engine. The engine rereads every image it needs, so the slots keep only ids,
entry indexes and fills. Each level runs one datapath command, and its images
are written in the datapath's order before the next level starts.

.. list-table::
   :header-rows: 1

   * - Case
     - Writes and table changes
   * - Leaf edit under the exclusive latch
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
level's command is issued again on the unchanged image, which gives the same
left image, and only image 2 is written. Every change of structure has
``begin_change`` (count up, version up, path-cache entry cleared) just before
its first write and ``end_change`` after its last, and nothing is marked for
a step that ends before its first write.

The engine plans the first level in the cycle that it takes the token, and
each later level in a plan cycle of its own. It asks the allocator for new
ids beside its reads, and the node goes into the datapath only once they are
in, so a node answer that comes first is read again. A level that reads its
parent and its node and no sibling (a split, or an edit whose parent gains a
count) sends the node read in the cycle after the parent read, under a
requester of the engine's own (``RequesterModify``, 40), because the node
cache parks at most one read of a requester at a time. The answers come back
in request order, so when both hit the parent is in its register as the
node's answer goes into the datapath. When either does not hit, the engine
waits for every wake the pair is owed, halts on a wake with ``error`` as
for any of its reads, and reads what is left one at a time under the slot's
requester. Every other read goes out alone.

The token passes to the next slot in the cycle of ``end_change``, so the next
change is planned in the done cycle of the last one. The engine keeps its
own slot number for the done, count-add, allocation, free and read error
signals, and the count-adds owed at the end are registered in the cycle
before the done cycle, because the slot fields it reads then already belong
to the next holder.

The write sequence of a step has a place for a tree table change before
each of the three images and one after them. The datapath tells the engine
one cycle ahead that its result will be valid, so ``begin_change`` goes out
in that cycle and the first write in the cycle that the result arrives. A
step with no table change of its own skips the four table places, and a step
ends in the cycle that its last image is taken. One that frees nothing goes
on to the next level or to ``end_change`` in the next cycle.

The node cache holds one node write at a time and takes the next only once
the last has been written into its line, which allows one write about every
four cycles (see the node cache's section on count-adds and node writes). A
split of a leaf therefore writes its new right leaf while the datapath forms
the counts. That image needs no sum, because a leaf's count is its fill, and
the datapath marks it final from the cycle after the command. The change
opens with ``begin_change`` in the command cycle, the right leaf is written
in the next, and the parent follows in the cycle that the result arrives,
when the cache is ready again. If the leaf write has not been taken by then,
it goes first in the usual order. Either way the images are written in the
order of the table above.

A probe on the engine, run once in ``make top-latency_mix_full_leaves`` on
seed 17 and not kept in the testbench, gave the cycles of a split whose
parent has room, where every node is resident. After the cycle in which it
takes the token and makes its plan, such a split takes 21 cycles in the engine
up to and including its done cycle, in which the next split can be planned.
Before the paired reads and the early token it took 26, and the next plan
came three cycles after the done cycle.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
   * - 7
     - Parent and node reads, the node's request one cycle behind the
       parent's, with the allocation beside them
   * - 7
     - Datapath, with the new right leaf written in the first of them
   * - 5
     - Parent and left leaf, the left leaf taken when the cache is ready
       again
   * - 2
     - ``end_change`` and the done cycle

The table change leaves ``fx_update_modify_tree`` from a register, so the
node cache applies it one cycle after the step that makes it. A tree table
read asked in cycle t is answered from the table of cycle t + 1, so only a
read asked in the step's own cycle can miss the change, and nothing that
depends on the change has happened by then: the next image, the frees and
the end step come at least one cycle later, the slot ends its step, lets go
of its exclusive latch and completes no sooner than the cycle after the end
step, and no other slot reads a tree whose exclusive latch is held. A search
or scan read of that cycle therefore sees what a read one cycle earlier saw
without the register, against every node write and free of the change. A
local or named shared holder beside a local change can read the tree in that
cycle and miss the change's begin or end. That change writes no node of the
holder's path, so the holder goes on as if its read had come a cycle
earlier.

A borrow or merge reads the parent and the sibling before the node. Before
it reads the node, the engine checks the sibling like a descent node: tree
id, level, dead flag, a fill of 1 to 30, and the fence it shares with the
node, which must equal the parent's key between the two (the sibling's high
fence for a left sibling, its low fence for a right one).

A delete that merges and leaves a non-root parent with 14 entries gives the
engine back after that level's writes and asks for it again for the level
above, still under the exclusive latch. A borrow ends the change, because
the parent keeps its entries. All siblings of such a cascade are checked
before its first write, so that a bad one above the leaves cannot leave the
tree half changed. After the leaf level's sibling has passed, and while the
sibling of the level just checked has at most 15 entries (so the level
merges) and its parent is a non-root node of 15 entries, the engine sweeps
up one level at a time. It reads the parent of the next level, takes the
sibling's id from the parent entry beside the node's in a cycle of its own,
reads the sibling and checks it. When the sweep stops, it reads the leaf
level's parent and sibling again and goes on with the leaf. For example, a
delete from a leaf of 15 keys whose left neighbour and parent also hold 15,
in a tree of height 3, checks the siblings of levels 0 and 1 and reads six
nodes before the leaf.

A sibling that fails at any level ends the change with nothing written, and
the slot counts one failed check and starts again. The writes of one level
change only its node, its parent and its sibling, none of which is a sibling
or parent checked for a level above, so a sibling that passed the sweep
still passes when its level runs and is not checked again there.

Reservations
------------

A delete reserves limbo entries only when it turns structural, the tree
height plus one, before it asks for the exclusive latch and while it holds
nothing. Under the latch a taller tree makes it let go and reserve more. A
free spends one entry, and the rest is returned at the end.

Under the exclusive latch the slot reserves its exact need in one step at
the leaf: the number of full nodes from the leaf up, plus one more when
every level is full, and one node for an empty tree. If the reserve fails
while ``mem_upd_pool_quiet`` is high, the slot releases the latch without a
write and completes NO_SPACE, so the tree is unchanged. If it fails while the
pool is not quiet, the slot releases the latch, returns its reservation and
waits for a quiet pool before it asks again.

The reserve and unreserve requests are driven from registers. A node or
limbo reserve is picked in one cycle and sent from the request register in
the next. The memory unit answers a cycle after that, and a second register
holds the slot id so that the answer reaches the slot that asked as its
grant. A slot with a request or an answer on the way is not picked again,
and its goal, held count and limbo target cannot change while it waits. An
unreserve is granted when it is picked and reaches the allocator a cycle
later, so the pool looks busy for one more cycle.

The grant register also holds ``mem_upd_pool_quiet`` of the decision's
cycle, and a refused slot decides between NO_SPACE and the quiet-pool wait on
that copy. With the live signal, a reserve refused beside another slot's
unreserve could see the pool turn quiet in the answer's cycle and report
NO_SPACE, though the returned nodes were not counted in its decision. A slot
that waits for a quiet pool also reads the copy, one cycle late, which only
delays its retry.

For example, slot 2 picked in cycle 10 sends a reserve of 3 in cycle 11, and
in cycle 12 it sees ``ports_slot_grant_reserve`` with ``mem_upd_reserve_ok``.
Slot 5 can be picked in cycle 11 and send its own reserve in cycle 12, and the
memory unit counts slot 2's nodes in that decision already. A split therefore
waits one cycle longer for its nodes than before, and a limbo reserve that is
refused is asked again every third cycle.

Tree faults
-----------

Each slot counts the failed node checks of its op in ``restarts_q``, sibling
checks included, which is cleared at the start and kept over every restart.
The failure that brings it to ``RestartLimit`` (64) ends the op. The slot
releases its latches, returns what is left of both reservations in the
unreserve state, as after a NO_SPACE, and reports MEM_ERROR with key 0, value
0 and ``changed`` and ``replaced`` low. The result register raises
``upd_fe_tree_fault`` for one cycle as it takes such a result. The top level
ORs it with the search pipeline's pulse into the front end, which sets
``STATUS.TREE_FAULT``.

Count-adds are issued only after a leaf write or a structural change, so an
op that gives up has added nothing to any count.

Read errors
-----------

A node read in pass two or in a modification that ends in a wake with
``error`` halts the op where it stands, because its tree may be half
changed. A slot that waits for a descent or leaf read goes to its halt
state, and the structural engine, whose reads carry the requester of the
slot it serves or its own, goes to its own halt state and stops that slot with
``mod_slot_read_error``. Either way ``upd_fe_fatal.modify_read_error`` is
high for one cycle, one cycle after the wake. The front end turns it into
the fatal status and interrupt and stops dispatch.

After the halt the op writes no node, changes no tree table entry, applies
no count-add, allocates and frees nothing and reports no result. Each level
of a modification reads all its images before it writes any, so a halted
modification stops between two levels. The halted slot keeps its latches,
its reservations and its pass bit, and a halted structural engine keeps the
token. Other slots go on as far as they can: a leaf edit on another tree
completes, and an op that waits for the halted op's tree latch waits until
reset.

Pass mask
---------

Bit ``c`` of ``upd_mem_pass_active`` is set from the tree table read of the
slot serving context ``c`` until that latched phase ends in the release
state, and ``upd_mem_pass_tree`` gives the slot's tree for that bit. It is
low while a slot asks for a latch, waits for limbo entries or for a quiet
pool. The memory unit puts a context into the limbo mask of a freed node only
when its pass is on the freed node's tree.

Size and timing
---------------

``make synth`` of the whole design on the final tree, with the tree latch,
the reuse of pass one's path and the totals step of the datapath, gives
``u_update`` 26,810 registers against its budget of 30,000 (28,929 before
the tree latch) and a worst setup slack of 127.6 ps inside the unit. The
design as a whole misses by 2.1 ps on a path between the memory unit and
the dispatcher, which the README's known issues describe. The change removes registers: the latch table shrinks from 80 entries
of 33 bits to 8 entries of 32 bits, and the slots lose their safe-node
reservation target and latch masks. The tree latch table adds 8 entries of a mode bit, a held bit
and a 6-bit tree id. Each slot adds an 8-bit mask of the path levels written
since its descent, a busy bit, a
path-valid bit, an 8-bit count-add mask and a limbo target, and the ports add
one register for the count-add held in the cache. The grant decision of the
tree latch compares the eight requests with the registered holders and the
other requests in one cycle, which is a short path next to the former 80-way
key compare.

The reuse of pass one's path adds 207 registers. ``make synth-update`` of
the unit alone gives 26,782 registers against the 30,000, where the same run
on the RTL before the change gave 26,575, and a worst setup slack of
+111.6 ps at 400 MHz, in the update datapath as before. ``u_pass_load`` holds
all 207, and the slots keep 931 registers each. The loader keeps, per slot, a load-pending and a read-waiting bit, the next level
(3 bits), a usable bit, the pass's version (16 bits) and root level (3 bits),
200 in all, plus a registered read with its slot and a round-robin pointer.
The slot's path record takes the loaded rows through its existing registers.
The new logic in the slot's tree read cycle is a 16-bit version compare
beside the one the slot already made there. The whole design has not been
synthesized with the change.

The path watch adds one 33-bit register for the engine's last node write and
compares its id with the eight path ids of every slot, which is one 32-bit
equality per level on a registered input. The release-cycle grant puts the
slot's release condition in front of the tree latch's grant decision. That
condition comes from the slot's and the ports' registers through a few gates.
With these changes and the early count-adds of an insert, ``make
synth-update`` of the unit alone gives 26,821 registers and a worst setup
slack of +46.7 ps at 400 MHz, on a path from the ports' token slot into the
update datapath. The same run on the RTL just before them gave 26,852
registers and +137.2 ps on a path of the same kind. Both paths start with
the decode of the token slot, a net of 37 to 39 loads that selects the slot
fields the structural engine reads. Which of the new loads costs the 90 ps
has not been traced. The whole design has not been synthesized with these
changes.

The sibling sweep of a merge cascade adds 38 registers to ``u_modify``: a
sweep flag, a swept flag, the level being checked (3 bits), the sibling id
(32 bits) and a bit of the state. ``make synth-update`` gives 26,852
registers and a worst setup slack of +86.4 ps, on the path from the
structural engine's token into the parent's count sum of the datapath,
where the same run on the RTL before the sweep gave 26,814 registers and
+144.6 ps. The sweep's own logic, from the sweep flag through the check into
the engine's state, has 326.6 ps to spare. The whole design has not been
synthesized with the sweep.

The shorter structural changes (see Structural modification) add three
registers to ``u_modify``: the plan's early first image flag, and whether
that image is owed and whether it has been written. ``make synth-update``
gives 27,663 registers and a worst setup slack of +81.1 ps at 400 MHz, on the
path from the edited node's lanes into the whole node's sum in the datapath,
whose logic the change leaves as it was. The same run on the RTL before the
change gave 27,660 registers and +105.8 ps, on a path from the ports' token
slot into the datapath's edited node register, which now has 230 ps to
spare. In that run the lane path had 124.3 ps, and the visit unit, which
the change does not touch, came out 530 cells larger in the second run, so
part of the difference is the synthesis run itself. Synthesis estimates the
layout at 209 ps to spare, against 178 ps before. The layout, the
equivalence checks and the whole design have not been run with the change.

The local mode adds a local bit and a 32-bit parent to each entry of the
tree latch table and a local bit to each slot. ``make synth-update`` of the
unit alone gives 27,932 registers and a worst setup slack of +85.5 ps at
400 MHz, on a path inside the update datapath from ``lane_edited_q`` to
``sum_low_q``. The same run on the RTL just before the local mode gave
27,660 registers and +105.8 ps, on a path from the ports' token slot into
the datapath. ``u_tree_latch`` grows from 64 to 328 registers, and its worst
path, from a slot's path record through the parent compare into the table,
has 898.5 ps to spare. The whole design has not been synthesized with the
local mode.

The named shared mode adds a named bit to each entry of the tree latch
table, a rooted bit per slot to the pass loader and two bits to each slot.
``make synth-update`` gives 27,968 registers and a worst setup slack of
+67.9 ps at 400 MHz, again on the datapath path from ``lane_edited_q`` to
``sum_node_q``, which the change does not touch, so we have not found why it
is 17.6 ps below the figure above. ``u_tree_latch`` has 336 registers and
968.1 ps to spare, and synthesis estimates the layout at 182 ps to spare.
The layout, the equivalence checks and the whole design have not been run
with the named mode.

Three changes for the layout of the unit move no cycle at its ports. The
datapath registers the node header with its command, so the node write port
(``upd_cache_write``, and ``upd_cache_write_valid`` through the early first
image) starts at registers only. Before, the header of the node response
reached the write port through the shape views in the command cycle, a path
that never carries a write but set the port's need by the netlist at 1,154 ps
for the valid and 1,606 ps for the data. ``syn/layout/port_timing.tcl`` now
gives 901 ps and 1,377 ps. The key compares of the visit and of both edits
use ``fx_update_key_below``, a tree of six levels in place of the carry chain
that synthesis builds for a plain compare. And ``upd_cache_req_valid`` is
driven by a copy of the request valid that has no other load, so that it can
be placed at the pin. ``make synth-update`` gives 28,139 registers and a
worst setup slack of +26.6 ps, on the datapath path from ``step_q`` to
``sum_low_q``, which the changes do not touch. The same path had 141.0 ps
and 76.7 ps in the runs after the first and the second change. Timed against
the border budgets, the response's worst paths into the edited node, the leaf
edit's image and the visit have 423 ps, 361 ps and 335 ps to spare, where the
RTL before the changes had 275 ps, 293 ps and 282 ps. The layout figures are
in the synthesis and layout notes. The whole design has not been synthesized
with these changes.

What is serialized
------------------

Structural changes of one tree are serialized by the tree latch, except that
splits under different parents hold their local latches together, and all
structural changes of all trees are serialized by the structural engine.
Descents, leaf latch waits, reservations, count-adds and leaf edits of all
slots run together, and every leaf edit of a tree runs beside the others
under the shared latch. A split whose parent has room waits only for the
unnamed shared holders ahead of it and those under its own parent, and an
edit under another parent runs beside it. A split holds its latch for the
tree read, any part of the descent that another change has invalidated, the
reservation, the wait for the structural engine and the engine's reads and
writes. Edits of one leaf
serialize on their latch. Count-adds pass through the node cache one at a
time.

A probe on the slots, run once in ``make top-latency_mix_full_leaves`` on
seed 1 with the shorter structural changes and not kept in the testbench,
gave the length of a split's hold before the local mode: the run's 166
exclusive holds last 41.6 cycles on average, of which about 29 are spent in
the structural engine (a split whose parent has room takes 27 with its token
cycle, a cascade more). The rest goes to the tree read, the part of the
descent that is read again, the reservation, the wait for the engine and the
release. In the first few hundred commands nearly every insert splits.

With the local mode the same run takes 158 local and 8 exclusive grants,
and the local holders of the tree queue for the one structural engine. A
first shared request that names its level-1 node runs beside them, so only
unnamed shared requests (restarts, passes that began below the root) and
those under a parent with a local holder still wait for the splits.
``make top-latency_mix_full_leaves`` gives a worst of 522, 404, 343, 483,
644, 458, 549 and 599 cycles on seeds 1 to 8, so seed 5 still misses the
600-cycle target with one command (an insert that restarted once and spent
318 cycles asking for its tree latch). On four trees
``make top-latency_mix_full_leaves_four_trees`` gives 496, 398, 407, 397,
484 and 428 on seeds 1 to 6.

Verification
------------

The unit testbench in ``dv/units/update`` drives the engine from models
written from the port rules: a node store behind a cache model that answers
every request four cycles later with a hit, a park followed by a wake after
5 to 25 cycles, or a retry, and applies count-adds and writes in order, a
tree table with busy counts, an allocator with a limited pool and a limbo of
64 entries with context masks taken from the contexts on the freed node's
tree. The cache model holds one count-add at a time, applies it 0 to 3
cycles after it takes it and then reports it done. The allocator and limbo
models decide a reserve in the cycle of the request, count it at once and
answer from a register in the next cycle. A dispatcher model issues INSERT and DELETE
from a queue, never two ops on one key at a time, with ``found`` and the old
value taken from a reference map when the op is issued. Each result is
compared with the reference.

After every batch the testbench walks every tree and checks the rules of the
node format section of the interface specification (ordered keys within
fences, level, fill, exact counts, right links, one visit per node), that
every node in use is reachable, that no tree has a change in progress and
that every reservation has been returned. It then compares the keys and
values with the reference. Before the next batch it writes arbitrary bytes
into every fence whose infinity flag is set, and a random key below entry 1
into entry 0 of every leftmost internal node, so the ops that follow read
those fields as software may hand them in.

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
   * - Two broken trees of height 2, one with a leaf of the wrong level
       and one with the root's children swapped, with overwrites, inserts
       and deletes on both among random ops on four healthy trees
     - MEM_ERROR for exactly the ops whose path meets a broken node, one
       ``upd_fe_tree_fault`` pulse and 64 reads of a broken node for each,
       healthy results while they run, no latch or reservation left and no
       broken node changed
   * - A root leaf of 30 keys on another tree, then a wake with ``error``
       for the first read of an insert's pass two
     - The halt of a slot in its descent
   * - Four trees handed in at the minimum fill. On two of them a delete's
       merge cascade reaches a sibling with another tree id at level 1 or
       level 2, among random ops on healthy trees. On a third the cascade
       merges at every level, and on a fourth the leaf borrows beside broken
       level-1 nodes.
     - MEM_ERROR for the two deletes, one ``upd_fe_tree_fault`` pulse and
       64 reads of the broken sibling each, no fatal pulse and every node and
       tree table entry unchanged. A root collapse after the healthy cascade,
       and success for the borrow without a read of a broken node. Which
       deletes give up comes from a model of the sibling rule in the
       testbench.
   * - An insert into that full root, with a wake with ``error`` for the
       first read of the structural engine, or, in a run that draws the
       other case (seeds 1 and 3), an insert into a full leaf under a root
       with room, with a wake with ``error`` for the node read that the
       engine sends beside the parent read
     - The halt of the structural engine after a lone read or a paired
       one. A halted engine keeps its token, so a run has one of the two.

The test fails unless each structure step, a root split, a collapse, an
emptied tree, a split at level 2, leaf edits under both latch modes, an
exclusive request after a leaf found unsafe, and an exclusive attempt that
read no node of its path, one that resumed at its leaf, one that resumed
above it and one whose resumed descent ended early were reached, and unless
every merge race collapsed its root. The local mode has no requirement of
its own there, and a probe run once on seed 1, not kept in the testbench,
counted 3,103 local and 3,222 exclusive grants. Each read error must give exactly one
``modify_read_error`` pulse, and in the 2,000 cycles after it the engine,
with only the halted ops in flight, must show no node write, tree table
change, count-add, allocation, free or result. The halt after an edit read
of the leaf is not injected on its own. The bound checker asserts stable
handshakes, the count-add deltas and the NO_SPACE and MEM_ERROR payloads,
and these rules of the latches, the count-adds and the structural engine:

- A leaf latch has one holder, and no two tree latch holders of one tree
  conflict (an exclusive holder is alone, a local one meets no unnamed
  shared one, and a local one and a local or named shared one name
  different level-1 nodes). A tree latch is held on the
  slot's own tree, in the mode and on the parent of its grant. Grants follow
  the age order, with a slot that releases to ask again counted as a waiter.
- A leaf latch is held only under its slot's shared tree latch, a try comes
  only from a shared holder, and a release names a held latch.
- Every node read of the engine comes from a slot that holds a tree latch. A
  leaf write comes from the holder of that leaf's latch or from a local or
  exclusive holder, and every structural write and tree table change from
  the local or exclusive holder that owns the structural engine.
- Under a local latch the structural engine writes only leaves and the
  named parent and sets no root, writes no leaf that another slot has
  latched, and no count-add goes to a parent that another slot holds
  locally.
- A count-add is issued under its slot's tree latch, the cache reports a
  count-add done only while one is held, and no tree latch is released while
  its slot still owes or waits for a count-add.
- When the structural engine takes its result from the datapath, every
  image that the step writes and the datapath marks for writing has been
  written, and so has the ``set_root`` of a root collapse or an emptied
  root.
- No latch of the slot that owns the structural engine is released while
  the engine is busy.
- No slot counts more than 64 failed node checks. A result is MEM_ERROR,
  with a tree fault pulse, exactly when its slot has counted 64.
- A failed sibling check ends a change at the leaf level with no change
  open, the sweep writes no node and no tree table entry, and the sibling
  of every cascade level above the leaves still passes its check when the
  level reads its node.
- The tree table port shows exactly the change made in the previous cycle.
  In the cycle a change is made, the engine makes no structural write or
  free, and only a local or named shared holder beside a local change reads
  that tree. From then until the end of the change is on the
  port, the owning slot neither ends its step, releases its tree latch nor
  is granted its result.
- A slot parked on a leaf latch waits on an id that a busy slot holds.
- A free slot, a slot that reports its result and a slot that waits for
  limbo entries hold no latch.
- A node or limbo reserve answer reaches exactly the slot named in the
  request register of the cycle before, and no other cycle has one. No slot
  is in the request and the answer register at once, and none is granted an
  unreserve or a limbo return while its reserve is on the way.
- A slot takes pass one's path only if the leaf row it loaded says the pass
  began at the root with no change in progress, the row's version equals the
  tree's version at the slot's tree read, and no change is in progress then.
- From the moment a slot takes pass one's path until it releases its tree
  latch, it holds the latch shared and no structure change begins or ends
  on its tree, apart from a local change on another node than its name.
- An exclusive attempt that reads no node of its own path follows no write
  by the engine of any node the slot requested under its last shared
  grant. One that resumes its descent first requests a node it requested
  then, and no node requested before that one has been written since. One
  whose resumed descent ends early skips only nodes that it requested then,
  from the recorded child on, none of which has been written since. The
  checker keeps its own list of those requests and writes.
- The structural engine hands an insert its count-add mask once, at the
  first write of its last level, makes no read after that, and the mask
  equals the one owed when the change ends.

The unit testbench offers no pass one paths (``search_upd_pass_valid`` is
held low), so every slot descends here. Reuse runs in the top-level tests,
and at the end of each run the checker prints how many slot starts took pass
one's path. ``make top-latency_mix_one_tree`` reported 537 of 1,183 on seed 1
and 574 of 1,231 on seed 2. The others met a structure change since pass one,
came from a lookup that began below the root, or were on a tree of height
one or less, where there is no descent to skip.

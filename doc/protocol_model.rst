Protocol model
==============

The update protocol with the tree latch is checked with a message-level
Murphi model, ``model/fx_protocol.m``. Every step of the model is one message
or one node access of the design: a dispatch, a hazard release, a tree table
read, a latch-free node read, an update slot, a tree latch request and grant
decision, a leaf latch request, park or hand-off, a leaf read and a leaf
write, a count-add reaching its line, one step of a structural change, a node
leaving limbo and a retirement. Steps of different commands interleave
freely, so the model covers every order in which these messages can arrive. A
message that its receiver does not expect is an error: a tree latch granted
to a slot that is not waiting, a leaf latch handed to a slot that is not
parked on it, a release of a latch that is not held or held in the other
mode, a write into a node that is dead or not in use, a count-add to a freed
node or a missing entry, and a second mark of a tree.

The model is run with rumur on two threads, and the generated C is compiled
with ``-O2 -mcx16``::

  rumur --threads 2 --pack-state off --output build/model/fx_protocol.c build/model/fx_protocol.m
  cc -O2 -mcx16 -o build/model/fx_protocol build/model/fx_protocol.c -lpthread
  build/model/fx_protocol

``make model`` runs these steps for every run of every model through
``model/run.py``. It copies each model into the build folder with the
constants of its run and prints the states, wall time, peak memory and result
of each run. ``make model-NAME`` runs one of them (``make
model-fx_protocol_three_slots``, for example), and ``MODEL_THREADS`` sets the
thread count. A run is meant to finish within five minutes. The local mode
of the tree latch has a model of its own, ``model/fx_local_latch.m``, and the
dispatcher's pipeline with its pool order is modelled in
``model/fx_dispatch_pipe.m``, both described below.

Size of the model
-----------------

The model is the smallest system in which the requests of the tree latch and
the leaf latch collide, on one tree whose leaf fills and empties.

.. list-table::
   :header-rows: 1

   * - Item
     - Size in the model
   * - Commands
     - 3 per run, each of SEARCH, COUNT of the whole tree, INSERT (new key
       or overwrite) or DELETE, at most one of them a SEARCH or COUNT
   * - Update slots
     - 2, or 3 in ``fx_protocol_three_slots``, where all three commands are
       updates
   * - Trees
     - 1, at most two levels high, so the root has two leaves
   * - Keys
     - 3, values 1 and 2
   * - Leaf
     - at most 2 entries, at least 1
   * - Node pool
     - 3 nodes, one of which can belong to another tree

Seven start trees put every structural change within reach of three
commands:

0. an empty tree,
1. a root leaf with one key,
2. a full root leaf,
3. two leaves that borrow,
4. two leaves that merge and collapse the root,
5. a full root leaf with one free node and one node in limbo,
6. a full root leaf with one free node and the last node held by another
   tree.

Start values are 2 and inserts write 1, so an overwrite is visible. When all
three commands have retired and every count-add has reached its line, the
model starts again from the first tree.

What the model contains
-----------------------

The model holds the node images (fences, level, fill, dead flag, right link,
counts, entries), the tree table (root, height and the change in progress),
the tree latch of every slot in both modes, the leaf latches with their
parked slots, the count-adds on their way to their lines, and the
allocator's free and limbo state with a mask per limbo node. It models:

- dispatch with the hazards of the ordering section of the interface
  specification held to retirement (a point write against every op of its
  key, COUNT against every writer),
- the serial result at retirement, which stands for the commit point,
- pass one as a latch-free lookup that records its path, the leaf's fill and
  whether the structure is still the one it read,
- the update slot, taken after pass one while nothing is held,
- the tree latch, with one grant decision that grants every waiter passing
  its rule together: a shared request waits for an exclusive holder and
  older exclusive waiters, an exclusive request for every holder and every
  older waiter,
- the leaf edit under the shared latch: pass one's path or a descent under
  the latch, the leaf latch with hand-off to the oldest parked slot, the
  leaf checks, the edit on the read image, the leaf write, the count-add to
  the parent, and the release of the shared latch once the count-add has
  reached its line,
- the switch of a leaf edit whose leaf another edit has filled or drained,
  or whose tree has been emptied, to the structural path, keeping the path of
  its own descent and the leaf fill it read for the exclusive attempt,
- structural changes under the exclusive latch: the insert into an empty
  tree, the root split, a root leaf emptied, the borrow in both directions,
  and the merge with the root collapse, each reserving its nodes before it
  marks the tree and writing its nodes in the order the microarchitecture
  gives, then unmarking,
- NO_SPACE, and the wait for a quiet pool,
- latch-free lookups with the fence and dead-flag checks, right-link moves and
  restarts from the tree table,
- limbo masks for every command in a traversal, and the return of a node to
  the free pool.

What the model leaves out
-------------------------

- Four commands in flight. With four commands and three slots the run from
  all seven trees passed 4.4 million states with 366,000 queued at 274 s and
  was stopped at five minutes, and the run from the borrowing tree alone was
  stopped at five minutes too. So three slots are checked only with three
  updates and no lookup beside them.
- Splits below the root and trees of three levels. With three keys and a
  minimum fill of one, no leaf of a two-level tree is full with a key of its
  range missing. A split below the root has the write order of the root
  split (new right node, then parent, then the shrunken left node). Splits
  below the root under the local latch are checked in the local model
  below, which has three levels but no pass one, allocator or limbo.
- The local mode of the tree latch, which this model's grant rule does not
  have.
- More than one tree. The grant decision of one tree never looks at another
  tree's latches, and limbo masks per tree have nothing to separate.
- The path cache. Pass one always starts at the root. A pass one that
  starts at the leaf has no path, which the design treats like a changed
  structure, and that case is reached here through the version rule.
- Node cache hits and misses as such. A count-add is one message from its
  issue to its line. A hit and a miss that is held by its miss slot differ
  only in when the message arrives, and the model takes every arrival order.
- Limbo reservations of deletes and the size of limbo, which the model does
  not bound.
- Rings, ring order and commit sequence numbers. An update retires when it
  releases its latch. The ordering model of the dispatcher covers retirement.
- The service order of the node cache for latch holders (finding L2 of the
  design review), which changes timing only.
- Reset.
- Liveness beyond deadlock, as before. A state from which no step leads
  elsewhere is an error.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - Tree latch exclusive per mode
     - Invariant. An exclusive holder is the only holder of the tree, and
       every holder has an update slot.
   * - Leaf latch exclusive
     - Invariant. The latch table and the slots agree on every holder, and a
       slot holds a leaf latch only under the shared tree latch.
   * - No lost leaf edit, exact counts
     - Invariant. With no update in flight, the tree holds exactly the map of
       the serial results, with exact fences, fills, right links, parent
       counts and pool accounting. COUNT must return the serial count.
   * - Lookups find every committed key
     - At retirement a SEARCH must return the serial map's value, and a
       DELETE's NOT_FOUND must agree with it.
   * - NO_SPACE leaves the tree unchanged
     - At the decision the tree must equal the serial map with no change in
       progress, and free plus limbo nodes must be fewer than the need.
   * - No cycle of waits
     - rumur's deadlock check.

Cover points report that each mechanism is reached: a lookup restart (at a
dead node and below the low fence), a right-link move, two shared grants in
one decision, a slot parked on a leaf latch, a leaf edit that descends again,
the switch to the structural path, an exclusive attempt that reads no node
of its own path, the root split, the borrow, the merge with
the root collapse, the tree emptied, the insert into an empty tree, NO_SPACE
and the wait for a quiet pool. rumur reports a cover point that a run never
reaches as an error. Each point has a switch at the top of the model
(``COVER_SWITCH``, ``COVER_NO_SPACE`` and so on) for a run whose trees cannot
reach it, and both runs reach every point with every switch on.

Rules the model fixes
---------------------

The model needed these decisions. They are rules of the design.

- The structure version is compared as "changed or not". The model marks
  every path of pass one stale when a change marks or unmarks the tree, which
  is a version counter that never wraps. The real counter must be wide
  enough that it cannot wrap while one command waits between its pass one
  and its latch grant.
- A path that the slot read itself under the latch goes stale only when a
  write meets its parent or the root moves, and the leaf fill that its shared
  attempt read serves the exclusive attempt until a write meets the leaf.
  An exclusive attempt with nothing written reads no node of its path.
- Pass one can follow a right link, and then its saved parent entry does not
  point at its leaf. Its path is never reused, because a right link is only
  followed after a split that marked the tree after pass one read the tree
  table. No further check is needed.
- A command that turned structural and finds, under the exclusive latch, a
  leaf that another edit has made safe again edits the leaf and writes the
  parent's counts itself. It does not mark the tree, because no separator,
  child or fence changes.
- A leaf edit whose descent under the shared latch finds the tree empty (a
  delete emptied it since pass one) is an insert into an empty tree and
  continues on the structural path.
- A structural change reads the nodes it changes once it holds the latch and
  writes them in the plan's order. Because every shared holder has released
  only after its count-adds reached their lines, nothing changes those nodes
  in between.
- NO_SPACE is decided only when limbo is empty. Otherwise the slot releases
  the exclusive latch, keeps its slot, waits until limbo is empty and asks
  for the latch again.
- A root split keeps the lowest key in the old root and moves the upper two
  to the new right leaf. A merge keeps the left node.
- The leaf checks under the shared latch (level, dead flag, fences, key
  presence) never fail in the model, which treats a failure as an error.
  They stay in the design as checks.

Findings
--------

The revised rules hold at these sizes: no run reports an error, and every
cover point is reached. The model was built alongside planted faults, one for
each property and one for each finding of the revision's review that the
model can show, and every counterexample below is the shortest trace that
rumur reports for its fault (one thread, breadth first). Each one is written
as a directed case in ``dv/cases/protocol_cases.txt``.

Shared and exclusive waiters granted together (finding L1)
  From a root leaf holding k2, an INSERT of k1 (a leaf edit, shared) and a
  younger DELETE of k2 (which empties the tree, exclusive) both wait for the
  latch at one decision. With an exclusive rule that waits only for older
  exclusive waiters, both are granted together and the tree latch invariant
  fails. The expected result is that the DELETE waits until the INSERT has
  released, and the tree ends with k1 alone.

Exclusive waiters that wait for younger ones
  On an empty tree two INSERTs both need the exclusive latch. If an
  exclusive request waits for every other waiter rather than only the older
  ones, each waits for the other and the model deadlocks. The expected result
  is that the older one goes first.

Release before the count-add has landed (finding L4)
  From two leaves ``[k1]`` and ``[k2 k3]``, a DELETE of k2 edits the right
  leaf and issues a count-add to the root. If the shared latch is released,
  and the command retires, while the count-add is still on its way, the tree
  is left with a wrong count at the root once no update is in flight, which
  a COUNT would return. The expected count is 2.

Leaf latch released before the leaf write (lost edit)
  From a root leaf holding k2, an INSERT of k1 and an overwrite of k2 both
  hold the shared latch. If the leaf latch is released when the leaf is read
  rather than when the write is accepted, both read the same image and the
  second write loses the first edit.

Lookup across a root split
  A SEARCH of k2 reads the tree table while the root is a full leaf
  ``[k1 k2]``. An INSERT of k3 splits the root before the SEARCH reads it,
  so it finds the old root shrunken to ``[k1]`` with k2 at its high fence. A
  lookup that does not follow the right link misses k2.

Mark before reserve (finding L3)
  From a full root leaf with one free node, an INSERT of k3 needs two nodes.
  If the change marks the tree before it reserves, NO_SPACE leaves the count
  of changes in progress raised, and the check of an unchanged tree at
  NO_SPACE fails.

NO_SPACE without the wait for a quiet pool
  From a full root leaf with one free node and one in limbo, an INSERT of k3
  completes NO_SPACE although the limbo node is about to return. This is the
  counterexample of the first release's model, and it still holds under the
  tree latch.

Leaf filled by another edit
  From a root leaf holding k2, INSERTs of k1 and k3 both see a leaf with room
  in pass one. The first fills it. If the second does not check the fill
  again under its leaf latch, it overflows the leaf instead of switching to
  the structural path.

Path reused after a change
  From a root leaf holding k2, a DELETE of k2 and a younger INSERT of k1 run
  their pass ones together. The DELETE empties the tree first. If the INSERT
  reuses pass one's path without comparing the structure version, it latches
  the dead leaf, which the model reports as a reused path that names a freed
  node. The expected result is a descent under the shared latch
  that finds the tree empty and continues as an insert into an empty tree.

Results
-------

Both runs start from all seven trees. The figures of every run in this
document are from one run of ``time make model`` on two threads of a machine
of eight cores that other jobs kept at a load of about 45. The whole target,
with the generation and compilation of every verifier, took 15 min 34 s. On
the loaded machine every run stayed within five minutes, the longest being
``fx_dispatch_pipe_pool`` at 207 s.

.. list-table::
   :header-rows: 1

   * - Run
     - Slots, commands
     - States
     - Wall time
     - Peak memory
     - Result
   * - ``fx_protocol``
     - 2 slots, 3 commands with at most one SEARCH or COUNT
     - 947,061
     - 38 s
     - 178 MB
     - no error
   * - ``fx_protocol_three_slots``
     - 3 slots, 3 updates
     - 597,019
     - 46 s
     - 111 MB
     - no error

The planted faults are run by ``make model-faults``, each in a copy of
``fx_protocol`` on one thread, so the search is breadth first and the report
is the shortest trace. A faulty run stops at the first error, so its state
count is that explored when the error was found. ``python3 model/faults.py
--only NAME`` plants one fault.

Every fault was reported by the check it was planted for in one run of
``time make model-faults``, made before the local model and the pool run
were added. With the nine faults of the dispatcher's pipeline model it took
57 min 2 s on a machine of eight cores shared with other jobs, most of it in
compiling and running the eleven copies of the protocol model, which has not
changed since. The states are those explored when the error was found.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change in the copy
     - Reported
     - States
     - Wall time
   * - ``shared_and_exclusive_together``
     - An exclusive request waits only for older exclusive waiters (finding L1).
     - invariant "tree latch exclusive per mode"
     - 177,118
     - 13 s
   * - ``exclusive_waits_for_younger``
     - An exclusive request waits for every waiter, older or younger.
     - deadlock
     - 136,699
     - 11 s
   * - ``release_before_count_add``
     - The shared latch is released, and the command retires, while its count-add is on its way (finding L4).
     - invariant "tree equals the serial map once every update has retired"
     - 193,624
     - 35 s
   * - ``leaf_latch_released_at_read``
     - The leaf latch is released when the leaf is read, not when it is written.
     - invariant "tree equals the serial map once every update has retired"
     - 573,610
     - 115 s
   * - ``lookup_ignores_high_fence``
     - A lookup never follows a right link.
     - "lookup misses a committed key"
     - 365,083
     - 41 s
   * - ``mark_before_reserve``
     - A structural change marks the tree before it reserves, and NO_SPACE does not unmark it (finding L3).
     - "NO_SPACE left the tree changed"
     - 73,962
     - 23 s
   * - ``no_space_without_retry``
     - A failed reservation completes NO_SPACE at once, with nodes in limbo.
     - "NO_SPACE while the pool could hold the insert"
     - 70,341
     - 6 s
   * - ``leaf_fill_not_checked``
     - The leaf edit does not check the leaf's fill again under its latch.
     - "leaf overflow"
     - 410,521
     - 118 s
   * - ``path_reused_after_change``
     - Pass one's path is reused without comparing the structure version.
     - "a reused path names a freed node"
     - 461,701
     - 94 s
   * - ``own_parent_write_unseen``
     - A write of the parent leaves the slot's own path in use.
     - "a reused path names a freed node"
     - 946,970
     - 237 s
   * - ``own_leaf_write_unseen``
     - A write of the leaf leaves the fill that the shared attempt read in
       use.
     - "tree equals the serial map once every update has retired" failed
     - 946,461
     - 169 s

Local mode of the tree latch
----------------------------

The local mode lets leaf splits under different parents of one tree run side
by side. A slot whose shared descent found its leaf full for an INSERT of a
new key, under a parent of level 1 that is not the root and has room, asks
for the tree latch in local mode and names that parent. A local request is
granted when no shared or exclusive latch is held, no local latch naming the
same parent is held, and no older waiter is shared, exclusive or local with
the same parent. Shared requests now also wait for local holders and older
local waiters, and exclusive requests for every holder and older waiter as
before.

``model/fx_local_latch.m`` checks the mode on its own, at message level like
``fx_protocol.m``. It has a tree of three levels, so that two parents exist,
and leaves the allocator, limbo and pass one out. Every grant decision,
shared descent, leaf latch step, leaf read and write, count-add, path check,
planned change and node write is one step, and steps of the three commands
interleave freely.

Start tree and commands
~~~~~~~~~~~~~~~~~~~~~~~

The root has the parents P0 (keys below 7) and P1. P0 holds the leaves A
(``[1]``, keys below 4) and C (``[4 5]``, keys 4 to 6), and P1 holds B
(``[7 8]``). A leaf holds two keys and a parent four entries. Three of these
five commands run, taken in every order:

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - INSERT 2
     - A leaf edit of A under the shared latch, with count-adds to P0 and the
       root.
   * - INSERT 6
     - Finds C full and splits it under the local latch of C's parent (P0,
       or P1 once C has moved).
   * - INSERT 9
     - Finds B full and splits it under the local latch of P1.
   * - Move
     - Stands for a DELETE whose leaf edit turned structural. After a shared
       attempt it takes the exclusive latch and moves the last leaf of P0 to
       the front of P1, which rewrites P1, P0 and the root's separator in
       that order.
   * - Lookup
     - A latch-free lookup of a key of the start tree, with fence checks,
       right links and restarts from the root.

A local split writes the new right node, the parent with its new entry and
the shrunken leaf, in that order, and then issues one count-add to the
parent's entry in the root. The latch is released once that count-add has
reached its line. The slot reserves its node when the latch is granted.

Under the local latch the slot checks its path as under the exclusive latch.
When no write has met its parent or leaf since its shared descent (a write of
the root counts for every slot), it reads no node. Otherwise it reads the
parent and the leaf again and checks that the parent is still the leaf's
parent and covers the key, that it has room and that the leaf is still full.
When the check fails, the slot releases the local latch and starts again with
a shared descent. The proposal allows it to ask straight away for the mode
the new path calls for, which the model does not take as a separate case.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - Two changes never write one node at once
     - A node write claims the node for its slot until the slot releases its
       latch. A claim by another slot is an error.
   * - Latch modes held together are compatible
     - Invariant over all holders: exclusive alone, no local beside shared,
       no two local holders of one parent.
   * - Grants keep the age order
     - At every grant, no older waiter that is left waiting has a request
       that clashes with the granted one.
   * - No count-add is lost across a parent rewrite
     - Invariant. With no command in flight, every leaf, parent and root
       count and every entry count is exact, and keys, fences and right
       links match the serial map.
   * - Every lookup finds its key
     - A lookup that ends at a leaf without its key is an error.
   * - No deadlock
     - rumur's deadlock check.

Cover points report a local grant, two local latches granted in one
decision, a leaf edit under the shared latch, a local attempt that reads no
node, one that reads its path again, one whose path has changed (a move of C
to P1 between the shared descent of INSERT 6 and its local grant), a local
split, the move and a lookup that follows a right link. Every point is
reached.

What the local model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A parent that is the root. The model's tree never changes height, so the
  rule that the parent is not the root is not exercised, and no planted fault
  covers it. Under the grant rule above a root of level 1 is the parent of
  every leaf, so every local request names it and they queue as exclusive
  ones would.
- A full parent. The parent always has room, so the exclusive cascade and the
  path check's "no room" case are not reached. A full parent under the local
  latch is an error in the model.
- Reservations, NO_SPACE, limbo and the structural engine's one change at a
  time. A local split always finds a free node.
- Pass one's path and the version rule. Every update makes its own shared
  descent.
- Deletes other than the move, and more than one split of one leaf.

Results
~~~~~~~

The proposal holds at this size: no run reports an error, and every cover
point is reached.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Wall time
     - Peak memory
     - Result
   * - ``fx_local_latch``
     - 327,258
     - 17 s
     - 99 MB
     - no error

Each fault below was planted in a copy by ``make model-faults`` and run on one
thread. A fault that changes a grant rule changes the clash rule of the
compatibility invariant with it, so that the deeper property has to find it.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change in the copy
     - Reported
     - States
   * - ``local_beside_local_same_parent``
     - A local request is granted beside a local holder of the same parent.
     - "two changes write one node at once"
     - 326,115
   * - ``local_beside_shared``
     - A local request is granted beside a shared holder.
     - invariant "tree exact once every command has retired"
     - 459,995
   * - ``local_path_write_unseen``
     - A write of a slot's parent or of the root does not mark its path.
     - read of an undefined entry by a lookup, in the parent that the stale
       split wrote
     - 271,363
   * - ``local_past_older_exclusive``
     - A local request passes an older exclusive waiter.
     - invariant "tree latch holders compatible"
     - 34,448
   * - ``shared_past_older_local``
     - A shared request passes an older local waiter.
     - invariant "tree latch holders compatible"
     - 17,964
   * - ``local_waits_for_younger``
     - A local request waits for younger waiters as well.
     - deadlock
     - 30,297

In ``local_beside_shared`` INSERT 2's count-add to P0 lands after INSERT 6
has read P0 for its split, and the split's write of P0 loses it. In
``local_path_write_unseen`` INSERT 6 splits C under P0 after the move has put
C under P1, and writes an entry into P0 for a leaf it no longer has.

Dispatcher pipeline model
-------------------------

A second model, ``model/fx_dispatch_pipe.m``, is cycle-level rather than
message-level. It follows the dispatcher's hazard pipeline cycle by cycle:
the compare stage with its bypass, the masked row write, the dependency and
age matrices, the registered start offer and the two retire stages. Its
contents and properties are described with the dispatcher's design. The
start offer is registered as in the RTL. It is chosen from the state of the
next cycle, held while the engine refuses it, and the engine's start ready is
a free input in every cycle.

Every rule of the model is one clock cycle with one set of inputs: an op from
the front end or none, a result for a running context or none, the start
ready, the retire ready and the ring that the select stage takes. The model
checks these invariants after every cycle:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Meaning
   * - context accounting
     - A context in use is in a ring list or a retire stage. A free context
       holds no hazards and is in no pipeline stage or offer.
   * - ring queue entries distinct
     - No context is listed twice in the ring lists.
   * - no row bit names a free context
     - Every row bit names an older context that holds hazards.
   * - conflicting ops never run together
     - No two running ops conflict.
   * - oldest op can proceed
     - The oldest op that holds hazards and has not started has an empty
       row, and an offer is made.
   * - every older conflict is recorded
     - A waiting op has a row bit for every older conflicting op that holds
       hazards.
   * - offer stays startable
     - The offer names an op that has not started and either holds hazards
       with an empty row or is in the row write stage.

Assertions in the cycle check the start (a free context, a second start, an
older conflicting op not yet retired) and the release (a free context, an op
without its result, an older op of the same ring). rumur also reports a
deadlock, a state whose every cycle leads back to itself.

The "oldest op can proceed" invariant asks for an offer as well as an empty
row. The row part alone follows from the accounting and row-bit invariants,
and rumur reports only the first invariant that fails, in the order of the
table, so no fault could ever be reported by the row part. With the offer
added it also checks that the next-state candidates of the offer logic are
exact.

Runs
~~~~

The model as it stood with four contexts, two keys and plain ranges for rings
and keys explored 1,502,975 states in 4,375 s on two threads of a loaded
machine, run by hand with ``--threads 2``. We cut it down in two ways.

First, the same behaviour is reached with far less work per state. Rings and
keys are symmetric types like the contexts, because the design only compares
them for equality. Every distinct set of inputs is offered once: a ready
input that the cycle does not read is held low, a tree op carries no key, and
the select stage takes a ring whenever one can retire, as the round robin
does. The ring is chosen by the age rank of its oldest op, so the choice
needs no ring id. The verifier keeps its states unpacked, which costs memory
the model does not need. With these changes four contexts and two keys came
to 539,627 states in 244 s on two threads of the loaded machine. That run was
made by hand with the options that ``make model`` gives, and it is too close
to the limit.

Second, the model runs three times at smaller sizes, and a fourth run adds
the pool order. ``make model`` generates each run from the same file,
setting the constants at the top.

.. list-table::
   :header-rows: 1

   * - Run
     - Contexts
     - Rings
     - Keys
     - Classes
   * - ``fx_dispatch_pipe``
     - 4
     - 2
     - 1
     - all four
   * - ``fx_dispatch_pipe_keys``
     - 3
     - 2
     - 2
     - all four
   * - ``fx_dispatch_pipe_points``
     - 4
     - 2
     - 2
     - point read and point write
   * - ``fx_dispatch_pipe_pool``
     - 3
     - 2
     - none
     - INSERT, DELETE and set operation with the pool order

Requests collide in every run. With one key every point write conflicts with
every point op, so four contexts give chains of waiters, rows with two or
three bits and a waiter whose holders retire out of order from two rings. The
runs with two keys add point ops that do not conflict. At three contexts two
writers of different keys can run together while a tree op waits on both,
and at four contexts two such writers can hold hazards while two more ops
are in the compare and row write stages.

What the cut-down runs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Four contexts with two keys and tree ops together. A state that needs four
  ops in flight, two point ops of different keys and a tree op among them
  (for example a tree read that waits on two writers of different keys while
  two more ops are in the compare and row write stages) is in no run.
- A select stage that stalls while a ring can retire. The RTL loads the
  select stage whenever a ring's oldest op has finished and the stage can
  take it, so the model does the same. Stalls still come from the retire
  ready through the output register.
- The round robin pointer. Any ring that can retire may be taken, which
  covers every arbitration order.
- The order in which the allocator picks a free context, as explained after
  the table of deliberate faults.

The model also leaves out what its description with the dispatcher's design
lists: one start port, no INVALID ops, no CSNs and results without data.
Outside the pool run it has no second pass.

Results
~~~~~~~

The figures below are from the same run of ``time make model`` as the
protocol model's.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Wall time
     - Peak memory
     - Result
   * - ``fx_dispatch_pipe``
     - 124,689
     - 57 s
     - 14 MB
     - no error
   * - ``fx_dispatch_pipe_keys``
     - 23,906
     - 12 s
     - 14 MB
     - no error
   * - ``fx_dispatch_pipe_points``
     - 177,883
     - 131 s
     - 17 MB
     - no error
   * - ``fx_dispatch_pipe_pool``
     - 479,642
     - 207 s
     - 40 MB
     - no error

Deliberate faults
~~~~~~~~~~~~~~~~~

Each fault below was planted in a copy of the model by ``make model-faults``,
which changes the model text in the build folder and checks that rumur
reports the expected error. The copies have the sizes of the
``fx_dispatch_pipe`` run and run on one thread, so the search is breadth
first and the report is the same every time. The same target plants the
faults of the other models, which are given with their results.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change in the copy
     - Reported
     - States explored
   * - ``ring_push_lost``
     - The ring list's count is not raised when an op is taken.
     - invariant "context accounting"
     - 1
   * - ``context_taken_twice``
     - The op is taken into the last context that holds no hazards, which
       can be one still in the compare stage.
     - invariant "ring queue entries distinct"
     - 5
   * - ``row_write_unmasked``
     - The compare vector is written into the row without the mask.
     - invariant "no row bit names a free context"
     - 81,521
   * - ``tree_read_one_sided``
     - A new tree read does not conflict with an older point write.
     - invariant "conflicting ops never run together"
     - 4,360
   * - ``candidate_misses_release``
     - The next-state candidates ignore the column that the retire
       handshake of this cycle clears.
     - invariant "oldest op can proceed"
     - 85,860
   * - ``no_row_write_bypass``
     - The op in the compare stage is not compared with the op in the row
       write stage.
     - invariant "every older conflict is recorded"
     - 1,499
   * - ``candidate_misses_start``
     - The next-state candidates ignore the start of this cycle.
     - invariant "offer stays startable"
     - 42
   * - ``select_before_result``
     - The select stage takes a ring's oldest op before its result.
     - assertion "context retired before its result"
     - 691
   * - ``start_never_fires``
     - The start handshake never completes.
     - deadlock
     - 9,357

Every fault is reported, each by the check it was planted for. The states
are those explored when the error was found. These nine were run again with
``python3 model/faults.py --only NAME`` on the model with the pool order and
gave the same reports and states, none taking more than 39 s.

A first try at ``context_taken_twice`` took the lowest context without hazards
instead of the last one, and rumur found no error. Under the context symmetry
the verifier stores each state with the free contexts sorted ahead of those
in use, so the lowest such context is always a free one. The model therefore
checks that a free context is taken, not how the allocator picks it.

Without the bypass, rumur finds a trace of four ops on one ring with the
engine refusing every start: a SEARCH, an INSERT of the same key and two
more SEARCH ops. The INSERT is compared while the first SEARCH is in the row
write stage, which the compare does not see, so the INSERT holds hazards with
no bit for the older SEARCH in its row. Without the row write mask, rumur
finds a trace of seven cycles. Three SEARCH ops of one key are taken on one
ring, the first starts and finishes, and an INSERT of the key follows. The
first SEARCH retires in the cycle of the INSERT's row write, and the unmasked
write sets its bit again after the column clear, so the INSERT's row names a
free context.

Pool order
~~~~~~~~~~

The ``fx_dispatch_pipe_pool`` run adds the pool order of the interface
specification to the same pipeline. Its ops are INSERTs, DELETEs and set
operations only, and they carry no key or tree hazard, so only the pool rule
orders them. They stand for commands on different keys or trees, where the
order matters most.

Each context holds the flags of the dispatcher's rule. A set operation, and
an INSERT compared while a set operation holds hazards or is in the row write
stage, is matrix-scarce and conflicts in the matrix with every other pool
user. Every other INSERT and DELETE enters the gate at its compare and is no
start candidate until it is let go. The let-go is decided in each cycle from
registers, at most one per cycle, for the oldest gated op while no older
matrix-scarce op and no op that runs alone is unretired:

- a DELETE is let go,
- an INSERT is let go with an earmark when the registered free count covers
  an earmark for it and for every earmark held, and the nodes that the
  DELETEs let go and not retired can have freed (see the finding below),
- an INSERT is let go alone when no older pool user is unretired,
- otherwise the op waits, and every younger gated op with it.

An earmark ends at the op's update result, and every flag at retirement. A
set operation is a start candidate only while the registered pool-quiet bit
is high.

The engine's side is reduced to one step per second pass, taken between two
cycles at any time after the start and before the result. An INSERT or set
operation takes its need (0 or 1 node, fixed when the op is taken) or is
refused. A refused INSERT waits while limbo holds nodes and completes
NO_SPACE otherwise, and a set operation completes NO_SPACE at once. A DELETE
frees 0 or 1 node into limbo, and a node leaves limbo at any step. The pool
has two nodes, and every start state from none free to both free is
checked. The free count register holds the free nodes of the cycle before,
and the quiet bit whether limbo was empty then.

At retirement the outcome is compared with a serial execution in retirement
order, which starts from the same free nodes, gives each INSERT and set
operation OK when its need fits and adds the nodes a DELETE freed.

.. list-table::
   :header-rows: 1

   * - Check
     - Meaning
   * - assertion "pool outcome differs from a serial execution in retirement order"
     - Every INSERT and set operation completes OK or NO_SPACE exactly as in
       the serial execution.
   * - assertion "earmarked INSERT refused"
     - An INSERT with an earmark always gets its nodes.
   * - invariant "free nodes cover the open earmarks"
     - The free nodes cover the need of every earmarked INSERT that has not
       reserved yet.
   * - invariant "second passes let go in the order taken"
     - No gated op is older than an INSERT or DELETE already let go.
   * - invariant "an op that runs alone has the pool to itself"
     - Beside an INSERT that runs alone, or a matrix-scarce op that has
       started, no older pool user is unretired and no younger one is let go
       or started.
   * - invariant "serial pool equals the pool once every pool user has retired"
     - The serial execution and the allocator agree on the free nodes.
   * - assertions at the start
     - No second pass starts before its let-go, and no set operation starts
       while the pool is not quiet.

The earmark in the model is one node, the largest need of an INSERT of the
model, and a DELETE frees at most one node. In the design an INSERT needs at
most nine nodes (a split on each of eight levels and a new root), so the
earmark is nine, and a DELETE frees at most one node per level. Every rule
of the model scales with these two figures. The free count register
saturates at three, above the two nodes of the pool, so it never saturates
in the run.

Cover points report an INSERT let go with an earmark, one let go alone, a
let-go that waits for the pool, an earmarked INSERT that has reserved its
node and an INSERT that completes NO_SPACE. Every point is reached.

Finding: nodes freed by DELETEs that have not retired
  The rule as the interface specification writes it compares the free
  count with nine nodes for the INSERT and for every earmark held. The free
  count also holds nodes that a DELETE freed before it retired, and a serial
  execution in retirement order does not have those nodes for an INSERT
  that retires first. The shortest trace: the pool has no free node. Ring 1
  takes a DELETE, ring 0 an INSERT that needs one node, and ring 1 an
  INSERT that needs none. The DELETE is let go, frees a node and the node
  leaves limbo. The free count shows one node, so the INSERT of ring 0 is
  let go with an earmark, takes the node and reports OK before the DELETE
  reports, and ring 0 retires it first. In retirement order the INSERT
  finds no free node, so its outcome should have been NO_SPACE. In the
  design the same happens with eight free nodes and an INSERT that splits
  on every level.

  The model therefore also counts, for an earmark, the nodes that every
  DELETE let go and not retired can free (one per DELETE in the model, one
  per level in the design). Those nodes are then never what an earmarked
  INSERT relies on. With that rule the run passes. The rule as written is
  kept as the planted fault ``deletes_not_counted``, which must report the
  wrong outcome. Holding a freed node in limbo until its DELETE retires
  would be another fix.

What the pool run leaves out
  A lookup that ends an op before its second pass (MEM_ERROR), so an
  earmark that ends at retirement is not modelled. Needs that depend on the
  order of commands on one leaf, since each need is fixed when the op is
  taken. A result and a step in one cycle, and more than three contexts.
  Key and tree hazards among pool users, and other ops beside them.

Each fault below was planted in a copy of this run by ``make model-faults``,
on one thread.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change in the copy
     - Reported
     - States
   * - ``let_go_youngest_first``
     - The let-go takes the youngest gated op.
     - invariant "second passes let go in the order taken"
     - 11,917
   * - ``earmark_not_counted``
     - The let-go compares the free count with one earmark, not counting the
       earmarks held.
     - invariant "free nodes cover the open earmarks"
     - 6,054
   * - ``earmark_dropped_at_reserve``
     - The earmark ends when its INSERT reserves, not at the update result.
       The registered free count does not yet show the taken node.
     - invariant "free nodes cover the open earmarks"
     - 27,832
   * - ``alone_beside_older_pool_user``
     - An INSERT is let go alone while an older pool user is unretired.
     - invariant "an op that runs alone has the pool to itself"
     - 3,806
   * - ``delete_past_waiting_insert``
     - A DELETE is let go while an older INSERT waits in the gate.
     - invariant "second passes let go in the order taken"
     - 11,921
   * - ``deletes_not_counted``
     - The earmark check of the interface specification, without the nodes
       of DELETEs let go.
     - "pool outcome differs from a serial execution in retirement order"
     - 338,914

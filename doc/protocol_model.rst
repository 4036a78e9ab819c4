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
thread count. A run is meant to finish within five minutes.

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
  split (new right node, then parent, then the shrunken left node).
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

Both runs start from all seven trees. The figures of the two runs below are
from one run of ``time make model`` on the model with the rule of the slot's
own path, on two threads of a lightly loaded machine of eight cores. The
whole target, with the three runs of the dispatcher model and the generation
and compilation of every verifier, took 4 min 6 s.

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
     - 28 s
     - 178 MB
     - no error
   * - ``fx_protocol_three_slots``
     - 3 slots, 3 updates
     - 597,019
     - 18 s
     - 111 MB
     - no error

The planted faults are run by ``make model-faults``, each in a copy of
``fx_protocol`` on one thread, so the search is breadth first and the report
is the shortest trace. A faulty run stops at the first error, so its state
count is that explored when the error was found. ``python3 model/faults.py
--only NAME`` plants one fault.

Every fault was reported by the check it was planted for in one run of
``time make model-faults``, which with the nine faults of the dispatcher's
pipeline model took 11 min 45 s, most of it in compiling the nine copies of
the protocol model. The two faults of the slot's own path and
``path_reused_after_change`` were run again on the model with that rule,
each with ``python3 model/faults.py --only NAME``, and their rows give those
runs. The states are those explored when the error was found.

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
     - 9 s
   * - ``exclusive_waits_for_younger``
     - An exclusive request waits for every waiter, older or younger.
     - deadlock
     - 136,699
     - 7 s
   * - ``release_before_count_add``
     - The shared latch is released, and the command retires, while its count-add is on its way (finding L4).
     - invariant "tree equals the serial map once every update has retired"
     - 193,624
     - 9 s
   * - ``leaf_latch_released_at_read``
     - The leaf latch is released when the leaf is read, not when it is written.
     - invariant "tree equals the serial map once every update has retired"
     - 573,334
     - 29 s
   * - ``lookup_ignores_high_fence``
     - A lookup never follows a right link.
     - "lookup misses a committed key"
     - 365,083
     - 18 s
   * - ``mark_before_reserve``
     - A structural change marks the tree before it reserves, and NO_SPACE does not unmark it (finding L3).
     - "NO_SPACE left the tree changed"
     - 73,962
     - 4 s
   * - ``no_space_without_retry``
     - A failed reservation completes NO_SPACE at once, with nodes in limbo.
     - "NO_SPACE while the pool could hold the insert"
     - 70,341
     - 3 s
   * - ``leaf_fill_not_checked``
     - The leaf edit does not check the leaf's fill again under its latch.
     - "leaf overflow"
     - 410,509
     - 21 s
   * - ``path_reused_after_change``
     - Pass one's path is reused without comparing the structure version.
     - "a reused path names a freed node"
     - 461,701
     - 27 s
   * - ``own_parent_write_unseen``
     - A write of the parent leaves the slot's own path in use.
     - "a reused path names a freed node"
     - 946,970
     - 74 s
   * - ``own_leaf_write_unseen``
     - A write of the leaf leaves the fill that the shared attempt read in
       use.
     - "tree equals the serial map once every update has retired" failed
     - 946,461
     - 125 s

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

Second, the model runs three times at smaller sizes. ``make model``
generates each run from the same file, setting the constants at the top.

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
lists: one start port, no INVALID ops, no second pass, no CSNs and results
without data.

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
     - 22 s
     - 14 MB
     - no error
   * - ``fx_dispatch_pipe_keys``
     - 23,906
     - 3 s
     - 14 MB
     - no error
   * - ``fx_dispatch_pipe_points``
     - 177,883
     - 36 s
     - 15 MB
     - no error

Deliberate faults
~~~~~~~~~~~~~~~~~

Each fault below was planted in a copy of the model by ``make model-faults``,
which changes the model text in the build folder and checks that rumur
reports the expected error. The copies have the sizes of the
``fx_dispatch_pipe`` run and run on one thread, so the search is breadth
first and the report is the same every time. The same target plants the nine
faults of the protocol model, which are given with its results.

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
are those explored when the error was found, and no run took more than 15 s.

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

Protocol model
==============

The ordering and latching protocol of the update engine is checked with a
message-level Murphi model, ``model/fx_protocol.m``, before the latch RTL is
written. Every step of the model is one message or one node access of the
design: a dispatch, a hazard release, a tree table read, a latch-free node
read, a latch request, park or hand-off, a reservation, an allocation, one
whole-node write, a limbo release and a retirement. Steps of different
contexts interleave freely, so the model covers every order in which these
messages can arrive. A step that finds its receiver in a state that does not
expect the message (a latch handed to a context that is not parked on it, a
release of a latch the context does not hold, a write into a freed node) is an
error.

The model is run with rumur, and the generated C is compiled with
``-O2 -mcx16``::

  rumur --output build/model/fx_protocol.c model/fx_protocol.m
  cc -O2 -mcx16 -o build/model/fx_protocol build/model/fx_protocol.c -lpthread
  build/model/fx_protocol

``make model`` runs these steps for every model. The model needs no rumur
options beyond the defaults.

Size of the model
-----------------

The model is the smallest system in which requests collide.

.. list-table::
   :header-rows: 1

   * - Item
     - Size in the model
   * - Rings
     - 2. Ring 0 issues two commands and ring 1 one, chosen freely.
   * - Contexts
     - 4
   * - Update slots
     - 2
   * - Trees
     - 1, at most two levels high
   * - Keys
     - 3, values 1 and 2
   * - Leaf
     - at most 2 entries, at least 1
   * - Internal node
     - at most 3 children, at least 2
   * - Node pool
     - 4 nodes, some of which can belong to another tree
   * - Limbo
     - 2 entries
   * - Commands
     - SEARCH, INSERT (new key and overwrite), DELETE, COUNT of the whole
       tree as the tree reader

The run starts from one of seven trees, chosen so that every structure change
is within reach of three commands: an empty tree, a full root leaf, two leaves
that borrow in either direction, two leaves that merge and collapse the root,
three leaves with the pool full, two leaves with the last free node held by
another tree, and a full root leaf with one free node and one node in limbo.
Initial values are 2 and inserts write 1, so an overwrite is visible. When both
rings are drained and the engine is idle, the model starts again from the
empty tree.

What the model contains
-----------------------

The model holds the node images (fences, level, fill, dead flag, right link,
counts, entries), the tree table (root and height), the anchor and node
latches with their parked waiters, the allocator's free and limbo state with a
context mask per limbo node, and 32 contexts cut down to four. It models:

- dispatch order, the hazard rules of the ordering section of the interface
  specification, hazards held to retirement and in-order retirement per ring,
- the serial result at retirement, which stands for the CSN point,
- pass one, the overwrite path and pass two from the anchor,
- node latches taken top-down and handed to the oldest parked waiter,
- the reservation that lets ancestors go only when it covers the worst case
  below, with count-adds applied as each ancestor is released,
- sibling latching under the parent latch, split, borrow in both directions,
  merge, root split, root collapse, an insert into an empty tree and a delete
  that empties it, each as the node writes in the order the microarchitecture
  gives,
- latch-free lookups with fence and dead-flag checks, right-link moves and
  restarts from the tree table,
- the limbo mask per traversal pass, limbo reservations of deletes and the
  return of a node to the free pool.

What the model leaves out
-------------------------

- Node splits below the root. With three keys and a minimum fill of one, no
  leaf of a two-level tree can be full with a key missing from its range, so
  only the root split is reached. The root split uses the same write order
  (new right node, then parent, then the shrunken left node). A fourth key
  made the run too large.
- Trees of three or more levels. Internal splits, merges of internal nodes and
  a reservation held at a level-1 node while another insert fails at a leaf
  below a different level-1 node need a third level.
- The path cache, the node cache, MSHRs, the write-back buffer, tree ids and
  structure versions. Lookups always start at the root from the tree table.
- Commit sequence numbers as counters. The serial result check at retirement
  covers what they promise, because retirement is the CSN point.
- Ring budgets of more than three commands in flight together. With two
  commands on ring 0 and two on ring 1 the run exceeded five minutes
  (more than 4.5 million states after about four minutes and not finished).
- A liveness proof that every op can retire. A rumur ``liveness`` property
  that every state can reach an idle engine was written and run, but its proof
  ran at about a hundred states per second against five million states and was
  stopped. The run checks deadlock instead: a state from which no step leads
  elsewhere is an error. A context that can be overtaken forever (a waiter in
  ``SpaceWait`` below, or a lookup that keeps restarting) is therefore not
  excluded by the model.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - Exclusive latch ownership
     - Invariant. The latch table and the contexts agree on every holder, and
       at most one context holds each node or the anchor.
   * - Serial results
     - At retirement each result is compared with the result of the same
       command on a map that the retirements update in order. With nothing in
       flight the tree must hold exactly that map, with exact fences, fills,
       counts, right links and pool accounting.
   * - Ring order
     - Each context carries its ring sequence number, and retirement must
       take the ring's next number.
   * - No reuse of a referenced node
     - An allocation fails if any context still holds the node's id. A node
       that leaves limbo while it is latched is an error.
   * - No context lost or freed twice
     - Invariant on the sequence numbers and ages of each ring, and a check at
       retirement that the context holds no slot, latch, reservation or limbo
       bit.
   * - Reservations
     - Invariants that node reservations never exceed free nodes and limbo
       occupancy plus limbo reservations never exceed the limbo.
   * - Legal NO_SPACE
     - At the decision, free nodes plus limbo nodes must be fewer than the
       insert needs.
   * - Deadlock
     - rumur's default deadlock check.

Cover points report that each mechanism is reached. The run hit every one of
them: lookup restarts, right-link moves, parking on a latch, borrow from the
left and the right, merge, root split, root collapse, emptying the tree, a
reservation that fails at a safe node, an overwrite that falls back to pass
two, a delete that finds the tree grew and an insert that waits for space.

Rules the model fixes
---------------------

The model needed these decisions. They are rules of the design.

- An overwrite that has its update slot finds the leaf again by a fresh
  latch-free descent, and its limbo bit stays set until the leaf write is
  done. Pass one hands no node id to the overwrite.
- An INSERT completes NO_SPACE only when its exact need at the leaf cannot be
  reserved while no other command holds a node reservation and limbo is
  empty. Otherwise it releases its latches and its reservation and waits, with
  its slot, until no other reservation is held and limbo is empty, then starts
  pass two again from the anchor.
- At every safe node the reservation is set to the worst case below that node,
  so an insert returns nodes it no longer needs before it releases the
  ancestors. A reservation that fails leaves the earlier one in place.
- A delete reserves as many limbo entries as the tree is high when it takes its
  slot. Under the anchor latch it compares the height again. If the tree has
  grown, it releases the anchor, raises its reservation while it holds no
  latch and starts pass two again. The worst case is one node per level, so a
  reservation of height plus one is not needed, and it would not cover a tree
  that grew by two levels.
- An underflowing leaf borrows from or merges with its left sibling when it has
  one, otherwise with its right sibling. A merge always keeps the left node.
- A split keeps the lower entries in the old node and moves the upper ones to
  the new right node.
- A node written by its allocator before it is linked is written without a
  latch, so no other context may hold a latch on it. The reuse rule above
  guarantees this.
- Pass two validates every latched node, but the check never fails: every
  pass-two node is reached from a latched parent, and the model treats a
  failure as an error. Only the overwrite path can find a changed leaf.

Findings
--------

Overwrite into a reused leaf
  The overwrite as first planned kept the leaf id from pass one and cleared its
  limbo bit at the end of pass one. Counterexample, from the tree of two leaves
  ``[1]`` and ``[2 3]``: INSERT 2 on ring 1 finds key 2 in the right leaf,
  takes its slot and parks on that leaf's latch. DELETE 1 on ring 0 borrows
  key 2 into the left leaf, and DELETE 3 then merges the right leaf into the
  left one and marks it dead. The latch of the dead leaf is handed to the
  parked INSERT, the leaf's limbo mask is empty, and the leaf returns to the
  free pool while the INSERT holds its latch. The next allocation would reuse
  it under the INSERT. With the fresh descent and the limbo bit held to the
  leaf write, the model finds no such state, and the overwrite falls back to
  pass two when its leaf has changed.

NO_SPACE that a serial order would not give
  With the rule as first planned, an insert failed whenever its reservation
  failed. Counterexample, from a full root leaf ``[1 2]`` with one free node
  and one node in limbo whose readers have finished: INSERT 3 needs two nodes
  for the root split, only one can be reserved, and the INSERT completes
  NO_SPACE, although the limbo node returns to the pool a moment later. The
  same happens when another insert holds a worst-case reservation that it will
  give back, but that form needs a tree of three levels and is not in the
  model. With the waiting rule above the model finds no illegal NO_SPACE.

Limbo reservation of a delete
  A reservation of height plus one entries can never be met by a limbo smaller
  than that, and it does not cover a tree that grows by more than one level
  between the slot and the anchor. The height check under the anchor replaces
  it.

Pass-two validation
  The validation under the latch in pass two never fails in the model. It is
  kept in the design as a check, and a failure there is reported like the
  model's error.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``model/fx_protocol.m`` as built
     - 5,378,875
     - 225 s on 8 threads, shared machine (106 s on a quieter run of the
       same state space)
     - no error
   * - overwrite rule as first planned
     - 1,793,405
     - 114 s
     - node left limbo while latched
   * - NO_SPACE rule as first planned
     - 1,186,687
     - 101 s
     - NO_SPACE while the pool could hold the insert

The two earlier rules are reproduced by setting ``OVERWRITE_REFIND`` or
``NO_SPACE_RETRY`` to ``false`` at the top of the model. The runs of the
earlier rules stop at the first error, so their state counts are those
explored when the error was found.

Both counterexamples are directed tests in the protocol cases of the
testbench.

Dispatcher pipeline model
-------------------------

A second model, ``model/fx_dispatch_pipe.m``, is cycle-level rather than
message-level. It follows the dispatcher's hazard pipeline cycle by cycle:
the compare stage with its bypass, the masked row write, the dependency and
age matrices, the registered start offer and the two retire stages. Its
contents, size and properties are described with the dispatcher's design. The
start offer is registered as in the RTL. It is chosen from the state of the
next cycle, held while the engine refuses it, and the engine's start ready is
a free input in every cycle.

``make model`` builds and runs every model with rumur's default thread count.
For the runs below the same commands were given by hand with ``--threads 2``,
because the machine was shared at a load average of about 90 on eight cores.
``model/fx_protocol.m`` was not run again. The offer and the free start ready
take the state space from 955,391 states, as the model stood before, to about
1.5 million.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``model/fx_dispatch_pipe.m`` as built
     - 1,502,975
     - 4,375 s on two threads, 27 minutes of processor time
     - no error
   * - the same with ``BypassCompare`` set to ``false``
     - 7,605
     - 20 s on one thread
     - invariant "every older conflict is recorded" fails
   * - the same with ``MaskRowWrite`` set to ``false``
     - 347,855
     - 218 s on two threads
     - invariant "no row bit names a free context" fails

Without the bypass, rumur finds a trace of four ops on ring 0 with the
engine refusing every start: a SEARCH of key 0, an INSERT of key 0 and two
more SEARCH ops of key 0. The INSERT is compared while the first SEARCH is in
the row write stage, which the compare does not see, so the INSERT holds
hazards with no bit for the older SEARCH in its row. Without the row write
mask, rumur finds a trace of seven cycles. A SEARCH of key 0 on ring 1 and
two on ring 0 are taken, the ring 1 SEARCH finishes, and an INSERT of key 0
follows on ring 0. The ring 1 SEARCH retires in the cycle of the INSERT's row
write, and the unmasked write sets its bit again after the column clear, so
the INSERT's row names a free context.


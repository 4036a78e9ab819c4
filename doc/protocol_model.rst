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

The model is run with rumur on two threads, and the generated C is compiled
with ``-O2 -mcx16``. For the run ``fx_protocol_merge``, for example::

  rumur --threads 2 --pack-state off --output build/model/fx_protocol_merge.c build/model/fx_protocol_merge.m
  cc -O2 -mcx16 -o build/model/fx_protocol_merge build/model/fx_protocol_merge.c -lpthread
  build/model/fx_protocol_merge

``make model`` runs these steps for every run of every model through
``model/run.py``. It copies each model into the build folder with the
constants of its run and prints the states, wall time, peak memory and result
of each run. ``make model-NAME`` runs one of them (``make
model-fx_protocol_merge``, for example), and ``MODEL_THREADS`` sets the thread
count. Unpacked states cost only memory, which these models have to spare. A
run is meant to finish within five minutes.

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

The model starts from seven trees, chosen so that every structure change is
within reach of three commands:

0. an empty tree,
1. a full root leaf,
2. two leaves that borrow in either direction,
3. two leaves that merge and collapse the root,
4. three leaves with the pool full,
5. two leaves with the last free node held by another tree,
6. a full root leaf with one free node and one node in limbo.

Initial values are 2 and inserts write 1, so an overwrite is visible. Each run
of ``make model`` starts from a range of these trees, set by ``FIRST_SHAPE``
and ``LAST_SHAPE``. When both rings are drained and the engine is idle, the
model starts again from the first tree of its run.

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

Cover points report that each mechanism is reached: lookup restarts (at a
dead node and below the low fence), right-link moves, parking on a latch,
leaf split, root split, borrow from the left and the right, merge, root
collapse, emptying the tree, a reservation that fails at a safe node, an
overwrite that falls back to pass two, a delete that finds the tree grew and
an insert that retries for space.

rumur reports a cover point that a run never reaches as an error, and not
every start tree reaches every point. Each point that some trees cannot reach
therefore has a switch at the top of the model (``COVER_LOW_FENCE``,
``COVER_RESERVE_FAILS`` and so on). A run whose trees cannot reach a point
sets its switch to false, and each of its start states then counts the point
once, so that run's report shows the point hit as many times as the run has
start trees. The switch changes no property or rule. ``make model`` stops
before it builds anything if a switch is false in every run of a model, and
every point is hit in at least one run with its switch on. Which points each
run switches off is given with the results below.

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

One run from all seven trees explored 5,378,875 states in 363 s on two threads
at a load average of about 30 on eight cores (456 s and 382 s in other runs of
the same target, peak memory 685 MB). That is longer than a model may take, so
``make model`` now runs the protocol model five times, each from its own range
of start trees. A state that a run reaches is reachable from one of its own
trees, and the restart after the rings drain goes back to a tree of the same
run. The states of the five runs together are therefore exactly those of the
single run, and each run checks every invariant, every assertion, the error on
an unexpected message and deadlock on its states. What a run leaves out is the
states reached only from the trees of the other runs, and the cover points
that its own trees cannot reach.

.. list-table::
   :header-rows: 1

   * - Run
     - Start trees
     - Cover points switched off
     - States
     - Wall time
     - Peak memory
   * - ``fx_protocol_small``
     - 0 to 2
     - insert retries for space, reservation fails at a safe node
     - 1,455,733
     - 84 s
     - 186 MB
   * - ``fx_protocol_merge``
     - 3
     - restart below the low fence, delete finds the tree grew, reservation
       fails at a safe node, borrow from the right
     - 1,104,782
     - 58 s
     - 145 MB
   * - ``fx_protocol_pool_full``
     - 4
     - restart below the low fence, right-link move, insert retries for
       space, delete finds the tree grew, leaf split, root split
     - 1,120,889
     - 54 s
     - 147 MB
   * - ``fx_protocol_pool_shared``
     - 5
     - right-link move, delete finds the tree grew, borrow from the left
     - 1,133,990
     - 56 s
     - 148 MB
   * - ``fx_protocol_limbo``
     - 6
     - restart below the low fence, borrow from the right
     - 781,098
     - 45 s
     - 100 MB

The figures are from one run of ``time make model`` on two threads while the
machine ran at a load average of 11 to 20 on eight cores, with no error in any
run. The whole target took 7 min 25 s. States that are reachable from trees of
two runs are explored in both, so the five counts add up to 5,596,492 rather
than the 5,378,875 of the single run. The single-tree runs of the next
paragraph were made at a load of 35 to 45 and took up to 1.7 times as long as
here (tree 3 took 100 s against 58 s). At that ratio ``fx_protocol_small``
would take about two and a half minutes. That run itself was not repeated
under the heavier load.

Before the split, a cut into two runs (trees 0 to 3 and 4 to 6) was tried by
hand on one thread each. It took 542 s and 603 s, and the first run failed
because the reservation that fails at a safe node is reached only from the
later trees. The cover switches above remove that failure. The trees were
grouped from single-tree runs by hand on two threads, which found 139,420,
431,275, 887,942, 1,104,782, 1,120,889, 1,133,990 and 781,098 states for
trees 0 to 6 in 19 s to 100 s each. Trees 3 to 6 are each nearly as large
as trees 0 to 2 together, so they run alone.

The earlier overwrite and NO_SPACE rules are planted faults of ``make
model-faults``. Each is planted in a copy of the run whose trees reach it,
and the copy runs on one thread, so the search is breadth first. A faulty run
stops at the first error, so its state count is that explored when the error
was found. ``python3 model/faults.py --only NAME`` plants one fault. Both
faults were reported in one run of ``time make model-faults``, which with the
nine faults of the pipeline model took 4 min 0 s at a load average of 10 to
17.

.. list-table::
   :header-rows: 1

   * - Fault
     - Run
     - Change in the copy
     - Reported
     - States
     - Wall time
   * - ``overwrite_keeps_leaf``
     - ``fx_protocol_small``
     - The overwrite keeps the leaf id from pass one and takes its latch
       without a fresh descent.
     - "node left limbo while latched"
     - 1,186,725
     - 130 s
   * - ``no_space_without_retry``
     - ``fx_protocol_limbo``
     - An insert whose reservation fails completes NO_SPACE at once.
     - "NO_SPACE while the pool could hold the insert"
     - 151,044
     - 16 s

Both counterexamples are directed tests in the protocol cases of the
testbench.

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
protocol model's, on two threads at a load average of 11 to 20 on eight
cores. The whole target, with the five protocol runs and the generation and
compilation of every verifier, took 7 min 25 s.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Wall time
     - Peak memory
     - Result
   * - ``fx_dispatch_pipe``
     - 124,689
     - 18 s
     - 14 MB
     - no error
   * - ``fx_dispatch_pipe_keys``
     - 23,906
     - 3 s
     - 14 MB
     - no error
   * - ``fx_dispatch_pipe_points``
     - 177,883
     - 32 s
     - 15 MB
     - no error

Deliberate faults
~~~~~~~~~~~~~~~~~

Each fault below was planted in a copy of the model by ``make model-faults``,
which changes the model text in the build folder and checks that rumur
reports the expected error. The copies have the sizes of the
``fx_dispatch_pipe`` run and run on one thread, so the search is breadth
first and the report is the same every time. The same target plants the two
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

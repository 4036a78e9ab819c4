Design review
=============

The architecture was reviewed before design work began by reviewers who had
no part in it and saw only the requirements and the plan. Each of them worked
concrete cases through the plan to break it: commands meeting on the same
state, full queues, errors and resets in mid-operation, and recomputed
budgets. A second reading of the plan later added five more cases. Every
finding below was checked against the plan, and the plan was changed where it
failed. The last column names the test or run that covers the finding in this
repository.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A DELETE borrows from a sibling leaf that it has not latched while an
       INSERT into that sibling is in progress. The delete writes the sibling
       back from a stale image, so the inserted key is lost and the counts are
       one off.
     - corruption
     - Siblings are latched through the search pipeline while their parent is
       still held. The update slot parks on a held sibling, and the node
       datapath never waits on a latch. A level's latches are released once
       its nodes are written, so a slot never holds more than ten.
     - Top-level ``sibling_race`` and ``update_random`` with the tree checker,
       the update engine's own test, and the protocol model (``make model``).
   * - The last key of a root leaf is deleted. The root leaf counted as always
       safe, so the anchor latch was released, and the root was then set to
       none while an INSERT that held the anchor wrote into the dead leaf.
     - corruption
     - A root leaf is safe for a delete only with at least two keys. Freed
       roots are marked dead. The second pass checks tree id, level, dead flag
       and fences under every latch and restarts from the anchor on a
       mismatch.
     - Top-level ``last_key_race`` and ``collapse_probe``, and the protocol
       model.
   * - A merged node's dead image sits in the write-back buffer while its id
       leaves limbo and a set operation writes the reused id straight to
       memory. The older dead image lands last.
     - corruption
     - Every node write goes through the write-back buffer, in order. An id
       leaves limbo only once its line is invalid and no write-back of it is
       pending.
     - Top-level ``reuse_after_merge``, and the memory unit's own test, which
       checks forwarding from the buffer and that an id leaves limbo only
       with no write-back pending.
   * - The hazard compare and the dependency row write are a cycle apart. A
       release that falls between them is lost, so the waiter hangs, or two
       conflicting commands run together. Parking on a node latch has the
       same gap.
     - hang or wrong result
     - At the row write the compare vector is masked with the contexts that
       still hold hazards, and the command one stage ahead is bypassed into
       the compare. A park re-checks the release in the cycle it is
       registered.
     - The cycle-level dispatcher model (``make model``), the dispatcher's
       unit test at every retire offset, the top-level same-key test, and an
       assertion that no dependency bit names a free context.
   * - A 70/30 mix on one tree makes every insert take the anchor and root
       latches. With wake-all hand-off and fair arbitration the root
       saturates and waits are unbounded, past 600 cycles.
     - performance
     - Latched accesses and count-adds are served first, then the oldest
       command. A released latch goes to the oldest parked slot. Safety is
       decided at the data register stage, and the root latch clears when its
       count-add issues.
     - Top-level ``latency_mix``, which reports the worst and mean latency.
       The target is not met yet (see the known issues in the README).
   * - Contexts that wait for an update slot after their first pass keep
       their limbo mask bits. Deletes fill limbo, every entry names a waiting
       context, and every delete hangs.
     - hang
     - Mask bits belong to a traversal pass and clear at the pass's last node
       access. A delete reserves its limbo entries when it takes its slot.
     - Top-level ``merge_storm``, the memory unit's own test and the
       protocol model.
   * - A node read error halfway up a split cascade completes MEM_ERROR and
       dispatch goes on, with counts too high and nodes leaked.
     - corruption
     - A read error in a second pass or a modification halts dispatch like a
       write error. Read errors elsewhere complete the command MEM_ERROR.
     - Lookups: top-level ``node_error``. Second pass: the update engine's
       own test, which injects a read error in the second pass and checks
       the fatal cause. A top-level test of the halt is not written yet.
   * - The free stack kept 64 ids on chip but moved 128-id bursts, so a spill
       followed by a refill lost ids or read lines back before the write had
       landed.
     - corruption
     - 128 ids on chip, 32-id bursts, refill below 32, spill above 96, and a
       refill waits for the response of any spill to the same lines.
     - Top-level ``stack_thresholds`` and ``reclaim_long`` with the pool
       balance, and the memory unit's own test, which holds a spill response
       back and checks that the refill waits.
   * - A four-entry descriptor buffer per ring gave one ring about one command
       per 16 cycles against 66 cycles of fetch latency, so single-ring
       traffic missed the six-cycle target.
     - performance
     - 32 descriptor entries shared by the rings, at most 16 per ring, with
       fetches issued ahead of drain.
     - The one-ring and eight-ring throughput tests.
   * - The latency table gave seven stages per level while the clock budget
       needed two stages each for select and for the rank sum, about 51
       cycles against 48.
     - performance
     - The rank mask comes from the compare vector, the rank sum runs beside
       select and outside the loop, eight stages per level, 43 cycles.
     - The idle height-four latency test, and the search unit's own latency
       check.

Cases of the second reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An INSERT finds its key in leaf X in its first pass, then waits for an
       update slot with its limbo bit clear. A DELETE merges X away and X
       leaves limbo. The INSERT then latches X, which misses and is read back
       from memory, where it still looks live, and the value goes into a free
       node.
     - corruption
     - Once an overwrite holds its update slot it finds the leaf again by a
       fresh latch-free descent, and its limbo bit stays set until the leaf
       is written. Pass one hands no node id to the overwrite. The protocol
       model fails without this rule and passes with it.
     - Protocol model (``make model``) and top-level ``protocol_cases``.
   * - Two rings whose completion rings are full each fetch 16 descriptors
       and take all 32 shared entries. A third ring, whose result the first
       two rings' software waits for, can no longer fetch, so the hang is
       permanent.
     - hang
     - Two descriptor entries are reserved for each ring and the other 16 are
       shared. One ring can still hold 16.
     - The front end's unit test and the top-level blocked-rings test.
   * - A reset in mid-traffic while the memory path keeps running. Responses
       and the rest of a write burst from before the reset are taken for new
       ones, so the wrong node is filled.
     - corruption
     - RREADY and BREADY are held low in reset. The specification allows a
       reset only together with the memory path, or once the rings are
       stopped and the engine is idle.
     - The top-level reset test checks the ready signals during reset.
   * - Flush, reset and restore loses every id on the free stack, because the
       stack depth cannot be written back and the on-chip part of the stack
       was never saved. The pool no longer balances.
     - corruption
     - A flush also spills the on-chip stack, and ``STACK_DEPTH`` is
       writable while idle, like ``BUMP``.
     - Top-level ``flush_restore`` with the pool balance, and the memory
       unit's own test of a STACK_DEPTH write followed by a refill.
   * - One free node. INSERT A reserves it as its worst case while INSERT B,
       whose leaf is full, fails its reservation and completes NO_SPACE. A
       then gives the node back unused. Both inserts would succeed in either
       serial order.
     - wrong result
     - NO_SPACE is returned only when the exact need at the leaf cannot be
       reserved while no other reservation is held and limbo is empty.
       Otherwise the insert releases its latches and reservation, waits and
       starts its second pass again. The protocol model fails without this
       rule and passes with it.
     - Top-level ``no_space``, the update engine's own test of the wait for
       a quiet pool, and the protocol model.

Review of the node request arbitration
--------------------------------------

The plan that replaced the fixed priority of the node cache's request ports
was read by a reviewer who had no part in it, against the requirements and
the unit documents of the node cache, update engine, search pipeline and the
microarchitecture. Each finding below was checked and the design changed
where it failed. The node cache document describes the design as built.

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A count-add waits in its holding register while a port that has
       waited out its limit keeps it out. The port's request for the same
       node is granted and reads the node without the add, although the add
       was accepted first.
     - wrong result
     - A request accepted while a count-add or node write of its node waits
       for its slot is answered ``RspRetry`` and changes nothing. The compare
       is made in stage 0 against the held ids and decided in the tag
       compare stage, so no ready depends on a request's own payload.
     - Unit test, directed phase with saturated update and scan ports, in
       which half the count-adds and node writes are for the node the search
       port shows. It requires such retries, and every hit is compared with
       the reference image.
   * - The hold-back of node requests behind a waiting count-add meets a
       port that blocks that count-add. Nothing takes the slot, and the cache
       hangs.
     - hang
     - While a port has waited out its limit, held operations no longer hold
       requests back. The only hold-back left is the one cycle in which a
       parked operation is released.
     - Checker assertion that a free slot is never left to a waiting
       request, and the testbench check of every cycle in which a request is
       passed over.
   * - The update port never raises the block, so a stream of count-adds
       keeps it waiting far past the stated bound of 48 cycles.
     - bound wrong
     - The three ports share the slot in round robin and each has its own
       wait counter, so the update port raises the same limit.
     - Checker assertions of the wait bound for each of the three ports.
   * - The bound leaves out a second count-add, a backlog of fill words
       after a count-add and invalidations. A waiting invalidation may retake
       the slot, and a flush takes every other slot.
     - bound wrong
     - Once a port has waited 32 cycles, fill words, held operations, flush
       reads and invalidations all give way to requests. Only the rest of a
       count-add already read or a release hold-back can come first, for at
       most two cycles, and then at most the two other ports, so the bound is
       36 cycles and does not depend on the fill rate. A waiting invalidation
       already stayed off the slot, because its wait and the write-back rule
       are part of its request. The unit test also found the release
       hold-back applied to every last fill word while any operation was
       parked, three cycles in a row, and a search waited 37 cycles. It is
       now limited to the parked operation's own miss slot.
     - Checker assertions of the 36-cycle bound in the unit test, whose
       memory model delivers fill words back to back, and the longest wait
       of each port that it prints.
   * - The plan bounds the wait of the port, not of a woken context. With
       the update port taking six of ten free slots, a context behind twenty
       older ones waits far longer than 600 cycles.
     - performance
     - The search port is served in at least one of every three free slots
       instead of being served last. The order of contexts inside the search
       pipeline stays oldest first, and the eviction guard stays as a second
       line of defence for a woken context that waits long.
     - The saturated phase of the unit test, which requires 200 search
       accesses. The 70/30 target runs still miss 600 cycles after the
       change. Measured from decode, ``make top-latency_mix`` gave 838 and
       930 cycles on seeds 1 and 2 with the change against 839 and 918
       before it, so the long waits of the mix are not at the cache's ports
       and this finding stays open.
   * - The plan put fill words ahead of the write half of a count-add,
       alternated the two holding registers, put the second pass on the
       search port and had an example that could not happen.
     - documentation
     - The order of the unit document is kept, and the older held operation
       goes first. The second pass uses the update port. The example was
       rewritten. Where a latch clears at the count-add handshake, the retry
       rule keeps reads of that node behind the count-add for as long as it
       waits. A search port that changes its request while it waits is a
       question for the interface specification and was not changed here.
     - Review of the node cache document against the RTL.

Review before release
---------------------

Before the release the design and the interface specification were read
again by a reviewer who had no part in the changes of this round, looking for
cases where traffic that keeps the specification's rules corrupts a tree,
loses or doubles a completion, or stops. Each case was shown by a directed
run in a scratch copy of the testbench, and a verifier added tests of the
node checks on trees that break the hand-in rules. Cases that need a tree
handed in against the rules are marked as such.

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``CTRL.FLUSH`` is written while idle and commands are posted at once,
       with write responses held back. A DELETE's merge puts a node in limbo
       behind an INSERT's pass, the INSERT asks for a node, the free stack
       refuses pops while it flushes, and the flush waits for limbo to empty.
     - hang
     - The front end starts no command while the flush runs.
     - ``flush_traffic`` (no completion during a flush), checker assertion
       in the front end
   * - A ring is disabled and enabled again while one of its descriptor
       fetches is still outstanding. The late beats are taken as the first
       slots of the restarted ring, which are fetched again, and two
       commands complete twice.
     - lost or doubled completion
     - A restart drops the owed beats of every earlier fetch of that ring,
       as a fetch error does, and discards its descriptors that have arrived
       and were not dispatched. A re-enable while commands of the ring are
       dispatched, or selected in the cycle of the write, is refused.
     - ``ring_reenable``, ``ring_reenable_refused``, ``ring_restart_fetch``,
       ``ring_restart_waiting``, front end unit test
   * - ``POOL_SIZE`` is written while commands run. The allocator refuses
       reservations for two cycles, and a set operation or an INSERT
       completes NO_SPACE with most of the pool free.
     - wrong status
     - Writes of the pool and free-list registers are taken only while
       idle, as ``BUMP`` already was.
     - ``pool_write_busy``, front end unit test
   * - A tree is handed in, read, flushed, changed in memory by software and
       handed in again on the same node ids. Lookups return the old values
       from the node cache, and overwrites write them back.
     - corruption
     - The interface specification now says that node ids given to the
       engine must not have been read or written by it since reset, and how
       to hand in a changed tree through a reset.
     - Specification only, no test
   * - With write responses held back, more than 127 writes can be open,
       and the memory unit's seven-bit count of open writes wraps.
     - wrong status
     - Completions, the only writes without a bound of their own, wait while
       64 writes are open.
     - Checker assertion of the open-write count
   * - A write of ``CQ_HEAD`` equal to ``CQ_TAIL`` returns every entry of a
       full ring, so a write of an unchanged head loses completions.
     - documentation
     - The interface specification now states what a write returns and that
       software writes it only after reading the entries.
     - Specification only
   * - A scan or set operation follows a cycle of right links, or returns
       pairs out of order, on a tree handed in against the rules.
     - hang (rules broken)
     - Every node a scan or set operation reads is checked, and a node that
       fails is handled as a failed read.
     - ``tree_fault_scan``, scan and set unit test
   * - A DELETE merges into a sibling that is dead, at another level or of
       another tree, on a tree handed in against the rules.
     - corruption (rules broken)
     - The structural engine checks the sibling it reads (tree id, level,
       dead flag and the fence it shares with the node) before any write.
     - ``update_fault_delete``
   * - A tree links to a node of no tree at the id that a set operation then
       allocates for its output. The cache keeps the input's copy, and
       lookups of the output complete MEM_ERROR.
     - wrong result (rules broken)
     - The memory unit invalidates the cache line of every id that the set
       engine writes and counts the write as answered only after that, so
       the publish follows it. A write-back of such an id that is still
       pending is dropped.
     - ``set_fault_halt``, and ``set_reuse_freed`` on well-formed trees

Review of the tree latch revision
---------------------------------

The first release missed the 70/30 target because every insert crabbed down
from the anchor. The revised plan gives each tree a latch with a shared and
an exclusive mode, and a reviewer who had no part in the revision read it
against the requirements. Each finding below was checked and the plan was
fixed. The last column names the proof, the model run and the top-level
tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 32 10 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An exclusive holder releases while an older slot waits shared and a
       younger one exclusive. Both pass their grant rule in the same cycle,
       and the split rewrites the parent while the leaf edit adds to its old
       entry, so keys and counts are lost. Two exclusive waiters can also be
       granted together.
     - corruption
     - One grant decision per tree per cycle in age order. An exclusive
       request needs no holder and no older waiter in either mode.
     - Tree latch proof (``make formal``, task ``tree_prove``), the protocol
       model's latch invariant (``make model``) with its planted fault
       ``shared_and_exclusive_together`` (``make model-faults``), and the
       top-level tests ``latch_release_waiters``,
       ``leaf_edit_parent_split`` and ``count_add_race``
   * - Under the exclusive latch the split takes no node latches, so its
       accesses queue by op age behind lookups. At full load a split holds
       the latch about 190 cycles against one split per 240, the latch
       saturates, and the first release's failure returns.
     - missed target
     - Every access of a tree-latch holder is served ahead of unlatched
       ones, exclusive holders first.
     - ``make top-latency_mix`` and ``make top-latency_mix_one_tree``, with
       the tree latch waits in their phase breakdown. The model and the
       proofs have no timing.
   * - A structural change marked the tree (count, version, path cache)
       before it reserved. A failed reservation left the count raised
       forever, so no path was reused or cached again on that tree.
     - degraded until reset
     - Reserve first. Mark the tree just before the first write, and unmark
       on every exit after marking.
     - Protocol model check of an unchanged tree at NO_SPACE with its
       planted fault ``mark_before_reserve``, and the top-level tests
       ``no_space_recover`` and ``no_space_exclusive``
   * - A count-add to an evicted ancestor misses after the slot released
       its shared latch and retired. A later COUNT, or a split that rewrites
       that node, runs before the add is applied.
     - corruption
     - A missed count-add is held by its miss slot and applied first when
       the line fills. The shared latch is released, and the command
       retires, only once every count-add is applied.
     - Protocol model invariant of exact counts once every update has
       retired with its planted fault ``release_before_count_add``, and the
       top-level tests ``evicted_ancestor`` and ``count_add_race``
   * - A long scan of one tree holds a context bit in the limbo mask of
       every node freed in any tree, so limbo fills and every delete waits
       for the scan.
     - starvation
     - Masks take only contexts traversing the freed node's tree, and scans
       and set inputs never enter one. A delete reserves limbo only when it
       turns structural.
     - ``scan_beside_merges``, which prints the DELETE latency beside the
       scan and without it, since the interface specification gives no
       bound. The model has one tree and no limbo reservations.

Review of the split hold changes
--------------------------------

Three changes shorten the time a split holds its tree's exclusive latch: a
slot keeps the path of its own descent until a structural change writes one
of its nodes, a waiter is granted the tree latch in the cycle its holder
releases, and an insert's count-adds above its change go out during its
writes. Reviewers who had no part in them worked the first two, and then
the third, through the update engine's documents.

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An older slot is the last shared holder of a tree and finds its leaf
       full, while a younger slot already waits for the tree exclusive. With
       the grant in the release cycle the younger slot is granted before the
       older one asks again, and the older one waits out a whole split.
     - grant order
     - A holder that releases only to ask again counts as a waiter with its
       own age in the cycle of its release.
     - ``make formal`` (tree latch proof of age order, cover of the
       re-asking holder)
   * - The owner of the structural engine writes nodes of its own path, so
       the watch would clear the path it still needs for its count-adds and
       for the next level of a cascade.
     - none as built
     - The watch marks are read only at the tree read of an exclusive
       attempt and in the descent that follows it, before the slot owns
       the engine, and the path itself is never cleared.
     - Update engine unit test with the checker's own model of the watch
   * - The two changes were expected to save about 20 cycles a split, but a
       reused path still needs the tree read and the leaf read, and a path
       taken from pass one has no fills and is not watched.
     - performance
     - Measured instead of estimated. A resumed exclusive descent now
       stops at the first node that leads to its recorded child, and the
       structural engine skips the empty places of its write sequence,
       which brings the mean exclusive hold of a split from 56.5 to 49.3
       cycles on seed 1. The 70/30 run on full leaves still misses its
       target (see the known issues in the README).
     - ``latency_mix_full_leaves``
   * - An INSERT's split stops at level 1 of a tall tree whose level-2 node
       was evicted. The early count-add to that node misses, and its fill
       returns a read error in the middle of the split. The add is fetched
       again, so a node whose reads always fail holds the tree latch and
       the cache's count-add path without end.
     - hang on a failing memory
     - None in this round. The refetch on a failed fill predates the early
       count-adds, which only move it inside a split. It is listed in the
       README's known issues.
     - No test, because the update engine's unit testbench never misses a
       count-add and no top-level test makes a count-add's fill fail
       twice.

Review of the border register stages
------------------------------------

Five handshakes between units were moved behind a register so that the units
meet 400 MHz in layout: the front end's retire ready (a skid entry behind
the completion output register), the dispatcher's scan start (an output
register), the search pipeline's tree table read index, the update engine's
tree table change and the memory unit's node and limbo reserve answers. A
sixth plan, the node cache's request readies from an offer chosen a cycle
ahead, was reviewed and dropped after the first two findings below, so the
readies are as they were.
The cases below were worked cycle by cycle through the unit documents, the
signal table and latency budget of the microarchitecture document and the
ordering rules of the interface specification. The RTL was read only to
confirm a case. The latency figures come from ``make top-latency`` with seed
1 and from a copy of that test with one sample added, which is not in the
repository.

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An idle SEARCH of a height-four tree comes after an INSERT. The node
       cache keeps its offer on the update port while no port asks. The
       start handshake is in cycle T, the tree read is on the port in T+1,
       and the first node request shows in T+4, finds the offer elsewhere
       and is taken in T+5. The leaf result comes in T+37 and the whole
       command takes 48 cycles, while the latency budget gives 47. The same
       happens after a scan. A sample taken 20 cycles after an overwrite
       INSERT measured 48 with the registered offer and 47 without it.
     - document only (target met with no cycle to spare)
     - The registered offer was dropped, so a SEARCH after an INSERT is
       not delayed by it. A sample after an INSERT is still missing from
       ``latency``, which times SEARCHes that follow SEARCHes only.
     - ``latency`` (47 cycles without the offer)
   * - The readies of the three node ports still pass the slot-free term.
       The node cache document gives 1,317 ps from the flush set register
       to the ready ports, where the needs in the synthesis notes were
       1,038, 1,027 and 1,048 ps before the change. With the receivers'
       needs and the allowances unchanged, the spares become -685 ps
       (search), -445 ps (update) and -381 ps (scan), against -406, -155
       and -112 ps before. The slot-free term stood in front of the
       readies before the change as well, so the offer register takes the
       valids off the path but leaves its longest part.
     - target missed (by the documents' figures, no layout run)
     - The registered offer was dropped, because it gained nothing on the
       longest part. Choosing a cycle ahead whether the cache's own
       operations will take the slot, so that each ready is a flop gated by
       another flop, is the change that would help. It was not made, and
       the readies stay among the border signals that do not fit.
     - ``make borders``
   * - The README gives 46 cycles for the idle SEARCH and 22 from the cached
       leaf. With the tree read register in the search pipeline,
       ``make top-latency`` measures 47 and 23.
     - document only
     - Give the measured figures.
     - ``latency``
   * - The memory unit document's example sends a scan reserve in the cycle
       after a scan reserve, which the scan engine never does and its
       checker forbids.
     - document only
     - Use an update engine reserve in the next cycle for the example.
     - none yet
   * - A SEARCH start handshake comes in the cycle before an update
       engine's change step c, so its tree read is on the port in c and
       sees the table of c+1 without the change, as a read in c-1 did
       before. The change's first node write and its frees come in c+1 or
       later, and the node checks and the path cache's version compare
       handle them as before. A read loaded in c is on the port in c+1 and sees the
       change.
     - none as built
     - None needed.
     - ``root_change_lookups`` posts lookups around each root change, but
       no run records a read in the change cycle itself.
   * - A root collapse frees the old root while a restart's read, on the
       port in the change cycle, still returns it. The frees come in c+1 or
       later, and the restarting context is in ``search_mem_pass_active``
       for its whole pass, so the limbo mask keeps the old root until the
       pass ends.
     - none as built
     - None needed.
     - none yet
   * - A path write-back with the old version meets ``begin_change`` in one
       cycle. Whichever of the write and the clear wins, the path entry
       holds a version that the tree no longer has and is never used.
     - none as built
     - None needed.
     - none yet
   * - A completion waits in the skid entry while its ring is disabled and
       enabled again, or a flush is started. The ring's count only drops at
       the write response, so the enable is refused and ``STATUS.IDLE``
       stays low, which keeps the flush from starting.
     - none as built
     - None needed.
     - Front end unit test (held completion facing a flush and an enable)
   * - A scan start waits in the dispatcher's output stage when reset comes,
       or when a fatal cause halts the engine. Reset clears the stage with
       the contexts. The halt stops only the intake, so the start goes
       out and its command completes.
     - none as built
     - None needed.
     - Dispatcher unit test (reset with the stage full). The halt: none
       yet.
   * - The update engine takes the last free node in cycle t and the scan
       engine asks for one in t+1, or the other way round. The grant counts
       from the decision through the pending registers, so the second
       request is refused. A refused update slot sees the pool busy, because
       the quiet term includes the pending grants, and waits rather than
       completing NO_SPACE.
     - none as built
     - None needed.
     - Memory unit test (each engine takes the last node one cycle before
       the other asks)
   * - An update unreserve and an update reserve reach the allocator in one
       cycle. The reserve is decided without the returned nodes. The copy of
       ``mem_upd_pool_quiet`` taken in that cycle is low, since the returned
       reservation is still counted, so the slot waits for a quiet pool and
       asks again.
     - none as built
     - None needed.
     - Memory unit test (scan reserve beside an update unreserve). The
       update engine's side: none yet.

Review of the pool order
------------------------

An INSERT could complete NO_SPACE although an INSERT behind it in ring order
had taken the last free node, because the update engine decided NO_SPACE
against a quiet pool that did not count nodes taken by commands not yet
retired. The plan put the pool in retirement order in the dispatcher: a
registered bit from the memory unit tells whether at least 288 nodes are
available, and while it is low an INSERT runs alone among the commands that
take nodes. The cases below were worked through the plan, the interface
specification and the unit documents, before the RTL was written. The first
four changed the plan, and the built rule is the one in the dispatcher
document.

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One tree of height two, no free node. Ring 0 posts a DELETE whose
       merge frees a node and then an INSERT into a full leaf, and the
       DELETE's leaf read is slow. The INSERT runs alone, is refused while
       the pool is quiet and completes NO_SPACE, and then the DELETE frees
       its node and retires first. In retirement order the INSERT saw one
       free node.
     - wrong result
     - DELETEs join the rule. An INSERT, DELETE or set operation conflicts
       with every other of the three when either is a consumer that runs
       alone, so every older DELETE has retired before it starts.
     - ``pool_delete_before``
   * - The same with the INSERT first and its leaf read slow. The DELETE's
       freed node leaves limbo when the INSERT's first pass ends, and the
       INSERT takes it and completes OK, although the DELETE retires after
       it.
     - wrong result
     - As above. Holding limbo until the freeing DELETE retires would hang
       the quiet-pool wait instead.
     - ``pool_delete_after``
   * - A UNION reserves all but one node while two INSERTs of one ring wait
       behind it with the bit high. Once the UNION retires, the INSERTs run
       side by side and the younger one takes the last node first.
     - wrong result
     - An INSERT taken while a set operation is in flight runs alone.
     - ``pool_set_then_inserts``
   * - A set operation refused while a freed node waits in limbo completes
       NO_SPACE at once, since the scan engine does not wait for a quiet
       pool.
     - wrong result
     - The dispatcher offers a set operation to the scan engine only while
       a registered copy of the pool-quiet signal is high. Nothing else can
       reserve or free between its start and its reserve, since it runs
       alone.
     - ``pool_set_limbo``, ``no_space_set_order``
   * - A set operation runs alone whatever the pool size, so a long UNION
       holds up every INSERT and DELETE taken after it.
     - performance
     - None. The cost is in the interface specification and the README's
       known issues. A guarded reserve for set operations on a large pool
       would need its own rule for a refusal.
     - none
   * - Below 288 available nodes every INSERT runs its lookup and update
       alone, and the 70/30 target cannot hold there. An INSERT that
       overwrites still counts.
     - performance
     - None. The targets are measured on a large pool, and the cost is in
       the README's known issues. Moving the rule to the update start port
       would let the lookups overlap.
     - ``pool_threshold`` (outcomes only)
   * - The reference model accepted either outcome of a new-key INSERT or a
       set operation on a short pool, so no test could catch the cases
       above.
     - verification gap
     - The model follows the pool exactly through splits, forced leaf
       merges and small set operations and replays in retirement order,
       and the dispatcher's unit model, checker and formal harness carry
       the rule.
     - ``no_space_ring_order``, ``no_space_rings_order``, the pool tests,
       ``make unit-dispatch``, ``make formal``

Review of the earmarked pool order and the local latch mode
-----------------------------------------------------------

Running every INSERT alone below 288 available nodes made INSERTs on a short
pool run one at a time, and splits of one tree ran one at a time under its
exclusive latch. The plan replaced the first with nine-node earmarks in the
dispatcher, and the second with a local mode of the tree latch for leaf
splits whose parent has room. A reviewer with no part in the plans worked
the cases below through the requirements, the architecture, the interface
specification and the plans, without the RTL. The first case changed the
plan and the specification. The second was already handled by the RTL, and
a checker assertion now holds it.

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - No node is free. Ring 1 posts a long SCAN and then DELETEs that merge
       and collapse small trees, so they free ten nodes while they wait to
       retire behind the SCAN. An INSERT into a full leaf, taken later on
       ring 0, is earmarked on those ten nodes, completes OK and retires
       first. In retirement order no node was free for it.
     - wrong result
     - A DELETE that is let go holds a nine-node earmark until it retires,
       so the compare never credits a node that an unretired DELETE gave
       back.
     - ``pool_delete_unretired``, the pipeline model's pool run (``make
       model``)
   * - Two earmarks dropped in one cycle (an update result and the
       retirement of an INSERT whose lookup failed), or a let-go of a
       context in the cycle it retires, would leave the mark count one
       high for good, and after enough such leaks every INSERT would run
       alone.
     - performance
     - The count has a drop term for update results and one for
       retirements, and a retiring context is never let go. The checker
       asserts that the count equals the number of marked contexts.
     - ``pool_mark_leak``, the dispatcher checker
   * - The structural engine still takes one change at a time, so the local
       mode can only shorten the time a tree spends outside the shared mode
       from about 49 to about 38 cycles per split. The plan gives no
       estimate that this meets 600 cycles.
     - performance
     - None in the plan. The measured figures are in the README.
     - ``latency_mix_full_leaves``, ``latency_mix_full_leaves_four_trees``

Search pipeline
===============

``fx_search`` walks B+trees for SEARCH, MIN, MAX, SUCC, PRED and COUNT, and
for the first pass (lookup) of INSERT and DELETE. It
keeps the descent state of all 32 contexts and shares
one node port to the cache between them, so a context that waits for its node
costs nothing while the others issue. Each access goes round a loop of eight
stages, and the loop takes a new access in every cycle from whichever context
is ready.

The unit is split into these files:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_search_pkg.sv``
     - Stage records, context record and the select modes
   * - ``fx_search.sv``
     - Context registers, command register files, arbitration, request
       register and result
   * - ``fx_search_tree_read.sv``
     - Tree table port, with its register, and the reads in flight
   * - ``fx_search_start.sv``
     - First node of a pass, from the tree table and path cache
   * - ``fx_search_publish.sv``
     - Path write-back, with a register file per cached level
   * - ``fx_search_pass.sv``
     - Pass one paths of INSERT and DELETE for the update engine
   * - ``fx_search_arbiter.sv``
     - Age matrix with oldest-first grants for accesses and for results
   * - ``fx_search_compare.sv``
     - 30 key compares and the header checks
   * - ``fx_search_select.sv``
     - Two select stages, rank sum and the decision for the context

Context state
-------------

Only the fields that arbitration, the result register or a decision on every
context needs at once are kept in flops. Fields that are read for one context
at a known time are kept in one-read one-write register files behind
``fx_ram_1r1w``, 32 words deep, and the start's copy of the cached path is
not kept at all.

.. list-table::
   :header-rows: 1

   * - Field
     - Kept in
     - Read
   * - state, tree, node id, level, select mode, PRED alternative, COUNT
       flags and total, failed check count, structure version and busy bit
       at the start, visited levels
     - flops
     - by arbitration, restart, tally and path write-back, and the tree by
       the memory unit's limbo for every context at once
   * - status, result key and value of a finished context
     - flops
     - by the result register, oldest first
   * - opcode, key, upper key
     - two register files with the same contents, written at the start
     - one in the cycle before the tree table entry arrives, the other in the
       cycle the cache accepts an access
   * - id and fences of the node visited at levels 0, 1 and 2
     - one register file per level, written by the second select stage
     - by the path write-back
   * - id and chosen entry of every level of an INSERT or DELETE lookup,
       with the pass's version, change flag, root start and root level
     - one register file of 256 rows (context and level), written by the
       second select stage
     - by the update engine, after the lookup
   * - descent key
     - not kept
     - made from the command in the cycle after the access is accepted

The descent key is the key for SEARCH, SUCC and the lookups of INSERT and
DELETE, the key minus one for PRED and for the second descent of COUNT, and
the upper key for the first descent of COUNT. The root of the tree is not
kept either. The second descent of COUNT reads it from the tree table again.

The result fields stay in flops because four events write them (a leaf
result, the end of a COUNT, a start that needs no node access and a failed
fill), and two of them can fall in one cycle for different contexts. A
register file has one write port. The PRED alternative (35 bits) stays in
flops as well, because the RAM wrapper builds an array of 4,096 bits or less
from flops anyway.

``make synth-search`` gives the unit 18,184 registers and 20 register file
macros (18 of 32x46 and two of 128x64), with a worst setup slack of +117 ps
at 400 MHz, in the second select stage. The key decrement after the command
register file is a prefix OR in six steps (``fx_key_decrement`` in
``fx_search_pkg.sv``), because a plain ``- 1`` came out of synthesis as a
64-bit ripple chain that left 39 ps of the cycle. Key order is tested the
same way (``fx_key_less``), as a tree of less and equal flags over ever
wider bit groups, in the compare stage and at the start of a descent. The
plain ``<`` and ``<=`` were ripple chains too, and they were the longest
paths behind the node response and tree table ports. The COUNT total is
added with the same prefix adder as the rank sums, and subtracted as the
complement of the complement's sum.

Loop of one level
-----------------

Take a request accepted by the cache in cycle ``t``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``t-1``
     - Arbitration picks the oldest ready context and loads the request
       register.
   * - ``t`` to ``t+3``
     - The cache pipeline. The context's fields (level, mode, node id,
       tree) move along a shift register beside it. The command register file
       is read in cycle ``t``, and in ``t+1`` the descent key is formed and
       joins them.
   * - ``t+4``
     - The response arrives. The compare stage tests every entry against the
       key and checks the header, and registers the result with the node's
       entries.
   * - ``t+5``
     - First select stage: each group of five entries gives its candidate for
       the selected entry, its right and left neighbours and a rank partial
       sum.
   * - ``t+6``
     - Second select stage: the groups are combined and the context register
       is written with the next node id, or the result.
   * - ``t+7``
     - The context is ready again and arbitration can issue it.

A key-directed access computes ``c_i = (i < fill) && (key_i <= K)``, with
``c_0`` forced in an internal node. Keys increase within a node, so ``c`` is a
run of ones from entry 0 and the selected entry ``s`` is where the run ends.
We therefore select with the one-hot vector ``c_i && !c_{i+1}``, and its
neighbours with the same vector shifted by one entry, which keeps each select
stage to an AND-OR tree. MIN and MAX use the same datapath with ``c`` set to
entry 0 only, or to every used entry. The checker asserts that ``c`` is always
a run, which also catches a node whose keys do not increase.

The rank of an internal node is the sum of the child counts of entries 0 to
``s-1``, and the mask of entry ``i`` is ``c_{i+1}``. The first select stage
adds five counts per group and the second adds the six group sums. Each stage
reduces its counts to two with carry-save steps and adds the pair with a
Kogge-Stone prefix adder (``fx_count_compress`` and ``fx_count_add`` in
``fx_search_pkg.sv``). We build the adder by hand because synthesis makes a
plain ``+`` a ripple chain, and five or six counts in a row then left under
50 ps of the cycle. The sum is added to the context's total one cycle later,
outside the loop, so the adders never hold up the next access.

Starts and latency
------------------

A start loads the tree table port register in the cycle of its handshake,
so the read index reaches the cache one cycle later and the entry arrives
three cycles after the handshake. That cycle decides the first node: the
root at level ``height-1``, or for SEARCH the lowest cached path level whose
fences hold the key when the path entry's version equals the tree's version
and the tree's busy count is zero. The lookups of INSERT and DELETE use the path
cache in the same way. Commands that need no node access (an empty tree,
PRED of key 0, COUNT with ``key > upper_key``) finish in that cycle.

The tree table port takes one read per cycle. A path write-back has the port
first, then a restart (the lowest context number first), then a start, so
``search_disp_start_ready`` is low in a cycle in which a write-back or a
restart loads the port register. The read index and its valid leave that
register, because the choice waits on ``disp_search_start_valid`` and left
the cache too little of the cycle. The checker asserts that every start
handshake is followed in the next cycle by a read of its tree, and that
every read was asked for by a start, a restart or a write-back.

With no other traffic, the first request is accepted four cycles after the
start handshake and a leaf result goes from the second select stage straight
into the result register, so a depth-four lookup from the root takes 36
cycles from the start handshake to ``search_disp_result_valid``, four levels
of eight cycles and four for the port register, the tree read and the
request register. ``make unit-search`` measures exactly 36, and 12 for a
lookup that starts at a cached leaf. The second descent of COUNT reads the
tree table again, which adds four cycles to a COUNT with a lower bound
above 0.

Each context shows ``search_mem_pass_active`` from its start until it is
done, with its tree on ``search_mem_pass_tree``, so the memory unit keeps a
freed node in limbo only for contexts in a pass of the node's own tree.

A leaf result of SEARCH, INSERT or DELETE writes its path back to the path
cache. The levels the pass visited come from the level register files, and
the levels above its first node are read again from the path cache, which
holds nodes of the same structure version whenever the write-back can be
accepted. A cached level whose version differs from the tree's is written
back as not valid. The write-back asks for the port in the cycle after the
leaf result, its read reaches the cache one cycle later, and the path
reaches ``search_cache_path_write_valid`` five cycles after the leaf
result.

The cache drops a path write that meets a tree read in the same cycle. A
leaf result whose tree read would fall in the cycle of the previous
write-back therefore publishes nothing, which happens when two leaf results
are exactly three cycles apart. Without this rule, lookups that finish every
three cycles would lose every write-back. Starts and restarts may still meet
a write-back, as before. The checker asserts that a write-back never meets
the tree read of another one.

Results leave through a single register. Contexts that finished while the
register was full wait in the done state and are sent oldest first, ahead of
new leaf results.

Pass one paths
--------------

The update engine reuses the path of an INSERT or DELETE lookup when no
structure change can have moved it. ``fx_search_pass`` keeps that path in
one register file with a row per context and level (256 rows of 58 bits,
two 128x64 register file macros). The second select stage writes a row for
each node of the lookup that passes its checks and descends or ends at the
leaf, so a restart simply writes the rows again from its new root.

.. list-table::
   :header-rows: 1

   * - Row field
     - Bits
     - Meaning
   * - ``version``
     - 16
     - structure version at the pass's last tree table read
   * - ``busy``
     - 1
     - a change was in progress at that read
   * - ``rooted``
     - 1
     - the pass began at the root level and has taken no right step
   * - ``top``
     - 3
     - level of the root at that read
   * - ``id``
     - 32
     - node visited at this level
   * - ``index``
     - 5
     - entry chosen in it (not used at the leaf)

A pass that starts at the top level of the cached path counts as rooted,
because that cached node is the root whenever the path cache entry is usable.
A start at a lower cached level does not. A right step clears ``rooted``,
because the parent's chosen entry then names another node. The context's
bit on ``search_upd_pass_valid`` is set when the leaf row is written and
cleared at the context's next start. The rows are not reset, so the update
engine reads none of a context whose bit is clear. It reads one row per
cycle on ``upd_search_pass_read_valid`` with a context and level, and the
row arrives on ``search_upd_pass_level`` a cycle later. The rows of a context
stay in place until its next start, which the dispatcher gives only after
the op has retired.

The table adds 160 registers to the unit, counted from the RTL (the root
start bit and root level in each context record, and the valid bit of each
context), and the two macros to the 18 of the last ``make synth-search``.

The checker notes the start of every pass and its right steps on its own,
apart from the context flags, and asserts that a leaf row claiming a root
start came from a pass that began at the tree table's root id and took no
right step, with the version, change flag and root level that the pass read.

Commands
--------

.. list-table::
   :header-rows: 1

   * - Command
     - Descent key
     - At the leaf
   * - SEARCH ``K``, and the lookup of INSERT ``K`` or DELETE ``K``
     - ``K``
     - OK with the value if an entry equals ``K``, else NOT_FOUND with value
       0. The key is ``K`` and ``changed`` is 0. The path is written back.
   * - MIN, MAX
     - none, entry 0 or the last entry at every level
     - the selected entry
   * - SUCC ``K``
     - ``K``
     - entry ``s+1``, or entry 0 of the right neighbour when ``s+1`` is past
       the fill
   * - PRED ``K``
     - ``K-1``
     - entry ``s``, or the last entry below the deepest left alternative
   * - COUNT ``lo`` to ``hi``
     - ``hi``, then ``lo-1``
     - the number of entries not above the key

PRED records, at every internal level where ``s > 0``, child ``s-1`` and its
level. When the leaf has no entry below the key, the context descends again
from the deepest such child, taking the last entry at every level. For
example, with leaves ``[10 20]`` and ``[40 50]`` and a fence of 30 between
them, PRED 35 reaches the second leaf with no entry at or below 34 and then
returns 20 from the first.

COUNT runs the descent for ``hi`` and adds, then the descent for ``lo-1``
and subtracts, so the total is ``rank_le(hi) - rank_lt(lo)``. The second
descent is skipped for ``lo`` of 0. The full key range reads the root
header's count in one access.

A right step leaves a node whose keys all lie below the descent key. PRED
therefore records that node, at its own level, as its alternative, and
COUNT adds the node's subtree count to its total. In the example above, with
the parent's entry of the second leaf missing and the first leaf's high
fence at 30, PRED 35 descends into the first leaf, steps right, finds no
entry at or below 34 and returns 20 from the node it stepped from. SUCC
needs nothing more, because it only looks to the right. MIN and MAX never
compare a key, so they never step right.

Special cases
-------------

An access whose header names another tree or level, is dead, or has a low
fence above the key restarts the command from the tree table. A key at or
above the high fence follows the right link at the same level, or restarts
when there is none. Both happen only while a writer changes the tree, so
only SEARCH and the lookups of INSERT and DELETE can see them, because other
writers of the tree may run beside a point op on another key. The checker
asserts that the tree readers never restart or move right, because the
dispatcher keeps writers away from them.
A restart re-runs the whole command, which keeps the PRED alternative and
the COUNT total consistent.

Only a tree that breaks the hand-in rules can fail the checks over and over,
for example one whose root id belongs to another tree. Each context counts
its failed checks from the start of its command (a right-link move is not
one), and the 64th (``RestartLimit``) completes the command with MEM_ERROR,
key 0 and value 0, from the second select stage and through the usual result
path. The command publishes no path, and the pipeline writes no node in any
case. A one-cycle pulse (``tree_fault_q``) is raised for each command that
gives up, for the front end's ``STATUS.TREE_FAULT`` bit. For example, a
SEARCH whose root id names another tree reads the tree table 64 times, and
with no other traffic it completes 768 cycles after its start, 64 passes of
12 cycles (``make unit-search``).
The checker counts the failed checks per context on its own and asserts that
every one below the limit restarts, that the 64th gives up, and that a
give-up is a MEM_ERROR result with one pulse. It prints the largest count of
the run.

``RspRetry`` puts the context back among the ready ones. ``RspParked`` parks
it until its bit appears on ``cache_wake``, and it then issues the same
access again. A wake with ``error`` completes every woken context with
MEM_ERROR, key 0 and value 0. A wake may name a context that parks in the
same cycle. The wake test reads the context's state register and the
response's outcome directly, not the state after the other events of the
cycle, because nothing else can touch a parked context and the longer chain
sat behind both the tree table and the node ports. The checker asserts that
a parked context leaves that state only on a wake, and that every selected
node belongs to a context whose access is in flight.

Testbench
---------

The unit testbench builds its own trees (heights 0 to 5, fills of 15 to 30
below the root, exact counts, fences placed anywhere between neighbouring
leaf keys) and keeps a reference map per tree. Expected results come from
that map alone, and the random mix includes the lookups of INSERT and DELETE
with the same expected result as SEARCH. The tree images do not change, so
the lookups see a fixed map. The cache model answers four cycles after each accepted
request, parks, retries and stalls at random, wakes parked contexts after up
to 40 cycles and can fail a fill. Directed parts measure the latency and the
port use with 32 contexts, start from a cached path and check that stale or
busy entries are ignored, check that the lookups of INSERT and DELETE start
from the cached leaf and write their path back, and make a node dead, raise a fence or change a
level for one access to force a restart, as well as route a key one node to
the left to force a right move. The random phases print the largest count of
failed checks in one pass. Leftmost and rightmost nodes hold 0, all ones,
``INT64_MIN``, ``INT64_MAX`` or a random value in the fence whose infinity
flag is set.

Three link phases each remove one parent entry, at level 1 of a
height-three tree and at levels 1 and 2 of a height-four tree, and add its
child count to the entry before it, so that child is reached only by its
left neighbour's right link. Each sends PRED of the first key past the link
alone and after a SEARCH of that leaf, a COUNT across it, and then a random
mix weighted to keys at the link. Every result must match the reference map
and no command may give up. Tree readers step right here, so these phases
clear the checker's ``hand_in_rules_kept`` bit too.

The last phase hands in trees that break the rules: a root id of another tree
of the same height, a leaf whose level does not match, a leaf with a lowered
high fence (its upper keys move right and fail the neighbour's low fence) and
a leaf with a raised low fence. A model of the node checks walks the tree
image for every command as the specification describes the descent, and a
command that fails a check there is expected to complete MEM_ERROR after 64
passes, which read the tree table 64 times (128 times for a COUNT whose
second descent fails). The
other commands, on these trees and on the well-formed ones, are expected to
return the reference map's result, and the number of give-up pulses must
equal the number of commands the model predicts. Tree readers restart in this
phase, so the testbench clears the checker's ``hand_in_rules_kept`` bit for
it, which turns off the assertion that they never do.

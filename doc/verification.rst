Forssa-IDX verification
=======================

The top-level testbench drives the block only through its ports. Register
accesses go through an AXI4-Lite driver, and every memory transaction of the
manager port is answered by a memory model that holds host memory in a sparse
array. Software is played by one ring agent per ring, which writes
descriptors into ring memory, rings the doorbell, picks up completions by
their phase bit and hands completion slots back through ``CQ_HEAD``. Trees are
written into the node pool by a tree builder and handed in through the tree
table registers while the engine is idle, and the pool and free-list
registers are written only then as well. Expected results come only from a
transaction-level reference model, so no value is taken from the design.

The testbench is written in plain SystemVerilog classes (no UVM) and lives in
``dv/tb``. ``dv/tb/tb.f`` lists its files, the top is ``tb_fx_top`` and the
test is chosen with ``+TEST=<name>``. The design's file list and the macro
list go in front of it. A run passes when the simulator exits with 0 and the
log holds a line that starts with ``PASSED``.

Components
----------

.. list-table::
   :header-rows: 1

   * - Class
     - File
     - Role
   * - ``fx_axi_mem``
     - ``fx_axi_mem.sv``
     - AXI4 subordinate and host memory, checks of the AXI rules and the ID
       table, error injection, bandwidth counters
   * - ``fx_axil_driver``
     - ``fx_axil_driver.sv``
     - Register reads and writes, one at a time, response checked
   * - ``fx_ring_agent``
     - ``fx_ring_agent.sv``
     - Ring set-up, posting, doorbells, completion pick-up, ``CQ_HEAD``
       return, optional hold of ``CQ_HEAD``
   * - ``fx_tree_builder``
     - ``fx_tree_builder.sv``
     - Well-formed trees of a chosen height, fill and key pattern
   * - ``fx_ref_model``
     - ``fx_ref_model.sv``
     - One ordered map per tree, command table, decode and key composition,
       and in ``fx_image_walker`` and ``fx_merge`` the reads of trees that
       break the hand-in rules and the serial merge over them
   * - ``fx_scoreboard``
     - ``fx_scoreboard.sv``
     - Per-completion checks in ring order and result replay in CSN order
   * - ``fx_tree_checker``
     - ``fx_tree_checker.sv``
     - Walk of a tree's memory image after a flush
   * - ``fx_env``, tests
     - ``fx_env.sv``, ``fx_tests.sv``
     - Reset, configuration, traffic, the final verdict
   * - ``fx_perf_log``, target tests
     - ``fx_perf_log.sv``, ``fx_tests_perf.sv``
     - Command timelines and node port waits from ``fx_perf_monitor``, the
       target tests and ``cache_port_saturation``
   * - ``fx_border_log``, ``fx_border_watch``
     - ``fx_tests_timing.sv``, ``fx_border_watch.sv``
     - Count of victims that enter the write-back register beside a miss
       shown before them, for ``miss_beside_victim``. The watch is bound into
       ``fx_top`` and is left out of the netlist build.

Memory model
~~~~~~~~~~~~

Host memory is kept as 32-byte beats in an associative array, so the pool can
be spread over a large address range at no cost. Every read burst waits a
configurable latency (4 cycles plus up to 3 of jitter by default, 60 cycles
without jitter in the bandwidth test). Read beats of ready bursts are picked
at random across IDs, so beats interleave and bursts on different IDs finish
out of order, while one ID keeps its order. Interleaving can be switched off.
Each channel has its own throttle in percent: ``arready``, ``awready`` and
``wready`` are dropped at random, and ``rvalid`` and ``bvalid`` are held back
at random. Write data may arrive ahead of its address.
AW, W and B can also stall in bursts: with ``write_stall_max`` set, each of
them starts a stall of 1 to ``write_stall_max`` cycles with a chance of
``write_stall_permille`` per thousand in every cycle it is not stalled.
A test can also give one 512-byte block its own read latency
(``set_block_latency``). A burst that starts in that block then waits exactly
that many cycles, with no jitter, so a test can hold back the read of one
node while every other read answers quickly.

The model checks on every burst:

- ``arsize``/``awsize`` 5, INCR, cache ``0011``, prot 0, beat-aligned address
  and no 4 KiB crossing.
- The ID against the ID table of the interface specification. Node reads and
  writes are 16 beats, 512-byte aligned and inside the pool. Descriptor
  fetches of ring ``n`` use ID ``32 + n``, carry whole descriptors and stay
  inside ring ``n``'s submission ring. Completion writes of ring ``n`` use ID
  ``40 + n``, are one beat with a full strobe and fall inside ring ``n``'s
  completion ring. IDs that the table does not give to a direction are errors.
- A stalled request keeps ``valid`` and its payload until it is taken.
- ``wlast`` is set exactly on the last beat of a burst.
- ``rready`` and ``bready`` are low while ``rst_n`` is low. Every outstanding
  transaction is dropped at reset, since the memory path is reset together with
  the block.

Errors are injected as ``SLVERR`` for an address range and a transaction
kind (node read, descriptor fetch, completion write, node write), or for the
n-th read of one node id. The model counts the reads of every node id, so a
test can tell whether an error reached the read it was meant for. It also
keeps the cycle of the last request of each kind, every node write with its
cycle, and the transactions that each reset dropped.

Ring agent
~~~~~~~~~~

The agent keeps absolute counts of posted, consumed and released entries. It
posts a random batch of up to ``max_batch`` descriptors and writes ``SQ_TAIL``
once per batch, so doorbells land at varying offsets. A slot is reused only
after its completion has been seen, which keeps at most ``2^SQ_SIZE - 1``
descriptors posted. Completions are found by their phase bit and returned in
batches through ``CQ_HEAD``. With ``hold_cq`` set the agent keeps reading its
completion ring but returns nothing, so the ring fills.

The agent also watches the completion writes on the port. Each one must go to
the next slot in order, and it must never land on an entry that software has
not yet returned.

Reference model and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each tree is an associative array of keys to values. ``first`` and ``last``
give MIN and MAX. SUCC, PRED and COUNT use a binary search over a sorted copy
of the keys, because in one of our simulators ``next`` and ``prev`` do not
search from an index that is not in the array. The self-test checks all of
them against a walk and against a brute-force list. INSERT and DELETE are
modelled as well.

Which commands exist in the build is decided in one place,
``fx_ref_model::engine_present``, and every other opcode is expected to
complete INVALID. All twelve commands are in the build and the model predicts
all of them.

SCAN returns up to ``max_count`` pairs of ``key`` to ``upper_key`` in key
order, with the last key and the pair count as its result. Every scan writes
into a buffer of its own that the environment fills with an address-dependent
guard pattern before posting, including 32 bytes below it. Once the engine is
idle, every byte of the pairs must equal the model's, and every guard byte
past them and below the buffer must be unchanged. The memory model also checks
at each write (ID 49) that the strobed bytes fall inside a registered buffer.
A scan whose pairs reach an address range set to fail must complete
MEM_ERROR, and then its pair bytes may hold either the pair or the guard.

UNION, INTERSECT and DIFFERENCE build the output map in the model, taking the
value of ``tree_a`` on a tie. A non-empty output gives OUTPUT_NOT_EMPTY. An
empty result leaves the output unchanged and its CSN where it was. Output
trees are added to the trees the tree checker walks.

Node read errors of scans and set operations are predicted by the serial
merge of the interface specification (section Read errors in scans and set
operations). The scoreboard takes the keys of each input from the model and
the failing nodes from the builder's image. A failing node on the descent
(to the leaf of the scan's first key, or down the leftmost path of a set
operation input) makes the input unavailable from its first entry, and a
failing leaf from its first entry, while a leaf left of a scan's start and
an internal node off the descent are never read. The command must complete
MEM_ERROR exactly when a step of the merge looks at an input where it is
unavailable, with key and value 0 and unchanged CSNs, and must otherwise
complete as if no error existed.

Trees handed in against the rules can also be read as the engine reads
them. A test saves the image of such a tree after breaking it, and the model
then reads each SCAN or set operation input from the saved image with the
node checks of the interface specification: tree id, expected level, dead
flag, fill 1 to 30 and ordered fences on every node, the start key within
the fences on the descent, the fence chain along right links and increasing
keys within the fences. Nodes that the test sets to answer with an error
response make the input unavailable in the same way, and the model notes
whether a check or an error response did it. The input ends at a leaf with the plus-infinity flag
and becomes unavailable at the first entry that a failed check hides. The
same serial merge then gives the result or MEM_ERROR, and a set operation
that succeeds fills its output in the model from the inputs as read. A test
can also mark a command whose descent must give up, which must then complete
MEM_ERROR with key and value 0 and unchanged CSNs, or one that may either give
up so or complete as the model gives it.

NO_SPACE is predicted from what the test knows of the pool. By default the
pool is large and NO_SPACE is a mismatch. A test can give the model the exact
number of free nodes and the builder's image of a tree, and then an INSERT of
a new key needs one node per full node from the leaf up, plus one for a new
root when the root is full. A set operation fails when the free nodes are
fewer than the smallest tree of its result, and succeeds when they cover the
largest well-formed tree of its input bound. Between the two, and everywhere
in a test that sets ``tight`` (pool near exhaustion with commands in flight),
both outcomes are accepted and the completion decides which one the model
applies. The run prints how many completions were settled this way.

With ``exact_pool`` set, the model follows its own copy of each tree's shape
through splits. It splits a full node 16 to 15 and puts a new root above a
full root. Because the engine may place the split one entry apart, both
halves are marked unsure, and the need of a later INSERT whose path meets an
unsure node is unknown, which again accepts both outcomes. A set operation
whose result has fewer than 30 keys can only build a root leaf, so it needs
exactly one node, and one of 31 to 44 keys can only build two leaves under a
root, which is three nodes. For other counts the specification leaves the
output's shape open, and a test may give the model the node count it
measured on an earlier output of the same count (``set_nodes``). The test
gives the free count from ``POOL_SIZE`` and ``BUMP`` as it wrote them, with
the free stack empty after reset and limbo empty, and the model takes each
completed command's nodes from it in the replay order.

A DELETE is applied to the followed shape too. A leaf that keeps at least 15
keys frees nothing. A leaf left with 14 keys whose every neighbour under the
same parent holds exactly 15 can only merge with one, so the model merges
them and gives one node back to the free count when the DELETE replays.
Where a neighbour holds more, the engine may borrow instead, and where the
parent would fall below its minimum or a node on the path is unsure, the
model drops the shape and the exact count, and from then on accepts either
outcome as with ``tight``. The self-test checks a forced merge, two DELETEs
that may borrow and the set operation needs.

The scoreboard takes completions from each ring in ring order and checks right
away:

- The tag and opcode are those of the oldest posted descriptor of the ring,
  which also proves ring order.
- Bits 6:5 are zero and ``replaced`` is only set by INSERT. The agent finds
  entries by the phase of the pass, so a wrong phase leaves an entry unseen,
  which the order check of the completion writes or the watchdog reports.
- INVALID is reported exactly for the INVALID cases, with key, value and all
  CSNs zero.
- Every command on a tree marked faulty (handed in against the rules) must
  complete MEM_ERROR with key and value 0 and unchanged CSNs, and the model
  leaves its trees alone.
- ``csn_b`` and ``csn_out`` are zero outside set operations, and the CSNs of
  one ring on one tree never fall.

Key composition is worked out from the ring's four result registers. The
scoreboard fills them from the completions of the same ring in ring order,
each of which is itself checked, and clears them when the ring is enabled.

Results are checked by replay at every drain point. Each completion is placed
on the queue of every tree it names, sorted by the CSN it reported there with
the writer of a CSN ahead of its readers. A command runs against the model
once it heads the queue of each of its trees, where readers of one CSN may go
in any order. A reader must report the CSN that the model has reached, and a
writer must raise it by exactly one. A DELETE that finds nothing counts as a
reader, and so does a set operation on an output it left unchanged. When no
command can run, the CSNs of two trees disagree on the order, which is
reported as a mismatch before the oldest command is forced through.

With ``retire_order`` set, the replay also keeps ring order, because commands
of one ring retire in ring order and retirement is the linearization point.
Only the oldest command of each ring left to replay may run, under the same
CSN rules. When several ring heads could run, one that takes no node, or
fails while the model's pool is short, goes first, then one that takes nodes
the pool holds. A failure stays a failure while the pool only shrinks, so
when every node-taking command needs the same number of nodes and nothing is
freed, this finds a serial order whenever one exists. When no head can run,
the oldest is reported and forced through. The self-test feeds this replay
outcomes that fit a serial order and outcomes that do not.

Tree builder and hand-in
~~~~~~~~~~~~~~~~~~~~~~~~

The builder writes a tree straight into the pool and into the model, and the
environment hands it in while the engine is idle. It writes ``BUMP`` past the
builder's highest id (never lower than the value it reads) and then the
tree's root and height through ``TREE_CMD``. Only the trees built since the
last hand-in go in, because any other tree may have been changed by the
engine and its build-time image is stale.

Node ids come either in order or at random from the first 65,536 (16,384 in
the bandwidth test). Once the rings have run, the engine may have taken ids
from ``BUMP``, so every build first waits for ``STATUS.IDLE``, reads
``BUMP`` and keeps off every id from the builder's own highest id up to it.
Ids in order then continue from ``BUMP``, and random ids skip that range.
An id the builder has used once is never taken again, so ids that the engine
has freed or still holds in a tree are safe as well.
For example, after a merge and a root split the engine may hold ids 1 and 4
while ``BUMP`` reads 5, and the next tree built in order starts at id 5.

Tree checker
~~~~~~~~~~~~

The tree checker flushes the cache through ``CTRL.FLUSH`` while the engine is
idle, reads each tree's root and height from the tree table and ``BUMP``, and
walks the image from the root. It checks the rules of the node format: keys
increase strictly within the fences, entry keys match the children's low fences and
the children's high fences follow, all leaves are at level 0 and the root at
``height - 1``, every non-root node holds at least 15 entries, subtree and
child counts are exact, right links chain each level, each node is reached
once and lies below ``BUMP``, and the tree id and reserved header bytes are
right. The keys and values found must equal the model's map.

With ``balance`` set, the checker also accounts for the pool after the flush.
It walks every one of the 64 roots in the tree table and reads the whole free
stack, which the flush has spilled, from the free-list region as 32-bit ids
from ``FREE_LIST_BASE``. The reachable nodes plus ``LIMBO_COUNT``, plus
``STACK_DEPTH``, plus ``POOL_SIZE - BUMP`` must equal ``POOL_SIZE``. No node
may be reached twice, and every id on the stack must lie below ``BUMP``,
appear once and not be reachable. Tests that use the balance build their
trees on ids in order, so every id below ``BUMP`` belongs to a tree.
The interface specification does not give the layout of the free-list
region, and the one used here is taken from the section Free stack of the
memory unit document (Memory unit).

Tests
-----

Every test ends with a replay of all completions and fails when any check
failed or when fewer commands than its minimum were checked. A watchdog stops
a run after 4,000,000 cycles (``+MAX_CYCLES``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it does and checks
   * - ``smoke``
     - 24 SEARCHes on a height-2 tree from ring 0, hits and misses.
   * - ``lookup_random``
     - 14 trees of heights 0 to 4 with random fill and key patterns and one
       tree of height 5, random ring sizes (including 4,096-entry rings) and
       unaligned ring bases. Random SEARCH, PRED, SUCC, MIN, MAX and COUNT
       from all eight rings, 15% with result registers and composition.
       Sixteen phases of 1,000 commands, each with new backpressure (every
       third phase without), read latency, jitter and interleaving. The tree
       checker runs after every phase.
   * - ``update_random``
     - Four trees (empty, one leaf, heights 2 and 3) under random INSERT,
       DELETE and lookups from all rings, 10% with composition. Even phases
       grow the trees (35% INSERT, a quarter of them of new random keys),
       odd phases shrink them (65% DELETE, mostly of existing keys). Eight phases of
       1,000 commands, with the tree checker after each and ``TREE_CSN``
       compared with the model at the end.
   * - ``lookup_miss``
     - 8,000 random lookups on a height-5 tree at minimum fill and a
       height-4 tree of about 4,000 nodes, so most of them miss the node
       cache. Read latency up to 40 cycles with 60 cycles of jitter, throttled
       channels and interleaving on and off.
   * - ``edges``
     - SEARCH, PRED, SUCC and COUNT at keys 0, 1, all ones, below the minimum,
       above the maximum and at both ends, COUNT with ``key > upper_key`` and
       over the full range, on trees that hold keys 0 and all ones and on
       trees that do not.
   * - ``empty_single``
     - An empty tree, single-leaf trees of 1, 2 and 30 keys, a tree that was
       never handed in. Every lookup kind from all rings.
   * - ``chained``
     - Walks through a tree of MIN followed by SUCCs that each take their key
       from the result register the one before wrote, so each command waits
       on an owed register. Random composition (source register, half, offsets
       and widths) from all rings.
   * - ``invalid``
     - Unknown opcodes, any opcode not in the build, ``tree_a`` of 64 and
       above, composition fields with a width of 0 or above 64 or with
       ``s + w`` or ``d + w`` above 64, disabled fields full of junk, and set
       operations whose output is one of their inputs. Many INVALID commands
       write a result register, which must then read zero.
   * - ``cq_full``
     - Ring 0 has an 8-entry completion ring that is never returned and 40
       posted commands. The other rings must finish 1,260 commands. Ring 0
       must write exactly 8 completions, and returning the slots completes
       the rest.
   * - ``two_blocked``
     - Rings 0 and 1 have 4-entry completion rings held full and 20 posted
       descriptors each. Ring 2 must still complete 400 commands.
   * - ``fetch_error``
     - A descriptor slot of ring 3 answers ``SLVERR``. Ring 3 must stop with
       ``FETCH_ERROR``, ``SQ_HEAD`` at or before the failed slot, exactly the
       descriptors before ``SQ_HEAD`` completed, ``INT_STATUS`` bit 11 and
       ``irq``. The other rings finish. Re-enabling the ring clears the error
       and it runs again.
   * - ``node_error``
     - A leaf and an unrelated internal node answer ``SLVERR``. SEARCHes whose
       path passes either node must complete MEM_ERROR, the others succeed.
       Once the error is gone, the same keys are found.
   * - ``reset``
     - Reset while all rings run. The register port must be quiet through the
       synchronizer and must take a read presented in the first cycle after
       the release. Afterwards all 64 trees read empty in the tree table and
       through MIN and SEARCH, registers hold their reset values, and rebuilt
       trees work.
   * - ``interrupts``
     - ``INT_STATUS`` completion bits of the rings that ran, ``INT_ENABLE``
       masking, write-one-to-clear and ``irq`` following the enabled bits.
   * - ``registers``
     - ``ID``, reset values, address bits that read zero, byte strobes,
       unmapped offsets, read-only registers, tree table staging and version,
       ring pointers after traffic. A ring with ``SQ_SIZE`` 13 must not
       fetch. With a node read held for 3,000 cycles, BUMP, STACK_DEPTH and
       TREE_CMD writes must set ``REG_REJECT`` and change nothing.
   * - ``tree_swap``
     - Eight rounds of lookups, each followed by new trees of random height
       (0 to 4) built on fresh node ids and handed in through ``TREE_CMD``
       under the same tree ids, so a stale cached path shows up as a wrong
       result. Then every ring is disabled and enabled again, and commands
       that compose from its result registers must see zeros.
   * - ``fatal``
     - A completion write of ring 4 answers ``SLVERR``. ``STATUS.FATAL``,
       ``FATAL_CAUSE`` bit 1, ``INT_STATUS`` bit 16 and ``irq`` must follow,
       and no ring may fetch or complete anything posted afterwards.
   * - ``same_key``
     - Bursts of SEARCH, INSERT, DELETE and COUNT on one key from all eight
       rings at random offsets, 100 rounds, checked by ring order, CSN order
       and replay.
   * - ``latency``
     - Idle SEARCHes on a height-4 tree of 483 nodes that was read whole
       before. Each key lies under the other child of the root than the key
       before, so the descent starts at the root and reads four resident
       nodes. Also times a second SEARCH of the same key, which starts from
       the cached leaf.
   * - ``throughput_one_ring``, ``throughput_eight_rings``
     - 4,000 random SEARCHes on a height-3 tree whose leaves were all read
       before, from one ring or from eight, 128-entry rings. Cycles per
       completion between the 10th and 90th percentile of completion writes.
   * - ``throughput_depth4_one_ring``, ``throughput_depth4_eight_rings``
     - The same on the height-4 tree of ``latency``, every node read before.
       Fails if any node is read from memory during the measured commands.
   * - ``latency_mix``
     - 4,000 commands, 70% SEARCH and 30% INSERT of new random keys, on four
       trees that nothing has read. Two have height 2 and a full root of 30
       children, so their first leaf split also splits the root, and two
       have height 3 and up to four root children. The SEARCH keys are drawn
       as in the other lookup tests, so some miss. Four commands stay posted
       on each of the eight rings until the last command of the mix has
       completed, and every one of the 4,000 is timed. Memory answers after
       4 to 7 cycles. ``+INSERT_PCT`` changes the mix for diagnosis.
   * - ``latency_mix_one_tree``
     - The same mix on one tree of height 2 with a full root, so every
       INSERT asks for the same tree latch.
   * - ``latency_mix_full_leaves``
     - One tree of height 3 whose leaves all hold 30 random keys. The 5,000
       keys of the target round up to 167 full leaves (5,010 keys), under six
       to eleven level-1 nodes of random fill. A SEARCH of the first key of
       every leaf reads every node before the mix, and is not timed. Then
       2,000 commands in random order, exactly 1,400 SEARCHes of keys in the
       tree and 600 INSERTs of new random keys, with the load of
       ``latency_mix``. Memory answers reads after 60 cycles (150 ns) with no
       backpressure. Write responses come after 2 cycles, and
       ``+WRITE_LATENCY`` changes that for diagnosis.
   * - ``latency_mix_full_leaves_four_trees``
     - The same mix and memory on four trees of 1,500 keys, each of 50 full
       leaves under two or three level-1 nodes of random fill and read whole
       before the mix. Each command picks its tree at random.
   * - ``latency_mix_short_pool``, ``latency_mix_short_pool_four_trees``
     - The same mix on one tree of 5,000 keys, or four of 1,500, with random
       leaf fill, every leaf read first, and ``POOL_SIZE`` written so that
       ``AVAILABLE`` reads 200. The model bounds the nodes that the mix's
       INSERTs can take, and the run stops as a wrong case if that is over
       200. Every INSERT must complete OK, and no command may take over 600
       cycles.
   * - ``bandwidth``
     - 3,000 random SEARCHes on a height-4 tree of more than 4,096 nodes,
       eight times the node cache, with 60-cycle read latency. Read beats per
       cycle over the middle of the run.
   * - ``cache_port_saturation``
     - Five rounds of 400 INSERTs of new keys spread over eight height-3
       trees (rings 0 to 3), 60 long SCANs and set operations on four other
       height-3 trees (rings 4 and 5) and 400 SEARCHes on a resident height-2
       tree (rings 6 and 7). Fails if a request on the search pipeline's node
       port waits longer than the node cache's stated bound of 36 cycles from
       ``search_cache_req_valid`` to its handshake (``+PORT_WAIT_BOUND``
       changes the bound), or if the update
       or scan port made no request. Results are checked by the scoreboard
       and the tree checker as everywhere.
   * - ``scan_set_random``
     - Eight input trees (empty, one leaf, heights 2 and 3 with dense and
       sparse keys, a tree nested in another and one drawn from two others).
       Each set operation on identical inputs, empty inputs, disjoint and
       nested ranges, results of one leaf and of three levels, then five
       phases of 800 commands mixing scans of every size, set operations
       into fresh and used outputs, updates and lookups on inputs and outputs.
       From the second phase some scans write into failing ranges. Fails
       unless OUTPUT_NOT_EMPTY, a scan MEM_ERROR and checked pairs were seen.
   * - ``reclaim_long``
     - Two trees on a pool only as large as the largest well-formed trees of
       their key sets, eight phases of 1,500 commands that alternate 75%
       DELETE and 75% INSERT, with the tree checker and the pool balance
       every 500. Fails unless the free-list region was both written and read.
   * - ``root_split_race``
     - Sixteen trees with a full root leaf or a full root over full leaves.
       One INSERT splits the root while the other seven rings run lookups
       posted just before and after it, in two rounds.
   * - ``collapse_probe``
     - Six trees deleted to empty from four rings, with SEARCH, PRED, SUCC,
       MIN, MAX, COUNT and SCAN posted during the last deletes and after.
       Height 0 and root none in the tree table, then one key back.
   * - ``no_space``
     - A height-2 tree with a full root over leaves that alternate full and
       partial, and two free nodes. An INSERT that needs three nodes fails
       NO_SPACE with the tree unchanged, while INSERTs into partial leaves
       succeed. A UNION that needs more than two nodes fails NO_SPACE and
       leaves its output empty. With a larger pool both succeed and the tree
       grows by one level.
   * - ``shrink_grow``
     - A minimum-fill height-3 tree deleted to empty and filled with 1,000
       new keys, twice, with checks and the pool balance on the way. Fails
       unless heights 0 to 3 were seen.
   * - ``sibling_race``
     - Four batches of sixteen fresh minimum-fill trees. In each, deletes
       that make a leaf borrow or merge are posted together with INSERTs
       into both siblings, DELETEs in them and COUNTs across them.
   * - ``last_key_race``
     - Five batches of sixteen one-key trees. The last key is deleted while
       the other rings insert, then SEARCH, COUNT and MIN follow.
   * - ``merge_storm``
     - 32 DELETEs posted before a doorbell, one per leaf of a minimum-fill
       tree, on two trees, then 3,000 delete-heavy commands with the pool
       balance.
   * - ``reuse_after_merge``
     - Deletes that merge leaves while lookups on a tree of about 4,000 nodes
       keep the node cache busy, then UNION and INTERSECT on a pool with 12
       never-used nodes, then the outputs are deleted again. Fails unless an
       output holds more nodes than ``BUMP`` moved, so it took freed ids.
   * - ``stack_thresholds``
     - A pool 40 nodes above the tree. Two rounds of INSERTs until NO_SPACE,
       DELETEs of four fifths of the keys, then INSERTs that fit however the
       tree is shaped and must all succeed. Fails unless the pool ran out in
       each round and the free stack was refilled.
   * - ``flush_restore``
     - 2,000 mixed commands, then the restore procedure of the interface
       specification: stop, flush, save the tree table, ``BUMP`` and
       ``STACK_DEPTH``, reset and write them back. CSNs read 0, the trees and
       the pool balance hold, and 2,000 more commands run.
   * - ``protocol_cases``
     - The two directed cases of the protocol model. ``+CASE=1`` or
       ``+CASE=2`` runs one of them.
   * - ``reset_update``, ``reset_scan``, ``reset_set``
     - Three rounds of a reset in the middle of INSERT and DELETE traffic on
       unpinned trees at minimum and full fill (one of them larger than the
       node cache, so dirty nodes keep going to memory), of SCAN traffic, or
       of UNION, INTERSECT and DIFFERENCE traffic. The software side stops at
       a moment when a node write (a scan output write for ``reset_scan``) is
       outstanding and a command of the kind has no completion yet, and the
       reset follows 0 to 3 cycles later if that still holds. A read of ``ID``
       and a write of a ring register are then presented together in the
       first cycle after the synchronized release, and each must be taken in
       that cycle. A second reset while idle is followed by one of the two
       alone.
       Then every register and all 64 trees read as after reset, MIN and
       SEARCH find nothing, fresh trees, a free stack of up to 40 ids in the
       free-list region, ``BUMP`` and ``STACK_DEPTH`` are written as the
       restore procedure does, and 1,500 commands run with the tree checker
       and the pool balance. Fails unless a reset landed in the busy window.
       Completions of the traffic that a reset cut are checked for ring order
       and fields, but not replayed, because completions dropped by the reset
       leave gaps in the CSNs.
   * - ``fatal_modify``
     - A DELETE empties a leaf to 14 entries in a minimum-fill tree that was
       never read, so its modification reads a sibling for the first time,
       and both siblings answer ``SLVERR``. The error must land on a sibling
       read. Then ``STATUS.FATAL``, ``FATAL_CAUSE`` exactly bit 2, ``INT_STATUS``
       bit 16 and ``irq``, no descriptor fetch from 16 cycles after the error
       response, no write to a node of that tree afterwards, and nothing
       posted later is fetched or completed, with no write of any kind once
       the engine has settled. Lookups on another tree that were in flight
       and complete are checked as usual. The failed DELETE is left out of the
       replay, because the interface specification does not give its
       completion, and the run prints what it did.
   * - ``fatal_second_pass``
     - A SEARCH and then an INSERT of one absent key in a non-full leaf of an
       unpinned tree that was never read, while the other rings run SEARCHes
       on a tree whose 24 leaves sit in the cache sets of the INSERT's path.
       The second read of each node on the path answers ``SLVERR``. The
       SEARCH reads each node once and leaves the leaf in the path cache, so
       pass one starts at the leaf, the update engine cannot take its path
       and descends from the root, and a second read of the root comes only
       from pass two after the root was evicted. Up to six
       tries with longer read latency on fresh trees. Fails unless the error
       was the second read of a path node, then checks the halt as
       ``fatal_modify`` does.
   * - ``fatal_split``
     - As ``fatal_second_pass`` on trees with a full root over full leaves, so
       the INSERT splits its leaf and the root, and only the leaf fails on its
       second read. The ports do not show whether that read belongs to pass
       two or to the modification, and both are fatal.
   * - ``tree_fault``
     - Three trees that break the hand-in rules: one handed in with the root
       of another tree, one whose root entry points at a leaf instead of a
       level-1 node, and one whose root has two children swapped, so their
       fences do not match. SEARCH, PRED, SUCC, COUNT, INSERT and DELETE (and
       MIN and MAX on the first) with keys whose path meets the fault, from
       rings 0 to 3, must complete MEM_ERROR, while updates and lookups on
       healthy trees run from rings 4 to 7. ``STATUS.TREE_FAULT`` must be
       clear after healthy traffic, set afterwards, kept by a write of 0,
       cleared by a write of 1 and set again by one more faulty command. No
       node of the faulty trees or of the tree whose root was borrowed may
       change.
   * - ``set_error``
     - Nine UNION, INTERSECT (of a tree with itself) and DIFFERENCE commands on
       inputs of 450 keys, each with its first, a middle or its last leaf of
       ``tree_a`` failing on every read, beside three healthy ones. All nine
       fail in their first pass and must complete MEM_ERROR with their
       outputs left empty and no halt, then the pool
       balance, and the same commands without errors must succeed.
   * - ``set_error_build``
     - UNION, INTERSECT and DIFFERENCE, one at a time, on inputs of about
       10,000 keys, larger than the node cache, with an error on the second
       read of a middle leaf of ``tree_a``. The command must complete
       MEM_ERROR and leave its output empty. When output nodes were written
       before the error, the second pass had produced entries, so
       ``STATUS.FATAL`` and ``FATAL_CAUSE`` bit 2 must follow. After a flush
       the kept nodes (below ``BUMP``, on no tree and not on the free stack)
       must number 1 to the largest well-formed tree of the inputs' keys, and
       at most eight may lack the output's tree id. The recovery procedure of
       the specification then resets the block, writes the tree table and
       ``BUMP`` back and puts the kept ids on the free stack, the pool balance
       must hold, and the same command without errors must succeed. Fails
       unless an error reached a second pass after output nodes were
       written.
   * - ``prefetch_error``
     - Every leaf of a tree past its third leaf fails, and so does every leaf
       of a second tree past its second. Scans that stop in the third leaf
       by an upper key below its last key or by ``max_count``, and INTERSECT
       and DIFFERENCE of the second tree with a tree that holds keys of its
       first two leaves only, must complete as if no error existed, although
       the engine may read the next leaf ahead. Six scans whose upper key is
       the last key of the third leaf must look at the fourth and complete
       MEM_ERROR, and so must six scans into the failing leaves.
   * - ``flush_traffic``
     - A pool with no never-used ids, ids put on the free stack by merges,
       then four flushes whose write responses are held back 600 to 1,500
       cycles, each followed at once by 40 DELETEs that merge leaves and 40
       INSERTs of new keys. No completion may be written while
       ``FLUSH_BUSY`` reads 1, every command must complete, and the trees
       and the pool balance must hold after each round.
   * - ``ring_reenable``
     - Three rounds of two SEARCHes on ring 0 whose descriptor fetch is held
       400 cycles, a disable and enable of the ring 200 cycles in, and two
       to four new lookups posted from slot 0. Exactly the new commands must
       complete, each once, with ``SQ_HEAD`` and ``CQ_TAIL`` at their count
       and no fetch error.
   * - ``pool_write_busy``
     - With a node read held for 3,000 cycles, writes of the five pool and
       free-list registers must set ``REG_REJECT`` and change nothing. Then
       ten rounds of set operations, INSERTs and lookups while ``POOL_SIZE``
       is written again and again. Each write must be either rejected with
       the old value kept or taken, at least one must be rejected, and no
       command may complete NO_SPACE.
   * - ``tree_fault_scan``
     - Thirteen trees of heights 2 and 3 that each break one hand-in rule at a
       leaf in the middle: a right link back to an earlier leaf, a right link
       to another tree's leaf, level 1, the dead flag, a low fence one below
       the high fence of the leaf before, a right link that skips a leaf, two
       keys swapped, a last key on the high fence, fill 0, fill above 30, the
       plus-infinity flag, no right link, and a parent entry that points to
       another tree's leaf. Each also gets a one-leaf input of keys from its
       first two leaves. Random scans and set operations are sorted by the
       model into those whose reads, with one leaf read ahead, stay clear of
       every faulty node, and the rest. The first group runs with healthy
       traffic and ``STATUS.TREE_FAULT`` must stay clear. The rest go in two
       groups, those that may read a faulty node but must not fail, after
       which ``TREE_FAULT`` must still be clear, and those that must fail,
       which must set it. Every completion and scan buffer is checked against
       the model. Then one scan over each fault alone must set ``TREE_FAULT``
       and leave it clear at the plus-infinity leaf. After the missing right
       link it is printed and not checked, because the interface specification
       counts that case as a failed read of the next leaf rather than a failed
       check. SEARCH, PRED, SUCC, COUNT, INSERT and DELETE of keys inside the
       leaf with a wrong level, the dead leaf and the foreign leaf must
       complete MEM_ERROR, beside SEARCHes of leaves no fault touches. A
       fourteenth tree, never read before, has a dead leaf whose left
       neighbour answers every read with ``SLVERR``. Six scans that reach the
       neighbour must complete MEM_ERROR and leave ``TREE_FAULT`` clear, and a
       scan into the dead leaf must set it. At the end no node of the faulty
       trees or of the donor tree was written and their tree table entries and
       CSNs are unchanged. The name starts with ``tree_fault`` so that the
       search checker allows tree readers to restart, as it does for
       ``tree_fault``. ``+FAULTS=<hex mask>`` limits the commands that reach
       faults to the rules of the mask, in the order listed.
   * - ``update_fault_delete``, ``update_fault_insert``
     - Two trees of height 3 whose level-1 nodes are safe for the update, with
       the DELETE in the first test and the INSERT in the second. In the first
       tree, the leaves are at minimum fill and both siblings of one leaf fail
       their checks (dead flag, level 2 or another tree id, chosen at random),
       so a DELETE of a key of that leaf finds it in its first pass and cannot
       merge in its second. It must complete MEM_ERROR and set ``TREE_FAULT``.
       In the second tree, a level-1 entry is raised past the first keys of
       its leaf, so lookups of those keys reach the leaf by the right link of
       the leaf before and must complete as on a well-formed tree, and an
       INSERT of a new key there passes its first pass the same way. Lookups
       of another tree run beside them. After a flush the tree table entries,
       ``BUMP``, ``STACK_DEPTH``, ``AVAILABLE`` and ``LIMBO_COUNT`` must be as
       before, every node off the path must be unchanged, and the root and the
       level-1 node on the path may differ only in their subtree count and the
       child count of the entry toward the key, both by the same amount, from
       0 to 64 in the direction of the change. SEARCHes of the DELETE's key
       and of its leaf must still find them.
   * - ``set_fault_halt``
     - A tree of height 2 with eight leaves whose leaf 5 links to a copy of
       leaf 6 placed at ``BUMP``, a node of no tree, and a UNION of it with an
       empty tree. The first pass reads the copy and passes. If the output has
       written its first node on that id before the second pass reads it, the
       check fails after entries were produced, so the UNION must complete
       MEM_ERROR with ``STATUS.FATAL``, ``FATAL_CAUSE`` bit 2 and
       ``TREE_FAULT``, an empty output, 1 to the largest well-formed tree of
       kept nodes, that id among them and at most eight without the output's
       tree id. If it completes OK instead, the output must pass the tree
       checker after a flush, and SEARCHes of every output key and 100 random
       lookups of the output must complete as the model gives them.
   * - ``leaf_edit_pair``
     - Sixteen trees of height 2 and 3, four rounds. In each tree two INSERTs
       of new keys and an overwrite go to one leaf of 17 to 27 keys from
       three rings back to back, with a DELETE from the same leaf on odd
       rounds, and SEARCHes of both new keys and COUNTs of the leaf's range
       come from the other rings.
   * - ``leaf_edit_parent_split``
     - Trees whose parents hold 30 entries over leaves that alternate 30 and
       20 keys (a full root at height 2, full level-1 nodes at height 3). An
       INSERT that splits a full leaf, and with it the parent, goes out
       together with INSERTs and a DELETE in the 20-key leaves on both sides
       from other rings, COUNTs of the parent's range and of the whole tree,
       and PRED and SUCC across the split leaf. A tree of height 2 must read
       height 3 afterwards.
   * - ``lookup_during_edit``
     - Ten INSERTs of new keys into one leaf of 15 to 18 keys from rings 0
       and 1, each followed by three SEARCH, PRED, SUCC or COUNT commands
       from rings 2 to 7 around the keys just posted, and SEARCHes of every
       new key at the end. Eight trees, three rounds with more read jitter
       each time.
   * - ``count_add_race``
     - Height-3 trees whose leaves alternate full and partial. INSERTs into
       partial leaves from rings 0 to 3 run beside INSERTs that split full
       leaves from rings 4 and 5, with COUNTs of the whole tree, of random
       ranges and of the split leaves from rings 6 and 7, and 30 random
       COUNTs per tree once they have retired. The tree checker then checks
       every subtree and child count.
   * - ``leaf_fill_race``
     - A leaf of 29 keys gets two new keys from two rings at once, so one
       INSERT fills it and the other must split it. In the second half the
       mirror case runs: a leaf of 16 keys loses two keys from two rings, so
       the second DELETE must merge or borrow. SEARCHes of both keys and
       COUNTs of the leaf's range follow. Sixteen trees a round, four rounds.
   * - ``no_space_exclusive``
     - A height-2 tree with a full root over leaves that alternate full and
       partial, a three-node tree at minimum fill, and two free nodes. Three
       INSERTs that each need three nodes go out with INSERTs into partial
       leaves and overwrites from other rings. All three must complete
       NO_SPACE with the tree unchanged while the others succeed. The small
       tree is then deleted to empty, and an INSERT into a full leaf must now
       succeed and raise the height to 3. Last, an INSERT into the empty tree
       takes one of the two nodes left. The model knows the free nodes and
       the shape of the tree, so every outcome is predicted exactly, and the
       pool balance runs after each step.
   * - ``reset_latch_traffic``
     - Four rounds of 600 commands (INSERTs of new keys into leaves of every
       fill, overwrites, DELETEs and lookups) on a height-3 tree at
       alternating fill, a minimum-fill tree and a random one, under 20 to
       40 cycles of read latency. The reset comes 30, 200, 700 and 2,000
       cycles into the traffic, at the first cycle after that (within 400)
       with an update in flight and a node read outstanding. A read of
       ``ID`` and a ring register write presented in the first cycle after
       the release must be taken in it, every register and all 64 trees
       must read as after reset, and MIN, COUNT and SEARCH on every tree must
       find nothing. Fresh trees then take 300 checked commands. Fails unless
       a reset landed with updates in flight.
   * - ``latch_release_waiters``
     - In a height-3 tree, an INSERT that splits a full leaf, 0 to 8 cycles
       later an INSERT into a partial leaf under the same parent, and 0 to 8
       cycles after that an INSERT that splits another full leaf there
       (sometimes two), each from its own ring. The older leaf edit and the
       younger split thus wait for the first split together. COUNTs of the
       parent's range and of the whole tree and lookups follow. Twelve trees,
       three rounds. Fails unless 20 trials could be set up.
   * - ``no_space_recover``
     - A height-2 tree full to the root and one free node. Four INSERTs of
       new keys must complete NO_SPACE. Then SEARCHes of 300 keys (each
       twice), overwrites and lookups, DELETEs that take every other leaf to
       29 keys, and, with a larger pool, INSERTs into every leaf, which fill
       the 29-key leaves and split the others. The tree must reach height 3.
       The tree checker and the pool balance run after each phase.
   * - ``evicted_ancestor``
     - A height-4 tree whose leaves alternate full and partial, and a second
       height-4 tree. Eight trials, each on another level-1 node with 30
       children: a SEARCH below it warms it, 20 SEARCHes of leaves of both
       trees in its cache set (node ids with the same low six bits, more
       leaves than a set has ways) go out, and 0 to 70 cycles later an
       INSERT into a partial leaf below it, with COUNTs of its range and of
       the whole tree. An INSERT into one of its full leaves then splits it,
       between more COUNTs. Fails unless the level-1 node was read from
       memory while an INSERT below it was in flight in at least one trial.
   * - ``scan_beside_merges``
     - A SCAN of a whole height-3 tree of about 2,000 keys beside 250
       DELETEs of a minimum-fill tree from one ring, under 60 cycles of read
       latency, and 250 more DELETEs without the scan, each run on a warm
       tree. The interface specification gives no bound on the DELETE
       latency, so the test prints the worst and mean from descriptor
       arrival to completion write on a ``DELETE_LATENCY`` line for each
       case, and the span of the scan.
   * - ``ring_reenable_refused``
     - Ring 0 holds 5, 8 or 11 lookups in flight behind 600-cycle reads while
       ``RING_STATUS.ACTIVE`` reads 1, and ``RING_CTRL`` is written 0 (which
       must read back 0) and then 1. The enable must be refused: ``ENABLE``
       reads 0, ``SQ_HEAD``, ``SQ_TAIL`` and ``CQ_HEAD`` are unchanged,
       ``CQ_TAIL`` does not go back and ``RING_STATUS.ENABLE_REFUSED`` is
       set. Every command must then complete once into the ring as it was,
       found by its phase, and ``ENABLE_REFUSED`` must stay set until an
       enable with the ring at rest is accepted, which clears it and sets
       the pointers to 0. A last refused enable is followed by a reset, which
       must clear the bit too.
   * - ``set_reuse_freed``
     - A pool with no never-used ids. A tree of twelve minimum-fill leaves is
       read whole, so the engine holds its nodes in the cache, and four
       DELETEs each merge a leaf, whose ids pass through limbo to the free
       stack. A UNION of a 40-key tree with an empty one then builds its
       output on those ids, and SEARCH and SUCC of every output key, MIN,
       MAX, COUNT, a SCAN and random lookups follow at once, then the tree
       checker, the pool balance and DELETEs in the output. Fails unless an
       output node took an id that the engine had read before, and unless
       ``BUMP`` stayed where it was.
   * - ``status_cover``
     - Every legal pair of opcode and status (see the coverage notes) in one
       run: OK and NOT_FOUND on a healthy tree and on an empty one,
       OUTPUT_NOT_EMPTY into outputs just filled, INVALID for every opcode
       through a tree id above 63 and for unknown opcodes, MEM_ERROR for
       every command on a tree whose root answers every read with
       ``SLVERR``, and NO_SPACE for an INSERT into a tree full to the root
       and for the three set operations, with two free nodes. Fails unless
       all 50 pairs were hit.
   * - ``entry0_first_key``
     - Four trees of height 2 and four of height 3 are handed in with the
       tree's first key in entry 0 of every leftmost internal node and random
       bytes (or a key of the tree, or all ones) under every infinity flag.
       The leftmost leaf holds 15 to 30 keys and its right neighbour 15.
       Each tree then takes 15 to 40 INSERTs of new keys below its first key,
       DELETEs of the old first key and the keys after it (16 to 30 in
       all), and DELETEs of all but three of the added keys, with a few
       random lookups beside them. SEARCH, PRED, SUCC and COUNT around the old first key and
       at the ends, MIN, MAX and three SCANs from 0 run before the updates
       and after each group of them. The DELETEs go in batches of four per
       tree. Every command must complete as the model gives it, none may
       complete MEM_ERROR, ``STATUS.TREE_FAULT`` and ``STATUS.FATAL`` must
       stay clear, and the tree checker runs after every batch. Entry 0 of
       each leftmost internal node must read either 0 or the key handed in.
       Fails unless, for each height, some tree split its leftmost leaf, had
       a merge under its leftmost level-1 node and a borrow between that
       node's children 0 and 1 (entry 1 changed at the same fill), and held
       a separator there below the old first key.
   * - ``ring_restart_fetch``
     - Ring 0 with 16 entries on each side and 30-cycle reads. One, three or
       eight SEARCHes go out in one fetch whose data the memory holds,
       ``RING_CTRL`` is written 0, and then 1 with its handshake placed from
       three cycles before the first R beat to eight cycles after the last,
       and at 12 to 320 cycles after it. Each SEARCH reads a leaf that nothing
       has read, so its node read on the port shows that it was dispatched.
       A taken enable must read ``SQ_HEAD`` and ``CQ_TAIL`` 0, no command from
       before it may write a completion afterwards, none whose leaf was
       already read may be left without a completion, and the next SEARCH
       posted must complete in slot 0 with phase 1. A refused enable must
       come after the last beat and before every old completion was written,
       leave ``SQ_HEAD`` where it was, and the old commands must complete
       into the ring as it was. Each offset gets up to three tries, and an
       offset never hit fails the test.
   * - ``ring_restart_waiting``
     - Ring 0 with 32 submission and 4 completion entries, and software
       returns no slot. Of ten SEARCHes four complete and six are fetched and
       wait for a slot. ``RING_CTRL`` written 0 and then 1 must be taken with
       ``SQ_HEAD`` and ``CQ_TAIL`` at 0, none of the six may complete, and the
       next four SEARCHes must complete from slot 0 with phase 1.
   * - ``fence_inf_values``
     - Twelve trees of heights 2 and 3 whose bytes under the infinity flags
       hold all ones, 0x8000000000000000, a key of the tree, zero or random
       values. Two of them hold the keys 1000 to 1990 in four leaves, with
       entry 0 of the root at 1000, and take no new key below it. SCANs from
       the low end and the middle, the three set operations of each tree with
       itself and with another, and SEARCH, PRED, SUCC, COUNT, MIN and MAX at
       the ends, the middle and the flagged values. Then INSERTs and DELETEs
       that split and merge the edge leaves, the same reads again and 1,500
       random commands. No command may complete MEM_ERROR,
       ``STATUS.TREE_FAULT`` must stay clear and the tree checker runs after
       each phase.
   * - ``pred_right_link``
     - A height-2 tree of keys 1000 to 3990 in full leaves, and a height-3
       tree of keys 1000 to 15990, in which the parent entry of one leaf is
       removed and its count added to the entry before, with the shared fence
       halfway between the two leaves. PRED of the leaf's first key runs
       alone and after a SEARCH in that leaf, and then PRED, SUCC and SEARCH
       at every fifth key across both leaves and COUNTs across the fence.
       All must complete as the model gives them and ``TREE_FAULT`` must stay
       clear. The search checker allows tree readers to step right in this
       test by its name, as it does for ``tree_fault``.
   * - ``update_fault_sibling_upper``
     - A height-4 tree of 6,750 keys at minimum fill. Both level-1 neighbours
       of a level-1 node inside its parent carry another tree's id, and a
       DELETE in one of its middle leaves merges the leaf, so the level-1
       node must borrow or merge. The DELETE must complete MEM_ERROR with
       ``TREE_FAULT`` set and no fatal error, and the tree, its table entry
       and the allocator are checked as in ``update_fault_delete``, with the
       three path nodes allowed to differ in their counts. Lookups of
       another tree run beside it, and the DELETE's key and leaf must still
       be found.
   * - ``cpl_backpressure``
     - Six trees of heights 1 to 3 under lookups, INSERTs, DELETEs, scans
       and a few set operations, four commands posted on each of the eight
       rings, with completion rings of 4 or 8 entries that software returns
       only after 10 to 150 cycles without a new entry, so full rings hold
       the engine that long. AW, W and B stall in
       bursts of 1 to 200 cycles. Four phases. In the second, two rings are
       written 0 while their commands run, and once ``RING_STATUS.ACTIVE``
       reads 0 exactly the descriptors before ``SQ_HEAD`` must have
       completed. The enable must then be taken with every pointer at 0,
       and the rest are posted again. In the third, a flush is started while
       idle and 300 commands are posted at once, and no completion may be
       written while ``FLUSH_BUSY`` reads 1. After each phase the ring
       pointers, ``RING_STATUS``, ``STATUS``, the completion bits of
       ``INT_STATUS`` and every ``TREE_CSN`` are checked. Fails unless some
       completion ring ran full and the write channels stalled at least 20
       times.
   * - ``reserve_contention``
     - Twelve rounds on a pool set a few nodes short of what the round could
       take. INSERTs into distinct full leaves under a root with room (one
       node each) go out from rings 0 to 3, a UNION or DIFFERENCE into an
       empty tree from ring 4, and DELETEs that merge or borrow in a
       minimum-fill tree from rings 5 and 6, in random order with gaps of 0
       to 6 cycles. ``AVAILABLE`` must equal ``POOL_SIZE - BUMP +
       STACK_DEPTH`` while idle with limbo empty. The outcomes must fit one
       serial order that keeps ring order and the split tree's CSN order,
       with the nodes the DELETEs freed placed anywhere in it. A set
       operation that fails NO_SPACE beside INSERTs or after DELETEs of its
       round is accepted without a place in that order, because it may fail
       against their reservations and limbo. The tree checker and the pool
       balance run after each round. Fails unless some INSERT ran out.
   * - ``no_space_ring_order``
     - One ring and one tree of 16 leaves of 30 keys under a root of 16
       entries, with ``POOL_SIZE`` one node past ``BUMP``, so
       ``AVAILABLE`` reads 1. Every read answers after 10 cycles, except
       leaf A's, which answers after 400. INSERT X of a new key in leaf A
       and INSERT Y of a new key in leaf B go out with one doorbell, and
       each needs one node. The replay in ring order gives X OK and Y
       NO_SPACE, both at CSN 1. Also fails when a NO_SPACE reports a lower
       CSN on its tree than an INSERT that took a node, or comes before one
       in its ring, when the OK and NO_SPACE counts differ from the
       replay's, and when ``POOL_SIZE - BUMP + STACK_DEPTH`` or
       ``AVAILABLE`` differs from the model's free count afterwards.
   * - ``no_space_rings_order``
     - Two rounds, each on eight trees of its own shaped as in
       ``no_space_ring_order``, with 1 free node and then 7 more. Each ring
       posts four INSERTs with one doorbell, each into a different full leaf
       that nothing has read, on random trees of the round. The leaf of the
       n-th INSERT of a ring answers after 40 + 100 (3 - n) cycles plus up
       to 80, so later INSERTs tend to find their leaves first. Checked as
       ``no_space_ring_order``, with the replay in an order that keeps
       ring order and every tree's CSN order.
   * - ``no_space_set_order``
     - Four rounds on one ring, each with a full tree as in
       ``no_space_ring_order`` and a UNION of two fresh one-leaf trees of
       six keys into an empty tree, which needs exactly one node. The
       INSERT's leaf answers after 400 cycles and the UNION's inputs after
       10. The rounds are INSERT then UNION with 1 free node, INSERT,
       INSERT and UNION with 2, UNION then INSERT with 1, and INSERT then
       UNION with 2. Checked as ``no_space_ring_order``, for the INSERTs and
       the UNIONs. The UNION comes last in ring order wherever the serial
       order fails it, because a set operation may also fail while other
       commands hold node reservations.
   * - ``pool_delete_before``
     - One ring and one tree of five leaves under its root: two of 15 keys
       at the left (LB and LC), two of 22 and a full leaf LA, with no free
       node. DELETE D of a key in LB, which can only merge LB and LC and so
       frees one node, and INSERT X of a new key in LA, which needs one,
       go out with one doorbell. Every read answers after 10 cycles except
       LB's, which answers after 400. The replay in ring order gives D OK
       and then X OK. Also fails when the OK and NO_SPACE counts of either
       opcode differ from the replay's, when ``POOL_SIZE - BUMP +
       STACK_DEPTH`` or ``AVAILABLE`` differs from the model's free count
       afterwards, or when the model lost its exact count.
   * - ``pool_delete_after``
     - The tree and pool of ``pool_delete_before``, with X posted before D
       and LA's read answered after 400 cycles. The replay gives X NO_SPACE
       and D OK, which leaves one node free. Checked as
       ``pool_delete_before``.
   * - ``pool_set_then_inserts``
     - A UNION of two trees of height three with 4,500 keys each into an
       empty tree first runs on the ample pool, and the nodes it takes,
       which must equal the nodes of its output and lie between the least
       and the most a tree of its keys can have, become the model's need
       for that count. The pool is then set to that need plus one, which
       must be at least 289, and UNION S of the same inputs into another
       empty tree, INSERT Z1 and INSERT Z2 go out on one ring with one
       doorbell. Z1 and Z2 add keys to full leaves of a tree of 16 full
       leaves, and Z1's leaf answers after 400 cycles. The replay gives S
       OK, Z1 OK and Z2 NO_SPACE. Also fails when S, completing OK, built
       another number of nodes, when Z2 completes OK behind a NO_SPACE of
       Z1, and as ``pool_delete_before``.
   * - ``pool_set_limbo``
     - Tree A of three leaves of 15 keys and an empty tree B, with 2 free
       nodes. A SEARCH of a key in A's third leaf goes out on ring 1, and
       that leaf answers after 400 cycles. Forty cycles later DELETE D of a
       key in the first leaf, whose merge frees one node, and UNION S of A
       and B into an empty tree go out on ring 0 with one doorbell. After D
       A holds 44 keys, so S needs exactly three nodes. The replay gives D
       OK and S OK with value 44. ``LIMBO_COUNT`` is read all through the
       round, and the test fails unless it read nonzero before the SEARCH
       completed, which shows that the freed node waited in limbo. Checked
       also as ``pool_delete_before``.
   * - ``pool_threshold``
     - Twenty-five trees of 16 full leaves under roots of 16 entries. Every
       INSERT goes into a different full leaf, at most 14 a tree so no root
       fills, and so needs one node. Each leaf answers after 10 to 200
       cycles at random. A first burst of 40 INSERTs from eight rings, five
       a ring with one doorbell, starts with 287 free nodes, one below the
       288 that cover the earmarks of 32 commands. A second burst of
       304, 38 a ring, starts with 289, so it begins with INSERTs side by
       side, crosses the threshold and runs out. The replay gives every
       INSERT of the first burst OK, and 289 OK and 15 NO_SPACE in the
       second, in an order that keeps ring order and each tree's CSN
       order. Fails unless the serial order runs out in the second burst,
       when an INSERT completes NO_SPACE ahead of one that took a node in
       its ring or by CSN on its tree, and as ``pool_delete_before``.
   * - ``pool_short_burst``
     - One tree of 320 keys and height 2, every node read first, memory at
       60 cycles. 32 INSERTs of new keys into leaves with room, four on each
       ring with one doorbell per ring, with ``AVAILABLE`` at 300 and then
       at 200. Fails on a wrong result, a change of ``AVAILABLE``, or a
       command over 600 cycles from its last descriptor beat to its
       completion write.
   * - ``pool_delete_beside``
     - About 100 free nodes, six rounds of eight DELETEs whose leaves are
       read for the first time and answer after 400 cycles, half of them
       forced merges, beside SEARCHes, and in every second round two
       INSERTs into cold leaves with room. Fails unless every cold leaf
       read of a round goes out before the first one is answered, or on a
       wrong result, ``AVAILABLE`` or CSN.
   * - ``pool_delete_unretired``
     - An empty pool. A long SCAN on ring 1 holds back DELETEs that each
       merge two leaves and free one node before they retire. An INSERT on
       ring 0 that needs one node is taken once ``AVAILABLE`` shows the
       freed nodes, on the tree of the first DELETE so that its CSN fixes
       its place in the replay. The model in exact-pool mode, replayed in
       retirement order, decides OK or NO_SPACE. A last round has the
       INSERT's ring retire after the DELETEs, where the serial outcome is
       OK. Fails on any outcome that no serial order in retirement order
       gives.
   * - ``pool_mark_leak``
     - About 100 free nodes. A burst of 32 INSERTs into leaves with room,
       then rounds in which 80 INSERTs end MEM_ERROR in their lookup beside
       other INSERTs' completions, then the burst again. Fails on a wrong
       result or a command over 600 cycles in either burst, which a mark
       count that leaks an earmark per failed lookup would cause.
   * - ``split_storm_parents``
     - Three rounds, each on four fresh trees of height 3 whose leaves all
       hold 30 keys, under four to eight level-1 nodes that are full, hold
       29, or hold 15 to 28 entries. Each round posts 192 INSERTs of new
       keys into leaves drawn at random over every level-1 node, some with
       a second new key for the same leaf, with SEARCH, PRED, SUCC and
       COUNT around each leaf's middle and the new key, and COUNTs over a
       level-1 node or the whole tree. Each ring keeps at most four commands
       posted, so 32 are in flight, and every node answers after its own
       latency of 4 to 160 cycles. The tree checker and the pool balance run
       after each round, and each tree must have grown by at least one node
       per full leaf that took a new key. Then 600 lookups over every tree.
   * - ``split_storm_neighbours``
     - Three rounds on five fresh trees of the same kind. At every boundary
       between two level-1 nodes, INSERTs go into the last leaf of the left
       one and the first leaf of the right one, both full, with keys between
       the last key and the high fence or between the low fence and the
       first key where there is room. Some boundaries also take a key in the
       leaf before the left one. PRED, SUCC, SEARCH, COUNT and a SCAN across
       the boundary run during the splits, and PRED and SUCC of the fence,
       the boundary keys and the new keys, COUNTs and three SCANs across it
       after they retired. Load, latencies and checks as
       ``split_storm_parents``.
   * - ``split_storm_cascade``
     - Two rounds on four fresh trees. Tree A has height 2, a full root and
       leaves of 30, 20 to 27 and 15 keys, where a leaf of 15 only sits
       between leaves of 20 to 27, so its DELETE can only borrow, and its
       first split must split the root. Tree B has height 3, a full root,
       every sixth level-1 node full over full leaves and the others at 16
       to 18, and takes no DELETE, so its first cascade must split the root.
       Trees C and D have level-1 nodes that are full, hold 29, hold 15 or
       lie between, over leaves of every fill. One burst of INSERTs into
       full leaves, DELETEs in leaves of 15, INSERTs into leaves with room,
       overwrites and lookups in random order, 32 in flight. Trees A and B
       must then be one level higher. A second wave of 500 commands, 35%
       INSERT and 45% DELETE, follows on the same trees.
   * - ``split_storm_short_pool``
     - Twelve trees as in ``split_storm_parents``, with the model following
       every split in exact-pool mode and the replay in retirement order.
       Every INSERT goes to its own full leaf. A level-1 node with ``r``
       free entries takes one to ``r + 1`` of them (at most six), all in one
       of two bursts, so only the last one on it in retirement order
       cascades and no root fills. The first burst starts with ``AVAILABLE``
       at its need plus 5, and the replay must give every INSERT OK and
       leave exactly 5 nodes. The second, on the other level-1 nodes, starts
       1 to 8 nodes short of its need and must run out. Lookups around the
       split points go with both. Fails also as ``pool_delete_before``.
   * - ``root_change_lookups``
     - Four trees of one root leaf move between 29 and 31 keys, so every
       second INSERT splits the root and every second DELETE leaves one
       leaf again. Lookups of the changed key, its neighbours, the middle
       key, MIN, MAX and COUNTs come from other rings, posted from 8 cycles
       before to 40 cycles after each change and right after a change's
       completion. The height must read 2 at 31 keys and 1 at 29. Last,
       each tree is deleted to empty with MIN, MAX and neighbour probes
       during the last DELETEs and after the last one completed.
   * - ``port_mix_saturation``
     - Three trees of height 3 take INSERTs and DELETEs (rings 0 and 1),
       scans and set operations (rings 2 and 3) and lookups (rings 4 to 7)
       at once, in five phases with read latency of 4, 20, 60, 10 and 40
       cycles plus jitter. Every node port must make requests, no search
       port request may wait over 36 cycles, and no command may take more
       than 100,000 cycles from posting to completion
       (``+CMD_WATCHDOG``). Each ring keeps four commands posted. The run
       prints the worst command and the worst wait of each port.
   * - ``miss_beside_victim``
     - Four trees of height 3 with 2,500 keys each, in 150 leaves of 16 or 17
       keys, so that they hold more nodes than the node cache has lines.
       Eight rings post lookups of every kind, INSERTs, DELETEs and SCANs at
       full rate in five phases of 800 commands, with the tree checker after
       each. Reads answer after 10 to 110 cycles, and each AXI channel stalls
       for 40 to 600 cycles with 100 to 900 cycles between stalls. A watch
       bound into ``fx_top`` counts the write-backs that rise while a miss
       shown in an earlier cycle is still held, and the test fails if there
       is none or if a channel never stalled.

Targets
~~~~~~~

The target tests print their figure on a line that starts with ``LATENCY``,
``THROUGHPUT``, ``BANDWIDTH`` or ``LATENCY_MIX``, and fail when it is missed.
The figures are those of the interface specification, section Latency and
throughput.

.. list-table::
   :header-rows: 1

   * - Test
     - Measure
     - Target
   * - ``latency``
     - Worst idle SEARCH latency, four node reads from the root
     - at most 48 cycles
   * - ``throughput_one_ring``, ``throughput_depth4_one_ring``
     - Cycles per completion, one ring, height 3 and height 4
     - at most 6
   * - ``throughput_eight_rings``, ``throughput_depth4_eight_rings``
     - Cycles per completion, eight rings, height 3 and height 4
     - at most 6
   * - ``latency_mix``, ``latency_mix_one_tree``,
       ``latency_mix_full_leaves``, ``latency_mix_full_leaves_four_trees``
     - Worst command latency, 70/30 SEARCH and INSERT at full load
     - at most 600 cycles
   * - ``bandwidth``
     - Read beats per cycle
     - at least 0.70

The idle latency runs from the handshake of the last read beat of the
command's descriptor to the first cycle of ``m_axi_awvalid`` of its
completion write, as the interface specification states. ``latency`` also
checks that every timed command made exactly four node requests on
``search_cache_req`` and got four hits, and that no node was read from
memory, so the figure is that of a depth-four walk over resident nodes. A
separate line (``LATENCY_PATH_HIT``) gives the figure of a SEARCH that starts
at the cached leaf, which has no target.

The 70/30 runs take the same two points at the ports for every command of
the mix. The descriptor's last beat is the R beat that completes its 64
bytes, so a fetch of several descriptors gives each its own start. The
n-th descriptor of a ring that arrives and the n-th completion write of
that ring belong to the n-th command posted on it, because completions are
written in ring order. A run fails if any command of the mix takes over
600 cycles, and the ``LATENCY_MIX`` line gives the worst, the mean and the
number over 600. The line below it splits the commands over 600 cycles
into INSERTs and SEARCHes, and a run on four trees also gives them per
tree. The log counts the node reads of the mix that fetched a node built
before it, so a run on trees read whole beforehand shows how many nodes
did not stay in the cache.

The testbench keeps the load of the interface specification by posting
each ring's next command in the cycle that it sees a completion entry of
that ring. A command counts as posted from the write of its descriptor and
as completed once software has read its completion entry. Because the
doorbells of the eight rings share the register port, a ring is sometimes
one command short for a few cycles. The log gives the share of cycles with
all 32 posted, from the first such cycle to the completion of the last
command of the mix, and a run fails below 90%. A second line gives the
same share and the mean when a command counts as posted only once its
doorbell write has had its response. It is lower, because each doorbell
holds the register port for about three cycles, and no run checks it.
Software that posts a command only after it has seen a completion cannot
keep exactly 32 posted in every cycle. Commands of the same mix
are posted after the last one until every command of the mix has
completed, so none of them sees the load drain. These extra commands are
checked like all others but not timed.

A run also fails unless the splits took at least one node, and the two runs
on trees with a full root fail unless a root split happened (tree heights
from the tree table after the flush of the tree check, against the heights
the trees were built with). The full-leaf runs fail unless their mix held
exactly 600 INSERTs. The scoreboard checks every result against the
reference model, and the tree checker walks every tree at the end.

Performance monitor
~~~~~~~~~~~~~~~~~~~

``fx_perf_monitor`` is bound into ``fx_top`` and watches only the wires
between the units and the manager port. It places each decoded command in
the lowest free context, as the dispatcher does, and checks that every start
names that context with the command's opcode, tree and key. Retirement
frees the context of the ring's oldest command, and completion writes are
paired with retirements in ring order. Each finished timeline goes to
``fx_perf_log``, where the tests also match it against the command the
testbench posted. The monitor runs only in the tests that switch it on.

The 70/30 runs print the ring, opcode, tree and phases of their ten
slowest commands, and each timeline must end in the same cycle as the
command's completion write seen at the port. The table gives the boundary
of each phase.

.. list-table::
   :header-rows: 1

   * - Column
     - Phase
     - Ends at
   * - ``pool``
     - Descriptor arrival to the first cycle the front end offers the command
     - ``fe_disp_op_valid`` with the command
   * - ``ctx``
     - Wait for a free context
     - ``fe_disp_op`` handshake (decode)
   * - ``hazard``
     - Accept, compare and hazard wait in the dispatcher
     - ``disp_search_start`` handshake
   * - ``pass1``
     - The SEARCH, or the lookup of an INSERT
     - ``search_disp_result`` handshake
   * - ``slot``
     - Wait for an update slot
     - ``disp_upd_start`` handshake
   * - ``shared``
     - Cycles in which the context's update slot asks for its tree latch in
       shared mode, the grant cycle included
     - counted, not a boundary
   * - ``excl``
     - The same in exclusive mode
     - counted, not a boundary
   * - ``pass2``
     - Everything else from the update start to the last fall of the
       context's bit of ``upd_mem_pass_active``: tree table reads,
       descents, leaf latch waits, leaf edit or structural modification,
       count-adds, and limbo or quiet-pool waits
     - last fall of that bit
   * - ``report``
     - Return of reservations and the result
     - ``upd_disp_result`` handshake
   * - ``retire``
     - Wait behind older commands of the ring, and the retire stages
     - ``disp_fe_retire`` handshake
   * - ``cpl``
     - Completion write issue
     - first cycle of ``m_axi_awvalid`` with the ring's completion ID

The two tree latch columns are counted from the slots' latch requests
inside the update engine (``tlatch_request``, ``tlatch_exclusive`` and the
slot's context), which the bind connects by hierarchical name. The descent
and the modification of an INSERT are one column, because the update engine
shows no per-context boundary between them. An INSERT that found its leaf
full under the shared latch and went on in exclusive mode shows one pass
restart.
A SEARCH ends at ``pass1`` and has no update columns. The columns add up
to the command's latency at the ports.

Ahead of the phases, ``req/hit`` gives the command's node requests on
``search_cache_req`` and the hits among their responses, and ``parked``
the cycles from each parked response on ``cache_search_rsp`` to the
command's next request, which is the time its lookup waited for node
fills and for its replay. Both belong to ``pass1``.

``cache_port_saturation`` takes the wait of every request on the three node
request ports from the first cycle of its valid to its handshake.

Border checker
~~~~~~~~~~~~~~

``fx_border_checker`` is bound into ``fx_top`` and runs in every top-level
test. It watches only the wires around the node cache: the three node
request ports and the wake, the count-add and node write ports, the tree
table and path cache ports, and the miss, fill, write-back and invalidation
ports of the memory unit. Its rules are taken from the unit documents alone,
so a change inside the node cache or the update engine has to keep each of
these borders as documented, whatever the unit checkers look at inside. The
checker follows the classes and the service order of the node ports from the
grants it sees, and it keeps its own copy of the tree table and path cache,
built from the register writes, updates, publishes and path stores on the
ports. Every tree read is compared with that copy two cycles later, and
``cache_fe_tree_read`` one cycle later.

The node cache shows no new miss while a victim is on its way to the memory
unit, so that a later miss on the victim's node finds it in the write-back
buffer. A miss shown earlier is held by its handshake until the memory unit
takes it, and a victim can enter the write-back register beside it when the
read channel stalls. The checker therefore accepts a miss in a cycle of
``cache_mem_wb_valid`` only when the same miss was shown and not taken in
the cycle before and names another node than the victim. For example, a
miss shown at cycle 100 and held until cycle 400 may see a victim rise at
cycle 250, while a miss first shown at cycle 251 with the victim still in
the register breaks the rule.

Some cases are left out because the documents do not settle them. The
service order of two node ports is only known once one of them has been
served after reset. A path is only known after its first clear, because the
reset state of the path valid bits is not given. A path store in the cycle
of an ``end_change`` of its tree, and a path that changes in the cycle of
its read or the next, are not compared.

Coverage
~~~~~~~~

The scoreboard samples a covergroup on every completion: opcode (each lookup,
INSERT and DELETE, SCAN and the set operations, unknown), status (OK,
NOT_FOUND, NO_SPACE, INVALID, OUTPUT_NOT_EMPTY, MEM_ERROR), ring, use of
composition and of a result write, and the pairs of opcode and status that
the command table allows. The other simulator ignores ``binsof``, so a cross
would count pairs that cannot occur. We sample the pair as one value instead
(the opcode's low four bits above the status, 0 for an unknown opcode) and
give a bin only to the 50 legal pairs, which the coverage notes list. Any
other pair is reported as a mismatch, and every run prints how many legal
pairs it hit. The memory model counts injected errors per kind and node
reads.
The scoreboard also counts checked scan pairs and buffer bytes, keys written
by set operations and completions where the pool allowed either outcome, and
the memory model counts free-list reads and writes. Line and branch coverage
of the design come from the other simulator run of the same testbench.

Protocol cases
~~~~~~~~~~~~~~

The protocol model's counterexamples need a fixed order of node reads and
limbo releases inside the engine, which the ports cannot force. In
``overwrite_into_reused_leaf`` the tree, the commands and the checks are as
in the case, but the order line (ring 1's node reads held after its first
pass until ring 0 has retired, and limbo drained before ring 1 takes its
update slot) is replaced by 48 trials on fresh trees with the INSERT posted
0 to 30 cycles after the DELETEs and random read jitter. In
``no_space_with_limbo_outstanding`` the pool and tree are as in the case, and
the SEARCH held in its descent is replaced by a stream of SEARCHes on the
merged tree under 200-cycle read latency. The DELETE that frees the node
completes before the INSERT is posted, so the model can count the freed node
as free. The run prints ``LIMBO_COUNT`` at that point to show whether the
node was really in limbo.

Random start state
~~~~~~~~~~~~~~~~~~

The environment drives ``rst_n`` high and then low at time zero, so the
asynchronous reset sees a falling edge even when every design flop starts
from a random two-state value. ``tb_fx_top`` reports an error when the
design's ``rst_n`` port does not fall at time zero.

Self-test
~~~~~~~~~

``tb_selftest`` (file list ``dv/tb/selftest.f``) runs without the design. It
builds trees of heights 0 to 4 in every fill and key pattern and runs the tree
checker on them, damages a tree in eleven ways (key order, leaf count, child
count, right link, half fill, level, tree id, a child reached twice, a value,
a key on the fence, height) and expects the checker to find each, checks PRED,
SUCC, SEARCH, MIN, MAX and COUNT of the model against a brute-force list, and
checks key composition and the INVALID rules on worked examples.

Limits
------

NO_SPACE is predicted exactly only in ``no_space``, in the first part of
``protocol_cases``, in the three ``no_space_*_order`` tests, in the five
``pool_*`` tests and in ``split_storm_short_pool``. Elsewhere, near pool exhaustion with commands in flight,
the testbench accepts either outcome and checks only that a failed command
left no trace, through the replay, the tree checker and the pool balance.
The ``no_space_*_order`` tests and ``pool_threshold`` free no node, and
every command that takes nodes in them needs exactly one, which is where the
replay in retirement order is exact across rings. ``split_storm_short_pool`` frees no
node either, and its INSERTs need one or two. Taking a command that fits
early only leaves less for those that fail, so the replay is exact there
too. The other ``pool_*``
tests free nodes, and they keep every command that takes or frees nodes on
one ring, so ring order is the retirement order, except
``pool_delete_unretired``, which puts its INSERT on the tree of a DELETE so
that the CSNs fix the order. Across rings and trees the
ports show no retirement order, so there a wrong NO_SPACE is seen only when
it breaks ring order or a tree's CSN order, or when the counts of successes
and failures differ from a serial order.

The need of a large set operation output comes from a measured earlier
output of the same inputs (``pool_set_then_inserts``), because the
specification does not fix the output's shape. That test therefore checks
the outcomes in retirement order given the design's own output size, and
that this size is a well-formed one and the same both times. The ports do
not show whether a command ran alone or waited for the pool, so
``pool_threshold`` checks only the outcomes and the pool registers on each
side of 288 free nodes, and not the waiting itself.

The ports do not show whether a leaf edit reused its first pass's path or
whether a lookup started from the path cache, so ``no_space_recover`` checks
only that lookups and edits after a NO_SPACE complete correctly. Nor do they
show when a count-add runs: ``evicted_ancestor`` counts memory reads of the
level-1 node while the INSERT below it is in flight, which covers a miss of
the first pass as well as one of a count-add. ``latch_release_waiters``
spreads the three INSERTs over 0 to 16 cycles and cannot see whether the two
waiters were released in one cycle. ``scan_beside_merges`` prints the
DELETE latency and does not check it, because the interface specification
gives no bound.

Node write errors and free-list errors are not tested. A read error in an
update's second pass is reached only through cache pressure on the sets of
one INSERT's path, and the test fails when none of its tries lands there.
The completion of the command whose read failed fatally is not checked,
because the interface specification does not give it. MEM_ERROR from a node
read error is predicted for SEARCH, whose node path is known exactly, and
for scans and set operations on inputs that no update has changed since the
builder wrote them, and a scan output write error for scans whose pairs
reach the failing range. PRED, SUCC, MIN, MAX and COUNT on a failing node are
not predicted. Whether a command may read a faulty node it does not need is
decided from the one leaf of each input that the engine may read ahead. The
interface specification does not say whether an update's second pass follows
right links as a lookup does, so ``update_fault_insert`` accepts an INSERT
through a raised parent entry that completes OK as the model gives it, and
checks the give-up rules only when it completes MEM_ERROR. No INSERT that
gives up while it splits is built, because the specification names no node
that a split reads beyond the path that the first pass has already checked.
That a merge checks the sibling it reads is taken from the Errors table, which
speaks of changes that could not be split or merged. The scan buffer is
checked once the engine is idle, not when the completion arrives.

Planted faults
--------------

The planted faults are deliberate test bugs. Each is a one-line change to a
copy of the RTL, run against the unit test named in its row of
``dv/mutants/mutants.tsv``, and it counts as caught when that test fails.
A compile error or a wall-clock time-out never counts as caught, while the
testbench's own cycle watchdog does. ``dv/mutants/draw.sh`` drew the lines
with ``shuf`` (seed 20261220) from the statements of each unit that hold an
operator of ``dv/mutants/operators.tsv``, half of them from control lines,
and took the first operator of that list that applies to each line. A unit's
rows were drawn and committed in the landing where its own tests first
passed, before any run. One row of the node cache left the table because its
line was gone after a rewrite, and a row drawn with the next seed took its
place. Later rewrites removed the lines of a datapath row (M21) and of a
dispatcher row (M28, one of the two waived rows), and rows drawn for the same
units took their places (M35 with seed 8, after seed 7 gave a line that
another row already holds, and M34 with seed 7). One row is waived, with its
reason in the table.
``make mutants`` runs them all.

When the tree latch replaced the anchor crabbing, the line of every row was
still in the RTL, so no row left the table and none was drawn. The two rows
of the update engine's control and data (M32 and M33) now sit more than a
hundred lines above where they were drawn in ``fx_update_modify.sv``, and
most other rows have moved since their draws too. The runner finds a row's
text first in the file it was drawn from, at the copy nearest the drawn
line, and looks in the unit's other files only when that file has none. That second case holds
for the rows whose modules were split into several files since the draw
(M17 and M19 in the node cache's decision logic, M25 and M26 in the
dispatcher's retire stage). Before the runner kept a row in its own file,
the reset branch of M24 was taken from another file of the node cache, which
has a nearer copy of the same text. It now falls on the tree table's reset
in ``fx_nodecache_tree.sv``, and the node cache test catches it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows (control, data)
     - Caught
   * - frontend
     - 5 (3, 2)
     - 5
   * - dispatch
     - 4 (3, 1)
     - 4
   * - search
     - 5 (3, 2)
     - 5
   * - nodecache
     - 5 (3, 2)
     - 4, M15 waived
   * - memory
     - 4 (2, 2)
     - 4
   * - update_datapath
     - 4 (2, 2)
     - 4
   * - update
     - 2 (1, 1)
     - 2
   * - scanset
     - 3 (2, 1)
     - 3
   * - Total
     - 32 (19, 13)
     - 31, 1 waived

These figures come from ``make mutants`` with ``MUTANT_JOBS=4`` on the tree
latch RTL (commit ``acff087``), which ended with no failure in 3 min 5 s of
wall-clock time on a shared machine. Each row ran its unit test with seed 1
only. The log of every caught row shows a failed check of the testbench or
a bound assertion, not a build error. The reason of M15's waiver still
holds, because the rewrite did not change the tree read register. The rows of the update engine are drawn
from ``fx_update_modify.sv`` only, so the tree latch, the leaf latch, the
slots and the ports of the rewritten engine carry no planted fault. The
draws add rows only when a line is gone or a unit's share shrinks, and
neither happened here.

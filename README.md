# Forssa-IDX

Forssa-IDX is an ordered key-value index engine for an in-memory database
accelerator. It keeps up to 64 B+trees of 64-bit keys and 64-bit values in
host memory and runs commands that software posts in eight submission rings.
Up to 32 commands are in flight at once over a 256-bit AXI4 memory port, and
every result matches a serial execution in commit-sequence order.

```
 AXI4-Lite --> fx_frontend --(op)--> fx_dispatch --(ready op)--> fx_search <---> fx_nodecache
   irq <----   rings, CSRs,          32 contexts,      |          8 stages a      512 nodes in 8
               decode, keys,         hazards, CSNs,    |          level, 30-way   banks, tree table,
               completions           ring-order retire |          compare         path cache
                    ^                                  +--> fx_update  (latches, splits, merges)
                    |                                  +--> fx_scanset (scans, set operations)
                    |                                                                  ^
                    +------------------------- fx_memory ------------------------------+
                               AXI4 manager, 32 node reads by ID, write-back buffer,
                               allocator, free stack, limbo                    --> AXI4
```

## Features

- Registers and doorbells on AXI4-Lite, eight submission and completion rings
  with phase bits, and a level interrupt. A ring enable while the ring's
  commands are in flight is refused and flagged in `RING_STATUS`. The
  register header for software is in `include/fx_regs.h`.
- SEARCH, INSERT (with overwrite), DELETE, PRED, SUCC, MIN, MAX, COUNT, SCAN,
  UNION, INTERSECT and DIFFERENCE.
- Key composition from four result registers per ring, with decode waiting on
  a register still owed by an older command of the same ring.
- Ordering by per-tree and per-key hazards over 32 contexts, retirement in
  ring order and a commit sequence number per tree.
- One node pool for all trees, seen in retirement order. Every INSERT
  earmarks nine nodes for its second pass and every DELETE nine until it
  retires, an INSERT's second pass waits only while the free nodes do not
  cover every earmark, and set operations run alone, so every NO_SPACE and
  OK matches the serial execution.
- A 256 KiB node cache of eight banks read together, with pinning of the top
  two levels, 32 misses in flight, a per-tree cached path and count-adds.
- Inserts and deletes with splits, borrows, merges, root split and collapse
  in eight update slots, under a per-tree latch that leaf edits share and
  structural changes hold alone, except that a leaf split whose parent has
  room holds it beside splits and leaf edits under other parents. A leaf
  edit latches only its leaf and takes a one-cycle path of its own, and
  structural changes share one node datapath.
- A bounded node request arbitration in the node cache: latched update reads
  go first, the scan and search ports get the free slots in turn, and no
  port waits more than 36 cycles.
- Node checks on every read of a tree. A descent that fails them 64 times in
  one pass, which only a tree that breaks the hand-in rules can cause,
  completes MEM_ERROR and sets `STATUS.TREE_FAULT`. A scan or set operation
  treats a node that fails them as a failed read, so it ends on any tree.
- Scans into host buffers and set operations that build their output tree on
  the right edge.
- An AXI4 manager with interleaved read data, a four-node write-back buffer
  that forwards to later reads, a bump allocator, a free stack that spills to
  host memory, and a limbo that holds freed nodes until no reader can see
  them.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, with `fx.f` as its file list |
| `include/` | the register header for software |
| `dv/` | unit testbenches, the top-level testbench, checkers, planted faults, test inputs |
| `doc/` | specification, microarchitecture, design review, protocol model, verification plan |
| `model/` | protocol models |
| `syn/` | constraints, layout settings, synthesis and layout results |
| `tools/` | the commands of the simulator, the synthesis tool, the router and the equivalence checker, see `tools/README.rst` |

## Running

The test command is `make ci` (CI calls it through `.ci/run`, which installs
what it needs first). It runs lint, the elaboration check, every unit test
and top-level test, the testbench self-test, a run from a random start state,
the formal proofs, line and branch coverage, and the planted faults. `make
model` runs the protocol models, `make synth` the synthesis, and `make pnr`,
`make equiv`, `make netlist-smoke` and `make netlist-reset` the layout and
netlist sign-off (see `syn/README.rst`), all outside CI.

## Release

Release 1.0 is tagged `v1.0`. Since then the update engine takes a per-tree
latch with a shared and an exclusive mode in place of the anchor and node
latches. A set operation's node writes keep the node cache coherent, a ring
enable is refused while the ring's commands are dispatched, and a taken ring
restart discards the ring's fetched descriptors that were not dispatched.
The layout constraints give each signal between two units a setup and a hold
budget on each side, and the signals that did not fit their budgets leave a
register: the front end's retire ready (behind a skid entry), the
dispatcher's scan start, the search pipeline's tree table read, the update
engine's tree table change and the memory unit's reservation answers, which
come a cycle after the request. No new release is marked, because the 70/30 target is
missed (see Known issues).

The update engine takes over pass one's path for leaf edits whenever the
tree's structure version has not changed since pass one. A slot also keeps
the path of its own descent across structural changes that write none of
its nodes, a waiter is granted the tree latch in the cycle its holder
releases, and an insert's count-adds above its change go out during its
writes. A leaf split whose parent has room takes the tree latch in a local
mode beside splits under other parents, a first leaf edit names pass one's
level-1 node and runs beside them, and the structural engine writes a split
in 26 cycles. The node pool is handed out with nine-node earmarks rather
than by running every INSERT alone below 288 free nodes. The testbench
figures below were measured on the final tree.

## Measured results

Figures from the top-level testbench against the customer's targets, on
seeds 1 and 2. Each names the make target that measured it. The 70/30 figures
are measured at the ports like the idle SEARCH, from the last read beat of a
command's descriptor to the first cycle of its completion write, with four
commands posted on each ring and every command of the mix counted (see
`doc/verification.rst`).

| measure | target | measured | make target |
| --- | --- | --- | --- |
| idle SEARCH, height four from the root, four resident nodes, last descriptor beat to completion write | at most 48 cycles | 47 cycles | `make top-latency` |
| the same from the cached leaf (one node, no target) | | 23 cycles | `make top-latency` |
| resident random SEARCH, height three, 32 in flight, one ring | one per 6 cycles or better | one per 3.00 cycles | `make top-throughput_one_ring` |
| the same from eight rings | one per 6 cycles or better | one per 3.00 cycles | `make top-throughput_eight_rings` |
| the same at height four, one ring and eight rings | one per 6 cycles or better | one per 3.41 to 3.42 and 3.40 to 3.42 cycles | `make top-throughput_depth4_one_ring`, `make top-throughput_depth4_eight_rings` |
| SEARCH on a tree over eight times the cache, 150 ns memory | at least 70% of read bandwidth | 100% | `make top-bandwidth` |
| 70/30 SEARCH and INSERT at full load with splits, four trees that nothing has read | no command over 600 cycles | missed: worst 801 and 804 cycles, mean 165.7 and 169.3, 26 and 28 of 4,000 over 600 | `make top-latency_mix` |
| the same on one tree | no command over 600 cycles | worst 495 and 469 cycles | `make top-latency_mix_one_tree` |
| the same on one tree of 167 full leaves, every node read once before, 1,400 SEARCHes and 600 INSERTs | no command over 600 cycles | worst 522 and 404 cycles, mean 132.9 and 123.2; missed on seed 5 (644 cycles, one command over 600) | `make top-latency_mix_full_leaves`, and `TOP_SEEDS=5` for the miss |
| the same on four trees of 50 full leaves | no command over 600 cycles | worst 496 and 398 cycles, mean 132.6 and 122.1 | `make top-latency_mix_full_leaves_four_trees` |
| the same on one tree of 5,000 keys with random leaf fill, `AVAILABLE` 200 | no command over 600 cycles | worst 299 and 285 cycles, mean 108.1 and 109.2, every INSERT OK | `make top-latency_mix_short_pool` |
| the same on four trees of 1,500 keys, `AVAILABLE` 200 | no command over 600 cycles | worst 240 and 235 cycles, mean 103.1 and 103.0 | `make top-latency_mix_short_pool_four_trees` |
| 32 INSERTs into leaves with room, four on each ring, `AVAILABLE` 300 and then 200 | no command over 600 cycles | worst 300 and 297 cycles on seed 1, 289 and 279 on seed 2 | `make top-pool_short_burst` |

Other checks and their figures:

| check | result | make target |
| --- | --- | --- |
| line and branch coverage of `rtl/`, target 90% | 99.1% of lines, 99.1% of branches, 81 of 81 cover-point bins | `make coverage` |
| planted faults (32 one-line faults across the eight units) | 31 caught, 1 waived with its reason | `make mutants` |
| formal proofs of dispatch ordering and the pool gate, contexts freed once, tree latch modes (with the local mode) and age order, leaf latch exclusivity and hand-off | all pass (dispatcher bounded at 20 cycles) | `make formal` |
| protocol models: two runs of the tree latch protocol, four of the dispatcher's pipeline (one with the pool gate) and one of the local latch mode | all pass, longest run 207 s on two threads | `make model` |
| node cache port wait under saturating update and scan traffic, bound 36 cycles | worst 34 cycles on both seeds | `make top-cache_port_saturation` |
| synthesis at the slow corner, 400 MHz | met: worst setup slack 0.2 ps, 748,846 cells, 149,630 registers (budget 150,000), 214,925 um2 | `make synth` |
| synthesized whole-design netlist, smoke test and reset from unknown state | both pass on that netlist | `make netlist-smoke`, `make netlist-reset` |

Registers and setup slack per unit in that `make synth` run:

| instance | registers | cells | worst slack (ps) |
| --- | --- | --- | --- |
| `u_frontend` | 14,077 | 61,092 | 49.3 |
| `u_dispatch` | 10,862 | 51,394 | 0.2 |
| `u_search` | 18,216 | 81,472 | 196.9 |
| `u_nodecache` | 37,062 | 200,853 | 39.4 |
| `u_update` (budget 30,000) | 28,138 | 136,331 | 8.0 |
| `u_scanset` | 25,320 | 106,213 | 32.0 |
| `u_memory` | 15,953 | 71,297 | 156.8 |

Layout runs unit by unit, each unit as its own top with its neighbours'
borders as port delays, from one `config.mk` and one SDC in `syn/layout/`,
because the whole design is far past 40,000 cells. The port delays are the
unit border budgets that `make borders` derives from the unit netlists. The
results per unit, and which RTL and constraints each was measured on, are in
`syn/README.rst`.

| unit | layout at 400 MHz: setup and hold slack at the slow corner, then at the fast corner (ps) | equivalence of the routed netlist | make targets |
| --- | --- | --- | --- |
| `fx_frontend` | pass: setup 39.4, hold 55.8; setup 222.1, hold 13.4 | proved | `make pnr-frontend`, `make equiv-frontend` |
| `fx_dispatch` | pass: setup 117.7, hold 71.3; setup 325.2, hold 22.5 | proved | `make pnr-dispatch`, `make equiv-dispatch` |
| `fx_search` | pass: setup 10.2, hold 35.7; setup 229.2, hold 17.6 | proved | `make pnr-search`, `make equiv-search` |
| `fx_nodecache` | pass: setup 24.8, hold 18.9; setup 105.4, hold 20.8 | proved | `make pnr-nodecache`, `make equiv-nodecache` |
| `fx_update` | pass: setup 20.1, hold 37.9; setup 251.1, hold 29.2 | proved in two steps | `make pnr-update`, `make equiv-synth-update`, `make equiv-layout-update` |
| `fx_scanset` | pass: setup 43.4, hold 40.4; setup 268.2, hold 26.9 | proved | `make pnr-scanset`, `make equiv-scanset` |
| `fx_memory` | pass: setup 58.3, hold 28.4; setup 138.8, hold 14.5 | proved | `make pnr-memory`, `make equiv-memory` |

Every unit was laid out on the current RTL with the budgets of
`syn/layout/fx_borders.tcl`, which `make borders` wrote from the current unit
netlists, after plain `make synth` on a fresh clone (see `syn/README.rst`
for how the runs were split to fit the session). Every net is routed with no
router DRC violation in all seven, and all seven meet both corners. The
hold budgets assume that the clock reaches the earliest register of one
unit at most 60 ps after the earliest register of any other, which the
top-level clock tree must meet.

## Known issues

Each item is a line and its reason.

- The 70/30 target is missed in two runs. On four trees that nothing has
  read, the commands over 600 cycles (worst 801, `make top-latency_mix`)
  are among the first 32 of the mix. They wait for node fills while the
  read channel carries a beat in nearly every cycle, since each cold
  descent reads every node of its path in 16 beats. On one tree whose
  leaves are all full, `make top-latency_mix_full_leaves` meets the target
  on seeds 1 and 2 (522 and 404 cycles) and on seeds 3, 4 and 6 to 8, and
  misses it on seed 5 (`TOP_SEEDS=5`) with one command of 644 cycles, an
  INSERT that restarted once and then waited 318 cycles for its tree
  latch. Local splits of one tree still take the one structural engine in
  turn, and leaf edits under a parent with a local holder, and those that
  cannot name their parent, wait for the splits. The run stays on the
  known-failing list.
- On a short pool an INSERT's second pass waits while the free nodes do not
  cover nine for it and nine for every earmark held, and the second passes
  of the INSERTs and DELETEs behind it wait with it. While fewer than nine
  nodes are free every INSERT runs alone. A set operation in flight holds
  back every INSERT and DELETE taken after it whatever the pool size. An
  INSERT that overwrites takes no node but still earmarks nine. After a
  fatal halt, a command that runs alone and never finishes holds back the
  second passes of the INSERTs and DELETEs of every ring taken after it.
- The NO_SPACE tests see only the ports, so across rings and trees a wrong
  outcome is caught only where it breaks ring order, a tree's CSN order or
  the counts of OK and NO_SPACE. Their reference model follows a pool
  exactly only through splits, forced leaf merges and small set operations.
  `pool_set_then_inserts` takes its UNION's node count from a first UNION
  of the same inputs, checked only to lie in the legal range, because the
  specification does not fix the output tree's shape. `reserve_contention`
  still accepts a set operation's NO_SPACE beside reservations.
- Pass one hands its path to the update engine, but not its leaf's fill or
  the siblings on its path, so an op whose leaf turns out unsafe still reads
  that leaf under the shared latch and then descends again under the
  exclusive latch. The watch that keeps a slot's path across other
  structural changes covers only a path the slot read itself. An op whose
  pass one met a structure change, or began below the root, descends again
  under the shared latch.
- The node cache fetches a count-add's node again when its fill read fails,
  rather than halting dispatch (`make top-fatal_second_pass` showed a root
  read three times, the second failing, before the test was changed). Since
  pass one's path is reused, a count-add can be the first access of pass two
  to an ancestor, and an insert's early count-adds can miss in the middle
  of its split. By the cache's rules a node whose reads always fail would
  then be fetched without end while its tree latch is held, and no test
  covers that case.
- Three signals between units do not fit the border budgets of the current
  unit netlists (`syn/README.rst` lists them): the node cache's scan and
  search request readies, which wait on its own slot-free logic, and
  `scan_mem_alloc_valid`. Their deficit is taken from the allowances that
  cover the border clock's span over the corners.
- The node cache meets its layout only with setup repair aiming 80 ps past
  zero, and by 24.8 ps at the slow corner, because the final extraction
  takes tens of picoseconds off its paths between the die edge and the
  registers beside its banks. Its clock reaches its registers over some
  300 ps between the corners, most of its 400 ps allowance.
- The memory unit meets hold only with a repair margin of 60 ps, since
  extraction took about 38 ps off the hold paths into its write-back
  buffer's macros, which was not explained.
- The border checker around the node cache (`dv/checkers/fx_border_checker.sv`)
  leaves out cases that the unit documents do not settle or state in two
  ways (`doc/verification.rst` lists them), and its rule that an update and a
  publish in one cycle name different trees is never reached by the tests.
- The free count that the pool gate compares is two cycles old. That is
  safe because an INSERT's last reservation comes at least two cycles before
  its update result, which no assertion checks. The update unit testbench
  offers no pass one paths, so it never makes a named shared request, and
  the named mode is reached only by the top-level tests and the tree latch
  proof. The update checker lets a local or named holder read the tree table
  in the cycle a local change on another parent sits in its register.
- The 60 ps bound on the clock skew between units is an estimate and a
  requirement on a top-level clock tree that is not built.
- The whole design meets 400 MHz in synthesis by only 0.2 ps (`make
  synth`), on a path from the search pipeline's context state into the
  address of the dispatcher's scan start RAM, which crosses a unit border.
  Slacks of a few tens of picoseconds move between runs with small changes
  elsewhere, so a change in either unit can make `make synth` fail.
- `fx_update_slot.sv` (790 lines), `fx_update_modify.sv` (700),
  `fx_update.sv` (698) and `fx_dispatch.sv` (696, of which 557 are logic)
  are past the size at which the house style splits a file.
- The update engine's equivalence proof treats an unknown value of the RTL
  as free, because its RTL has overlapping `unique case` items and array
  reads past the end where synthesis may build any value.
- The interface specification lets an update that gives up its second pass
  leave the subtree counts on its path off by up to 64. The engine now adds
  no count before its leaf is written, and `make top-update_fault_insert`
  and `make top-update_fault_delete` show the counts unchanged.
- A set operation that meets a node read error in its building pass after it
  allocated a node halts the engine with a fatal error. The nodes it kept are
  recovered by the restore procedure of the interface specification, not
  given back by the engine.
- After a fatal halt the node cache can still write dirty nodes back, so
  memory is not a valid image of the tree that the failed command was
  changing. The specification says so.
- The front end holds 14,077 registers against its own budget of 13,000
  (`make synth-frontend`), 96 of them the ring of each descriptor pool
  entry and about 300 its completion skid entry, and the scan and set
  engine 25,384, because its read-ahead leaf
  registers were not moved behind the RAM wrapper. The whole design is
  within its budget.
- The formal proof of the dispatcher is bounded at 20 cycles after reset. Two
  attempts at an induction proof did not close (the next invariant needed is
  written in `doc/formal.rst`). The tree latch has a full proof at four
  slots, and the leaf latch at one and two entries per slot but not at its
  default of ten.
- The protocol model has no liveness proof and runs at most three commands
  on one tree of two levels, and the pipeline model's runs
  keep the free contexts in order, so they do not check which free context
  the allocator takes. No run combines four contexts, two keys and tree
  operations. The pool run has three contexts, a pool of two nodes and an
  earmark of one node, and leaves out lookups that end a command, and the
  local latch model has one root, two parents and three leaves, no full
  parent and no allocator.
- The search checker lets tree readers restart or step right only in tests
  whose names begin with `tree_fault` and in `pred_right_link`. The `flush_traffic` test checks that no command
  completes during a flush, but it did not bring back the hang that the
  flush rule removes.
- The planted faults of the update engine are one in its structural engine
  (M32) and one in the load of pass one's path (M36), which the unit
  testbench never drives, so M36 is run against `make top-update_random`.
  The tree latch, the leaf latch, the slots and the ports have none.
- The design is laid out unit by unit, not in one piece, so paths that cross
  a unit border are timed only by `make synth`, with ideal clocks, and by
  the port budgets of the units.
- Area is high for the node count: 210,956 um2 in synthesis, of which the
  node cache's macros take about half.

# Hash-join and radix-partitioning engine

The repository also holds a companion block of the same accelerator, a
hash-join and radix-partitioning engine. It splits relations of 16-byte
tuples in host memory into partitions and joins a partition of one relation
against a partition of another. It shares no state with the index engine and
builds and tests alone, from its own file list `rtl/hj/fx_hj.f`, with its
top `fx_hj_top`. Only the RAM wrappers and the reset synchronizer are common
files.

```
 AXI4-Lite --> fx_hj_frontend --(job, pass commands)---------------------+
   irq <----   registers, ring,                                          |
               decode, jobs,     fx_hj_stream --> fx_hj_hash --> fx_hj_partition --+
               completions        reads, FIFO      CRC-64,   \    counts, lines    |
                  ^                    ^           fields     +-> fx_hj_table --> fx_hj_output
                  |                    |                          build, probe    records, lines
                  +--------------- fx_hj_memory <------------------------------------+
                                   AXI4 manager --> AXI4
```

## Features

- One submission ring of 64-byte job descriptors and one completion ring of
  32-byte entries, with a doorbell, phase bits and a level interrupt. The
  register header for software is `include/fx_hj_regs.h`.
- PARTITION into 2 to 256 partitions by key bits (RADIX) or CRC-64 bits
  (HASH), in two passes with a partition table, write-combining lines and a
  stable order within each partition. COUNT_MISMATCH when the input changes
  between the passes, with no write outside the output.
- BUILD of up to 8,192 tuples into an on-chip table of a tuple store and a
  directory of eight-slot bucket lines with overflow lines, and PROBE with
  INNER, SEMI and ANTI joins. Records come in probe order and matches in
  build order. A PROBE that fills its buffer stops OUTPUT_FULL with the
  counts to resume it, even within one probe tuple's matches.
- Every INVALID case, TABLE_FULL and NO_TABLE decided before any read, and
  read and write errors that end a job MEM_ERROR once its reads have
  returned and its writes have their responses.
- An input stream with eight 16-beat reads in flight, and a write path that
  streams one 32-byte record per cycle.

The specification is `doc/hj/interface.rst`. The microarchitecture, unit
documents, design review, verification plan and synthesis results are in
`doc/hj/`.

## Running

`make hj-lint`, `make hj-elab`, `make hj-test` (unit tests, top-level
tests, target runs and a run from a random start state), `make hj-formal`
(bounded proofs of the stream unit, the output unit and the front end's job
order) and `make hj-coverage` (line and branch coverage of `rtl/hj` and the
verification plan's cover points) are part of `make ci`, and so are the
block's planted faults (`make hj-mutants`).
`make hj-synth` synthesizes the block outside CI (also part of `make
synth`), `make hj-pnr` lays it out whole (also part of `make pnr`), `make
hj-equiv` checks the routed netlist against the RTL, and `make
hj-verilator-smoke` builds the top-level testbench under Verilator.

## Measured results

Figures from the top-level testbench against a 150 ns memory model with no
backpressure, the same on seeds 1 and 2, and from synthesis at the slow
corner.

| measure | target | measured | make target |
| --- | --- | --- | --- |
| PARTITION of 65,536 tuples into 256 partitions, HASH, each pass | at least 0.9 tuples per cycle | 0.996 and 0.992 | `make hj-top-rate_partition` |
| BUILD of 8,192 distinct keys | at least 0.9 tuples per cycle | 0.984 | `make hj-top-rate_build` |
| PROBE of 65,536 tuples, full table, half matching, INNER | at least 0.9 tuples per cycle | 0.984 | `make hj-top-rate_probe` |
| records of one probe tuple with many matches | one INNER record per cycle | 1.000 | `make hj-top-rate_matches` |
| idle PROBE of one matching tuple, descriptor's last beat to completion write | at most 200 cycles | 154 cycles | `make hj-top-latency_probe` |
| synthesis at 400 MHz | no failing endpoint | worst slack +224.3 ps, 48,662 cells, 11,803 registers, 221 macros, 123,367 um2 | `make hj-synth` |
| layout of the whole block at 400 MHz | every net routed, no router DRC violation, no negative slack at WC and BC | 79,208 nets routed, 0 DRC, setup +362.2 ps (WC) and +980.4 ps (BC), hold +51.0 ps (WC) and +16.3 ps (BC) | `make hj-pnr` |

Other checks:

| check | result | make target |
| --- | --- | --- |
| line and branch coverage of `rtl/hj`, target 90% | 100.0% of lines (1,290) and of branches (551), 38 of 38 cover-point bins, 8 points excluded with their reasons | `make hj-coverage` |
| formal proofs: every tuple of a pass read and handed on once, every record written once, jobs and completions in order, progress bounds | pass, bounded at 16, 14 and 24 cycles | `make hj-formal` |
| planted faults (30 one-line faults across the units) | 26 caught, 3 proved equivalent, 1 waived with its reason | `make hj-mutants` |

## Known issues

- The routed block is not proved equal to its RTL. `make hj-equiv` ends
  without an answer, because the equivalence checker does not accept the
  reset synchronizer's register in front of the clears, which holds the
  complement of its RTL register in the kit's flip-flop models (see
  `doc/hj/synthesis.rst`). The routed netlist is proved equal to the
  synthesis netlist (`make hj-equiv-layout`). The block's netlists were not
  simulated.
- Its formal proofs are bounded (16, 14 and 24 cycles) at small sizes, and
  the partition unit, the table and the output unit's partition lines have
  none. `doc/hj/verification.rst` lists what they leave out.

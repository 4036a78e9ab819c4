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
- A 256 KiB node cache of eight banks read together, with pinning of the top
  two levels, 32 misses in flight, a per-tree cached path and count-adds.
- Inserts and deletes with splits, borrows, merges, root split and collapse
  in eight update slots, under a per-tree latch that leaf edits share and
  structural changes hold alone. A leaf edit latches only its leaf and takes
  a one-cycle path of its own, and structural changes share one node
  datapath.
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
latches, and the 70/30 target is met. A set operation's node writes now keep
the node cache coherent, a ring enable is refused while the ring's commands
are in flight, and the layout constraints give each signal between two units
a budget on each side that adds up to the period. No new release is marked,
because the update engine and the node cache do not yet meet those budgets in
layout (see Known issues).

The update engine also takes over pass one's path for leaf edits, which
skips the descent under the shared latch whenever the tree's structure
version has not changed since pass one. The testbench and synthesis figures
below were measured on the final tree. Layout and equivalence were run just
before the path reuse and a change of the update datapath's totals.

## Measured results

Figures from the top-level testbench against the customer's targets, on
seeds 1 and 2. Each names the make target that measured it. The 70/30 figures
are measured from decode (the command's handshake into the dispatcher) to the
first cycle of its completion write, with all 32 contexts busy in at least
95% of the measured window, as `doc/verification.rst` describes.

| measure | target | measured | make target |
| --- | --- | --- | --- |
| idle SEARCH, height four from the root, four resident nodes, last descriptor beat to completion write | at most 48 cycles | 46 cycles | `make top-latency` |
| the same from the cached leaf (one node, no target) | | 22 cycles | `make top-latency` |
| resident random SEARCH, height three, 32 in flight, one ring | one per 6 cycles or better | one per 3.00 cycles | `make top-throughput_one_ring` |
| the same from eight rings | one per 6 cycles or better | one per 3.00 cycles | `make top-throughput_eight_rings` |
| the same at height four, one ring and eight rings | one per 6 cycles or better | one per 3.42 to 3.43 and 3.41 to 3.42 cycles | `make top-throughput_depth4_one_ring`, `make top-throughput_depth4_eight_rings` |
| SEARCH on a tree over eight times the cache, 150 ns memory | at least 70% of read bandwidth | 100% | `make top-bandwidth` |
| 70/30 SEARCH and INSERT at full load with splits, four trees, every node read once before | no command over 600 cycles | worst 350 and 386 cycles, mean 169 and 176 | `make top-latency_mix` |
| the same on one tree | no command over 600 cycles | worst 532 and 568 cycles, mean 181 and 186 | `make top-latency_mix_one_tree` |
| the first 32 commands of the same mix on cold trees, four trees and one tree (no target) | | worst 727 and 635, and 571 and 397 cycles | `make top-latency_mix`, `make top-latency_mix_one_tree` |

Other checks and their figures:

| check | result | make target |
| --- | --- | --- |
| line and branch coverage of `rtl/`, target 90% | 99.2% of lines, 99.0% of branches, 81 of 81 cover-point bins | `make coverage` |
| planted faults (32 one-line faults across the eight units) | 31 caught, 1 waived with its reason | `make mutants` |
| formal proofs of dispatch ordering, contexts freed once, tree latch modes and age order, leaf latch exclusivity and hand-off | all pass (dispatcher bounded at 20 cycles) | `make formal` |
| protocol models, two runs of the tree latch protocol and three of the dispatcher's pipeline | all pass, longest run 78 s on two threads | `make model` |
| node cache port wait under saturating update and scan traffic, bound 36 cycles | worst 34 and 35 cycles | `make top-cache_port_saturation` |
| synthesis at the slow corner, 400 MHz | missed: worst setup slack -2.1 ps on five endpoints of one path across units, 716,938 cells, 139,118 registers (budget 150,000), 210,396 um2 | `make synth` |
| synthesized whole-design netlist, smoke test and reset from unknown state | both pass on the release 1.0 netlist, not run again | `make netlist-smoke`, `make netlist-reset` |

Registers and setup slack per unit in that `make synth` run:

| instance | registers | cells | worst slack (ps) | failing endpoints |
| --- | --- | --- | --- | --- |
| `u_frontend` | 13,680 | 60,309 | 46.7 | 0 |
| `u_dispatch` | 10,422 | 46,432 | -2.1 | 5 |
| `u_search` | 18,139 | 85,871 | 88.9 | 0 |
| `u_nodecache` | 28,870 | 175,033 | 195.6 | 0 |
| `u_update` (budget 30,000) | 26,810 | 135,970 | 127.6 | 0 |
| `u_scanset` | 25,255 | 105,131 | 129.7 | 0 |
| `u_memory` | 15,940 | 69,496 | 159.9 | 0 |

Layout runs unit by unit, each unit as its own top with its neighbours'
borders as port delays, from one `config.mk` and one SDC in `syn/layout/`,
because the whole design is far past 40,000 cells. The port delays are the
unit border budgets that `make borders` derives from the unit netlists. The
results per unit, and which RTL and constraints each was measured on, are in
`syn/README.rst`.

| unit | layout at 400 MHz (setup and hold slack, slow and fast corner) | equivalence of the routed netlist | make targets |
| --- | --- | --- | --- |
| `fx_frontend` | pass: setup 507.2 and 1,183.8 ps, hold 47.2 and 31.8 ps | proved | `make pnr-frontend`, `make equiv-frontend` |
| `fx_dispatch` | pass: setup 639.6 and 1,211.4 ps, hold 39.6 and 28.6 ps | proved | `make pnr-dispatch`, `make equiv-dispatch` |
| `fx_search` | pass: setup 203.9 and 966.3 ps, hold 39.5 and 20.0 ps | proved | `make pnr-search`, `make equiv-search` |
| `fx_nodecache` | current RTL with the border budgets: missed, setup -106.2 and -19.9 ps, hold -6.9 and +19.5 ps. Before the tree latch change, with 500 ps on every port: pass, setup 462.4 and 1,056.3 ps, hold 57.8 and 19.6 ps | proved on the current RTL | `make pnr-nodecache`, `make equiv-nodecache` |
| `fx_update` | current RTL with the border budgets: missed, setup -110.9 and +77.5 ps, hold 27.8 and 32.0 ps. Before the tree latch change, with a 250 ps allowance: pass, setup 20.3 and 105.0 ps, hold 23.5 and 28.4 ps | proved on the current RTL, in two steps | `make pnr-update`, `make equiv-update` |
| `fx_scanset` | pass: setup 28.0 and 968.1 ps, hold 37.2 and 22.4 ps | proved | `make pnr-scanset`, `make equiv-scanset` |
| `fx_memory` | pass: setup 419.3 and 934.3 ps, hold 39.3 and 20.7 ps | proved | `make pnr-memory`, `make equiv-memory` |

Every net is routed and the router reports no DRC violation in every run
of the table. The rows of the other five units are release 1.0's, laid out
with 500 ps on every port, and were not run with the border budgets.

## Known issues

Each item is a line and its reason.

- The 70/30 target holds with 32 cycles to spare on one tree, seed 2 (568
  cycles, `make top-latency_mix_one_tree`). Before pass one's path was
  reused, its slowest INSERTs waited about 220 cycles for an update slot and
  130 to 230 for the shared tree latch behind a split, and that breakdown has
  not been measured again. The first commands on cold trees take up to 727 cycles,
  which the target does not cover.
- Pass one hands its path to the update engine, but not its leaf's fill, so
  an op whose leaf turns out unsafe still reads that leaf under the shared
  latch and then descends again under the exclusive latch, because pass one
  records no siblings. An op whose pass one met a structure change, or began
  below the root, descends again under the shared latch.
- The node cache fetches a count-add's node again when its fill read fails,
  rather than halting dispatch (`make top-fatal_second_pass` showed a root
  read three times, the second failing, before the test was changed). Since
  pass one's path is reused, a count-add can be the first access of pass two
  to an ancestor. By the cache's rules a node whose reads always fail would
  then be fetched without end while its tree latch is held, and no test
  covers that case.
- The update engine and the node cache miss their layouts with the unit
  border budgets, after two attempts (`make pnr-update` -110.9 ps,
  `make pnr-nodecache` -106.2 ps of setup at the slow corner). Fourteen
  signals between units need a register or a skid entry before the budgets
  fit, among them the node cache's request readies and responses and the
  update engine's tree and node write requests. `syn/README.rst` lists them.
  The front end, dispatcher, search pipeline, scan engine and memory unit
  were not laid out again with the budgets.
- The whole design misses 400 MHz in synthesis by 2.1 ps on five endpoints
  of one path (`make synth`), after two attempts in this round. It starts at
  the read pointer of the memory unit's write-back issue queue and ends at
  the read address of the dispatcher's scan start table, through the
  handshake logic of three units. The same path had 51.0 ps to spare in the
  run before the path reuse, so it moves by about 50 ps with small changes
  elsewhere. The first attempt missed by 1.7 ps inside the update
  datapath's totals, which now have a step of their own. The path is one of
  the border signals that need a register before the budgets fit.
- `fx_update.sv` (642 lines), `fx_update_slot.sv` (629) and `fx_search.sv`
  (615) are past the size at which the house style splits a file.
- The update engine's equivalence proof treats an unknown value of the RTL
  as free, because its RTL has overlapping `unique case` items and array
  reads past the end where synthesis may build any value.
- A sibling that fails its checks above the first level of a merge cascade,
  which only a tree that breaks the hand-in rules can cause, halts the
  engine like a read error there, because the levels below are already
  written. The interface specification asks for MEM_ERROR and a tree fault.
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
- The front end holds 13,672 registers against its own budget of 13,000,
  and the scan and set engine 25,255, because its read-ahead leaf registers
  were not moved behind the RAM wrapper. The whole design is within its
  budget.
- The formal proof of the dispatcher is bounded at 20 cycles after reset. Two
  attempts at an induction proof did not close (the next invariant needed is
  written in `doc/formal.rst`). The tree latch has a full proof at four
  slots, and the leaf latch at one and two entries per slot but not at its
  default of ten.
- The protocol model has no liveness proof and runs at most three commands
  on one tree of two levels, and the pipeline model's runs
  keep the free contexts in order, so they do not check which free context
  the allocator takes. No run combines four contexts, two keys and tree
  operations.
- The search checker lets tree readers restart only in tests whose names
  begin with `tree_fault`. The `flush_traffic` test checks that no command
  completes during a flush, but it did not bring back the hang that the
  flush rule removes.
- The planted faults of the update engine (M32 and M33) are both in its
  structural engine. The tree latch, the leaf latch, the slots and the ports
  have none.
- The design is laid out unit by unit, not in one piece, so paths that cross
  a unit border are timed only by `make synth`, with ideal clocks, and by
  the port budgets of the units.
- Area is high for the node count: 209,112 um2, of which the node cache's
  macros take about half.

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

`make hj-lint`, `make hj-elab` and `make hj-test` (unit tests, top-level
tests, target runs and a run from a random start state) are part of
`make ci`, and so are the block's planted faults (`make hj-mutants`).
`make hj-synth` synthesizes the block outside CI, and `make
hj-verilator-smoke` builds the top-level testbench under Verilator.

## Measured results

Figures from the top-level testbench against a 150 ns memory model with no
backpressure, the same on seeds 1 and 2, and from synthesis at the slow
corner.

| measure | target | measured | make target |
| --- | --- | --- | --- |
| PARTITION of 65,536 tuples into 256 partitions, HASH, each pass | at least 0.9 tuples per cycle | 0.996 and 0.992 | `make hj-top-rate_partition` |
| BUILD of 8,192 distinct keys | at least 0.9 tuples per cycle | 0.984 | `make hj-top-rate_build` |
| PROBE of 65,536 tuples, full table, half matching, INNER | at least 0.9 tuples per cycle | 0.983 | `make hj-top-rate_probe` |
| records of one probe tuple with many matches | one INNER record per cycle | 1.000 | `make hj-top-rate_matches` |
| idle PROBE of one matching tuple, descriptor's last beat to completion write | at most 200 cycles | 154 cycles | `make hj-top-latency_probe` |
| synthesis at 400 MHz | no failing endpoint | worst slack +190.6 ps, 49,072 cells, 11,803 registers, 221 macros, 123,374 um2 | `make hj-synth` |

## Known issues

- The block has not been laid out, proved equal to its netlist, measured for
  line and branch coverage or given formal proofs yet.

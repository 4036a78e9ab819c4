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
  with phase bits, and a level interrupt. The register header for software is
  in `include/fx_regs.h`.
- SEARCH, INSERT (with overwrite), DELETE, PRED, SUCC, MIN, MAX, COUNT, SCAN,
  UNION, INTERSECT and DIFFERENCE.
- Key composition from four result registers per ring, with decode waiting on
  a register still owed by an older command of the same ring.
- Ordering by per-tree and per-key hazards over 32 contexts, retirement in
  ring order and a commit sequence number per tree.
- A 256 KiB node cache of eight banks read together, with pinning of the top
  two levels, 32 misses in flight, a per-tree cached path and count-adds.
- Inserts and deletes with splits, borrows, merges, root split and collapse,
  under node latches taken top-down in eight update slots. Leaf edits take a
  one-cycle path of their own, and structural changes share one node
  datapath.
- A bounded node request arbitration in the node cache: the update, scan and
  search ports share the free slots in round robin, and no port waits more
  than 36 cycles.
- A descent that fails its node checks 64 times in one pass, which only a
  tree that breaks the hand-in rules can cause, completes MEM_ERROR and sets
  `STATUS.TREE_FAULT`.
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
| the same at height four, one ring and eight rings | one per 6 cycles or better | one per 3.43 and 3.41 cycles | `make top-throughput_depth4_one_ring`, `make top-throughput_depth4_eight_rings` |
| SEARCH on a tree over eight times the cache, 150 ns memory | at least 70% of read bandwidth | 100% | `make top-bandwidth` |
| 70/30 SEARCH and INSERT at full load with splits, four trees | no command over 600 cycles | worst 882 and 949 cycles, mean 189 and 197 (missed) | `make top-latency_mix` |
| the same on one tree | no command over 600 cycles | worst 658 and 844 cycles, mean 254 and 252 (missed) | `make top-latency_mix_one_tree` |

Other checks and their figures:

| check | result | make target |
| --- | --- | --- |
| line and branch coverage of `rtl/`, target 90% | 99.6% of lines, 99.4% of branches, 79 of 109 cover-point bins | `make coverage` |
| planted faults (32 one-line faults across the eight units, 19 in control logic) | 31 caught, 1 waived with its reason | `make mutants` |
| formal proofs of dispatch ordering, contexts freed once, latch exclusivity and hand-off | all pass (dispatcher bounded at 20 cycles) | `make formal` |
| node cache port wait under saturating update and scan traffic, bound 36 cycles | worst 29 and 33 cycles | `make top-cache_port_saturation` |
| synthesis at the slow corner, 400 MHz | worst setup slack -129.0 ps (missed), 723,637 cells, 140,095 registers (budget 150,000), 210,417 um2 | `make synth` |

Registers and setup slack per unit in that `make synth` run:

| instance | registers | cells | worst slack (ps) | failing endpoints |
| --- | --- | --- | --- | --- |
| `u_frontend` | 12,906 | 56,399 | -129.0 | 9 |
| `u_dispatch` | 10,553 | 48,078 | -34.7 | 29 |
| `u_search` | 17,978 | 84,657 | 23.2 | 0 |
| `u_nodecache` | 28,840 | 174,552 | 100.2 | 0 |
| `u_update` (budget 30,000) | 28,929 | 161,651 | -5.8 | 1 |
| `u_scanset` | 25,196 | 98,486 | 191.3 | 0 |
| `u_memory` | 15,691 | 64,297 | -50.7 | 4 |

## Known issues

Each item is a line and its reason.

- The 70/30 target is missed: the worst command takes 949 cycles on four
  trees and 844 on one tree against 600 (`make top-latency_mix`,
  `make top-latency_mix_one_tree`). On four trees the slow commands are the
  first SEARCHes after a cold start, which wait for misses and wakes. On one
  tree every INSERT holds the tree's anchor latch for about 20 cycles, so the
  tree passes about one INSERT per 20 to 27 cycles, and INSERTs wait up to
  400 cycles for an update slot and 300 for the anchor. The bounded node
  cache arbitration did not move these figures, and earlier rounds brought
  the worst case down from 1,706 cycles.
- Synthesis of the whole design misses 400 MHz at -129.0 ps (`make synth`),
  on paths that the unit runs, which all meet the clock, do not see: the
  front end's fetch request (`issue_ring_q` to `request_q`), the dispatcher's
  result lookup fed from the search pipeline's result register, the memory
  unit's limbo reservation fed from the update slots' state, and one
  datapath count sum. The latch table and fill guard paths of the earlier
  runs are fixed.
- The scan and set engine holds 25,196 registers. The whole design is within
  its budget, but the read-ahead leaf registers were not moved behind the RAM
  wrapper.
- A scan checks no node header, so on a tree that breaks the hand-in rules it
  may return wrong pairs or follow a cycle of right links without end.
- A set operation that meets a node read error in its building pass after it
  allocated a node halts the engine with a fatal error. The nodes it kept are
  recovered by the restore procedure of the interface specification, not
  given back by the engine.
- After a fatal halt the node cache can still write dirty nodes back, so
  memory is not a valid image of the tree that the failed command was
  changing. The specification says so.
- An update that gives up its second pass on a tree that breaks the hand-in
  rules may leave the subtree counts on its path off by up to 64, as the
  specification states. No test covers that count change.
- The formal proof of the dispatcher is bounded at 20 cycles after reset. Two
  attempts at an induction proof did not close (the next invariant needed is
  written in `doc/formal.rst`). The latch table has a full proof at three
  slots.
- The protocol model covers three commands on a two-level tree and has no
  liveness proof. The dispatcher's pipeline model, rerun with the registered
  start offer, took 4,375 s on two threads of a loaded machine (27 minutes of
  processor time), past the five minutes that a model may take, and has not
  been cut down yet.
- Layout (`make pnr`) meets every criterion at both corners for six of the
  seven units: the dispatcher, the front end, the search pipeline and the
  update engine on the merged tree, and the memory unit and the scan and set
  engine on the tree before the last merge. The node cache routes with no
  DRC violation but misses hold at the fast corner by up to 116.1 ps on 119
  paths, most from a register straight to an output port, after a clock tree
  whose arrival spreads from 286 to 509 ps across its macros. The
  whole design is laid out unit by unit, not in one piece. The equivalence
  check proved five routed units equal to their RTL (`make equiv`); the
  update engine's proof was undecided. The synthesized whole-design netlist
  passed the smoke test and left reset with every control output known
  (`make netlist-smoke`, `make netlist-reset`). No release is marked until
  layout passes for every unit. See `syn/README.rst`.
- Area is high for the node count: 210,417 um2, of which the node cache's
  macros take about half.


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
  under node latches taken top-down in eight update slots.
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
model` runs the protocol models and `make synth` the synthesis, both outside
CI. Also outside CI, `make -k pnr` lays out each unit, `make equiv` proves
each routed unit equal to its RTL, and `make netlist-smoke` and `make
netlist-reset` simulate the synthesized netlist (see `syn/README.rst`).

## Measured results

Figures from the top-level testbench against the customer's targets, on
seeds 1 and 2. Each names the make target that measured it.

| measure | target | measured | make target |
| --- | --- | --- | --- |
| idle SEARCH, resident tree of height four, last descriptor beat to completion write | at most 48 cycles | 22 cycles | `make top-latency` |
| resident random SEARCH, 32 in flight, one ring | one per 6 cycles or better | one per 3.00 cycles | `make top-throughput_one_ring` |
| the same from eight rings | one per 6 cycles or better | one per 3.00 cycles | `make top-throughput_eight_rings` |
| SEARCH on a tree over eight times the cache, 150 ns memory | at least 70% of read bandwidth | 100% | `make top-bandwidth` |
| 70/30 SEARCH and INSERT at full load with splits | no command over 600 cycles | worst 1,219 and 956 cycles, mean 317 and 333 (missed) | `make top-latency_mix` |

Other checks and their figures:

| check | result | make target |
| --- | --- | --- |
| line and branch coverage of `rtl/`, target 90% | 99.3% of lines, 99.0% of branches | `make coverage` |
| planted faults (32 one-line faults across the eight units, 18 in control logic) | 30 caught, 2 waived with their reasons | `make mutants` |
| formal proofs of dispatch ordering, contexts freed once, latch exclusivity and hand-off | all pass (dispatcher bounded at 20 cycles) | `make formal` |
| protocol models | no error | `make model` |
| synthesis at the slow corner, 400 MHz | worst setup slack -57.7 ps (missed), 1,025,290 cells, 263,474 um2 | `make synth` |

## Known issues

Each item is a line and its reason.

- The 70/30 target is missed: the worst command takes 1,219 cycles against
  600 (`make top-latency_mix`). The single node-access port of the
  cache is close to full at this load, and searches queue behind inserts of
  their own ring. Two rounds of changes brought the worst case down from
  1,706 cycles.
- Synthesis misses 400 MHz after two rounds of fixes (see `syn/README.rst`
  for the figures of `make synth`). The remaining paths are in the update
  engine's latch table (the release key compare and hand-off) and in the node
  cache's fill guard.
- Three unit testbenches pass in the simulator but fail when built with
  Verilator for coverage (the dispatcher's retire-latency check, a node cache
  progress bound and one borrow image of the update datapath). The cause is
  not found yet, and their runs are left out of the coverage figures.
- The formal proof of the dispatcher is bounded at 20 cycles after reset. Its
  full proof did not close. The latch table has a full proof at three slots.
- A set operation that meets a node read error in its building pass does not
  give back the nodes it has already allocated and written.
- A scan or intersection may complete MEM_ERROR for a read error on a
  prefetched node that it turns out not to need.
- A lookup on a tree that breaks the hand-in rules of the specification (for
  example a root id that belongs to another tree) restarts without bound.
- The search pipeline's cache port is served after the update and scan
  engines. Its progress rests on the fill guard, which protects a filled line
  for at most 256 cycles.
- The protocol model covers three commands on a two-level tree and has no
  liveness proof. The dispatcher's pipeline model was not rerun after the
  start offers were registered.
- The halt after a node read error in an update's second pass is checked in
  the update engine's own test only, not at the top level.
- A reset in the middle of update traffic is not tested at the top level.
  The reset test resets during lookups and checks the first-cycle access
  after it.
- Two planted faults are waived, each with its reason in
  `dv/mutants/mutants.tsv`.
- `fx_nodecache.sv`, `fx_update_slot.sv` and `fx_update_modify.sv` run a
  little past 600 lines, mostly declarations and port connections.
- Area is high: the update datapath keeps about 74,000 flops so that it can
  start a command every cycle, and the search pipeline keeps a copy of the
  cached path per context.
- Six of the seven units have been laid out and meet every layout criterion
  at both corners, the memory and scan units on the tree before the last
  merge. The node cache routes cleanly and meets setup, but with a wide clock
  skew 119 paths miss hold at the fast corner by up to 116.1 ps (see
  `syn/README.rst`). The whole design has not been laid out
  in one piece, and its synthesis misses 400 MHz by up to 103.3 ps.

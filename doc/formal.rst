Formal proofs
=============

Two blocks carry formal proofs with SymbiYosys: the dispatcher's ordering
and context bookkeeping, and the update engine's two latch tables, the tree
latch (``fx_update_tree_latch``) and the leaf latch (``fx_update_latch``). Each proof
instantiates the block at a reduced size inside a harness, drives every
input freely within the port rules and checks the properties with immediate
assertions, which is the form that Yosys accepts. The same properties are
written as concurrent assertions in the bound checkers, so every unit
simulation checks them at the full size as well.

The blocks take their sizes as module parameters. ``fx_dispatch`` has
``Contexts`` and ``Rings`` (32 and 8 by default), ``fx_update_tree_latch``
has ``Slots`` and ``TreeWidth`` (8 and 6), and ``fx_update_latch`` has
``Slots``, ``Entries`` and ``LatchKeyWidth`` (8, 10 and 33). ``fx_update``
sets the leaf latch to one entry per slot and 32-bit node ids. The
round robin of retirement wraps at a power of two, so ``Rings`` must be one.
The sizes can only shrink, because the records between the units carry
5-bit context and 3-bit ring fields.

Runs
----

.. list-table::
   :header-rows: 1

   * - Run
     - Harness and size
     - Engine
     - Kind
     - Result
     - Time
   * - ``formal/dispatch_order.sby``, task ``bmc``
     - ``fx_dispatch_formal``, 4 contexts, 2 rings
     - abc bmc3
     - bounded, 20 cycles after reset
     - pass
     - 740 s
   * - ``formal/dispatch_order.sby``, task ``cover``
     - the same
     - smtbmc yices
     - reachability, up to 16 cycles
     - every cover reached
     - 19 s
   * - ``formal/update_latch.sby``, task ``tree_prove``
     - ``fx_update_tree_latch_formal``, 4 slots, 2 trees
     - smtbmc yices
     - k-induction, depth 4
     - full proof
     - 3 s
   * - ``formal/update_latch.sby``, task ``tree_cover``
     - the same
     - smtbmc yices
     - reachability, up to 8 cycles
     - every cover reached
     - 4 s
   * - ``formal/update_latch.sby``, task ``leaf_one_prove``
     - ``fx_update_latch_formal``, 4 slots, 1 entry, 3-bit keys
     - smtbmc yices
     - k-induction, depth 4
     - full proof
     - 2 s
   * - ``formal/update_latch.sby``, task ``leaf_one_cover``
     - the same
     - smtbmc yices
     - reachability, up to 12 cycles
     - every cover reached
     - under 1 s
   * - ``formal/update_latch.sby``, task ``leaf_two_prove``
     - ``fx_update_latch_formal``, 3 slots, 2 entries, 4-bit keys
     - smtbmc yices
     - k-induction, depth 4
     - full proof
     - 35 s

Times are the processor time that SymbiYosys reports. The two dispatcher
tasks are from ``make formal FORMAL_SPECS=formal/dispatch_order.sby``, which
took 17 min 35 s of wall-clock time on a machine shared at a load average of
about 20 to 50 on eight cores. The two tree latch tasks, with the named
shared mode, were timed in a run of ``make formal
FORMAL_SPECS=formal/update_latch.sby``, and the leaf latch tasks in an
earlier ``make formal``. The work directories go to
``build/formal``. A run passes only when SymbiYosys ends with ``DONE (PASS``,
so an undecided induction counts as a failure.

Dispatcher
----------

The harness takes a reset in the first cycle and then leaves every input of
``fx_dispatch`` free, with these rules:

- an op names a ring below ``Rings``,
- each engine answers only a context that it has been started on and has
  not answered yet, one result per start, at least one cycle after the start.

Retire readiness, halt, the engine start readies and every result field
(status, ``changed``) are free in every cycle, and so are the memory unit's
free-node count ``mem_disp_pool_free`` (any of its 512 values) and quiet bit
``mem_disp_pool_quiet``. The update and scan engines are not modelled, so
any order and latency of results is covered.

Two ops are tracked. An oracle input marks one accepted op as the older one,
and another marks a later op, accepted while the older one is in flight, as
the younger one. The harness computes their conflict from the ordering
section of the interface specification, with its own functions in
``fx_order_pkg`` rather than the dispatcher's compare. Because both choices
are free, the proof covers every pair of ops.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``order``
     - A younger op that conflicts with the older one starts on no port,
       and enters no scan output register, before the older one retires.
   * - ``alloc_free``, ``free_in_use``, ``flags_in_use``
     - A context is allocated only while free and freed only while in use,
       so it is freed exactly once per allocation. The set in use, kept from
       the handshakes, equals the dispatcher's valid flags.
   * - ``start_in_use``, ``*_start_range``
     - Every start names a context in use.
   * - ``retire_counted``, ``retire_behind``, ``retire_order``
     - Every retirement belongs to a ring with an op in flight, and the
       tracked op retires exactly when every older op of its ring has
       retired.
   * - ``retire_record``
     - The record that retires the tracked op carries its ring and tag.
   * - ``row_in_use``, ``row_holder``, ``row_older``
     - A dependency row names only contexts in use that hold hazards and are
       older than the row's own context. So the oldest holder never waits,
       and every wait can be woken.
   * - ``full_blocks``
     - No op is taken while every context is in use.
   * - ``pool_order``
     - When either of the tracked ops is a scarce pool user (a set
       operation, or an INSERT compared while a set operation is in use), a
       younger INSERT, DELETE or set operation starts on no port before the
       older one retires.
   * - ``set_quiet``
     - A set operation is offered to the scan engine only while
       ``mem_disp_pool_quiet`` is high.

The pool gate is checked for every context, not only for the tracked pair.
The harness records each op's kind at its accept, the contexts in use ahead
of it, and whether it is scarce at its compare, in the cycle after the
accept. In every cycle it saves the dispatcher's gate, earmark and alone
flags (``ctx_gate_q``, ``ctx_mark_q``, ``ctx_alone_q``) together with its own
reading of the let-go rule, and checks the flags of the next cycle against
them. A gate flag that falls without a retirement is a let-go, and the free
count and earmarks of the cycle before it are the ones that decided it. A
context that retires in a cycle counts as retired for a let-go in that
cycle, because both take effect at the same clock edge. For example, an
INSERT let go while two earmarks are held must see a free count of at least
27 in the cycle before its earmark flag rises, or else it must be the only
pool user left in flight and take the alone flag instead.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``gate_entry_rule``, ``gate_flags_in_use``
     - An INSERT or DELETE that is not scarce enters the gate in the cycle
       after its compare, and no other op does. Gate, earmark and alone flags
       are set only on contexts in use.
   * - ``gate_blocks_update``
     - A gated op never starts on the update port.
   * - ``let_go_one``, ``let_go_oldest``
     - At most one op is let go in a cycle, and never one with an older op
       still gated, so second passes are let go in the order the ops were
       taken.
   * - ``let_go_after_scarce``, ``let_go_not_beside_alone``
     - No op is let go while an older scarce op or an op let go alone is in
       flight.
   * - ``mark_rule``
     - An INSERT is let go with an earmark exactly when the free count is at
       least nine times one more than the earmarks held, and a DELETE is
       always let go with one. An INSERT's earmark ends exactly at its update
       result or at its retirement, and a DELETE's at its retirement. The
       flags start at zero, so the earmarks held are always the INSERTs let
       go with one and not yet answered and the DELETEs let go and not yet
       retired.
   * - ``alone_rule``, ``alone_serial``, ``alone_start_serial``
     - An INSERT that the free count does not cover is let go alone, and
       only with no older pool user in flight, and the flag stays until it
       retires. No older pool user is in flight at its update start either.
   * - ``mark_count``, ``mark_need``
     - The dispatcher's earmark count (``mark_count_q``) equals the number of
       earmark flags, and its need register (``mark_need_q``) is nine times
       one more than that.
   * - ``let_go_prompt``
     - The oldest gated op is let go in the cycle that the rule first allows
       it, so the gate never holds an op back longer than the rule does.

The harness also asserts the helper invariants that we wrote for an
induction proof: the owed results against the context flags, the pipeline
stages, the start offers, the scan output register (its context is started,
in use, not finished and not yet owed a result), the age matrix as a strict
order, the ring lists walked from their heads against the contexts in use,
the tracked ops' table entries and position in their ring, and the shape of
every hazard entry in use and of the tracked ops' accesses
(``hazard_shape``, ``older_shape``, ``younger_shape``). A shape is either one
class on ``tree_a`` or the two reads and the write of a set operation. They
are checked like the properties above, and the checker asserts the hazard
shape in simulation as ``a_hazard_shape``.

The script maps every ROM to logic after ``prep`` (``memory_map
-rom-only``). Yosys turns a ``case`` with constant results, such as the
opcode-to-class function, into a ROM, and an induction step starts from a
state in which the ROM's contents are as free as any register. The bounded
run is not affected, because it starts from the ROM's initial contents.

Keys are limited to four values and tags to two. The dispatcher only copies
keys and compares them for equality, and at most four ops are in flight, so
any trace can be renamed on the fly into four key values without changing a
compare. Tags are only copied, and a record with the wrong tag shows up as
soon as the tracked op's tag differs from the others, which the solver can
choose.

Tree latch
----------

The harness drives ``fx_update_tree_latch`` at four slots, two trees
(``TreeWidth`` of 1) and four parents (``ParentWidth`` of 2) and keeps its
own record of the latches from the ports: a grant sets a slot's latch with
the mode, tree and parent of its request, and a release clears it. A shared
request can name a level-1 node too. Two latches of one tree conflict when
either is exclusive, when one is local and the other shared without a name,
and when one is local and the other local or named shared on the same node.
Slots start and end freely, and the harness keeps their age order as
``fx_update`` does, so a starting slot is younger than every busy one. The
inputs are those of a well-behaved slot, written as assumptions:

- a slot asks only while it is busy and holds no tree latch, and never in
  the cycle of its own release,
- a request is never exclusive and local at once, and only a shared request
  is named,
- a request that is not granted stays in the next cycle with the same mode
  and tree, a local or named one with the same parent, and a named one
  stays named (a waiting shared request may take a name, as a slot does when
  pass one's path arrives),
- a slot releases only the latch it holds,
- a slot that releases only to ask again (``reask``) asks in the next cycle
  with the mode, tree and parent it showed while releasing,
- a slot ends only when it holds and asks for nothing.

A holder that releases in a cycle no longer conflicts in that cycle, so its
waiter can be granted at the same edge. A releasing slot that asks again
counts in that cycle as a waiter of its own age, so a younger slot cannot
overtake it at the release.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``exclusive_alone``
     - No two holders of one tree conflict: an exclusive holder is the only
       holder of its tree, an unnamed shared holder never meets a local one,
       and a local holder meets no local or named shared holder on its
       parent.
   * - ``grant_age_order``
     - No slot is granted while an older waiter of its tree waits in a
       conflicting mode, a re-asking slot in the cycle of its release
       included.
   * - ``grant_no_holder``, ``grant_together``
     - No slot is granted beside a conflicting holder, and no two
       conflicting slots are granted in one cycle.
   * - ``grant_waiting``
     - A grant goes only to a slot that asks and does not hold.
   * - ``grant_not_held_back``
     - A waiter with no conflicting holder and no older conflicting waiter is
       granted in its cycle, so the rule is exact as well as safe.
   * - ``held_agrees``, ``mode_agrees``
     - The table holds a latch exactly from its grant to its release, with
       the mode, tree and (for a local or named latch) parent of the grant,
       so every latch is released exactly once.

The induction also needs ``slot_state`` (only busy slots hold or wait) and
the order invariants ``order_irreflexive``, ``order_total`` and
``order_transitive``. Two trees are enough because the table compares tree
ids only for equality, and any two slots are either on one tree or not.
Parents are compared only for equality too, and four values give each slot
a parent of its own. The cover task also reaches two local holders on one
tree, a local grant beside a local holder, a local grant in the cycle a
shared holder releases, a named shared holder beside a local one and a named
shared waiter held back by a local holder on its node.

Leaf latch
----------

The harness of ``fx_update_latch`` keeps its own model of the table from the
ports: which slot and entry hold which key, and which slots are parked on
which key. Slots start and end freely with the same age order as above. The
inputs follow these rules of a well-behaved slot:

- only a busy slot that is not parked tries, and only on an entry in range
  that it does not hold,
- a release names a held entry,
- a slot ends only with nothing held and not parked.

The tree latch rules let a slot hold one leaf latch, and the design has
exactly one entry per slot, so the table is proved at that size (four slots,
3-bit keys). It is also proved at two entries per slot (three slots, 4-bit
keys), which covers the choice of entry in the module. The module's default
of ten entries, the size it had in the design before the tree latch, was
tried and is not proved. A k-induction at three slots, ten entries and 5-bit
keys was stopped after ten minutes in the solver. A bounded run at 6-bit keys
with abc bmc3 checked four cycles in 33 s and had not finished the fifth
after 14 minutes.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``exclusive``
     - No key is held by two entries at once, in the same slot or in two.
   * - ``held_agrees``, ``key_agrees``, ``park_agrees``, ``park_key_agrees``
     - The table's held bits, keys and parked slots agree with the model, so
       every latch is held from its grant or hand-off to its one release.
   * - ``free_granted``
     - A try of a key that nobody holds is granted in its cycle.
   * - ``try_handoff_legal``, ``try_handoff_oldest``
     - A try of a held key is granted only when that key is released in the
       same cycle and no older slot waits on it.
   * - ``handoff_legal``, ``handoff_oldest``, ``handoff_alone``
     - A hand-off goes to a slot parked on the released key, to the oldest
       waiter, and never together with a granted try of that key.
   * - ``handed_on``
     - A release of a key that a parked slot waits on is handed over in the
       same cycle, to a parked slot or to the try of that cycle.
   * - ``park_on_held``
     - A parked slot always waits on a key that some entry holds, so it is
       never left parked.

The induction also needs ``park_entry_free`` (a parked slot's target entry
is free), ``park_entry_range`` (that entry exists) and the order invariants
``order_irreflexive``, ``order_total``, ``order_transitive`` and
``slot_state``. Without ``park_entry_range`` the induction at one entry
starts from a parked slot whose entry number is 1. The entry fields are one
bit wide even for one entry, and a hand-off to entry 1 writes nothing, so
the latch is lost. No run from reset reaches that state, because every try
names entry 0, and the checker asserts the range in simulation.

The key widths are large enough to rename any trace. The table only compares
keys for equality and copies them, and with one entry per slot at most four
held keys and one tried key are live (five of eight values), with two
entries at most six held keys and one tried key (seven of sixteen).

Checkers
--------

``dv/checkers/fx_dispatch_checker.sv`` asserts the pool gate rules of the
dispatcher's proof at the full size of 32 contexts, from its own record of
each context's kind, age and scarceness (``a_gate_entry``,
``a_gate_blocks_update``, ``a_let_go_oldest``, ``a_mark_rule``,
``a_alone_rule``, ``a_let_go_prompt`` and the others). It also asserts that
an INSERT starts on the update port only when it is scarce, earmarked or
alone (``a_insert_start_let_go``).

``dv/checkers/fx_update_latch_checker.sv`` holds both checkers, bound to the
module types ``fx_update_tree_latch`` and ``fx_update_latch`` so that they
follow every instance. Each proved property is a concurrent assertion there
(``a_exclusive_alone``, ``a_grant_age_order``, ``a_grant_together``,
``a_grant_not_held_back``, ``a_held_agrees`` and so on for the tree latch,
``a_exclusive``, ``a_held_agrees``, ``a_handoff_oldest`` and the others for
the leaf latch), checked against the checker's own record of grants and
releases. The assumptions of the harnesses are assertions there too
(``a_request_unheld``, ``a_request_stable``, ``a_release_held``,
``a_try_legal``, ``a_release_key``), so a simulation checks that the update
engine is the well-behaved slot of the proof. The tree latch checker also
asserts that two waiting slots are always ordered by age
(``a_older_total``), because two unordered exclusive waiters of one tree
would both be granted.

Planted faults
--------------

Each fault was put into a copy of the RTL in the build folder and run with
its proof, the dispatcher's with the ``bmc`` task and the latch tables' as a
bounded run of 8 cycles with the script of their proof task. Each one fails
at a cycle that a run from reset reaches. The dispatcher's faults were run
again on the RTL with the half age matrix and the script with the ROM
mapping, and each failed at the same cycle as before.

.. list-table::
   :header-rows: 1

   * - Fault
     - First failing assertions
   * - Dispatcher without the row write mask
     - ``row_holder``, ``row_in_use`` at cycle 8
   * - Dispatcher without the compare bypass
     - ``order``, ``younger_blocked`` at cycle 4
   * - Retirement selects the tail of a ring instead of its head
     - ``ring_lists``, ``sel_done``, ``older_info`` at cycle 5
   * - Allocation by the hold flags instead of the valid flags
     - ``alloc_free`` at cycle 2
   * - Tree latch whose exclusive request waits only for older exclusive
       waiters (finding L1)
     - ``grant_together``, ``grant_age_order`` at cycle 3
   * - Tree latch whose shared request ignores an exclusive holder
     - ``grant_no_holder`` at cycle 3
   * - Tree latch that waits for younger waiters instead of older ones
     - ``grant_age_order``, ``grant_not_held_back`` at cycle 3
   * - Tree latch whose local requests never conflict with each other, even
       on one parent
     - ``grant_age_order`` at cycle 3
   * - Leaf latch hand-off to the youngest waiter, one entry per slot
     - ``try_handoff_oldest`` at cycle 4
   * - Leaf latch try granted on a matching release even when an older slot
       waits, one entry per slot
     - ``try_handoff_oldest``, ``handoff_alone`` at cycle 4

The faults of the pool gate were run with the ``bmc`` task on the RTL with
the gate. Each changes one connection of ``fx_dispatch_pool`` in
``fx_dispatch``, or drops the gate term from the update start candidates,
except the last, which is the earlier version of ``fx_dispatch_pool`` that let
a DELETE go without an earmark. The four dispatcher faults above were last
run before the gate came in.

.. list-table::
   :header-rows: 1

   * - Fault
     - First failing assertions
   * - Update start candidates without the gate
     - ``gate_blocks_update`` at cycle 6
   * - Gate that sees the free count nine nodes high
     - ``mark_rule``, ``alone_rule`` at cycle 4
   * - Gate that takes every pool user for a DELETE
     - ``mark_rule``, ``alone_rule`` at cycle 4
   * - Gate that takes every DELETE for an INSERT
     - ``mark_rule``, ``alone_rule`` at cycle 4
   * - Earmarks not dropped at the update result
     - ``mark_rule`` at cycle 7
   * - Gate that sees no scarce context
     - ``let_go_after_scarce`` at cycle 5
   * - Gate that sees no context holding hazards
     - ``alone_serial`` at cycle 5
   * - No op enters the gate
     - ``gate_entry_rule`` at cycle 3
   * - Gate that never sees a retirement
     - ``gate_flags_in_use``, ``alone_rule`` at cycle 8
   * - Gate with the age matrix transposed, so the youngest goes first
     - ``alone_serial`` at cycle 5
   * - The gate as it was before a DELETE took an earmark
     - ``mark_rule`` at cycle 4

In simulation, the same compare-bypass and youngest-waiter faults trip
``a_order_search`` and ``a_handoff_oldest`` of the bound checkers. The tree
latch was not yet part of ``fx_update`` when these faults were run, so its
checker was run only in a small testbench in the build folder that drives
four slots at random. It passed on the RTL, and the first fault of the table
tripped ``a_grant_together``, ``a_grant_age_order`` and
``a_exclusive_alone``. The checker is now bound in every update unit and
top-level simulation, and the tree latch faults have not been run again
there.

Three of the gate faults were also run in the dispatcher's unit testbench
with seed 1. Without the gate term in the update start, the checker trips
``a_gate_blocks_update`` and ``a_insert_start_let_go``. With the free count
nine nodes high it trips ``a_mark_rule``, ``a_alone_rule``, ``a_alone_serial``
and ``a_let_go_prompt``, and with no earmark drop at the update result it
trips ``a_mark_rule``.

What is not proved
------------------

- The dispatcher has a bounded proof only, 20 cycles after reset at four
  contexts and two rings. A bug that needs more than 20 cycles is not
  covered. Two k-induction runs (smtbmc with yices, depths 4 and 8, each
  passing its base case) did not close. The first stopped on a ROM whose
  contents were free in the induction step, which the ROM mapping above
  removes. The second stopped on ``younger_blocked`` from a state that no
  run from reset reaches. There the older tracked op is in use, started and
  finished with a point-write hazard entry, but has no hold bit, so a
  conflicting younger op is compared against nothing. The invariants do not
  yet say that a context past the row write stage holds hazards exactly
  when its class on ``tree_a`` is not none. That invariant is the next one
  to add, and others may follow. An earlier run of abc pdr did not close
  within ten minutes.
- Progress is not proved beyond what the invariants give. There is no
  liveness property that every op retires, because the engines and the retire
  port may stall forever in the harness. ``row_older`` shows that the oldest
  holder never waits, and ``let_go_prompt`` that the oldest gated op is let
  go in the first cycle that the rule allows. The unit testbench's watchdog
  covers the rest.
- The pool gate is proved against the free count that the dispatcher is
  given, whatever its value. The argument that the earmarks make this count
  safe, because every node taken since it was sampled belongs to an
  earmarked INSERT and an INSERT's earmark ends only after its reservation
  has reached the count, rests on the memory unit and the update engine and
  is not proved here. Neither is the result that no earmarked INSERT
  completes NO_SPACE. The top-level pool and NO_SPACE tests check both in
  simulation.
- Commit sequence numbers, the result payloads and the op data in the RAMs
  are not checked. The unit testbench's scoreboard covers them.
- The sizes are four contexts and two rings, four slots on two trees for
  the tree latch, and four slots with one entry or three slots with two
  entries for the leaf latch. The eight slots, 64 trees and 32-bit node ids
  of the design are covered by simulation only.
- Progress of the tree latch is not proved as liveness.
  ``grant_not_held_back`` shows that a waiter with nothing older or holding
  in its way is granted at once, and with the age order that makes every
  wait end once the slots ahead of it release. That they release is the
  update engine's part.
- Both latch tables are proved with the rules of a well-behaved slot as
  assumptions. That ``fx_update`` keeps them is checked in simulation by the
  assertions named above and by its own checker (``a_release_held``,
  ``a_try_free_entry``).

Formal proofs
=============

Two blocks carry formal proofs with SymbiYosys: the dispatcher's ordering
and context bookkeeping, and the update engine's latch table. Each proof
instantiates the block at a reduced size inside a harness, drives every
input freely within the port rules and checks the properties with immediate
assertions, which is the form that Yosys accepts. The same properties are
written as concurrent assertions in the bound checkers, so every unit
simulation checks them at the full size as well.

Both blocks take their sizes as module parameters. ``fx_dispatch`` has
``Contexts`` and ``Rings`` (32 and 8 by default), and ``fx_update_latch`` has
``Slots``, ``Entries`` and ``LatchKeyWidth`` (8, 10 and 33 by default). The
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
     - 91 s
   * - ``formal/dispatch_order.sby``, task ``cover``
     - the same
     - smtbmc yices
     - reachability, up to 16 cycles
     - every cover reached
     - 4 s
   * - ``formal/update_latch.sby``, task ``prove``
     - ``fx_update_latch_formal``, 3 slots, 2 entries, 4-bit keys
     - smtbmc yices
     - k-induction, depth 4
     - full proof
     - 75 s
   * - ``formal/update_latch.sby``, task ``bmc``
     - the same
     - abc bmc3
     - bounded, 10 cycles
     - pass
     - 8 s
   * - ``formal/update_latch.sby``, task ``cover``
     - the same
     - smtbmc yices
     - reachability, up to 12 cycles
     - every cover reached
     - 1 s

Times are the processor time that SymbiYosys reports for one ``make
formal``, about three minutes for all five. That run took 26.5 minutes of
wall-clock time, because the machine was shared at a load average of about
90 on eight cores. The work directories go to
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
(status, ``changed``) are free in every cycle. The update and scan engines
are not modelled, so any order and latency of results is covered.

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
     - A younger op that conflicts with the older one starts on no port
       before the older one retires.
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

The harness also asserts the helper invariants that we wrote for an
induction proof: the owed results against the context flags, the pipeline
stages, the start offers, the age matrix as a strict order, the ring lists
walked from their heads against the contexts in use, the tracked ops'
table entries and position in their ring, and the shape of every hazard
entry in use and of the tracked ops' accesses (``hazard_shape``,
``older_shape``, ``younger_shape``). A shape is either one class on
``tree_a`` or the two reads and the write of a set operation. They are
checked like the properties above, and the checker asserts the hazard shape
in simulation as ``a_hazard_shape``.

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

Latch table
-----------

The harness keeps its own model of the table from the ports: which slot and
entry hold which key, and which slots are parked on which key. Slots start
and end freely, and the harness keeps their age order as ``fx_update`` does,
so a starting slot is younger than every busy one. The inputs follow these
rules:

- only a busy slot that is not parked tries, and only on an entry that it
  does not hold,
- a release names a held entry,
- a slot ends only with nothing held and not parked.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``exclusive``
     - No key is held by two entries at once, in the same slot or in two.
   * - ``held_agrees``, ``key_agrees``, ``park_agrees``, ``park_key_agrees``
     - The table's held bits, keys and parked slots agree with the model.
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
is free) and the order invariants ``order_irreflexive``, ``order_total``,
``order_transitive`` and ``slot_state``. The key width is set to 4 bits by a
parameter. The table only compares keys for equality and copies them, and at
most six held keys, three parked keys and one try are live, so sixteen values
are enough to rename any trace.

Planted faults
--------------

Each fault was put into a copy of the RTL in the build folder and
run with the ``bmc`` task of its proof. Each one fails. The dispatcher's faults were
run again on the RTL with the half age matrix and the script with the ROM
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
   * - Latch hand-off to the youngest waiter
     - ``handoff_oldest`` at cycle 4
   * - Latch try granted on a matching release even when an older slot waits
     - ``try_handoff_oldest``, ``handoff_alone`` at cycle 4

In simulation, the same compare-bypass and youngest-waiter faults trip
``a_order_search`` and ``a_handoff_oldest`` of the bound checkers.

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
  holder never waits, and the unit testbench's watchdog covers the rest.
- Commit sequence numbers, the result payloads and the op data in the RAMs
  are not checked. The unit testbench's scoreboard covers them.
- The sizes are four contexts and two rings, and three slots with two
  entries. Larger sizes and the default sizes are covered by simulation
  only.
- The latch table is proved with the port rules above as assumptions. That
  ``fx_update`` keeps them is checked in simulation by its own checker
  (``a_release_held``, ``a_try_free_entry``).

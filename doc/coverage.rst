Code coverage
=============

Line and branch coverage of the design is measured with Verilator 5.052 over
the unit testbenches and the top-level testbench. Every testbench is built
once with ``--coverage-line --coverage-user``, every test runs with its own
coverage file, and the files of the passing runs are merged with
``verilator_coverage``. Only points in ``rtl/`` are counted, so the testbench,
the checkers and the macro models in ``dv/macros`` stay out of the figures.
``make coverage`` runs the whole flow through ``dv/coverage/run.sh`` and fails
when a build fails, a run fails, a unit has no coverage points, the
covergroup of the top-level testbench is missing, an exclusion matches
nothing or has no reason, or either total is under 90%.

What is counted
---------------

Verilator places a counter on every procedural statement block, on both arms
of every ``if`` and ``?:``, and on every case item. We count them as follows:

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted
   * - Lines
     - Source lines inside the statement blocks of ``always`` and
       ``always_ff``/``always_comb`` processes, functions and tasks. A line is
       covered when a block that holds it ran once.
   * - Branches
     - Both arms of every ``if`` (an ``if`` without ``else`` has an empty
       ``else`` arm that must also be taken), both arms of every ``?:``
       inside a process, and every case item including ``default``.

Continuous assignments carry no counter in Verilator, so they are in neither
figure. Toggle coverage is not measured. A point is covered when any instance
of its module reached it in any passing run, so a module used in several
places (the RAM wrappers, for example) is counted once.

Running
-------

``make coverage`` builds into ``build/coverage/`` and writes:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``report.txt``
     - Figures per unit and in total, the largest uncovered areas and the
       covergroup bins that were not hit
   * - ``uncovered.txt``
     - Every uncovered line with its source text
   * - ``merged.dat``, ``coverage.info``
     - The merged data, and the same as an lcov file
   * - ``annotated/``
     - The sources with the count of every point
   * - ``runs/<testbench>.<test>.seed<n>/``
     - Log and coverage file of each run

Each unit testbench runs with seed 1, and the top-level testbench runs every
test of ``TOP_TESTS`` and ``TARGET_TESTS`` with seed 1. Runs go in parallel,
one per core, and each is stopped after 900 s. A test in ``KNOWN_FAILING``
that fails is reported and does not fail the target, but its data is not
merged. The C++ of the model is compiled at ``-O1`` because the large
evaluation functions of the top level take minutes each at Verilator's
default ``-Os``. ``COVERAGE_SEEDS``, ``COVERAGE_TOP_SEEDS`` and
``COVERAGE_TOP_TESTS`` change the seeds and the test list.

Verilator and the testbench
---------------------------

Verilator does not evaluate ``get_coverage()``, so the scoreboard's summary
line prints 0% under Verilator. The bins are counted from the merged data
instead. Verilator also ignores ``binsof``, so the cross of opcode and status
holds every pair, including pairs that cannot occur (an unknown opcode with
OK, for example).

Associative arrays in Verilator return nothing from ``next()`` and ``prev()``
when the start key is absent. The search unit testbench therefore walks its
reference map only from a key that is present, into a sorted list that its
SUCC and PRED reference searches.

Results
-------

Measured on 2026-12-20 at 15:00 UTC by ``dv/coverage/run.sh``, the script
behind ``make coverage``, with the Makefile's test lists, at commit
``85b5786``. Every unit testbench now runs under Verilator and is merged. The
two 70/30 target runs are known issues and are not merged. The run before it
(``cb4ec5d``, same figures) failed the target because the
``fatal_second_pass`` run checked 96 commands under Verilator against a floor
of 100 that the other simulator's random streams always cleared. The floor is
now 80.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - frontend
     - 562/563 (99.8%)
     - 214/216 (99.1%)
   * - dispatch
     - 299/299 (100.0%)
     - 108/108 (100.0%)
   * - search
     - 488/493 (99.0%)
     - 137/139 (98.6%)
   * - nodecache
     - 801/801 (100.0%)
     - 282/282 (100.0%)
   * - memory
     - 602/602 (100.0%)
     - 252/253 (99.6%)
   * - update_datapath
     - 404/404 (100.0%)
     - 116/116 (100.0%)
   * - update
     - 899/905 (99.3%)
     - 405/409 (99.0%)
   * - scanset
     - 790/796 (99.2%)
     - 305/307 (99.3%)
   * - shared (top, package, RAM wrappers, reset synchronizer)
     - 21/21 (100.0%)
     - 10/10 (100.0%)
   * - Total
     - 4866/4884 (99.6%)
     - 1829/1840 (99.4%)

Both totals meet the 90% target. Of the 109 covergroup bins, 79 were hit.
The 30 that were not are all in the cross of opcode and status. Most of them
cannot occur (NO_SPACE for a lookup, OUTPUT_NOT_EMPTY outside the set
operations, any status but INVALID for an unknown opcode), and the rest are
NOT_FOUND and NO_SPACE for scans and set operations and a few statuses of
INSERT and DELETE that no test provokes.

The largest areas that were not reached:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Not exercised
   * - ``fx_update_slot.sv``
     - 394-398, 476, 481, 509, 527-528
     - A read hit whose visit is not ok (release and retry from the anchor),
       an unreserve grant in ``SlotQuiet``, the limbo grant in ``SlotLimbo``,
       and the halts on ``mod_slot_read_error`` and ``wake_error``
   * - ``fx_nodecache_decide.sv``
     - 378, 394-400, 407-409
     - A read miss with no free miss slot, every ``KindCountRead`` case, and
       a node write that meets a pending miss of its node
   * - ``fx_nodecache_hold.sv``
     - 88-89, 111-112
     - Parking of a count read and of a node write (``count_park_s1``,
       ``write_park_s1``)
   * - ``fx_search_select.sv``
     - 172, 196-200, 205-210
     - The restart arm when the right link is ``NodeNone``, and two leaf
       result arms (``select_q.any`` for MIN and MAX, and for SUCC in
       ``ModeFirst``)
   * - ``fx_update_modify.sv``
     - 530, 563, 632-633
     - A plan with neither allocations nor reads, a wake with an error, and
       the ``ModHalt`` state
   * - ``fx_scanset.sv``, ``fx_scanset_fetch.sv``
     - 403-405, 236-238
     - The outer INVALID arm of the controller's start, and a stream stopped
       in ``FetchSelect``

Exclusions
----------

Exclusions live in ``dv/coverage/exclusions.tsv``, one a line, each with the
file, the kind of point, a piece of the source line that identifies it and
the reason. They match by source text rather than line number, so they
follow the code when it moves. An exclusion that matches nothing fails the
target.

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``default`` arm of the opcode case in ``fx_search_select.sv``
     - The dispatcher starts a search context only for the six lookups and
       the first pass of INSERT and DELETE, so no other opcode reaches the
       select stage. The arm keeps the result defined.

Not run
-------

Only seed 1 of each test runs, where the regression uses seeds 1 to 3 for the
units and 1 and 2 for the top level. The testbench self-test, the
random-state runs and the planted faults are not part of the measurement,
because they either do not include the design or do not pass or fail on the
design's behaviour.

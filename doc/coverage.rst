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

Measured on 2026-12-20 at 17:45 UTC by ``dv/coverage/run.sh``, the script
behind ``make coverage``, with the Makefile's test lists, at commit
``26a6643``, in a ``.ci/run`` on a fresh clone. Every unit testbench runs
under Verilator and is merged. The tests listed as known issues (the two
70/30 target runs, ``update_fault_delete`` and ``set_fault_halt``) are not
merged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - frontend
     - 585/586 (99.8%)
     - 224/226 (99.1%)
   * - dispatch
     - 295/295 (100.0%)
     - 104/104 (100.0%)
   * - search
     - 488/493 (99.0%)
     - 137/139 (98.6%)
   * - nodecache
     - 801/801 (100.0%)
     - 282/282 (100.0%)
   * - memory
     - 625/625 (100.0%)
     - 256/257 (99.6%)
   * - update_datapath
     - 404/404 (100.0%)
     - 116/116 (100.0%)
   * - update
     - 899/905 (99.3%)
     - 405/409 (99.0%)
   * - scanset
     - 869/879 (98.9%)
     - 329/332 (99.1%)
   * - shared (top, package, RAM wrappers, reset synchronizer)
     - 15/15 (100.0%)
     - 6/6 (100.0%)
   * - Total
     - 4981/5003 (99.6%)
     - 1859/1871 (99.4%)

Both totals meet the 90% target. Of the 109 covergroup bins, 79 were hit.
The 30 that were not are all in the cross of opcode and status. Most of them
cannot occur (NO_SPACE for a lookup, OUTPUT_NOT_EMPTY outside the set
operations, any status but INVALID for an unknown opcode), and the rest are
NOT_FOUND and NO_SPACE for scans and set operations and a few statuses of
INSERT and DELETE that no test provokes.

The largest areas that were not reached in this run, as the script lists
them: ``fx_scanset_fetch.sv`` lines 324-330, ``fx_search_select.sv`` lines
207-211 and 216-221, ``fx_update_modify.sv`` lines 365, 390-396 and 410,
``fx_update_slot.sv`` lines 417, 422 and 468-469, ``fx_scanset.sv`` lines
426-428, ``fx_frontend_csr.sv`` lines 413 and 441, ``fx_scanset_build.sv``
lines 213-214 and ``fx_memory_alloc.sv`` line 319. The previous run's
notes explained each area it listed. The areas of this run have not been
read line by line, and the new ones in the scan and set engine, the front
end and the memory unit come from this round's changes.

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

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
instead. Verilator also ignores ``binsof``, so a cross of opcode and status
would hold every pair, including pairs that cannot occur (an unknown opcode
with OK, for example). The covergroup therefore has no cross, and the pairs
are a cover point of their own, described below.

Associative arrays in Verilator return nothing from ``next()`` and ``prev()``
when the start key is absent. The search unit testbench therefore walks its
reference map only from a key that is present, into a sorted list that its
SUCC and PRED reference searches.

Opcode and status pairs
-----------------------

The scoreboard samples each completion's pair as one 8-bit value, the
opcode's low four bits above the four status bits, with 0 in place of an
unknown opcode. ``cp_op_status`` has a bin for each pair that the command
table of the interface specification allows, 50 in all, and the scoreboard
reports any other pair as a mismatch. A command can complete INVALID through
a tree id above 63 or a bad composition field, and MEM_ERROR through a node
read error, whatever its opcode.

.. list-table::
   :header-rows: 1

   * - Command
     - Pairs with a bin
     - Left out, and why
   * - SEARCH, PRED, SUCC, MIN, MAX
     - OK, NOT_FOUND, INVALID, MEM_ERROR
     - NO_SPACE and OUTPUT_NOT_EMPTY, because a lookup allocates nothing and
       has no output tree
   * - INSERT
     - OK, NO_SPACE, INVALID, MEM_ERROR
     - NOT_FOUND, because an INSERT of a present key overwrites it, and
       OUTPUT_NOT_EMPTY
   * - DELETE
     - OK, NOT_FOUND, INVALID, MEM_ERROR
     - NO_SPACE, because a delete never needs a new node, and
       OUTPUT_NOT_EMPTY
   * - COUNT
     - OK, INVALID, MEM_ERROR
     - NOT_FOUND, because an empty range counts 0 with OK, and NO_SPACE and
       OUTPUT_NOT_EMPTY
   * - SCAN
     - OK, INVALID, MEM_ERROR
     - NOT_FOUND, because an empty range writes 0 pairs with OK, NO_SPACE,
       because a scan writes no node, and OUTPUT_NOT_EMPTY
   * - UNION, INTERSECT, DIFFERENCE
     - OK, NO_SPACE, INVALID, OUTPUT_NOT_EMPTY, MEM_ERROR
     - NOT_FOUND, because an empty result completes OK with a count of 0
   * - Unknown opcode
     - INVALID
     - Every other status

NOT_FOUND for SCAN and the set operations and NO_SPACE for SCAN are
therefore left out, while NO_SPACE for the set operations has its bins.
``make top-status_cover`` hits all 50 pairs in one run and fails if one is
missing. The whole covergroup has 81 bins (13 opcode, 6 status, 8 ring, 2
each for composition and result write, and the 50 pairs). All 81 were hit
when ``dv/coverage/run.sh`` ran every test of ``TOP_TESTS`` and
``TARGET_TESTS`` with seed 1 at commit ``7f77462``, with the unit
testbenches left out and two runs at a time, merging the passing runs. The
five tests listed as known issues failed there and were not merged. The
line and branch figures of that run leave out the unit tests, so the figures
under Results below still stand for them.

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

Both totals meet the 90% target. Of the 109 covergroup bins of that
commit, 79 were hit. The 30 that were not were all in the cross of opcode
and status that the covergroup had then, and most of them cannot occur. The
cross has since been replaced by the cover point of legal pairs above, and
this table has not been measured again with it.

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

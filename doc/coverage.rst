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
covergroup of the top-level testbench is missing or has a bin that no run
hit, an exclusion matches nothing or has no reason, or either total is under
90%.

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
one per core, and each is stopped after 900 s. ``COVERAGE_JOBS`` sets the
number of parallel runs and the compile jobs of the top-level build, which
is how we share a machine with others. A test in ``KNOWN_FAILING``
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
each for composition and result write, and the 50 pairs), and every one of
them must be hit in the merged data of ``make coverage``.

Results
-------

Measured by ``make coverage`` on the final RTL of this round, with the ring
restart discard, the infinity flag and right step mends, the sibling sweep
of merge cascades, and the path watch, release-cycle grant and early
count-adds of the update engine. Every unit testbench and every top-level
test passed under Verilator and was merged, except ``latency_mix`` and
``latency_mix_full_leaves``, which miss their latency target (a known issue)
and are left out of the merge as the script does for every known failure.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - frontend
     - 607/608 (99.8%)
     - 228/230 (99.1%)
   * - dispatch
     - 295/295 (100.0%)
     - 104/104 (100.0%)
   * - search
     - 514/519 (99.0%)
     - 142/144 (98.6%)
   * - nodecache
     - 805/805 (100.0%)
     - 287/287 (100.0%)
   * - memory
     - 676/676 (100.0%)
     - 280/281 (99.6%)
   * - update_datapath
     - 410/410 (100.0%)
     - 120/120 (100.0%)
   * - update
     - 1018/1041 (97.8%)
     - 462/473 (97.7%)
   * - scanset
     - 873/879 (99.3%)
     - 330/332 (99.4%)
   * - shared (top, package, RAM wrappers, reset synchronizer)
     - 18/18 (100.0%)
     - 8/8 (100.0%)
   * - Total
     - 5216/5251 (99.3%)
     - 1961/1979 (99.1%)

Both totals meet the 90% target, and all 81 cover-point bins were hit. The
run took 14 min 51 s on eight cores beside other work.

The largest areas that were not reached, as the script lists them, are
``fx_update_slot.sv`` lines 402-408, 448-454, 511, 516-518, 594-595 and
620-622, ``fx_search_select.sv`` lines 221-225 and 230-235,
``fx_update_modify.sv`` lines 430, 483-486, 493 and 507,
``fx_update_ports.sv`` lines 397-400, ``fx_scanset_fetch.sv`` lines 325-327,
``fx_scanset.sv`` lines 426-428, ``fx_frontend_csr.sv`` lines 415 and 443,
``fx_scanset_build.sv`` lines 213-214 and ``fx_memory_alloc.sv`` line 319.
They have not been read line by line in this round.
engine these are the areas of the previous run, and they have not been read
line by line.

We read the update engine's areas, because the tree latch rewrite made
them. None is excluded, since we have not shown that a legal sequence
cannot reach it.

.. list-table::
   :header-rows: 1

   * - Area
     - What was not reached
   * - ``fx_update_slot.sv`` 318-325
     - An exclusive DELETE that finds the tree taller than its limbo
       reservation allows, so it lets go and reserves again. This needs an
       insert to raise the tree between the reservation and the delete's
       tree read in exclusive mode.
   * - ``fx_update_slot.sv`` 360-366
     - A node read of a descent that fails its check (tree, level, dead
       flag, fences or fill) and restarts the op. Under the tree latch no
       structural change can run beside a descent of its tree, so we expect
       only a damaged node to fail the check there, and no test made one.
   * - ``fx_update_slot.sv`` 423 and 529, ``fx_update_ports.sv`` 397-400
     - No slot ever returned part or all of a node reservation. Every
       reservation in these tests was used up by its op. Whether a legal
       sequence returns one under the tree latch has not been settled.
   * - ``fx_update_slot.sv`` 428-430
     - A limbo wait that finds its target already held.
   * - ``fx_update_modify.sv`` 388, 431 and 445
     - A structural plan that reads no node, and so the command state that
       only such a plan reaches.
   * - ``fx_update_modify.sv`` 409
     - A failed sibling check at the leaf level.
   * - ``fx_update_modify.sv`` 422-425
     - A read that returns while the datapath is busy, which the structural
       engine guards against by reading again.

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

Dispatcher
==========

``fx_dispatch`` holds the 32 contexts of ops in flight. It tracks hazards
between them, starts ops on the search pipeline, the update engine or the scan
engine once their hazards have cleared, and retires them in ring order, which
is where commit sequence numbers (CSNs) are assigned. The tables that the
hazard compare reads every cycle (hazard entries and keys) are built from
flops, together with the small fields of the retire record and the lookup
results of INSERT and DELETE. The rest of each op and the results sit in
one-read one-write RAMs (``fx_ram_1r1w``), which the wrapper builds from
32x46 register file macros.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_dispatch_pkg.sv``
     - Hazard entry, result entry and the conflict functions
   * - ``fx_dispatch.sv``
     - Contexts, hazard compare with the scarce consumers, dependency and age
       matrices, routing, the scan output register and results
   * - ``fx_dispatch_pool.sv``
     - Pool gate: gate, earmark and alone flags, the let-go and the earmark
       count
   * - ``fx_dispatch_result.sv``
     - Result RAMs of the three engines and the retire select's choice
       among them
   * - ``fx_dispatch_start.sv``
     - One start port: oldest candidate, row write bypass, the offer register
       and the port's RAM of op data, used three times
   * - ``fx_dispatch_retire.sv``
     - Ring lists, retire select, CSN stage, output register and CSN table

Normal operation
----------------

An op is taken from the front end into the lowest free context. In the same
cycle its hazard entry (class and id of each named tree), its key, its retire
fields (ring, tag, opcode and result register) and its op data (upper key,
value, output address and count limit) are written. The pipeline then runs in
three steps.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - accept
     - T
     - Free context picked, op table, hazard entry, age matrix row and ring
       list written.
   * - compare
     - T+1
     - The op is compared with the hazard entries of every context that holds
       hazards, and with the op in the row write stage.
   * - row write
     - T+2
     - The masked compare vector is written as the op's row of the 32x32
       dependency matrix and the op starts to hold hazards. An op with an
       empty vector is offered to the engine in this cycle.

The conflict rule is the one of the interface specification. We keep up to
three classes per op (``tree_a``, ``tree_b`` and ``tree_out``) and compare all
nine pairs, so a set operation's output conflicts with any op on that tree.
An INVALID op names no tree, takes no row and is marked finished in the row
write stage.

A context is ready when it holds hazards, has not started and its row is
empty. Each start port offers its oldest ready context, found through the
32x32 age matrix, and falls back to the op in the row write stage. Once
offered, a start is held on the same context until the engine takes it.

The age matrix keeps one flop per pair of contexts, 496 in all. The flop of
the pair i < j says that j was taken before i, and it is written whenever
either context is allocated, so a new op becomes younger than every other
context. The other half of the matrix is the inverse of the stored half. The
bits of a context that is not in use are stale, which is harmless because
every reader masks the matrix with candidates or rows that name only
contexts in use.
Results of all three engines are always accepted and written into the result
RAM of their engine at the context's address.

Routing
-------

Each op goes to one engine by its opcode, recorded per context at accept.

.. list-table::
   :header-rows: 1

   * - Commands
     - First start
     - Finished by
   * - SEARCH, PRED, SUCC, MIN, MAX, COUNT
     - search port
     - the search result
   * - INSERT, DELETE
     - search port (lookup)
     - the update result, or the lookup result as below
   * - SCAN, UNION, INTERSECT, DIFFERENCE
     - scan port
     - the scan result

``fx_search`` treats INSERT and DELETE like SEARCH, so their first pass returns
OK with the stored value or NOT_FOUND with value 0. We keep that result in the
context's result table. A DELETE that gets NOT_FOUND finishes there, and its
record is NOT_FOUND with the key and value 0, without a change. A lookup that
ends in MEM_ERROR also finishes there, because a read error in the first pass
completes the command MEM_ERROR. Every other INSERT and DELETE waits for the
update port, which sends ``found`` (lookup status OK) and ``old_value`` (the
lookup's value) from the result table with the op. The update engine's
result then replaces the lookup result. For example, an INSERT of key 5 into
a tree that holds 5 with value 9 reaches the update port with ``found`` set
and ``old_value`` 9.

The hazards of an INSERT or DELETE are held from the row write to
retirement, across both passes, so no conflicting op can start between the
lookup and the update. Starts are oldest first on each port, and an update
start is offered one cycle after its lookup result, or one cycle after the
pool gate lets the context go if that comes later.

The lookup's path does not travel with the update start. The search pipeline
keeps it in a side table of its own, indexed by context, and the update
engine reads it from there when a slot starts. That costs the dispatcher no
register and no wire, and it is safe because a context is not started again
before its op retires, so nothing overwrites the rows in between.

.. list-table::
   :header-rows: 1

   * - Signals
     - Payload
     - Rule
   * - ``disp_search_start_valid``, ``search_disp_start_ready``
     - ``fx_start_t``
     - SEARCH, PRED, SUCC, MIN, MAX, COUNT, and the lookups of INSERT and
       DELETE
   * - ``search_disp_result_valid``, ``disp_search_result_ready``
     - ``fx_result_t``
     - Ready is always high.
   * - ``disp_upd_start_valid``, ``upd_disp_start_ready``
     - ``fx_upd_start_t``
     - INSERT, or DELETE with ``found`` set, after the lookup
   * - ``upd_disp_result_valid``, ``disp_upd_result_ready``
     - ``fx_result_t``
     - Ready is always high.
   * - ``disp_scan_start_valid``, ``scan_disp_start_ready``
     - ``fx_start_t``
     - SCAN, UNION, INTERSECT, DIFFERENCE. Valid and record leave flops.
   * - ``scan_disp_result_valid``, ``disp_scan_result_ready``
     - ``fx_result_t``
     - Ready is always high.
   * - ``mem_disp_pool_free``
     - 9 bits
     - From a flop of the memory unit. The available count of the cycle
       before, saturated at 511.
   * - ``mem_disp_pool_quiet``
     - level
     - From a flop of the memory unit. ``mem_upd_pool_quiet`` of the cycle
       before.

Tables
------

.. list-table::
   :header-rows: 1

   * - Table
     - Size
     - Storage
     - Read by
   * - Hazard entries
     - 32 x 27
     - flops
     - compare, start payloads, retire select
   * - Keys
     - 32 x 64
     - flops
     - compare, start payloads
   * - Retire fields
     - 32 x 30
     - flops
     - start payloads (opcode), retire record
   * - Op data, one copy per start port
     - 32 x 208
     - RAM, five macros per copy
     - start payloads
   * - Lookup results (``found``, value)
     - 32 x 65
     - flops
     - update start
   * - Results, one per engine
     - 32 x 134
     - RAM, three macros each
     - retire select

The op data is kept three times because all three start ports can offer in
the same cycle, and the results are kept per engine because all three
engines can answer in the same cycle. Retirement reads the three result RAMs
when it selects a context and takes the one of the engine that finished it:
the scan result for a scan-port op, the update result once an update has
started, and the lookup result otherwise.

Start offers
------------

A start port registers its offer (valid and context) and reads the op data
from its RAM in the same cycle, so the data arrives with the offer. To keep
the latencies of the flop tables, each port chooses from the next state of
the contexts instead of the current one. A context is a candidate in the next
cycle when it will hold hazards, will not have started and will have an empty
row. Its row will be empty when it is empty now, when the row write of this
cycle gives it an empty vector, or when it holds only the context that
retires in this cycle. The bypass is likewise taken one stage earlier, from
the op in the compare stage whose conflicts with the next cycle's hazard
holders are empty. On the update port a lookup result of this cycle makes
its context a candidate of the next cycle.

The search and scan candidates leave out the context that either of the two
ports offers in this cycle, taken or not. A taken offer has started, and a
held one is offered again whatever the candidates are, so the choice is the
same, and the start readies of the search pipeline and the scan output
register reach only the hold select and not the age compare. With the
readies in front of the compare, ``make synth`` of the whole design missed
the clock by 173 ps from the search pipeline's publish stage, through the
ready, into the offered context.

The lookup results are not read with the offer. They sit in flops and are
selected by the registered offer, as the op tables are. A lookup result of
cycle T is written at the end of T, the same edge that registers an offer
chosen from it, so the offer of T+1 already sees the new entry and no
forwarding is needed. We moved the read there because a read with the
offer put the search result, through the oldest-candidate choice, in front
of the read address, and that path crossed the border and missed the clock
in the whole design. For example, an INSERT whose lookup result arrives in
cycle T is offered in T+1 with the ``found`` and value of that result.

Scan output register
--------------------

The scan start record is selected from the tables by the offered context
(``u_scan_start/offer_ctx_q``), and that select together with the scan
engine's input logic does not fit in the clock period. We therefore load the
record and its valid into an output register (``scan_out_q``,
``scan_out_valid_q``) that drives ``disp_scan_start``. The scan offer is
taken when the register is empty or its start is taken in the same cycle
(``!scan_out_valid_q || scan_disp_start_ready``), so a scan start costs one
cycle more than a search start. For example, a SCAN accepted in cycle T is
offered in T+2 and appears at the port in T+3.

There is no skid entry behind the register. The scan engine takes a start
only when it is idle and raises its ready from a compare of its own state
register, so starts never arrive at one per cycle, and the ready is a short
path even though it reaches the scan offer's hold logic and the read address
of its op data RAM. A skid entry would hold a second 303-bit record and put
the dispatcher over its register budget.

The context is marked started when its offer enters the register, which is
what keeps it from being offered a second time while it waits there. Its
table entries and op data stay unchanged until it retires, and it cannot
retire before its result, which comes after the port handshake. Reset
clears the register's valid.

Retirement
----------

Retirement has two stages. The select stage picks, round robin, a ring whose
oldest op has finished and pops that op from the ring list (a linked list per
ring). The CSN stage reads the CSNs of the op's trees, adds one for a writer
that reports ``changed`` (``tree_a`` for INSERT and DELETE, ``tree_out`` for a
set operation) and loads the retire record. ``csn_b`` and ``csn_out`` are
reported for set operations only. The record in the output register has not
retired yet, so its new CSN is forwarded to the op behind it.
At the retire handshake the CSN is written, the context is freed, its hazards
are released and its column of the matrix is cleared, which wakes every
waiter in the same cycle.

.. list-table::
   :header-rows: 1

   * - Path (idle)
     - Cycles
   * - ``fe_disp_op`` handshake to ``disp_search_start_valid``
     - 2
   * - ``fe_disp_op`` handshake to ``disp_scan_start_valid``
     - 3
   * - ``search_disp_result`` handshake of an INSERT or DELETE to
       ``disp_upd_start_valid``
     - 1
   * - result handshake on any port to ``disp_fe_retire_valid``
     - 3

The search and retire figures are the same as with the tables in flops, and
the scan start takes one more cycle in the scan output register. The
dispatcher takes one op and retires one op per cycle. ``disp_fe_op_ready``
is low during halt and when every context is in use. ``disp_fe_csn`` shows the
retired CSN of ``fe_disp_csn_tree`` one cycle after the request.

Compare and row write
---------------------

The compare and the row write are a cycle apart, and two gaps open between
them. A context that retires in the compare cycle or the row write cycle has
already cleared its column, so a bit for it written into the row would never
clear and the op would wait forever. We therefore mask the compare vector at
the row write with the contexts still holding hazards, leaving out the one
that retires in that very cycle. The op one stage ahead does not hold hazards
yet when the next op is compared, so it is added to the compare scope as a
bypass. Without it, two back-to-back conflicting ops would run together.

The bypass check uses the hold bits of the row write cycle, as the ready
check of the row write stage did before the offers were registered. An op
that waits only on a context retiring in its row write cycle starts one cycle
later. Paths from ``fe_disp_retire_ready`` and the start readies end at the
offer registers, the RAM read addresses and the scan output register, and no
input reaches a start output through logic.

Pool order
----------

The node pool is shared by every tree, so whether an INSERT fits depends on
commands of other trees and rings too. Retirement is the linearization
point, and we hand the pool out in an order that retirement follows. Two
mechanisms do it. Set operations, and the consumers taken while one is in
flight, go through the dependency matrix as a third kind of conflict next to
the tree and key conflicts. Every other INSERT and DELETE runs its lookup at
once and waits only before its second pass, at the pool gate in
``fx_dispatch_pool``.

INSERTs and set operations are consumers. A DELETE frees nodes through
merges and a root collapse. Together they are the pool users, and every
other op, an INVALID one included, has no part in the rule. Six flags per
context record it. The first three are written for each op, and the last
three are cleared when the context retires.

.. list-table::
   :header-rows: 1

   * - Flag
     - Set
     - Meaning
   * - ``ctx_pool_q``
     - accept
     - INSERT, DELETE or set operation
   * - ``ctx_set_q``
     - accept
     - set operation
   * - ``ctx_scarce_q``
     - end of compare
     - scarce consumer, ordered by the matrix
   * - ``ctx_gate_q``
     - end of compare
     - INSERT or DELETE whose second pass has not been let go
   * - ``ctx_mark_q``
     - let-go
     - holds an earmark of nine nodes, an INSERT's up to its update result
   * - ``ctx_alone_q``
     - let-go
     - INSERT that runs alone

Scarce consumers
~~~~~~~~~~~~~~~~

A consumer is scarce when it is a set operation or when a set operation is
in the compare scope (holding hazards or in the row write stage). Two pool
users conflict when either of them is a scarce consumer, lookups included. A
scarce consumer therefore starts only after every older pool user has
retired, and no pool user taken after it starts before it retires. A set
operation can take any number of nodes, so it is always scarce, and a
consumer compared while one is in flight is scarce as well. Otherwise the
consumers queued behind it would start together after it, on whatever it
left. A DELETE taken while a set operation is in flight is not scarce, but it
conflicts with the set operation and so starts after it.

A scarce consumer runs with no other pool user unretired. When its reserve
is refused with no reservation held and limbo empty, the free nodes are
those that the serial order leaves it, so NO_SPACE is the serial outcome.
The update engine waits for a quiet pool before it decides, but the scan
engine decides a set operation's NO_SPACE on its first refused reserve. The
scan port therefore offers a set operation only while
``mem_disp_pool_quiet`` is high. Between its start and its reserve no other
pool user runs, so the pool stays quiet, and its reserve sees the serial
pool. A set operation's row empties at the retirement of the last older pool
user, several cycles after that user's last free and its return of
reservations, and by then the quiet copy, which lags a cycle, has seen them.

The gate
~~~~~~~~

Every INSERT and DELETE that is not scarce sets its gate flag at the end of
its compare. Its lookup starts as soon as its hazards allow, but the update
port does not take it as a candidate while the flag is set. The gate lets at
most one context go per cycle, decided from registers, as follows.

- The candidate is the oldest gated context. It is let go only while no
  older scarce consumer and no alone context is in flight.
- A DELETE is let go at once, with an earmark that it holds until it
  retires.
- An INSERT is let go with an earmark while ``mem_disp_pool_free`` is at
  least nine times the number of earmarks held plus one.
- An INSERT that does not fit is let go alone when no older pool user is in
  flight. Otherwise it waits.

While the candidate waits, so does every younger gated context, and second
passes are therefore let go in the order the commands were taken. An alone
context blocks every let-go until it retires. An INSERT's earmark is dropped
at its update result, or at its retirement when a lookup that ends the op (a
MEM_ERROR, for example) comes first. A DELETE's earmark is dropped only at its
retirement, because the limbo can return the nodes it frees to the pool
before its place in retirement order.

The earmark count is kept in ``mark_count_q`` and the need of one more
earmark, nine times the count plus one, in ``mark_need_q``. In one cycle the
count can gain one earmark at a let-go and lose one at an INSERT's update
result and one at a retirement, so it steps by -2, -1, 0 or +1 and the need by
-18, -9, 0 or +9. A context that retires in the cycle of its own update result
drops its earmark once. A context that retires in a cycle is never the let-go
candidate of that cycle, because its flags clear at the same edge and an
earmark given there would outlive the op and keep nine nodes out of every
later compare. The gated contexts behind it then wait one cycle. The
oldest-gated choice and the three "older than" terms are AND-OR reductions of
the flags over the age matrix. The free count comes straight from a flop of
the memory unit, and in the dispatcher it only selects between terms that the
registers have already decided, so its path is one 9-bit compare and a few
gates long.

For example, three INSERTs X, Y and Z from different rings are compared with
20 nodes free. X is let go with an earmark because 20 covers 9, and Y next
because 20 covers 18. Z needs 27 and waits, and a DELETE taken after Z waits
behind it. When X's second pass ends, its earmark is dropped, Z needs 18 and
is let go, and the DELETE follows in the next cycle with an earmark of its
own, so an INSERT taken after it needs 36. With 5 nodes free, X runs
alone, and Y and Z are let go, alone as well, one at a time after the op ahead
of them retires.

Why it is exact
~~~~~~~~~~~~~~~

An earmarked INSERT is never refused. Set operations and alone INSERTs run
only while no earmark is held and nothing is let go behind them, and DELETEs
only give nodes back, so every node taken from the pool between a let-go and
the end of the last earmarked pass goes to an earmarked INSERT. Each of those
takes at most nine nodes, a split on each of eight levels and a new root. At
every let-go the free count covered nine nodes for each earmark held and for
the new one, so the pool always holds what the earmarked INSERTs can still
take, and a refused reserve would need more than that. None of them
completes NO_SPACE.

The serial execution in retirement order must give each of them OK as well,
and there the DELETEs need care. The limbo returns a freed node to the stack
once no traversal can reach it, which can be long before the DELETE that freed
it retires, so the free count can hold nodes that are not yet free in
retirement order. For example, five DELETEs that each free two nodes can wait
to retire behind a long SCAN on their ring while the count shows their ten
nodes, and an INSERT on another ring, let go on them, would retire OK ahead of
them where the serial order gives NO_SPACE. Each DELETE that is let go
therefore holds an earmark until it retires. A DELETE frees at most one node
on each of eight levels, so its earmark covers every node it can give back,
and the compare never credits a node freed by an unretired DELETE. Take the
free count at an INSERT's let-go and remove from it every node that an
unretired DELETE gave back. What is left still covers nine nodes for every
earmarked INSERT, the new one included, at once. Earmarked INSERTs can then
retire in any order against each other, and the one at its turn in the serial
execution finds at least nine nodes left. DELETEs that retire before it only
add to that. A DELETE is still let go without a compare, and an INSERT behind
unretired DELETEs that the count cannot cover waits for them, and runs alone
after they have retired if the pool is still short, so no new wait cycle
appears.

An alone INSERT sees exactly the serial pool, because every older pool user
has retired and no younger one has started its second pass. Its NO_SPACE
follows the rule of the scarce consumers above.

The free count is a few cycles old. ``mem_disp_pool_free`` in cycle t holds
the available count of cycle t-1, which contains every reserve decided up to
cycle t-2. Every node taken since then went to an earmarked INSERT, whose
earmark is already in the count. A node returned since then either makes
the count low or was freed by an unretired DELETE, whose earmark covers it,
so the compare errs only on the safe side. A DELETE's earmark needs no
bound, since it is dropped only at retirement, and from then on the nodes it
gave back are free in retirement order too. An INSERT's earmark needs one
bound. An earmark dropped at an update result in cycle u first counts in the
let-go of cycle u+1, which sees the reserves decided up to cycle u-1, so the
INSERT's last reserve must come at least two cycles before its update
result. The update engine gets the answer to a reserve from a register in
the cycle after the request and sends its result from a register once the
pass has written its nodes, far later. No assertion checks this bound yet.

Cost
~~~~

The order costs time only on a short pool or beside a set operation. With 32
commands in flight an INSERT never waits for the pool while the free count is
288 or more, and with n earmarks held (INSERTs in their second pass and
DELETEs let go and not yet retired) it waits only while the count is below
9(n + 1). The count saturates at 511, above the largest need of 297. The second
passes taken behind a waiting INSERT wait with it, and the commands of their
rings wait behind them to retire in ring order. While fewer than nine nodes
are free every INSERT runs alone, and a set operation holds back every INSERT
and DELETE taken while it is in flight, whatever the pool size. The 70/30 and
throughput runs use large pools and no set operations, and ``make
top-throughput_eight_rings`` gives one completion per 3.00 cycles on seeds 1
and 2. On a pool of 200 free nodes ``make top-latency_mix_short_pool`` gives
worst latencies of 299 and 285 cycles.

Pipeline model
--------------

A Murphi model of the pipeline is checked with rumur. It contains the context
flags, the age matrix, the dependency matrix, the compare stage with its
bypass, the masked row write, the registered start offer with its hold, the
ring lists and the two retire stages, cycle by cycle as in the RTL. The front
end, the engine's start ready and results, and the retire ready are free
inputs. The class, key and ring of a free context, the context of an empty
stage, unused ring list entries and the inputs between cycles are undefined,
and a free context's flags and matrix bits are cleared. The model has two
rings and one tree, and ``make model`` runs it at three sizes:

.. list-table::
   :header-rows: 1

   * - Run
     - Contexts
     - Keys
     - Op classes
   * - ``fx_dispatch_pipe``
     - 4
     - 1
     - all four
   * - ``fx_dispatch_pipe_keys``
     - 3
     - 2
     - all four
   * - ``fx_dispatch_pipe_points``
     - 4
     - 2
     - point read and point write

No run has four contexts, two keys and tree ops together. The runs, their
states and times are in the protocol model document. The model checks these
properties:

- every context in use is listed exactly once, and a context is freed only
  while in use and after its result,
- no row bit names a context that does not hold hazards or is younger,
- every older conflicting op that holds hazards has its bit in the row,
- no op starts while an older conflicting op has not retired, and no two
  conflicting ops run at once,
- the oldest op that holds hazards always has an empty row,
- an offer names a context in use that has not started and either holds
  hazards with an empty row or is in the row write stage,
- every retirement is the oldest op of its ring.

The offer is chosen as in ``fx_dispatch_start``: the held offer while the
engine refuses it, else the oldest context that will hold hazards with an
empty row and not have started in the next cycle, else the op in the compare
stage when it will enter the row write stage without a conflict. The model
has one start port. The search and scan ports run the same logic on disjoint
sets of contexts, and the update port starts a context that already holds
its hazards and has an empty row. The scan output register is not in the
model, because it only delays a start that the offer has already handed
over. The bound checker and the bounded formal proof of the dispatcher check
it. The results of the runs are recorded in the protocol model document.

We made a few choices to keep the runs small. Contexts, rings and keys are
symmetric types, because the design only compares them for equality. The
first free context in the verifier's order is taken, which loses no behaviour
because a free context holds no data. Every distinct set of inputs is offered
once. A ready input that the cycle does not read is held low, and a tree op
carries no key. The select stage takes a ring whenever one can retire, as the
RTL does, and the ring it takes is a free choice among those that can retire,
named by the age rank of its oldest op. This covers every order of the round
robin without modelling its pointer. Stalls at the retire port come from the
retire ready through the output register. INVALID ops are left out because
they never enter the matrix. A lookup result followed by an update result
behaves like one late result, so the second pass is not modelled. Results
carry no data and CSNs are not modelled.

Synthesis
---------

``make synth-dispatch`` with ``SYNTH_THREADS=2``, with the half age matrix,
the single scan output register and the pool gate with the DELETE earmarks,
gives 10,930 registers and a worst slack of 262.0 ps against the 2,500 ps
clock at the slow corner. The budget is 11,000 registers. The worst path runs
from ``scan_disp_start_ready`` to the read address of the scan port's op data
RAM, and the layout estimate of the same run puts the latest path there too,
with 125 ps to spare. The pool gate's worst path, from
``fe_disp_retire_ready`` to the need register, has 659 ps of slack. In the
pool gate's endpoint report the one path from ``mem_disp_pool_free`` ends at a
gate flag with 1,208 ps of slack, with the 500 ps input delay of the unit
constraints. No path from ``mem_disp_pool_quiet`` is among the 1,000 worst
endpoints.

Verification
------------

The unit testbench drives random ops from eight rings over a few trees and
keys, with all four classes and about one op in ten INVALID. Three engine
models (search, update and scan) answer starts after a random latency and in
random order, each start port sees random backpressure, and so does the
retire port. The search model answers the lookup of an INSERT or DELETE with
OK and a random value, NOT_FOUND or now and then MEM_ERROR. The update and
scan models answer as those engines may, with ``changed`` set for a write
that took effect.

The reference model is written from the ordering and routing rules. It
checks that every op starts on the port of its opcode, that a DELETE whose
lookup gave NOT_FOUND and a lookup that gave MEM_ERROR finish without an
update start, that every other INSERT and DELETE reaches the update port
with ``found`` and ``old_value`` from its lookup, that every op retires
exactly once and in ring order, that no op starts while an older conflicting
op has not retired, that the record fields match the finishing result and
that the CSNs match a count per tree in retirement order. A watchdog ends
the run if nothing retires for 3,000 cycles.

Directed parts check the idle latencies of every port, run INSERT and DELETE
with the key present and absent, place younger ops in lower contexts than
older ones waiting on the search and update ports to check the oldest-first
order, sweep the release of a writer waiting at the retire port across eight
cycles around one or two same-key ops from other rings, fill all 32 contexts
and hold the intake with halt. Scan and set operations on distinct trees are
sent eight at a time while the scan engine's ready follows each of the 16
patterns of period four and then stall runs of one to eight cycles. An offer
must have waited behind a refused start for at least 16 cycles, and entered
the register in the cycle its start left for at least 16. At the end a reset
arrives while the scan output register holds a start and the next offer
waits behind it. No start may be offered in reset or in the 20 cycles after
it, and eight new scans must then start and retire. A run passes only if the scan and update ports
were used and some lookups finished an op.

The bound checker asserts the handshakes of all ports, routing by opcode,
that a context is allocated only when free, started once on its first port
and at most once on the update port, answered once per start and freed once,
that a DELETE of an absent key is finished by its lookup, that the ring lists
account for every context in use, that no row bit names a context
without hazards, and that every hazard entry in use has the shape of an
accepted op. For the scan output register it asserts that the valid and
record at the port are the register's flops, that the offer is taken exactly
when the register is empty or its start leaves and marks its context started
there, that a taken offer is at the port in the next cycle, and that a
context in the register is in use and not finished. It also counts the
offers taken against the starts, which must equal the port's valid, and each
scan start must carry the whole record of the last offer taken, at most once
per context and allocation.

The pool order has its own parts. The testbench drives the free count and
the quiet bit. The scoreboard decides each consumer's scarcity from the set
operations not yet retired at its compare and checks at every first start
that no older pool user it conflicts with by that rule is still in flight. It
also keeps its own gate. Every INSERT and DELETE that is not scarce enters it
at its compare, and at every clock edge the scoreboard takes the state of the
cycle that ends (the oldest gated op, the older scarce consumers, pool users
and alone INSERTs in flight, the free count and its own earmark count) and
decides from the rule whether that op may be let go and how. A let-go shows
as a gate flag of the dispatcher that falls without a retirement. In the
next cycle the scoreboard checks that at most one op was let go, that it was
the oldest gated op and allowed by the rule, that an op the rule lets go was
not held back, and that the dispatcher's gate, earmark and alone flags of
every context equal its own. An update start of a gated op, and a second
pass that overlaps an alone INSERT's, fail the run.

Directed cases hold the retire port, and in the gate cases the update results
too, and send INSERTs, DELETEs, set operations, lookups and tree readers on
distinct trees and rings with a free count for each. They check that on a full
pool every second pass starts, that with 18 free nodes two INSERTs start
theirs and a third INSERT and the DELETE behind it wait, that 26 nodes cover
only two earmarks, that a DELETE between two INSERTs with 9 nodes is let go
while the second INSERT waits, that an INSERT behind two DELETEs on one ring
waits with 9 nodes, while the DELETEs' update results come and their
retirement is held, and starts its second pass only after the younger DELETE
retires, that 27 nodes cover the two DELETEs and the INSERT behind them, that
with 8 nodes the first INSERT runs alone and the INSERT and DELETE behind it
start their second pass only after the op ahead retires, and that an INSERT
that does not fit beside an earmark runs alone after the earmarked INSERT
retires. The set operation cases are the same as for the matrix alone. A set
operation makes the INSERTs behind it scarce, a DELETE behind one waits for
it, an INVALID set operation holds back nothing, and a set operation and the
INSERT behind it wait while the quiet bit is low while a SCAN starts. Lookups,
SCAN, PRED and COUNT, and the lookup of a gated INSERT, pass an INSERT that
runs alone. Each op that had to wait must start after the op it waited for
retired.

Random runs of INSERTs, DELETEs and other ops over 64 keys and eight trees
follow with the free count held at 511, held at 0 and moving. The moving
count changes in about one cycle in fifty, mostly to the need of one or two
more earmarks and one node either side of it, to fewer than nine nodes, or
to saturation. Second passes of INSERTs must overlap and none may run alone
at 511, no earmark may be given and some INSERT must run alone at 0, and the
moving run must give earmarks, alone INSERTs, cycles in which the oldest
gated op waits, an earmark with the count exactly at the need and a wait one
node short of it. A set operation must have seen the quiet bit high between
its accept and two cycles before its start.

The pool checker, bound to ``fx_dispatch_pool``, asserts that the earmark
count equals the earmark flags and the need nine times the count plus one,
that a context holds at most one of the gate, earmark and alone flags, that at
most one context is let go a cycle and none while an alone context is in
flight, that at most one context runs alone, that an INSERT's earmark is given
only when the free count covers it and every earmark held, that no context is
let go in the cycle it retires, that a DELETE let go takes an earmark and
keeps it until it retires, that an INSERT's earmark ends at its update result,
that retirement clears the flags and that earmarked and alone contexts hold
hazards. Planted faults in copies of the RTL, each run with seed 1, fail the
testbench: no gate mask on the update candidates, a strict compare of the free
count, letting an INSERT run alone with older pool users in flight, no
oldest-first choice, no block by an alone context, no block by an older scarce
consumer, no earmark drop at an INSERT's update result, a wrong step of the
need register, no earmark for a DELETE, a DELETE's earmark dropped at its
update result, a let-go into a context that retires in that cycle and a mark
count with one drop term.

The dispatcher's bound checker keeps its own scarce flags and asserts at
every start on the search and scan ports that no older pool user of that
rule is left, and that a set operation is offered only with the quiet bit
high. It also checks every change of the gate, earmark and alone flags
against the let-go rule a cycle later, that no gated INSERT or DELETE
reaches the update port, and that the mark count and the need register
follow the earmarked contexts. The bounded formal proof (``make formal``)
proves the same rules at its small size with the free count free in every
cycle (see ``doc/formal.rst``).

Removing the row write mask from the RTL trips the row assertion and the
watchdog, removing the bypass trips the scoreboard's ordering check, and
breaking the CSN increment or its forwarding trips the CSN checks. Sending
an absent DELETE or a failed lookup to the update port, a wrong ``found`` or
``old_value``, SCAN on the search port, a start by context number instead of
age, or no bypass on the scan port each fail the testbench.

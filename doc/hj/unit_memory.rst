Hash-join memory unit
=====================

``fx_hj_memory`` is the engine's AXI4 manager. Two requesters share each
direction: the stream unit (ID 0) and the descriptor fetch (ID 1) on reads,
the output unit (ID 0) and the completion writes (ID 1) on writes. Every
output of the manager port leaves a flop and every input is registered
before it reaches a unit, so the port adds no path to the units' logic, and
each direction still moves one beat per cycle.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fx_hj_memory``
     - Read and write arbitration, the W order queue, response routing and
       the fixed fields
   * - ``fx_hj_memory_skid``
     - Two-entry register slice with a registered ready, used on AR, AW
       and W

Reads
-----

The AR arbiter grants one request per cycle into the AR slice. When both
requesters are valid it alternates between them, so a waiting descriptor
fetch is granted at most one stream burst later. The grant sets the ID, and
the length and address pass through unchanged.

``m_axi_rready`` is the synchronized reset itself, so it is high in every
cycle out of reset, because both receivers always take their beats (the
stream unit reserves room for a whole burst before it asks). Each R beat is registered
with its ID, ``last`` and error flag (``rresp[1]``, so SLVERR and DECERR),
and in the next cycle is presented as ``mem_stream_beat_valid`` for ID 0 or
``mem_fe_fetch_beat_valid`` for ID 1. Beats of the two IDs can interleave,
and each ID's beats keep their order.

Writes
------

The AW arbiter alternates between the output unit and the completions in
the same way. A grant writes the winner's source into a four-entry order
queue, and the AW goes into the AW slice with ID 0 or 1. A grant waits while
the queue is full.

The W mux serves the source at the head of the queue. It passes that
source's beats into the W slice and gives only that source ``wready``, and
the beat with ``last`` pops the queue. The W beats of every burst therefore
reach the port in the order its AWs were granted, which is also the order
of the AWs at the port. A burst's first beat can pass in the cycle after its
grant, and the next burst's first beat in the cycle after a last beat, so
back-to-back bursts lose no cycle.

``m_axi_bready`` is the same net as ``m_axi_rready``. A B response is
registered and in the next cycle is presented to the output unit (BID 0) or
the front end (BID 1) with its error flag.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``arsize``, ``awsize``
     - 5 (32-byte beats)
   * - ``arburst``, ``awburst``
     - INCR
   * - ``arcache``, ``awcache``
     - ``0011``
   * - ``arprot``, ``awprot``
     - 0

Timing
------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Unit request to ``m_axi_arvalid`` or ``m_axi_awvalid``
     - 1
   * - Unit W beat to ``m_axi_wvalid``
     - 1
   * - ``m_axi_rvalid`` to the unit's beat valid
     - 1
   * - ``m_axi_bvalid`` to the unit's response
     - 1

Each slice holds a main and a spare register. Its ready is the spare's empty
flag, so the port's ready reaches only the slice's own flops. The longest
path in the unit is the W mux, one 2:1 select of a 289-bit beat ahead of the
slice.

Reset
-----

All valids of the slices, the order queue and the response registers clear
asynchronously, so no valid is high on the manager port during reset, and
the readies are low with the reset. The subordinate is reset with the
block, as the specification requires, so no response from before reset is
expected after it.

Assertions
----------

``fx_hj_memory_checker`` is bound to the memory unit.

.. list-table::
   :header-rows: 1

   * - Group
     - Properties
   * - Port
     - No valid in reset, ``rready`` and ``bready`` high out of reset, the
       fixed fields, ARID and AWID of 0 or 1, AR, AW and W held with stable
       payload until taken, RID and BID of 0 or 1
   * - Routing
     - A read beat to one receiver at a time, a response to one receiver
       at a time
   * - Arbitration
     - One AR and one AW grant per cycle, a waiting fetch granted before a
       second stream request, a waiting completion before a second output
       request
   * - Order
     - A unit's W beat only when its burst heads the queue of granted AWs,
       WLAST at the port exactly on the last beat of the AW at the head of
       the port's AWs, the queue of granted bursts never deeper than the
       checker's bound

The front end's unit testbench (``make hj-unit-frontend``) runs this unit
with the front end, stream and output responders that issue reads and write
bursts through it, and a memory model at the port that checks every output
beat's data and every WLAST.

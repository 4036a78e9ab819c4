Hash-join engine synthesis
==========================

The hash-join engine is synthesized whole for ASAP7 at the slow corner (SS
libraries, RVT cells) against one 400 MHz clock. ``make hj-synth`` reads the
file list ``rtl/hj/fx_hj.f`` and the constraints in ``syn/fx_hj_top.sdc``,
writes its netlist and reports to ``build/hj/synth/fx_hj_top``, prints a
summary and fails if any setup path misses the clock. Arrays of more than
4,096 bits go to the platform's RAM macros through the common wrappers, and
synthesis times them from the platform's Liberty models. The commands and
settings of the synthesis tool are kept in ``tools/`` (see
``tools/README.rst``). The run takes about 20 seconds on four threads.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,500 ps
   * - Input delay, every input but ``clk``
     - 500 ps maximum, 50 ps minimum
   * - Output delay, every output
     - 500 ps maximum, 50 ps minimum
   * - Paths into asynchronous set and clear pins
     - not timed (false path)

The one exception cuts paths into the asynchronous set and clear pins,
because the reset net is not buffered before placement and its recovery time
means nothing until then. The reset port itself gets the data port delays,
so every synchronous use of the reset is timed.

Results
-------

Figures of ``make hj-synth`` on the block as it stands:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Worst setup slack
     - +224.3 ps
   * - Total negative slack
     - 0 ps
   * - Failing endpoints
     - none
   * - Cells
     - 48,662
   * - Registers
     - 11,803
   * - Latches
     - 0
   * - Macros
     - 221
   * - Area, macros included
     - 123,367.4 um2

Slacks are taken with an ideal clock and wires estimated by fan-out, before
any repair. The same run also estimates the layout (wire loads, a clock
tree and buffers at the ports) and then leaves 204 ps of the period to
spare. In that estimate the worst path runs from the hash unit's skid flag
into the stream unit's FIFO level.

Macros by type:

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Used for
   * - ``fakeram7_256x256``
     - 16
     - Table tuple store
   * - ``fakeram7_256x32``
     - 164
     - Table slot banks (160) and link RAM (4)
   * - ``fakeram_256x128``
     - 4
     - Partition write-combining line banks
   * - ``fakeregfile_128x64``
     - 32
     - Table bucket state (24), partition counters and bounds (4), stream
       tuple FIFO (4)
   * - ``fakeregfile_64x64``
     - 5
     - Output staging FIFO

Per unit, with the worst setup path that ends in the unit's registers or
macros (the top row holds the glue at the top level and the output ports):

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
     - Worst path
   * - top
     - 1,909
     - 0
     - 0
     - 99.3
     - 1,350.9
     - ``s_axil_bready`` to ``s_axil_wready``
   * - ``u_frontend``
     - 3,803
     - 1,143
     - 0
     - 680.7
     - 224.3
     - Ring head into the fetch address
   * - ``u_stream``
     - 1,968
     - 577
     - 4
     - 1,412.4
     - 444.8
     - Front end abort into the FIFO level
   * - ``u_hash``
     - 2,613
     - 551
     - 0
     - 400.9
     - 897.4
     - Skid flag into the first CRC stage
   * - ``u_partition``
     - 15,351
     - 4,929
     - 8
     - 9,028.0
     - 268.5
     - Front end's output base into the line merge address
   * - ``u_table``
     - 14,375
     - 2,456
     - 204
     - 109,155.6
     - 288.5
     - Front end's job state into the probe's skip count
   * - ``u_output``
     - 5,424
     - 1,068
     - 5
     - 1,947.9
     - 338.6
     - Record address increment
   * - ``u_memory``
     - 3,216
     - 1,077
     - 0
     - 641.8
     - 988.5
     - Write data ready into the W slice
   * - ``u_rst_sync``
     - 3
     - 2
     - 0
     - 0.8
     - 2,357.8
     - Reset synchronizer

Paths fixed
-----------

The first run of ``make hj-synth`` on the block as written missed the clock
by 331.7 ps, with a total negative slack of 1,343.9 ps. All eight failing
endpoints were bits of ``placed_3_q`` in the partition unit, at the end of
the pointer loop of stage 2. That loop selected a forwarded pointer with an
8-bit partition compare against stages 3 and 4, incremented it, and then
compared the increment with the partition's end. The select alone took
about 1 ns, because ``placed_valid_3_q`` and the compare results fan out to
the 32-bit pointer select.

Because the second-pass pipeline never stalls, the tuples that will sit in
stages 3 and 4 are known a cycle early. We now make both compares in
stage 1 and register them (``forward_stage3_2_q`` and
``forward_stage4_2_q``), and compare the pointer with the end minus one
for the last place, so that compare no longer waits for the increment. The
unit still takes one tuple per cycle with the same latency, and its
checker asserts that the registered selects agree with stages 3 and 4.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Worst setup slack
     - -331.7 ps
     - +218.7 ps
   * - Total negative slack
     - -1,343.9 ps
     - 0 ps
   * - Failing endpoints
     - 8
     - 0
   * - Partition unit worst slack
     - -331.7 ps
     - +273.0 ps
   * - Cells
     - 49,460
     - 48,684
   * - Registers
     - 11,805
     - 11,799
   * - Area
     - 123,373.8 um2
     - 123,352.4 um2

One round of fixes was enough, and no other path was changed. The table's
directory, where the link RAM output drives the line address into 160
slot-bank macros, meets the clock with the rest of the table unit, so its
address and enables were not duplicated.

A later change, the stream unit's start at a 16-byte aligned base, gave the
command's beat count a 32-bit increment. Synthesis then shared one adder
between that increment and the issue's subtract, with the command select in
front of the carry chain, and the beat counter missed the clock by 90.3 ps.
Writing the counter's next value as an AND-OR of the two results keeps the
adders apart, and the unit now meets the clock by 648.0 ps. In the runs on
the way there, the partition unit's path from the front end's output base
moved between 87.8 and 146.8 ps of slack without a change to either unit.

What was not run
----------------

The block has not been placed or routed yet, so there is no timing with
real wires or a built clock tree, no hold analysis and no fast corner.
Synthesis reports design-rule figures before any repair (1,341 nets over
the slew limit and 5 over the capacitance limit, the unbuffered reset net
among them). Note that ``m_axi_rready`` and ``m_axi_bready`` are driven by
that reset net, so their output paths are only timed properly once it is
buffered. The synthesis run checks its own netlist against the RTL, and
proves all but one logic cone, which it only simulates. No separate
equivalence check of the netlist was run, and the netlist was not simulated.

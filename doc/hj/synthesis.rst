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
``make synth`` runs it as well, before the index engine. The run keeps the
inner stages of synthesis in ``stages`` beside the netlist, which guide the
equivalence check of the layout.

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

Layout
------

``make hj-pnr`` lays the block out whole with the OpenROAD flow scripts,
from the netlist of ``make hj-synth`` (made again when a source or the
constraints change), into ``build/hj/pnr/fx_hj_top``, and prints its
sign-off figures with ``syn/layout/report.py``. ``make pnr`` does it after
the index engine's units. The block takes the settings in
``syn/layout/config.mk`` and the constraints in ``syn/layout/fx_layout.sdc``
that the index engine's units take, and passes on the same terms: every net
routed, no router DRC violation, and no negative setup or hold slack at the
slow (WC) or fast (BC) corner at 400 MHz after extraction of the routed
wires, recovery and removal of the asynchronous clears included.

The block has no unit border budgets, so every port, ``rst_n`` included,
gets 500 ps maximum and 50 ps minimum delays. Inputs are timed against the
border clock, whose latency follows the arrival of ``clk`` at the registers,
and the minimum delay of each output against the clock pin of the register
behind it. ``syn/layout/borders.py`` finds these registers in the synthesis
netlist and writes them to ``build/hj/pnr/fx_hj_top/border_references.tcl``.

The floorplan is the platform's with the index engine's defaults: 45% core
utilization (a die of 530 by 530 um), a macro halo of 2 um, a placement
density of 0.60, pins on M4 to M7 and hold repair to 20 ps above zero. The
32 ``fakeregfile_128x64`` macros are moved onto the M5 track grid by
``syn/layout/macro_tracks.tcl``, as in the search pipeline, and before
global routing ``syn/layout/macro_pin_blockages.tcl`` blocks the M5 tracks
that lie over each of them within 100 nm of its pin edge.

The hook is needed because, where the wires around such a macro are dense,
the router comes down onto its pins by vias from M5 tracks over the macro,
and the M4 pads of those vias crowd the macro's own supply rails, which end
24 nm from its pins. With the blockages the pins are reached from the track
outside them or along M4.

Results
~~~~~~~

Printed by ``make hj-pnr`` with ``PNR_THREADS=2``, run beside the index
engine's layouts on a fresh clone of commit 0df4ceb after plain ``make
synth``, on the netlist of the synthesis results above. Slacks are in ps, and the cells are those of the synthesis
run.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Signal nets
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Result
   * - ``fx_hj_top``
     - 48,662
     - 79,208
     - 0
     - 362.2
     - 51.0
     - 980.4
     - 16.3
     - Pass

The worst setup path at the slow corner runs from the register port, from
``s_axil_wdata[1]`` into the completion unit's ``u_frontend/u_cpl/used_q[12]``.
The worst hold path at the slow corner runs from ``m_axi_rvalid`` into the
memory unit's read data register (``u_memory/r_data_q[218]``). At the fast
corner the worst hold paths end at the write data pins of register file
macros, such as ``u_partition/total_high_q[11]`` into ``wdata_in[27]`` of a
partition bounds macro. Hold repair had left these at 20 ps, and the final
extraction took about 4 ps off them.

The clock tree reaches the registers between 543.9 and 653.4 ps after the
clock pin at the slow corner and between 303.2 and 383.8 ps at the fast
one. The router's antenna check reported no
violation, read from its log.

Equivalence
~~~~~~~~~~~

``make hj-equiv`` checks the routed netlist (``6_final.v``) against the
RTL as ``make equiv-<unit>`` does for the index engine's units, with the
inner stages of ``make hj-synth`` as hints. ``make hj-equiv-synth`` checks
the synthesis netlist against the RTL in the same way, and ``make
hj-equiv-layout`` the routed netlist against the synthesis netlist with
registers paired by name.

``make hj-equiv-layout`` proves the routed netlist equal to the synthesis
netlist, register by register. Neither ``make hj-equiv`` nor ``make
hj-equiv-synth`` proves the block, so the link from the synthesis netlist to
the RTL is missing. Both end without an answer, before any comparison,
because the checker does not accept the reset synchronizer's last register
(``u_rst_sync/sync_q``) in front of the clears of every other register.

The checker wants a register that drives a clock or clear pin to pair with
an RTL register holding the same value, so that a pulse on the clear in one
design is a pulse in the other. The platform's Liberty models describe each
flip-flop by its inverted state (next state ``!D``, output ``QN``), so every
register of the netlist holds the complement of its RTL register. For data
registers that does not matter, but it leaves the synchronizer's register
without a partner, and the kit has no flip-flop with an asynchronous clear
and a true output. A design of three registers, a two-stage reset
synchronizer and a register that it clears, synthesized by the same script,
ends in the same way. In the index engine's units the clears come from the
``rst_n`` port, so the question does not arise there.

Two runs outside the make targets show how far the proof gets. Neither
counts as a proof of the block.

.. list-table::
   :header-rows: 1

   * - Job, routed netlist against the RTL
     - Result
     - Time (s)
   * - ``make hj-equiv`` job with the check for pulses on clocks and
       clears turned off
     - Equivalent
     - 21
   * - ``make hj-equiv`` job with the slow-corner flip-flops read from a
       copy of their Liberty file in which each state is the true value
       (next state ``D``, clear and preset swapped), the pulse check on
     - Equivalent
     - 88

The copy in the second run changes no pin function of any cell. With it the
three-register design is proved, and two planted faults in its netlist (the
clear and the preset of the cleared register swapped, and its data pin wired
to its clear) are found. It is not used by ``make hj-equiv``, because the
check would then rest on our own rewrite of the kit's models.

What was not run
----------------

The equivalence of the routed netlist with the RTL is not proved, for the
reason above. Neither the synthesis netlist nor the routed netlist was
simulated. No DRC beyond the router's own check and no LVS were run, and
IR drop, power and crosstalk were not looked at. The RAM macros have one
Liberty corner, which is used at both corners. The synthesis run checks its
own netlist against the RTL (``self_check proved`` in its summary), which is
the synthesis tool's own claim. Synthesis reports design-rule figures before
any repair (1,341 nets over the slew limit and 5 over the capacitance
limit), and the routed block reports none.

Stream unit
===========

``fx_hj_stream`` turns one pass command (base and tuple count) into read
bursts and hands the tuples to the hash unit in input order, one per cycle.
Reads go out as INCR bursts of up to 16 beats, cut short at the end of the
pass and at the end of a 4 KiB page. Each read reserves room in the tuple
FIFO for all of its beats before it is issued, because the memory unit holds
``m_axi_rready`` high and a returning beat must always be taken.

Reads
-----

The base of a pass is 16-byte aligned, so the first tuple can sit in the
high half of its 32-byte beat. The pass reads the beats that hold the bytes
from ``base`` to ``base + 16 * count - 1``, starting with the beat below the
base. For a count above 0 that is ``count / 2`` beats (rounded down), plus
one if the count is odd or bit 4 of the base is set. A count of 0 reads
nothing whatever the base. For example, 4 tuples at ``0x1010`` take three
beats (``0x1000``, ``0x1020`` and ``0x1040``), and 3 tuples at ``0x1010``
take two.

The unit keeps the next beat address as a page number and a beat offset in
the page, and the number of beats still to request. A burst is
``min(16, beats left, beats to the page end)`` long. The beat offset is a
7-bit add, and the page number has its own incrementer that is selected by
the add's carry, so no 48-bit adder sits in the issue loop. The widest
arithmetic is the 32-bit subtract of the burst from the beats left, and
the 32-bit increment that gives a command's beat count. The two results are
merged into the count register by AND-OR rather than a mux. With a mux,
synthesis shared one adder between them and put the command select, which
comes late from the idle flag, in front of the carry chain.

A read is issued when the request register is free or being taken, and when
the beats outstanding, the beat in the input register and the FIFO level
together leave room for 16 more. With the FIFO empty this allows eight reads
in flight, and the plan needs at least four against the 150 ns memory model.
For example, a pass of 5 tuples at 64 bytes below a page boundary needs
three beats and is read as a 2-beat burst and a 1-beat burst. A pass of 2
tuples that starts at the last tuple of a page (``0x1FF0``) reads one beat
at ``0x1FE0`` and one at ``0x2000``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Work
   * - request
     - ``ar_valid_q``, ``ar_q``
     - Read request, held until the memory unit takes it
   * - input
     - ``in_valid_q``, ``in_beat_q``
     - Returning beat, error check, FIFO write
   * - FIFO
     - staging RAM
     - Beats in order
   * - head
     - RAM output register
     - The beat being unpacked, held while no read is made
   * - tuple
     - ``out_valid_q``, ``out_tuple_q``
     - Tuple and last flag toward the hash unit

A beat that arrives in cycle ``t`` leaves as a tuple in cycle ``t + 4`` at the
earliest. The head beat stays in the RAM's output register, and the next
read is made in the cycle the head's last tuple moves to the tuple register,
so beats follow each other with no bubble. The low half goes first. When the
tuple counter shows the last tuple of the pass in the low half, the high half
is skipped. At the start of a pass whose base has bit 4 set, ``skip_low_q``
is set, and the first beat read from the FIFO loads the head with its half
flag already on the high half, so its low half is dropped without costing a
cycle. Whether the last beat is used in full follows from the tuple counter
alone.

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Built from
   * - tuple FIFO
     - 128 x 256 bits
     - ``fx_ram_1r1w``, four 128x64 register file macros

The hash unit's ready comes from its skid flop, so the FIFO read enable does
not depend on anything beyond the stream and hash units.

Errors, abort and idle
----------------------

A beat with an error is dropped, and so is every later beat of the pass. No
further read is issued, and ``stream_fe_error`` is high for one cycle, two
cycles after the beat was on the port. Only the first error beat of a pass
raises it. Tuples of the beats before the error beat still go out.

``fe_unit_abort`` stops issue, drops every returning beat, and empties the
FIFO at once by moving its read pointer to the write pointer. The head and
the tuple register are cleared. A request already on ``stream_mem_ar`` stays
there until it is taken, as the handshake requires, and its beats are
dropped when they return.

``stream_fe_idle`` is high when no beat is left to request, no request is
waiting, no beat is outstanding, and the input register, FIFO, head and tuple
register are empty. ``stream_fe_cmd_ready`` is idle without abort.

Checks
------

The bound checker ``fx_hj_stream_checker`` asserts that the command and read
request hold while they wait, that every read is beat aligned, at most 16
beats long and inside one page, that no read starts during an abort, that
beats outstanding plus buffered never pass the FIFO depth, that no beat
arrives unasked, that the tuple holds while it waits unless aborted, that
nothing leaves in the cycle after an abort, that an error pulse follows an
error beat and that idle means empty.

The testbench ``tb_fx_hj_stream`` runs the stream unit with the hash unit
behind it (``make hj-unit-stream``, seeds 1 to 3). It checks every tuple and
its hash fields against its own model, including a bitwise CRC-64 that is
first checked against the catalogue check value and the specification's
keys. It covers counts of 0, 1 and odd, passes across page boundaries, error
beats, aborts and resets in mid-pass with reads outstanding, each followed
at once by a clean pass. Bases are drawn at every 16-byte offset in a line,
and directed passes with bit 4 set cover odd and even counts, a count of 1,
a start at the last tuple of a page and error beats before and after the
first. The testbench works out the beats of each pass from the byte range,
not from the unit's rule. With the memory at 60 cycles plus up to 20 and
the hash output always ready, a pass of 16,384 tuples ran at 1.000 tuples
per cycle with eight reads in flight at most, from a base at offset 0 and
from one at offset 16.

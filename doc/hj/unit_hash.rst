Hash unit
=========

``fx_hj_hash`` computes the CRC-64 of each key and forms the partition,
bucket and tag fields. It takes one tuple per cycle and adds two cycles of
latency.

The CRC with a zero start and no final inversion is linear in the key, so
each CRC bit is the XOR of a fixed set of key bits. The function
``crc_matrix`` runs the bitwise CRC on each single-bit key at elaboration and
gives a 64 x 64 matrix, whose rows become XOR trees. For example, key
``0x0000000000000001`` has its set bit in byte 0, which is the first byte sent,
so row ``j`` of that column is bit ``j`` of ``0x6E4D3E593561EE88``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Work
   * - skid
     - ``skid_full_q``, ``skid_entry_q``
     - Holds a tuple taken while stage 1 stalls
   * - 1
     - ``valid_s1``, ``entry_s1``, ``crc_low_s1``, ``crc_high_s1``
     - 32-input XOR over each key half for all 64 CRC bits
   * - 2
     - ``valid_s2``, ``hashed_s2``
     - XOR of the halves, source select, shift, mask, bucket and tag

Each stage loads when it is empty or the next stage moves, so there is no
bubble under steady flow and a stall fills the empty stages first.
``hash_stream_ready`` is the inverse of the skid flop, which keeps the
consumer's ready off the path into the stream unit. The partition index is
``(source >> shift)`` masked to ``bits`` bits, where the source is the CRC in
HASH mode and the key in RADIX mode. The bucket is CRC bits 63:52 and the tag
bits 51:36 in both modes. Stage 1 is five XOR levels and stage 2 is one XOR
level, a 2:1 select, a six-level shifter and the mask.

The unit has no RAM.

Abort and idle
--------------

While ``fe_unit_abort`` is high, ready is high, offered tuples are dropped,
and the skid and both stages are cleared. ``hash_fe_idle`` is high when the
skid and both stages are empty.

Checks
------

The bound checker ``fx_hj_hash_checker`` asserts that the output holds while
it waits unless aborted, that an abort empties the unit in the next cycle and
keeps ready high, that ready equals the inverse of the skid flag, that the
partition has no bit at or above ``bits``, that at most three tuples are
inside and that idle means empty. The unit is tested behind the stream unit
in ``tb_fx_hj_stream``, in both modes with random ``shift`` and ``bits``.

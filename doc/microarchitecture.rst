Forssa-IDX microarchitecture
============================

The engine is built from seven units on one clock. ``fx_frontend`` owns the
registers, the rings and decode. ``fx_dispatch`` owns the 32 contexts, the
hazard table and retirement. ``fx_search`` walks trees one node access per
cycle. ``fx_nodecache`` holds the node data array, the tree table and the
path cache. ``fx_memory`` is the only unit on the AXI4 port. ``fx_update`` and
``fx_scanset`` join later and use ports that already exist on the cache and
the memory unit. ``fx_top`` synchronizes the reset with ``fx_rst_sync`` and
connects the units by name. Every struct named below is in ``fx_pkg``.

::

  AXI4-Lite -> fx_frontend -> fx_dispatch -> fx_search <-> fx_nodecache
  irq       <-      ^              ^            |               ^
                    |              +--results---+               |
                    +-------------- fx_memory <-----------------+ -> AXI4

Handshakes
----------

Every ``*_valid`` with a matching ``*_ready`` transfers in a cycle where both
are high. A valid never depends combinationally on the matching ready, and
once raised it stays high with its payload unchanged until the transfer. A
``*_valid`` without a ready is taken by the receiver in the cycle it is high,
and the receiver sizes its buffers so that it always can.

Unit ports
----------

.. list-table::
   :header-rows: 1

   * - Signals
     - Payload
     - Rule
   * - ``fe_disp_op_valid``, ``disp_fe_op_ready``
     - ``fx_op_t``
     - One decoded command per cycle at most, in ring order within a ring.
       The front end has already reserved a completion slot. ``invalid`` set
       means the command completes INVALID, names no tree and still retires
       in ring order.
   * - ``disp_fe_retire_valid``, ``fe_disp_retire_ready``
     - ``fx_retire_t``
     - One retirement per cycle at most, in ring order within a ring. CSN
       fields are the values the completion reports. The front end writes the
       result register at this handshake. The ready leaves a flop of the
       front end and does not depend on ``mem_fe_cpl_ready`` in the same
       cycle.
   * - ``fe_disp_halt``
     - level
     - While high the dispatcher takes no new command.
   * - ``disp_fe_idle``
     - level
     - No context is in use.
   * - ``fe_disp_csn_tree``, ``disp_fe_csn``
     - tree id, CSN
     - ``disp_fe_csn`` is the current CSN of the named tree, one cycle later.
   * - ``disp_search_start_valid``, ``search_disp_start_ready``
     - ``fx_start_t``
     - A command whose hazards have cleared. Each context starts at most once
       per command.
   * - ``search_disp_result_valid``, ``disp_search_result_ready``
     - ``fx_result_t``
     - Exactly one result per start.
   * - ``search_cache_tree_read_valid``, ``search_cache_tree_read_tree``
     - tree id
     - No ready. Both leave a register of the search pipeline, loaded in the
       cycle of the start handshake, restart or write-back that asks for
       the read. ``cache_search_tree_read`` (``fx_tree_read_t``) holds the
       tree table entry and the path cache entry two cycles later.
   * - ``search_cache_path_write_valid``
     - ``fx_path_write_t``
     - No ready. The cache stores the path unless the tree's version differs
       from ``start_version`` or ``start_busy`` is set.
   * - ``search_cache_req_valid``, ``cache_search_req_ready``
     - ``fx_node_req_t``
     - One node access per cycle. ``cache_search_req_ready`` comes from cache
       state and the valids of the update and scan ports only. Served in round
       robin with those ports, within 36 cycles. A request for a node whose
       count-add or node write still waits in the cache is answered
       ``RspRetry``.
   * - ``cache_search_rsp_valid``
     - ``fx_node_rsp_t``
     - Exactly four cycles after each accepted request. ``RspHit`` carries
       the node. ``RspParked`` means a miss is being filled and a wake for the
       requester follows. ``RspRetry`` means the requester must issue again
       later.
   * - ``cache_wake_valid``
     - ``fx_wake_t``
     - Requesters whose parked miss has finished. The node is resident when
       the wake is seen, or ``error`` is set and the node was not cached.
       Every ``RspParked`` is followed by exactly one wake bit.
   * - ``upd_cache_count_add_valid``, ``cache_upd_count_add_ready``
     - ``fx_count_add_t``
     - Adds ``delta`` to the header count and to the child count of one
       entry, atomically in the cache pipeline, in order with reads and
       writes of the same node. One is held at a time.
   * - ``cache_upd_count_add_done``
     - pulse
     - The held count-add has been applied to its line, after its fill if
       it missed.
   * - ``upd_cache_write_valid``, ``cache_upd_write_ready``
     - ``fx_node_write_t``
     - Whole-node write. The line becomes dirty.
   * - ``upd_cache_tree_update_valid``
     - ``fx_tree_update_t``
     - Root and height change, or the start or end of a structure change
       (version increment, busy count, path cache entry cleared). Driven from
       a register, so it reaches the table one cycle after the step that
       makes it. The next node write, free, ``end_change``, exclusive latch
       release and result of the change come no earlier than the cycle in
       which it is on the port.
   * - ``fe_cache_tree_write_valid``, ``fe_cache_tree_sel``
     - ``fx_tree_write_t``
     - Register write of one tree table entry. Increments the version and
       clears the path. ``cache_fe_tree_read`` shows the entry of
       ``fe_cache_tree_sel`` one cycle later.
   * - ``fe_cache_flush_start``, ``cache_fe_flush_busy``
     - pulse, level
     - Writes back every dirty line. Busy until the last write-back has been
       taken by the memory unit.
   * - ``cache_mem_miss_valid``, ``mem_cache_miss_ready``
     - ``fx_miss_t``
     - Node read for one cache miss slot (MSHR), AXI ID equal to the slot.
   * - ``mem_cache_fill_valid``, ``cache_mem_fill_ready``
     - ``fx_fill_t``
     - Eight 64-byte bank words per miss, banks 0 to 7 in order within a
       miss, interleaved across misses. ``last`` marks bank 7 and ``error``
       on it reports any error beat of the read.
   * - ``cache_mem_wb_valid``, ``mem_cache_wb_ready``
     - ``fx_writeback_t``
     - Dirty node into the write-back buffer of four nodes. A later miss on
       the same id is served from the buffer until the write response.
   * - ``fe_mem_fetch_valid``, ``mem_fe_fetch_ready``
     - ``fx_fetch_req_t``
     - Descriptor fetch, ``len`` is beats minus one, ID ``32 + ring``.
   * - ``mem_fe_fetch_beat_valid``
     - ``fx_fetch_beat_t``
     - No ready. One beat of a fetch, in order within a ring. ``error`` is
       that beat's response.
   * - ``fe_mem_cpl_valid``, ``mem_fe_cpl_ready``
     - ``fx_cpl_write_t``
     - One completion entry, ID ``40 + ring``.
   * - ``mem_fe_cpl_done_valid``
     - ``fx_cpl_done_t``
     - Write response of a completion entry, in order within a ring.
   * - ``fe_cfg``
     - ``fx_cfg_t``
     - Pool and free-list configuration registers.
   * - ``mem_fe_alloc_status``, ``fe_mem_bump_write_valid``
     - ``fx_alloc_status_t``, node id
     - Allocator counters, and a register write of the bump pointer.
   * - ``mem_fe_fatal``
     - ``fx_fatal_t``
     - One-cycle pulses of fatal causes.
   * - ``mem_fe_idle``
     - level
     - No request queued and no AXI transaction outstanding.
   * - ``upd_mem_reserve_valid``, ``mem_upd_reserve_ok``
     - count
     - Reserves nodes against the available count. The requester drives
       the valid and the count from registers for one cycle. The memory
       unit decides in that cycle and drives ``ok`` from a register in the
       next cycle, high when the count was reserved and low when it was
       refused. The reservation counts from the decision, so two requests
       in one cycle or in back-to-back cycles (update and scan, or a reserve
       and an unreserve) are never granted more than is free. The requester
       acts on the answer in the cycle it arrives and knows which of its
       requests it answers. It sends no request whose outcome depends on an
       answer still on its way.
   * - ``upd_mem_limbo_reserve_valid``, ``mem_upd_limbo_reserve_ok``
     - count
     - Reserves limbo entries, with the request and answer rule of
       ``mem_upd_reserve_ok``.
   * - ``upd_mem_unreserve_valid``
     - count
     - Returns unused reservations.
   * - ``upd_mem_alloc_valid``, ``mem_upd_alloc_ready``
     - ``mem_upd_alloc_id``
     - Takes one reserved node id.

Ports of the update and scan engines
------------------------------------

INSERT and DELETE make their first pass as an ordinary lookup in
``fx_search``, which treats them like SEARCH and reports whether the key was
found and its value. The dispatcher completes a DELETE of an absent key there
and hands every other INSERT and DELETE to ``fx_update`` with that result.
The lookup's path (node id and chosen entry per level, with the structure
version and change flag it read) stays in a side table of ``fx_search``
indexed by context, and ``fx_update`` reads it when a slot starts. A slot
that finds the tree's version unchanged under its shared latch edits the
leaf of that path without descending again. A slot that finds its leaf full
or drained under the shared latch keeps the path of its own descent for the
structural attempt that follows, and ``fx_update`` watches its own node
writes to tell which levels of that path another structural change has
rewritten in between. The structural attempt reads again from the highest
rewritten level down, and stops at the first node that leads to the child
it recorded when nothing below that child was rewritten. A split whose
parent has room and is not the root holds the tree latch in a local mode
that names the parent, so splits under different parents of one tree hold
their latches together. Every other structural change holds it exclusively.
SCAN and the set operations go from the dispatcher to ``fx_scanset``. Both
engines read nodes through ports of their own into the cache pipeline. The
cache serves the update, scan and search ports in round robin, and a port
that has waited 32 cycles is served ahead of the cache's own held operations,
so every port with a valid request is served within 36 cycles.

.. list-table::
   :header-rows: 1

   * - Signals
     - Payload
     - Rule
   * - ``disp_upd_start_valid``, ``upd_disp_start_ready``
     - ``fx_upd_start_t``
     - An INSERT, or a DELETE of a present key, after its first pass.
   * - ``upd_disp_result_valid``, ``disp_upd_result_ready``
     - ``fx_result_t``
     - Exactly one result per start. ``changed`` is set when the tree
       changed.
   * - ``search_upd_pass_valid``
     - one bit per context
     - The context's lookup has written every row of its path, from its
       first node down to the leaf. Cleared at the context's next start.
   * - ``upd_search_pass_read_valid``, ``upd_search_pass_read_ctx``,
       ``upd_search_pass_read_level``
     - context, level
     - No ready. ``search_upd_pass_level`` (``fx_pass_level_t``) holds the
       row one cycle later. Only rows of a context whose bit is set, at or
       below the row's ``top``, are read.
   * - ``disp_scan_start_valid``, ``scan_disp_start_ready``
     - ``fx_start_t``
     - SCAN, UNION, INTERSECT or DIFFERENCE. Valid and record leave flops of
       the dispatcher. The ready reaches the dispatcher's scan offer logic,
       so it must come from a register of the scan engine through a short
       decode.
   * - ``scan_disp_result_valid``, ``disp_scan_result_ready``
     - ``fx_result_t``
     - Exactly one result per start.
   * - ``upd_cache_req_valid``, ``cache_upd_req_ready``
     - ``fx_node_req_t``
     - Latched node reads of update slots (requesters 32 to 39) and the
       structural engine's second read (requester 40), each from a slot that
       holds a tree latch. Served ahead of the other two ports
       unless one of them has waited out its limit, within 36 cycles.
   * - ``cache_upd_rsp_valid``
     - ``fx_node_rsp_t``
     - Exactly four cycles after each accepted request, as for the search
       pipeline. Wakes come on ``cache_wake``.
   * - ``scan_cache_req_valid``, ``cache_scan_req_ready``
     - ``fx_node_req_t``
     - Node reads of the scan engine (requesters 48 to 63). Served after
       latched update reads and least recently served first otherwise,
       within 36 cycles.
   * - ``cache_scan_rsp_valid``
     - ``fx_node_rsp_t``
     - Exactly four cycles after each accepted request.
   * - ``upd_cache_tree_read_valid``, ``upd_cache_tree_read_tree``
     - tree id
     - ``cache_upd_tree_read`` (``fx_tree_read_t``) two cycles later.
   * - ``scan_cache_tree_read_valid``, ``scan_cache_tree_read_tree``
     - tree id
     - ``cache_scan_tree_read`` (``fx_tree_read_t``) two cycles later.
   * - ``scan_cache_tree_update_valid``
     - ``fx_tree_update_t``
     - Publishes the root and height of a set operation's output tree.
   * - ``scan_mem_out_valid``, ``mem_scan_out_ready``
     - ``fx_scan_write_t``
     - One 32-byte scan output beat, AXI ID 49.
   * - ``mem_scan_out_done_valid``
     - error bit
     - The write response of one scan output beat, in order.
   * - ``scan_mem_node_valid``, ``mem_scan_node_ready``
     - ``fx_writeback_t``
     - A node of a set operation's output, written through the write-back
       buffer. ``mem_scan_node_idle`` is high when none of these waits for
       its write response or for the invalidation of its id in the node
       cache, and falls within one cycle of a handshake.
   * - ``scan_mem_reserve_valid``, ``scan_mem_unreserve_valid``,
       ``scan_mem_alloc_valid``
     - count, id
     - The allocator ports of the scan engine, with the same rules as those
       of the update engine.
   * - ``mem_upd_pool_quiet``
     - level
     - No node reservation is held by any engine and limbo is empty.
   * - ``mem_disp_pool_free``
     - count
     - From a flop. The available count of the cycle before, saturated at
       511. The dispatcher lets the second pass of an INSERT go with an
       earmark of nine nodes while the count covers it and every earmark
       held.
   * - ``mem_disp_pool_quiet``
     - level
     - ``mem_upd_pool_quiet`` of the cycle before, from a flop. The
       dispatcher starts a set operation only while it is high.
   * - ``upd_mem_pass_active``, ``upd_mem_pass_tree``
     - context mask, tree id per context
     - Contexts in a traversal pass of the update engine and their trees.
       The top level merges them with ``search_mem_pass_active`` and
       ``search_mem_pass_tree`` for the limbo masks.
   * - ``upd_mem_free_tree``
     - tree id
     - Tree of the node that ``upd_mem_free_valid`` frees.
   * - ``upd_fe_fatal``
     - ``fx_fatal_t``
     - A node read error in a second pass or a modification.

Latency budget
--------------

The 48-cycle target for an idle SEARCH of a resident height-four tree is
split between the units as follows. Cycle counts are from a handshake (or a
valid without ready) on one side of a unit to the first cycle of the valid on
the other side, with no other traffic.

.. list-table::
   :header-rows: 1

   * - Unit
     - From
     - To
     - Cycles
   * - memory
     - last descriptor beat on ``m_axi_r*``
     - ``mem_fe_fetch_beat_valid``
     - 1
   * - front end
     - ``mem_fe_fetch_beat_valid`` with ``last``
     - ``fe_disp_op_valid``
     - 3
   * - dispatch
     - ``fe_disp_op`` handshake
     - ``disp_search_start_valid``
     - 2
   * - search
     - ``disp_search_start`` handshake
     - ``search_disp_result_valid``
     - 4 + 8 per level
   * - dispatch
     - ``search_disp_result`` handshake
     - ``disp_fe_retire_valid``
     - 3
   * - front end
     - ``disp_fe_retire`` handshake
     - ``fe_mem_cpl_valid``
     - 1
   * - memory
     - ``fe_mem_cpl`` handshake
     - ``m_axi_awvalid``
     - 1

The sum is 47 cycles at height four. One level of the search loop is eight
cycles: arbitration, the four cycles of the cache (tag read, tag compare,
bank read, data register), the 30 compares, and two stages of priority
select. The child id from the second select stage goes straight back to
arbitration.

Update datapath
===============

The update engine changes nodes in two places. A leaf edit that changes no
structure (an overwrite, an insert into a leaf with room, a delete that leaves
the leaf above half full) is made in ``fx_update_edit`` on the leaf's read
response and written back at once. Everything else goes through the structural
engine ``fx_update_modify``, which works on one slot at a time and uses the
node datapath ``fx_update_datapath`` for the node images of each level: it
edits the node, splits it or rebalances it with a sibling, edits the parent to
match and forms the new counts. The datapath itself keeps no state between
commands and never waits on a latch or reads memory.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_update_edit.sv``
     - Leaf edit on the read response, the leaf image register and the node
       write port shared with the structural engine
   * - ``fx_update_modify.sv``
     - Structural engine: reads, allocation, datapath command, write order,
       frees and the cascade records
   * - ``fx_update_modify_plan.sv``
     - Plan of one level from the slot's latched path
   * - ``fx_update_modify_tree.sv``
     - Tree table changes and their place in the write order
   * - ``fx_update_modify_release.sv``
     - Latch releases at the end of a structural change
   * - ``fx_update_modify_check.sv``
     - Sibling check of one level and whether a merge cascade goes on
   * - ``fx_update_datapath.sv``
     - Edited node register, count lanes and sums, result view
   * - ``fx_update_datapath_edit.sv``
     - Entry edit of one image, used for a leaf, the node and the parent
   * - ``fx_update_datapath_shape.sv``
     - Split, borrow, merge, new root and new leaf as views of the edited
       node and the command
   * - ``fx_update_datapath_count.sv``
     - Child counts of eight entries of every image for one sum step
   * - ``fx_update_pkg.sv``
     - Command and result records, edit, step, parent and plan codes

Leaf edits
----------

A slot that waits for its leaf image (the leaf visit of the descent, or a
second read of the latched leaf) gets the edit made on the response itself.
The 30 key compares and the shift of the entries are made in the response
cycle, and the edited leaf with its rebuilt header (count equal to the fill,
entries past the fill zero) is loaded into the leaf image register. In the
next cycle the update engine tells us whether
the slot takes the edit (``slot_edit_go``, which depends on the visit's checks
of the same response). A taken edit is offered to the node write port in that
same cycle, and the slot is told it is done when the cache takes the write.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Latency, read response to write offer
     - 1 cycle
   * - Issue interval
     - 1 cycle, as long as the cache takes each write when it is offered
   * - Registers
     - The leaf image (4,096 bits), its node id, slot and three state bits

The register takes a response only when no taken edit is left in it after
the cycle. A response that finds the register occupied is not captured, the
slot sees no ``edit_slot_accepted`` and reads its leaf again. A structural
write that is already offered to the cache keeps the port until it is taken,
otherwise a leaf write goes first.

Structural datapath
-------------------

The datapath takes one command at a time. The controller must keep the
command on the port, unchanged, from its handshake until it takes the result,
except for the node's entries, which are used in the handshake cycle only. The
structural engine reads the node last for this reason and issues the command
in the cycle of the node's read response, so the node image is never held
anywhere but in the datapath's edited node register.

.. list-table::
   :header-rows: 1

   * - Signals
     - Payload
     - Rule
   * - ``ctrl_dp_cmd_valid``, ``dp_ctrl_cmd_ready``
     - ``fx_update_cmd_t``
     - Ready is high while no command is in flight. The command is held
       until its result is taken.
   * - ``dp_ctrl_result_valid``, ``ctrl_dp_result_ready``
     - ``fx_update_result_t``
     - One result per command. It stays valid and unchanged until taken.
   * - ``dp_ctrl_result_next``
     - none
     - High in the cycle before ``dp_ctrl_result_valid`` rises, and only then
   * - ``dp_ctrl_first_final``
     - none
     - High from the cycle after the handshake until the result is taken
       when image 0 is a leaf. Image 0 of the result view does not change
       while it is high.

.. list-table::
   :header-rows: 1

   * - Cycle after the handshake
     - Work
   * - 0 (handshake)
     - Edit of the node (key compares or index decode, shift of every entry)
       into the edited node register, and the node's header into a register
       of its own
   * - 1 to 4
     - Child counts of eight entries of each image a cycle into the lane
       registers: the edited node, the sibling, and the parent without the
       entries the parent edit changes
   * - 2 to 5
     - Count sums of the lanes of the cycle before: the whole edited node,
       its low half (entries 0 to 15, in cycles 2 and 3) and its high half
       (16 to 30, in cycles 4 and 5), the sibling and the parent
   * - 6
     - Totals of the first and last image from the whole node's sum and the
       sibling's sum or first or last child count
   * - 7
     - Counts (the fill for a leaf), the left and right counts and the
       parent's count
   * - 8
     - Result valid

The result is a view. The split, borrow, merge, new root and parent edit are
formed without registers from the edited node, the registered header and the
held command, and the counts come from the registers of cycle 7. The header
is registered although the controller holds it on the port, because in the
command cycle the port carries the header of the node response, and through
the views and ``dp_ctrl_first_final`` that gave the node write port of the
update engine a path from ``cache_upd_rsp``. The result is therefore valid eight
cycles after the handshake and stays valid while the controller writes the
images one by one. The count of a leaf image is its fill, so image 0 of a
leaf (the new right leaf of a split, for example) takes its count from its
own header and is final from cycle 1, which ``dp_ctrl_first_final`` shows.
The structural engine writes it then, while the sums run.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
   * - Edited node, its fill, found flag and found value
     - 3,968 + 8 + 1 + 64
   * - Node header (the fields the views read: fences, their infinity
       flags, right link, level and tree)
     - 171
   * - Lanes (edited node, sibling, parent)
     - 3 x 8 x 32
   * - Sums (low, high, whole node, sibling, parent), totals (first, last)
     - 7 x 32
   * - Counts (three images, left, right)
     - 5 x 32
   * - Busy, running, step, result valid
     - 6

The structural engine holds the sibling and parent images and the node
header in its own registers, and a record of separator, counts and new node
id for every level of a split cascade.

The lanes are registered because, in one cycle, the choice of the lanes and
the add of nine operands together missed the clock by 11.5 ps at the slow
corner (``make synth``). The whole node is summed next to its halves so that
each total is a single 32-bit add, since the totals missed by 1.7 ps in a
whole-design run when they took three operands. In ``make synth-update`` the
leaf path with the datapath (``u_edit``) comes to 9,192 registers. Its worst
setup path runs from the step register into the sums of the two halves, which
synthesis builds as one adder whose accumulator the step selects, and meets
the 2.5 ns clock with 52.6 ps to spare. In ``make synth`` the datapath's worst
path runs from the lanes of the edited node into the whole node's sum and
meets it with 64.2 ps.

A level of a structural change costs the engine's reads (one cache round trip
each: one for an edit of the node alone, two for a split that updates the
parent, three for a borrow or merge), seven cycles in the datapath before the
first write, a cycle for each image written and each tree table step, and
the frees. The node cache takes a node write about every four cycles, so
most images wait for it, and the new right leaf of a leaf split is written
during the seven cycles. A split
cascade runs its command once more on the way down for every level it went
up, to write the shrunken left nodes last. A merge cascade reads the parent
and sibling of every level it will reach before its first write, and then
those of the leaf level again, so it reads two nodes more for every level
above the leaves and two more for the leaf level.

Command
-------

The command carries ``op`` (``fx_update_op_t``) and the images ``node``,
``sibling`` and ``parent``. Images that an operation does not use are ignored.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``slot``
     - Returned in the result, for the controller's own use
   * - ``edit``
     - Entry edit of the node image, see `Edits`_
   * - ``step``
     - Structure step after the edit, see `Steps`_
   * - ``parent_mode``
     - ``ParentNone``, ``ParentUpdate`` (edit the parent image) or
       ``ParentNewRoot`` (build a new root after a root split)
   * - ``node_root``, ``parent_root``
     - The node or the parent is the tree's root, which enables the collapse
       checks
   * - ``tree``
     - Tree id of a new root leaf
   * - ``key``, ``value``
     - Leaf put and remove, new root leaf
   * - ``index``, ``index_count``
     - Entry of a child edit and its new child count
   * - ``child_key``, ``child_id``, ``child_count``
     - Entry ``index + 1`` of a child edit
   * - ``parent_index``
     - Entry of the node in the parent
   * - ``node_id``, ``sibling_id``, ``parent_id``
     - Ids of the three input images
   * - ``new_id``
     - Id of the new right node of a split, or of a new root leaf
   * - ``root_id``
     - Id of the new root of a root split

.. list-table::
   :header-rows: 1

   * - Result field
     - Meaning
   * - ``slot``
     - Copied from the command
   * - ``found``, ``found_value``
     - A leaf edit found its key, and the value it held (zero otherwise)
   * - ``separator``
     - Low fence of the right node after a split or borrow, zero otherwise
   * - ``left_count``, ``right_count``
     - Counts of the left and right node of a split or borrow. After a merge
       or an edit without a step, ``left_count`` is the count of the one
       remaining node and ``right_count`` is zero.
   * - ``root_collapse``, ``root_child``
     - An internal root was left with one entry. ``root_child`` is that
       entry's child, which becomes the new root.
   * - ``root_empty``
     - A root leaf was left empty, so the tree becomes empty
   * - ``images[0..2]``
     - ``write``, ``id`` and the node image, in write order

Edits
-----

The edit works on the node image before any step.

.. list-table::
   :header-rows: 1

   * - Edit
     - Effect
   * - ``EditNone``
     - No change
   * - ``EditLeafPut``
     - Overwrites the value of ``key`` in place, or inserts (``key``,
       ``value``) in key order with the later entries shifted right
   * - ``EditLeafRemove``
     - Removes the entry of ``key`` and shifts the later entries left. An
       absent key leaves the node unchanged with ``found`` low.
   * - ``EditChildCount``
     - Sets the child count of entry ``index``
   * - ``EditChildSplit``
     - Sets the child count of entry ``index`` and inserts (``child_key``,
       ``child_id``, ``child_count``) after it
   * - ``EditChildBorrow``
     - Sets the child count of entry ``index``, and the key and child count
       of entry ``index + 1``
   * - ``EditChildMerge``
     - Sets the child count of entry ``index`` and removes entry
       ``index + 1``

The compares form a run of ones from entry 0, so each entry of the output
chooses between itself, its left neighbour, its right neighbour and the new
entry. Each key compare is ``fx_update_key_below``, which combines the
per-bit results pairwise in six levels. Synthesis builds a plain ``<`` as a
carry chain of some twenty cells, and on the node response that chain took
most of the time that the response's budget leaves the edit (see the update
engine's section on size and timing). A leaf put on a full leaf leaves 31 entries in the edited node
register, which ``StepSplit`` must then divide. The controller knows from the
first pass whether the key is present, so it knows before it issues the
command whether a split follows.

Steps
-----

.. list-table::
   :header-rows: 1

   * - Step
     - Image 0
     - Image 1
     - Image 2
   * - ``StepNone``
     - node
     - parent
     - not written
   * - ``StepSplit``
     - new right node
     - parent or new root
     - left node
   * - ``StepBorrowLeft``, ``StepBorrowRight``
     - receiving node
     - parent
     - donor
   * - ``StepMergeLeft``, ``StepMergeRight``
     - left node with all entries
     - parent
     - right node, dead
   * - ``StepNewLeaf``
     - new root leaf
     - not written
     - not written

Image 1 is written only when ``parent_mode`` is not ``ParentNone``. The
controller writes the images in index order, which gives the orders that
readers without latches rely on.

A split divides the 31 entries so that the left node keeps 16 and the new
right node takes 15. The separator is the right node's first key. The right
node takes the old node's high fence, ``high_inf`` flag and right link, and
its low fence is the separator. The left node's high fence becomes the
separator and its right link ``new_id``. With ``ParentUpdate`` the parent
gets the left count at ``parent_index`` and a new entry (separator,
``new_id``, right count) after it. A split with ``ParentNone`` returns the
separator and both counts, so a full parent can take them as an
``EditChildSplit`` in its own split command. The controller then writes image
0, the images of the parent's command and image 2 last.

A borrow moves one entry into a node left with 14 entries. From a right
sibling the node takes the sibling's first entry and the new separator is
the sibling's next key. From a left sibling the node takes the sibling's last
entry and the separator is that entry's key. The fences of both nodes move
to the separator, and the parent gets the separator as the key of the right
node's entry and both counts. ``StepBorrowLeft`` and ``StepMergeLeft`` use
``parent_index - 1`` as the parent entry of the left node.

A merge appends the right node's entries to the left node. The left node
takes the right node's high fence, ``high_inf`` flag and right link. The
right node keeps its entries and gets the dead flag. The parent loses the
right node's entry, and the left node's entry gets the merged count.

For a root split (``ParentNewRoot``) the new root is at the node's level plus
one, has both fences infinite, no right link and two entries. Entry 0 holds
the old root's low fence (zero when ``low_inf`` is set), its id and the left
count, and entry 1 holds the separator, ``new_id`` and the right count.

When ``node_root`` is set and the step is ``StepNone``, an internal node left
with one entry sets ``root_collapse`` and a leaf left with no entries sets
``root_empty``. When ``parent_root`` is set, a parent left with one entry
sets ``root_collapse``. In each case the image of the old root carries the
dead flag. The controller must change the tree table before it writes that
image, because a reader that meets a dead root restarts from the tree table.
A command with ``EditNone`` and ``StepNone`` only runs these checks.

Counts
------

The count of an internal image is formed from the sums, not from the input
headers.

.. list-table::
   :header-rows: 1

   * - Step
     - Image 0
     - Image 2
   * - ``StepNone``
     - low + high
     - not written
   * - ``StepSplit``
     - high
     - low
   * - ``StepBorrowRight``
     - low + high + sibling's first child count
     - sibling - sibling's first child count
   * - ``StepBorrowLeft``
     - low + high + sibling's last child count
     - sibling - sibling's last child count
   * - ``StepMergeRight``
     - low + high + sibling
     - sibling
   * - ``StepMergeLeft``
     - low + high + sibling
     - low + high

The parent's count is its sum over the entries that the parent edit keeps,
plus the left and right counts, which are also written into its changed
entries. A new root's count is the left plus the right count.

Image rules
-----------

Every image the datapath and the leaf path return is rebuilt from its header
fields and entries. The subtree count is the fill for a leaf and the sum of
the child counts for an internal node, whatever the input count was. Entries
at or past the fill are zero, and so are the header's padding bytes and bytes
28 to 31. Fence values under an infinite flag are copied unchanged, and a new
root or new leaf stores zero there. No step reads them. Entry 0 of an
internal node with ``low_inf`` holds key 0 in every image. That entry stands
for minus infinity, and a key that software handed in there could otherwise
end up above entry 1, for example after a borrow into the second child from
the first moves the separator below the tree's original first key. These
rules also hold for the dead right node of a merge.

The checker asserts the conditions under which the result is defined: leaf
edits on leaves and child edits on internal nodes, 31 entries before a split,
a donor above 15 entries, a merge that fits in 30 entries, room in the
parent for a split's new entry, and a parent entry on the sibling's side for
a borrow or merge. It also asserts the one-command protocol and that the
command is held while it is in flight.

Testbench
---------

``dv/units/update_datapath`` drives random commands of every edit and step
through the datapath, with noise in the counts, padding and unused entries of
the inputs, and compares each result with a reference model that works on
entry lists. In one command in four the child counts span all 32 bits, so the
sums reach their top bits and wrap as 32-bit sums, which no valid tree does. A
run needs at least 40 such commands. The driver holds each command until its
result is taken, takes results with a random ready, and checks that every
result arrives eight cycles plus the stall cycles after its command. The leaf
edit path is tested by ``dv/units/update`` and the top-level tests.

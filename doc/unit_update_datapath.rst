Update datapath
===============

``fx_update_datapath`` is the node datapath of the update engine. It takes a
command with up to three node images (the node, its sibling and its parent),
edits the node, splits it or rebalances it with the sibling, edits the parent
to match and returns up to three new images in the order in which they must
be written. The update engine's control issues commands and writes the
images. The datapath keeps no state between commands, never waits on a latch
and never reads memory.

A new command can be taken in every cycle, so the initiation interval is one.
The result appears six cycles after the command handshake. While a result
waits for ``ctrl_dp_result_ready`` the whole pipeline stalls, and
``dp_ctrl_cmd_ready`` is low.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fx_update_pkg.sv``
     - Command and result records, the edit, step and parent codes
   * - ``fx_update_datapath.sv``
     - Stage registers, count patching and the result register
   * - ``fx_update_datapath_edit.sv``
     - Entry edit of one image, used for the node and for the parent
   * - ``fx_update_datapath_shape.sv``
     - Split, borrow, merge, new root and new leaf
   * - ``fx_update_datapath_count.sv``
     - Three-stage sum of the 30 child counts of one image

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signals
     - Payload
     - Rule
   * - ``ctrl_dp_cmd_valid``, ``dp_ctrl_cmd_ready``
     - ``fx_update_cmd_t``
     - One command per cycle. The ready is high when no result is waiting or
       the waiting result is taken in the same cycle.
   * - ``dp_ctrl_result_valid``, ``ctrl_dp_result_ready``
     - ``fx_update_result_t``
     - One result per command, in command order.

The command carries ``op`` (``fx_update_op_t``) and the images ``node``,
``sibling`` and ``parent``. Images that an operation does not use are ignored.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``slot``
     - Returned in the result, for the control's own use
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

A leaf put on a full leaf leaves 31 entries, which ``StepSplit`` must then
divide. The control knows from the first pass whether the key is present,
so it knows before it issues the command whether a split follows.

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
control writes the written images in index order, which gives the orders
that readers without latches rely on.

A split divides the 31 entries so that the left node keeps 16 and the new
right node takes 15. The separator is the right node's first key. The right
node takes the old node's high fence, ``high_inf`` flag and right link, and
its low fence is the separator. The left node's high fence becomes the
separator and its right link ``new_id``. With ``ParentUpdate`` the parent
gets the left count at ``parent_index`` and a new entry (separator,
``new_id``, right count) after it. A split with ``ParentNone`` returns the
separator and both counts, so a full parent can take them as an
``EditChildSplit`` in its own split command. The control then writes image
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
dead flag. The control must change the tree table before it writes that
image, because a reader that meets a dead root restarts from the tree table.
A command with ``EditNone`` and ``StepNone`` only runs these checks.

Image rules
-----------

Every image the datapath returns is rebuilt from its header fields and
entries. The subtree count is the fill for a leaf and the sum of the child
counts for an internal node, whatever the input count was. Entries at or past
the fill are zero, and so are the header's padding bytes and bytes 28 to 31.
Fence values under an infinite flag are copied unchanged, and a new root or
new leaf stores zero there. These rules also
hold for the dead right node of a merge.

The checker asserts the conditions under which the result is defined: leaf
edits on leaves and child edits on internal nodes, 31 entries before a split,
a donor above 15 entries, a merge that fits in 30 entries, room in the
parent for a split's new entry, and a parent entry on the sibling's side for
a borrow or merge.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle after the handshake
     - Stage
   * - 1
     - Edit: 30 key compares or the index decode, then the shift of every
       entry. The compares form a run of ones from entry 0, so each entry
       chooses between itself, its left neighbour, its right neighbour and
       the new entry.
   * - 2
     - Shape: split by fixed slices, borrow and merge by shifting one entry
       list past the other, parent edit with zero placeholder counts, root
       checks.
   * - 3 to 5
     - Counts: groups of three, then four partial sums, then the total, for
       all three images at once.
   * - 6
     - Result: leaf counts from the fill, the parent's patched child counts,
       and the parent count as its partial sum plus the patched counts.

Each count stage adds at most four operands, which is one carry-save level
and one carry chain. The six stage registers each hold about 12 000 bits of
images, which is the main area cost of taking a command every cycle.

Model image
===========

A model is a boosted ensemble of up to 64 trees of depth at most 6 over up to
64 features, with at most 4,096 nodes. Software places the image in system
memory as little-endian 32-bit words, writes its byte address to
``MODEL_ADDR`` and writes ``MODEL_LOAD``. The loader reads the image into the
inactive bank, checks it in one pass and either marks the bank pending or
rejects the image with a reason code.

Layout
------

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - magic 0x4D4C4252
   * - 1
     - [7:0] format (1), [31:16] model version
   * - 2
     - [7:0] feature count F (1..64), [15:8] tree count T (1..64)
   * - 3
     - [11:0] lane 0 node count N0, [27:16] lane 1 node count N1 (each at most ``Cfg.LaneNodes``)
   * - 4 .. 3+F
     - feature descriptors
   * - 4+F .. 3+F+T
     - tree table
   * - 4+F+T ..
     - N0 lane 0 node words, then N1 lane 1 node words
   * - last
     - CRC-32 of every earlier word

The CRC is CRC-32 as in IEEE 802.3 (polynomial 0x04C11DB7, reflected input
and output, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF) over the bytes of
the earlier words in memory order. The image is accepted only if the stored
word equals the computed CRC.

Feature descriptor
------------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - kind: 0 pre-RR, 1 post-RR, 2 local-average RR, 3 detail coefficient, 4 approximation coefficient, 5 band energy, 6 QRS width, 7 QRS amplitude
   * - 5:4
     - lead (0..2), for kinds 3, 4, 5 and 7
   * - 8:6
     - level (1..5), for kinds 3, 4 and 5
   * - 23:16
     - position in the beat window (0..255), for kinds 3 and 4
   * - 28:24
     - right shift, for kind 5
   * - other
     - reserved, ignored

Fields that a kind does not use are ignored, and so are the reserved bits of
words 1 to 3 and of the tree table entries.

Tree table entry
----------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - node count of the tree (1..127)
   * - 27:16
     - root index in its lane
   * - 30:28
     - class (0..4) that its leaves score
   * - 31
     - lane

Nodes
-----

Each tree is stored in preorder. The left child of an internal node is the
next node, and its right child is ``right`` nodes further on.

.. list-table::
   :header-rows: 1

   * - Bits
     - Internal node
     - Leaf
   * - 31
     - 0
     - 1
   * - 30:25
     - feature index
     - zero
   * - 24:23
     - zero
     - zero
   * - 22:16
     - ``right``, offset of the right child from this node
     - zero
   * - 15:0
     - threshold, signed
     - score, signed

A walk starts at the root. At an internal node it goes left when the feature
value is below the threshold (signed compare) and right otherwise. A leaf
adds its score to the class accumulator of its tree.

Checks
------

The loader rejects an image, with the first reason found in stream order,
when:

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Condition
   * - read error
     - 1
     - any read response other than OKAY
   * - bad header
     - 2
     - wrong magic or format
   * - bad counts
     - 3
     - F or T is 0 or over 64, a lane count over ``Cfg.LaneNodes``, or N0 + N1 over 4,096
   * - bad descriptor
     - 4
     - an undefined kind, a lead above 2, a level outside 1..5, or an approximation below level 5
   * - bad tree table
     - 5
     - a class above 4, a node count of 0 or over 127, or a root that is not the next free index of its lane
   * - bad child
     - 6
     - a right offset that is not the index where the left subtree closes, a non-zero reserved field of a node, or a tree that runs past its node count
   * - too deep
     - 7
     - a node at depth 7 or more (the root is depth 0)
   * - bad feature
     - 8
     - a feature index not below F
   * - unclosed
     - 9
     - a tree that closes before its node count, or a lane whose tree node counts do not add up to its lane count (checked at the last tree table entry, before any node word)
   * - bad CRC
     - 10
     - the stored CRC differs (checked at the CRC word, before the budget)
   * - over budget
     - 11
     - the verdict budget check fails on a lane
   * - aborted
     - 12
     - a soft reset ended the load

Verdict budget
--------------

For each lane, F is the sum over the lane's trees of the longest walk from
the root in node reads (a tree of depth d has a longest walk of d + 1 reads),
and P is the sum over the lane's trees of the longest walk that starts at a
node testing a post-RR feature, counted from that node (zero for a tree with
no such node). The image is accepted only if, for both lanes,

   max(P of the new model, P of the active model) + F of the new model + 32 <= 256

where 32 is the tree engine's fixed overhead in cycles. The active model's P
is zero when no model is active.

Bank swap
---------

An accepted image marks its bank pending. The pending bank becomes active at
the next fiducial allocation while no load runs, and that beat is the first
one evaluated under it. Starting a load clears a pending bank. A load whose
target bank is still used by a beat in flight waits until those beats have
retired. Before the first accepted model, every beat gets a verdict at once
with class 4 (unclassifiable), zero scores and margin, version 0 and the
no-model flag.

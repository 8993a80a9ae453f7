Model store
===========

The model store (``rbl_model_store``) holds two model banks, loads an image
from system memory into the inactive bank over the AXI read channel, checks it
while it streams in, and makes an accepted bank active at a beat boundary. The
image format, the check list and the verdict budget formula are given in the
model image page. This page describes how the loader applies them.

Banks
-----

Each bank contains:

- two lane RAMs of ``Cfg.LaneNodes`` (2,112) node words, each a 2,048-word ``rbl_ram_sp`` (one fakeram7_2048x39 macro) for indices 0 to 2,047 and a 64-word ``rbl_ram_sp`` (one fakeram7_128x64 macro) for indices 2,048 to 2,111
- a descriptor table of 64 entries and a tree table of 64 entries, in flops
- its version, feature count, tree count, and the P of each lane (for the budget check of later loads)

A bank is *active* when beats are allocated to it, *pending* when it holds an
accepted model that has not been swapped in, and *valid* from the acceptance
of its model until a load starts to overwrite it or a clear drops it while
pending. After reset no bank is valid and the active bank is 0.

Read ports
^^^^^^^^^^

The descriptor table (``desc_bank_i``, ``desc_index_i`` to ``desc_o``) and
both tree tables (``tree_table_o``) are combinational. A node read
(``node_req_i``, ``node_bank_i``, ``node_addr_i``) on a lane returns the word
on ``node_data_o`` in the next cycle. The loader writes only a bank that is
neither active nor pending and that no beat in flight uses, so reads and
loader writes never meet on one RAM. An assertion checks this.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - clock, active-low asynchronous reset
   * - ``clear_i``
     - in
     - 1
     - soft reset clear, see below
   * - ``drain_i``, ``drained_o``
     - in, out
     - 1, 1
     - stop new reads, then report that no read is outstanding
   * - ``address_i``
     - in
     - 32
     - image byte address (``MODEL_ADDR``), bits 1:0 ignored
   * - ``load_i``
     - in
     - 1
     - start a load (one-cycle pulse)
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 manager, only AR and R are used
   * - ``loading_o``
     - out
     - 1
     - a load is waiting or running
   * - ``pending_o``
     - out
     - 1
     - a pending bank exists
   * - ``valid_o``
     - out
     - 1
     - an accepted model is active
   * - ``bank_o``
     - out
     - 1
     - active bank
   * - ``reason_o``
     - out
     - ``load_reason_e``
     - result of the last load (0 after an accepted load)
   * - ``version_o``
     - out
     - 16
     - version of the active model, 0 when none
   * - ``pending_version_o``
     - out
     - 16
     - version of the pending model, 0 when none
   * - ``accepted_o``, ``rejected_o``, ``swapped_o``
     - out
     - 1, 1, 1
     - one-cycle pulses
   * - ``alloc_i``
     - in
     - 1
     - a beat is allocated in this cycle
   * - ``alloc_bank_o``, ``alloc_model_valid_o``
     - out
     - 1, 1
     - bank and model presence for an allocation in this cycle
   * - ``bank_busy_i``
     - in
     - 2
     - per bank, a beat in flight uses it
   * - ``desc_bank_i``, ``desc_index_i``, ``desc_o``
     - in, in, out
     - 1, 6, ``descriptor_t``
     - descriptor read
   * - ``feature_count_o``
     - out
     - 2 x 7
     - per bank, feature count F
   * - ``bank_valid_o``, ``bank_version_o``, ``tree_count_o``
     - out
     - 2, 2 x 16, 2 x 7
     - per bank, valid, version and tree count
   * - ``tree_table_o``
     - out
     - 2 x ``Cfg.MaxTrees`` x ``tree_header_t``
     - per bank, the tree table
   * - ``node_req_i``, ``node_bank_i``, ``node_addr_i``, ``node_data_o``
     - in, in, in, out
     - 2, 2, 2 x 12, 2 x 32
     - per lane, node read

The status outputs (``loading_o`` to ``pending_version_o``, ``bank_valid_o``
and the rest) are registers. The three pulses are high in the first cycle in
which the status shows the new state.

Loading
-------

Start and wait
^^^^^^^^^^^^^^

When you write ``MODEL_LOAD``, ``load_i`` captures ``address_i`` and targets
the inactive bank (the one that ``bank_o`` does not name). A pending bank is
the inactive bank, so ``pending_o`` falls at once. The load then waits while
``bank_busy_i`` shows the target bank in use by a beat in flight, and while
reads of an aborted load are still outstanding. When the wait ends the target
bank stops being valid and the first burst is issued. ``loading_o`` is high
from the cycle after ``load_i`` until the result pulse. A ``load_i`` while
``loading_o`` is high or while ``drain_i`` is high is ignored. The register
block refuses a ``MODEL_LOAD`` write while ``loading_o`` is high, but it
completes one during a soft reset without an error, so that load is lost.

AXI reads
^^^^^^^^^

The loader reads the image in order with INCR bursts of 4-byte beats, ID 0,
at most 16 beats, and never across a 4 KB boundary. A burst is as long as the
words left to read, the 16-beat limit and the distance to the next 4 KB
boundary allow. The first burst reads the four header words only, because the
image length is not known before them. Once word 3 has arrived and the header
and counts have passed, the loader reads the remaining F + T + N0 + N1 + 1
words. Up to ``Cfg.ReadBursts`` (2) bursts are outstanding, counted from the
cycle ``ar_valid`` is raised to the last R beat. ``ar_valid`` and the address
are held until ``ar_ready``. ``r_ready`` is high in every cycle after reset,
because the loader takes one word per cycle without stalling. Every field of
``axi_req_o`` other than ``ar``, ``ar_valid`` and ``r_ready`` is zero, and
``ar.lock``, ``ar.cache``, ``ar.prot`` and ``ar.qos`` are zero.

After the first failing check the loader issues no new burst. Bursts already
issued are received to their last beat and their data is dropped, and the
load then ends with the reject pulse.

Checks
^^^^^^

The checks run on each word as it arrives, in the order of the image. The
first failure decides the reason. Within one word the checks are made in the
order of this table. Bits of words 1 to 3, of descriptors and of tree table
entries that the image format does not define are ignored. The node reserved
bits are checked.

.. list-table::
   :header-rows: 1

   * - Word
     - Check, in order
     - Reason
   * - any
     - response other than OKAY
     - 1
   * - 0
     - magic is not 0x4D4C4252
     - 2
   * - 1
     - format is not 1
     - 2
   * - 2
     - F or T is 0 or over 64
     - 3
   * - 3
     - N0 or N1 over 2,112, or N0 + N1 over 4,096
     - 3
   * - descriptor
     - kind above 7, lead above 2 (kinds 3, 4, 5, 7 only), level outside 1..5 (kinds 3, 4, 5 only), kind 4 with a level other than 5
     - 4
   * - tree entry
     - class above 4, node count 0 or over 127, root not equal to the next free index of its lane
     - 5
   * - last tree entry
     - after its own checks, the node counts of the lane 0 trees do not add up to N0, or those of lane 1 to N1
     - 9
   * - node
     - node at depth 7
     - 7
   * - node
     - non-zero reserved bits (24:23 of an internal node, 30:16 of a leaf)
     - 6
   * - internal node
     - feature index not below F
     - 8
   * - internal node
     - it is the last word of its tree
     - 6
   * - leaf
     - it closes the tree before the tree's last word
     - 9
   * - leaf
     - the pending right child index is not the next index, or the leaf is the last word of its tree while a right child is still pending
     - 6
   * - CRC word
     - the word differs from the CRC of all earlier words
     - 10
   * - CRC word
     - after the CRC, the verdict budget fails on a lane
     - 11

The next free index of a lane starts at 0 and grows by the node count of each
tree entry of that lane. The node words of lane 0 follow the tree entries of
lane 0 in table order, and then those of lane 1.

Structure check
^^^^^^^^^^^^^^^

Each tree is parsed in preorder with a stack of seven entries, one per open
internal node. The root has depth 0. An internal node pushes the index of its
right child (its own index plus ``right``) and the depth of its children. Its
next node is its left child. A leaf pops the top entry, whose right child index
must equal the leaf's index plus one, and the next node is that right child at
the popped depth. A leaf that finds the stack empty closes the tree, which
must be at the tree's last word. A self loop (``right`` of 0), a pointer into
another tree and a wrong right offset all fail the pop check.

Budget
^^^^^^

For each lane, the loader sums over the lane's trees:

- F of a tree is its deepest leaf depth plus 1
- P of a tree is the largest value, over its leaves, of the leaf depth minus the depth of the shallowest ancestor that tests a post-RR feature, plus 1, or 0 when no ancestor of any leaf tests post-RR

A feature index tests post-RR when its descriptor has kind 1. The image passes
when, for both lanes,

   max(P new, P active) + F new + 32 <= 256

where P active is the lane's P of the active model, or 0 when no model is
active. The active model cannot change while a load runs, because a running
load leaves no bank pending.

Result
^^^^^^

An image that passes every check makes the target bank valid and pending with
its version, feature count, tree count and lane P values, sets ``reason_o`` to
0 and pulses ``accepted_o``. A rejected load leaves the active bank untouched,
sets ``reason_o`` to the reason code and pulses ``rejected_o``. The target
bank stays invalid if the wait had ended, and keeps its valid bit if the load
was aborted while waiting.

Swap
----

The swap takes the pending bank at the first allocation (``alloc_i``) while a
bank is pending and no load is waiting or running. In the cycle of that
allocation ``alloc_bank_o`` already names the pending bank and
``alloc_model_valid_o`` is high, so the allocated beat is the first one
evaluated under the new model. In the next cycle ``bank_o``, ``valid_o`` and
``version_o`` show the new bank, ``pending_o`` is low and ``swapped_o``
pulses. Without a swap, ``alloc_bank_o`` is ``bank_o`` and
``alloc_model_valid_o`` is ``valid_o``. The previously active bank stays valid
until a load targets it, so the beats still in flight under it keep reading
it.

If ``load_i`` and an allocation meet in one cycle while a bank is pending, the
swap is made first and the load then targets the previously active bank and
waits until its beats have retired.

Drain and clear
---------------

While ``drain_i`` is high the loader issues no new burst, though an address
already presented is held until it is accepted, and it receives every
outstanding burst. ``drained_o`` is high while ``drain_i`` is high and no
burst is outstanding. A load that is waiting or running when ``drain_i`` rises
is aborted: once its last outstanding beat has arrived it ends with reason 12
(aborted) and a reject pulse. A beat that arrives in the cycle ``drain_i``
rises is dropped, so this holds also when that beat carries the CRC word or
when a load that has already failed ends in that cycle.

``clear_i`` returns the loader to idle and keeps the accepted banks, so the
active model, its bank and version survive. A load still waiting or running is
rejected with reason 12 and a pending bank is cleared (it is no longer valid).
An allocation in the cycle of ``clear_i`` makes no swap, because the clear
drops the pending bank in that cycle.
The AXI address and outstanding-burst count are not cleared, so a burst cut by
a clear without a drain is still completed and its data dropped. ``rst_ni``
resets everything, including the banks' valid bits and the active bank.

Assertions
----------

The module carries concurrent assertions that:

- ``ar_valid`` and the AR fields are stable until ``ar_ready``
- no burst crosses a 4 KB boundary, is longer than 16 beats or exceeds the outstanding limit
- an R beat arrives only while a burst is outstanding, and ``rlast`` matches the burst length
- a loader write and a node read never meet on one RAM, and no node read targets an invalid bank
- the active bank changes only with the swap pulse, and leaves a valid model and no pending bank
- a pending bank is the valid inactive bank and no load runs while it is pending

Tests
-----

The model store is tested together with the tree engine in one testbench.
The tree engine page lists the tests.

Tree engine
===========

The tree engine (``rbl_tree_engine``) evaluates the boosted ensemble of every
beat in flight while its features arrive. It keeps a node pointer and a state
for each pair of beat slot and tree, wakes a tree the moment the feature it
waits for is posted, reads two nodes per cycle (one per lane) and retires one
verdict per beat in allocation order. The model itself is held by the model
store, described in the model store page, and its format in the model image
page.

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
     - synchronous return to the reset state
   * - ``alloc_valid_i``, ``alloc_i``
     - in
     - 1, ``alloc_t``
     - a beat takes a slot, with its bank and whether that bank holds a model
   * - ``post_valid_i``, ``post_i``
     - in
     - 1, ``post_t``
     - one feature value of one slot, at most one per cycle
   * - ``bank_valid_i``, ``bank_version_i``
     - in
     - 2, 2 x 16
     - per bank, accepted model present and its version
   * - ``tree_count_i``
     - in
     - 2 x 7
     - per bank, number of trees
   * - ``tree_table_i``
     - in
     - 2 x ``Cfg.MaxTrees`` x ``tree_header_t``
     - per bank, the tree table (lane, class, root, node count)
   * - ``node_req_o``, ``node_bank_o``, ``node_addr_o``
     - out
     - 2, 2, 2 x 12
     - per lane, node read request, bank and index in the lane
   * - ``node_data_i``
     - in
     - 2 x 32
     - per lane, node word, valid in the cycle after the request
   * - ``verdict_valid_o``, ``verdict_o``
     - out
     - 1, ``verdict_t``
     - one verdict, never back-pressured

Allocations, posts and verdicts are valid-only. ``verdict_o`` holds its value
until the next verdict.

Evaluation
----------

Slot start
^^^^^^^^^^

An allocation (``alloc_valid_i``) starts the slot in the same cycle. The
engine records the slot's bank, the bank's version and whether the bank holds
a model, clears the slot's posted-feature bitmap and its five class
accumulators, and puts every tree below ``tree_count_i[bank]`` at its root in
the ready state. Trees at or above the count are done. All trees of the slot
start in that one cycle, so slot start adds nothing to the verdict latency.

A post (``post_valid_i``) stores the value in the slot's feature store and
sets the slot's bitmap bit. A post to the slot in the cycle of its allocation
is kept. A post to a slot that is not allocated in the engine is ignored,
because the beat tracker posts every descriptor even after a model has
finished without it.

Tree states
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - done
     - the tree has added its leaf score, or it is not part of the model
   * - ready
     - the node pointer names the next node to read
   * - in flight
     - the node read was issued in the previous cycle and is evaluated now
   * - blocked
     - the node under the pointer tests a feature that has not been posted

A post compares its slot and feature with every blocked tree in parallel and
makes the matching trees ready at the end of the cycle. A node that is
evaluated in the cycle of a post sees that post, because the bitmap and the
feature value are bypassed from the post. A tree is therefore never blocked on
a feature that is already posted, and an assertion checks this for every slot
and tree (see Assertions).

A blocked tree keeps its pointer on the node that tests the missing feature.
When it wakes, that node is read again.

Walk
^^^^

Each lane, in every cycle, issues one node read for a ready tree of that lane.
It takes the oldest allocated slot that has a ready tree in the lane, and the
lowest tree index within that slot. The node word returns in the next cycle,
where it is evaluated:

- An internal node whose feature is posted moves the pointer to the left child
  (the next node) when the feature value is below the threshold (signed), and
  to the right child (the node index plus ``right``) otherwise. The tree
  becomes ready again.
- An internal node whose feature is not posted makes the tree blocked on that
  feature.
- A leaf adds its signed score, sign-extended to 24 bits, to the slot's
  accumulator of the tree's class, and the tree is done.

Both lanes can add a leaf to the same accumulator in one cycle, and both
scores are added. A tree is read at most every second cycle, so a lane that
has a single tree left reads at half rate.

Scores and verdict
^^^^^^^^^^^^^^^^^^

The accumulators are 24 bits and cannot overflow with 64 leaves of 16 bits.
The final score of a class is its accumulator saturated once to the signed
16-bit range (-32768 to 32767). Saturation is applied only at the end, so the
scores do not depend on the order in which trees finish.

The class is the argmax of the five saturated scores. Ties go to the lower
class. The margin is the top score minus the largest score of the other four
classes, computed in 17 bits and saturated to 32767. It is never negative.

.. list-table:: Verdict fields
   :header-rows: 1

   * - Field
     - Value
   * - ``slot``
     - slot of the beat
   * - ``class_id``
     - argmax class (0 normal, 1 supraventricular ectopic, 2 ventricular ectopic, 3 fusion, 4 unclassifiable)
   * - ``score``
     - the five saturated scores, ``score[k]`` for class k
   * - ``margin``
     - top score minus second score, saturated
   * - ``version``
     - ``bank_version_i`` of the beat's bank, taken at allocation
   * - ``no_model``
     - 0

Retire order
^^^^^^^^^^^^

Slots are kept in an age queue in allocation order. Only the oldest slot can
retire. It retires when every one of its trees is done, so verdicts leave in
allocation (fiducial) order even when a younger beat finishes first. The
verdict frees the slot in the engine. The retire pipeline has two register
stages (capture, saturation and argmax in the retire cycle, then the margin),
accepts one slot per cycle and drives ``verdict_valid_o`` from a register.

No model
^^^^^^^^

A beat allocated with ``model_valid`` low has no trees. It retires as soon as
it is the oldest slot, through the same pipeline, so it stays in order with
class 4, all scores and the margin zero, version 0 and ``no_model`` set.

Latency
-------

The verdict of a beat is valid at most W + 13 cycles after its last post
entered the engine, where W is the larger over the two lanes of the node reads
that the beat and every older beat still need on that lane at that time. This
assumes that every feature of the older beats is posted by then. The engine's
fixed overhead is therefore 13 cycles, within the 32 cycles that the loader's
budget check reserves.

Take cycle L as the cycle in which the last post of the beat is valid at the
input:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - L
     - the post wakes the trees that wait for it (ready at the end of L)
   * - L+1 to X
     - each lane issues the remaining W reads of this beat and the older beats, with at most 6 idle cycles
   * - X+1
     - the last node word is evaluated and the last leaf is added
   * - X+2
     - the slot is the oldest and all its trees are done, scores are captured and saturated and the argmax register is loaded
   * - X+3
     - margin, verdict register loaded
   * - X+4
     - ``verdict_valid_o``

Every cycle from L+1 issues a read of this beat or an older beat unless no such
tree is ready. A younger beat never takes a lane from them, because the lane
always prefers the oldest slot. After L no tree of these beats can block, and
a tree is in flight for exactly one cycle after its read, so an idle cycle can
only occur when a single unfinished tree is left on the lane and it is in
flight. That tree has at most 6 nodes left after its first read at that point,
so there are at most 6 idle cycles and X is at most L + W + 6. Each older beat
that retires ahead of this one in the same cycles delays it by one cycle in
the retire pipeline. Two older beats at most are in flight, so the verdict is
valid by L + W + 6 + 4 + 2 = L + W + 12, one cycle inside the bound of 13
that this page, the formal page and the loader's budget use.

For any model that the loader accepts, W is at most max(P) + F on each lane
(see the verdict budget in the model image page) in the case with three beats
in flight, where an older beat's post-RR and a newer beat's catch-up features
are posted in the same tick, the older first. The loader only accepts a model
with max(P) + F + 32 of at most 256, so every verdict is valid within 256
cycles of the beat's last post.

The unit test ``tree_latency`` builds that case at the budget edge: an older
beat under a model with P of 28 per lane, and a newer beat, after a swap,
under a model with F of 196 per lane whose every root tests the newer beat's
last posted feature. The verdict of the newer beat came 225 cycles after its
last post, against the limit of 256. The testbench prints the largest figure
of every test and fails any verdict later than 256 cycles.

Clear
-----

``clear_i`` frees every slot, empties the age queue and the retire pipeline
and drops the verdicts of the beats in flight. It has the effect of ``rst_ni``
on every control register. The verdict data register keeps its last value
while ``verdict_valid_o`` is low, and is not read then. The first allocation
after the clear is taken normally.

Assertions
----------

The engine carries concurrent assertions that:

- no tree is blocked on a feature that its slot has already posted (checked in every cycle with a post or a node evaluation, the only cycles in which a tree can block or a feature can arrive)
- every tree is in exactly one state, and a slot that is not allocated has no tree that is ready, in flight or blocked
- an allocation names a slot that is free in the engine, and a model-valid allocation names a valid bank
- a feature is posted at most once per beat
- a node read stays inside its tree (between the root and the root plus the node count) and names a valid bank
- an evaluated tree was in flight, and the two lanes never issue the same tree
- the age queue holds exactly the allocated slots, and only an allocated slot retires

Tests
-----

One testbench (``dv/unit/tree_engine``) drives both the tree engine and the
model store. It contains a behavioural AXI memory with random AR and R stalls
and injected error responses, an image builder with its own CRC-32, and a
reference evaluator written from the model image page. It plays the beat
tracker: it allocates beats, posts the older beats' post-RR first and then
the new beat's catch-up features, posts the remaining features in bursts at
varying offsets, and keeps ``bank_busy_i`` until each beat's verdict and
posts are done. Every verdict is compared with the evaluator, in allocation
order, and every load result with the reason the builder expects. The tests
run from random initial state with assertions on.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``tree_no_model``
     - beats before the first model, then a load and beats under it
   * - ``tree_basic``
     - one model of 24 trees, 40 beats
   * - ``tree_random``, ``tree_random_seed2``, ``tree_random_seed3``
     - nine random models each (1 to 64 trees, 1 to 64 features, some with post-RR), every third image with an error response, 270 beats, three slots busy, AXI stalls
   * - ``tree_budget_edge``
     - models at exactly max(P) + F + 32 = 256 (accepted) and one read over (rejected), with and without the active model's P, first built from chains and then from random deep trees
   * - ``tree_latency``
     - the worst case of the latency section, across a swap
   * - ``tree_malformed``
     - 25 faulty images, each with its reason code, no swap and the old model still in use
   * - ``tree_large``
     - 33 trees of 121 nodes and 31 single-leaf trees (4,024 nodes, lane 0 past 2,048 nodes)
   * - ``tree_reload``
     - a second load before any fiducial, fiducials during it, and a CRC failure on it
   * - ``tree_swap``
     - swaps with beats in flight, and a load that waits for the old bank's beats
   * - ``tree_drain_clear``
     - drain in mid-load, clear in mid-load without a drain, clear with a pending bank
   * - ``tree_reset``
     - ``rst_ni`` in mid-load and with beats in flight, then a load and an allocation in the first cycle after it

All 13 tests pass. The largest time from a beat's last post to its verdict
over all of them is 225 cycles (``tree_latency``).

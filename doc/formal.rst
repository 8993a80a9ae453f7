Formal proofs
=============

The formal proofs cover the properties that random simulation reaches least
easily: the order of verdicts, the ownership of beat slots and model banks,
records that are neither lost nor written twice, the drain of a soft reset, the
FIFOs, and the time a verdict takes. Each proof runs SymbiYosys on one unit, or
on two units that share the property, at a small configuration. A harness
module in ``formal/`` instantiates the units, drives their free inputs within
the rules that the neighbouring units guarantee, keeps a small reference state
(shadow queues, owner bits, counters) and checks the property with immediate
assertions. Yosys reads the RTL with ``SYNTHESIS`` defined, so the concurrent
assertions of the RTL are left out of the proofs. Each property is also
written as a concurrent assertion in the assertion section of the RTL module
it concerns, and every unit and top-level test checks it in Verilator.

Running the proofs
------------------

``make formal`` runs ``formal/run.sh``, which starts every proof, at most
``JOBS`` at a time, with its work folder in ``$(BUILD)/formal``. Each proof
prints a line when it starts and one with its result and wall time when it
ends. A proof that fails prints the assertion that failed. A proof that runs past ``FORMAL_TIMEOUT`` seconds (300 by
default) or ends undecided fails. The script ends with the line
``formal: N proofs passed, M failed`` and returns non-zero when a proof fails.

You can run one proof on its own from ``formal/``, for example

::

   sby -f -d ../build/formal/tree_engine_order tree_engine.sby order

The engine ``abc pdr`` gives no trace for a failure, and a k-induction proof
that fails in its induction step gives a trace that can start from a state
that reset never reaches. To get a trace from reset, run the task with the
engine ``smtbmc yices``, ``mode bmc`` and a depth past the failure. A failing
``pdr`` proof also prints the step of its counterexample.

Configuration
-------------

The harnesses use the package ``rbl_formal_pkg``, which keeps the default
configuration except for these sizes.

.. list-table::
   :header-rows: 1

   * - Field
     - Formal value
     - Default
   * - ``Slots``
     - 3 (1 for the verdict bound)
     - 3
   * - ``MaxTrees``
     - 2
     - 64
   * - ``MaxFeatures``
     - 2
     - 64
   * - ``BeatFifoDepth``, ``EventFifoDepth``
     - 2
     - 4
   * - ``WriteBursts``
     - 2
     - 4
   * - ``ReadBursts``
     - 2
     - 2

The tree engine harness limits every walk to depth 2 (at most two internal
nodes before a leaf). The record writer harness uses ring sizes of at most 5, 5
and 3 slots, and the snippet FIFO and the record lengths of the design. The node RAMs of the model store are replaced by
``formal/rbl_ram_sp_stub.sv``, whose read data is free, because no property
depends on the node words.

Proofs
------

Every proof is unbounded. The ``pdr`` proofs need no help. The ``smtbmc``
proofs are k-induction proofs of depth 3, with a base case of 3 steps from
reset. Their harnesses state the invariants that the induction needs as
assertions, so these are proved along with the property: for the record
writer the W beats owed per burst, the response entry of each burst, the ring
pointers in ring order and the counts of records of earlier enables, and for
the model store the loader state against the target bank, the read bursts outstanding and the age order
of the slots.

.. list-table::
   :header-rows: 1
   :widths: 16 16 34 14 20

   * - Proof
     - Units
     - Property
     - Engine
     - Assertions in the RTL
   * - ``tree_engine_order``
     - ``rbl_tree_engine``, ``rbl_tree_verdict``
     - Verdicts leave in allocation order, each for a beat still waiting for
       one, with the no-model flag of its allocation, so no beat gets two
       verdicts and no verdict appears without a beat.
     - ``abc pdr``
     - ``a_verdict_follows_retire``, ``a_verdict_from_retire``,
       ``a_retire_frees_slot``, ``a_queue_distinct``, ``a_fixed_latency``,
       ``a_no_spurious_verdict``
   * - ``tree_engine_issue``
     - ``rbl_tree_engine``
     - A ready tree of the oldest slot is issued at most ``MaxTrees - 1``
       cycles after it becomes ready, here in the same or the next cycle. Each lane issues a read in every cycle in which it has a ready
       tree, and always from the oldest slot that has one.
     - ``abc pdr``
     - ``a_lane_busy``, ``a_lane_oldest_first``, ``a_head_retires_when_done``
   * - ``tree_engine_verdict_bound``
     - ``rbl_tree_engine``, ``rbl_tree_verdict``
     - The verdict of the oldest beat is valid at most W + D + 5 = 13 cycles
       after the cycle of its last post, where W = 6 counts every read of its
       two trees on one lane and D = 2 is the walk depth.
     - ``abc pdr``, one slot
     - ``a_lane_busy``, ``a_head_retires_when_done``, ``a_fixed_latency``
   * - ``beat_slots``
     - ``rbl_beat_slots``
     - An allocation takes the lowest free slot, never an occupied one and
       never in a release cycle. Slots are released oldest first, each after
       its verdict. The age order, the count and ``bank_busy_o`` match the
       occupied slots.
     - ``abc pdr``
     - ``a_alloc_free_slot``, ``a_alloc_not_release``, ``a_release_frees_slot``,
       ``a_order_holds_occupied``, ``a_count_range``, ``a_verdict_slot``
   * - ``model_store``
     - ``rbl_model_store``, ``rbl_loader``, ``rbl_beat_slots``
     - The loader writes a bank only while no beat holds it and it is neither
       active nor pending. An allocation with a model names a valid bank, and
       every beat keeps a valid bank of unchanged version until its slot is
       freed. A drained loader owes no read data.
     - ``smtbmc``, k = 3
     - ``a_write_idle_bank``, ``a_write_while_running``,
       ``a_claim_idle_target``, ``a_active_valid``, ``a_alloc_valid_bank``,
       ``a_busy_bank_kept``
   * - ``record_writer_records``
     - ``rbl_record_writer`` and its parts
     - For each ring, the records that arrived less those dropped and those
       published equal the records queued, in flight and completed ahead of
       the head, so every record is published once or counted as dropped. The
       head moves one slot at a time in ring order, exactly when
       ``ring_record_o`` pulses. A ring reads busy whenever a record lies
       between its head and its reserve index or ``RING_ERROR`` is set, and
       never while a record of it is queued or awaits a response.
     - ``smtbmc``, k = 3
     - ``a_records_kept``, ``a_head_in_ring_order``,
       ``a_publish_only_completed``, ``a_busy_matches_state``
   * - ``record_writer_writes``
     - ``rbl_record_writer`` and its parts
     - When ``drained_o`` is high, every W beat of every accepted address has
       been sent and every response taken, and no address is waiting. W never
       runs more than one burst ahead of AW. An offered snippet is admitted or
       dropped, never both, and an admitted snippet leaves the writer with all
       389 words taken and, unless discarded after a re-enable, all of them
       addressed.
     - ``smtbmc``, k = 3
     - ``a_drained_nothing_owed``, ``a_w_within_one_burst``,
       ``a_snippet_admitted_or_dropped``, ``a_snippet_released_whole``,
       ``a_record_released_whole``
   * - ``fifo_depth2`` to ``fifo_depth5``
     - ``rbl_fifo``
     - Against a reference queue of 2-bit words: no overflow or underflow, the
       count and both flags match, and the output is the oldest entry.
     - ``abc pdr``
     - ``a_no_overflow``, ``a_no_underflow``, ``a_count_step``,
       ``a_pointer_distance``

The verdict bound of 13 cycles is the bound of the tree engine page for one
slot at this size. The proof also passes with a bound of 10 cycles and fails
with 9, so the worst case of the small model is a verdict 10 cycles after the
last post.

Environment rules
-----------------

Each harness constrains its free inputs to what the design guarantees at the
unit's ports. A rule that another proof shows is named there.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Proof
     - Rules on the inputs
   * - tree engine
     - An allocation names a slot whose verdict has left (the beat tracker
       frees a slot only after its record). A model-valid allocation names a
       valid bank. A feature is posted at most once per beat and names one of
       the two features. A walk reaches a leaf after at most two internal
       nodes whose feature is posted. The bank tables are constant. No
       allocation or post comes in a ``clear_i`` cycle.
   * - beat slots, model store
     - At most one of setup, allocation, finish and idle in a cycle (the
       tracker phases). An allocation only when a slot is free. A verdict
       names the oldest beat still waiting for one (shown by
       ``tree_engine_order``).
   * - model store
     - Read data arrives only for an outstanding burst, with ``RLAST`` on its
       last beat and ID 0.
   * - record writer
     - ``clear_i`` only while draining and drained. Each ring is enabled at
       most once, because a re-enable abandons the records in flight by
       design. ``RING_TAIL`` follows the head one record at a time. The
       snippet reader supplies at most 389 words per admitted snippet and
       never more than the snippet FIFO can hold. A write response comes only
       after the address and the last W beat of its burst. The ring bases and
       sizes are constant.

Cover points
------------

The assertion sections also hold the design's cover properties, which
Verilator counts with ``--coverage-user``.

.. list-table::
   :header-rows: 1

   * - Cover property
     - Module
     - Hit when
   * - ``cp_full``
     - ``rbl_fifo``
     - the FIFO holds ``Depth`` entries, counted per instance
   * - ``cp_beat_drop``, ``cp_event_drop``, ``cp_snippet_drop``
     - ``rbl_record_writer``
     - a record of that ring is dropped
   * - ``cp_beat_error``, ``cp_event_error``, ``cp_snippet_error``
     - ``rbl_record_writer``
     - a record of that ring completes with an error response
   * - ``cp_reject_read_error`` to ``cp_reject_aborted``
     - ``rbl_loader``
     - a load ends with that reject reason, one property per reason 1 to 12
   * - ``cp_walk_post_lane0``, ``cp_walk_post_lane1``
     - ``rbl_tree_engine``
     - a node is evaluated on that lane in the cycle in which the feature it
       tests is posted
   * - ``cp_three_slots``
     - ``rbl_beat_slots``
     - three slots are occupied at once

The ``cp_full`` point of the W queue in ``rbl_record_issue`` cannot be hit
while ``Cfg.WriteBursts`` is 4 or more. At most three bursts owe W beats at a
time: the two bursts of a beat or event record cut at a 4 KB boundary and one
snippet burst.

Results
-------

``make formal`` was run with ``JOBS=1`` on one core after the model store
fix below. All eleven proofs pass, in 91 s of CPU time and 188 s of wall
time.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Result
   * - ``tree_engine_order``, ``tree_engine_issue``, ``tree_engine_verdict_bound``
     - ``abc pdr``
     - proved
   * - ``beat_slots``
     - ``abc pdr``
     - proved
   * - ``model_store``
     - k-induction, depth 3
     - proved
   * - ``record_writer_records``, ``record_writer_writes``
     - k-induction, depth 3
     - proved
   * - ``fifo_depth2`` to ``fifo_depth5``
     - ``abc pdr``
     - proved

The ``model_store`` proof first failed, and the failure was a design fault.
A load is accepted into bank 1, so bank 1 is pending. Then ``clear_i`` and an
allocation come in the same cycle, which the top level allows because the
beat tracker's allocation strobe is not masked by ``clear_i``. The allocation
made the swap, so bank 1 became active with ``valid_o`` high, while the clear
dropped the pending bank and marked bank 1 invalid, and the next allocation
named an invalid bank. A clear now blocks the swap, as the model store page
states, and the proof passes.

Limits
------

The end-to-end bound for three beats in flight (the verdict of the newest
beat within W + 13 cycles of its last post, with W counting the reads of the
older beats) was also written as a proof, with one timer per slot. ``abc pdr``
did not finish it within 15 minutes at three slots and walk depth 1, nor at
two slots and depth 2, and ``abc bmc3`` reached only 16 steps in 3 minutes.
The single-beat bound at three slots did not finish within 7 minutes either.
None of these is part of ``make formal``.
The proofs above show the pieces of the argument of the tree engine page
instead: the oldest slot wins every lane, a lane never idles with ready work,
the oldest beat's verdict comes within the single-beat bound, and verdicts
leave in order. The top-level and ``tree_latency`` tests measure the full
bound.

The record writer proofs do not cover a ring that is enabled a second time
while it holds records, and the ``a_records_kept`` assertion stops checking
such a ring until the next clear. The proofs use rings of at most 5 slots,
2 bursts outstanding and record FIFOs of 2 entries.

Test plan
=========

Roblin-ECG is verified at two levels. Unit testbenches run the hardest units
against models written from their pages, and the top-level testbench
(``tb_top``) drives the modulator inputs, APB and an AXI memory with random
stalls and error responses. The top-level scoreboard compares every message at
the probe points of the design page, every record in memory and every load
result with the transaction-level reference model, and fails any verdict
later than 256 cycles after its beat's last feature. At the end of every
top-level test it also reads ``LEAD_JOINED``, ``RSYNC_LATE`` and
``LEAD_RESTORES`` just after a tick strobe and compares them with the model
after that tick.

Register accesses
-----------------

A passive monitor in ``tb_top`` hands every completed APB access, in its
access-phase cycle, to the access model (``rbl_access_model``), which predicts
the response of the guarded registers from the interface page in every
top-level test:

- ``STATUS`` bit 0 and ``CTRL`` bit 1 read 1 from the cycle after a soft reset
  write up to and including the cycle of its clear.
- A ``MODEL_LOAD`` write of 1 gets ``pslverr`` while a soft reset or a load
  runs, and an accepted one is followed by the load pulse in the next cycle.
  A load pulse without such a write fails. A write in the cycle of a load
  result or the cycle after it is not predicted and is counted in the report.
- A ``RING_BASE`` or ``RING_SIZE`` write gets ``pslverr`` while ``ENABLE`` is
  1. A ``RING_CTRL`` write is never refused, and ``RING_CTRL``, ``RING_BASE``
  and ``RING_SIZE`` read back what was accepted.

``BUSY`` depends on when each record completes, which the model does not know
to the cycle, so every ``BUSY`` value seen with ``ENABLE`` clear is checked
against rules instead. A ``RING_BASE`` or ``RING_SIZE`` write with ``ENABLE``
clear counts as a ``BUSY`` value too, 1 if refused. A value of 0 fails when
``RING_ERROR`` holds a failed index in that cycle, when the beat ring model
holds an admitted record that is not yet published, or when ``RING_HEAD``
moves in a later cycle before ``ENABLE`` is set again. A value of 1 fails when
a 0 follows with no head move between them, unless ``RING_ERROR`` was set or
a soft reset clear came between. A 1 that is the last value before ``ENABLE``
is set again or the test ends is not judged and is counted in the report.

Running the tests
-----------------

The tests run in two tiers. ``make test`` is the CI tier and runs every list
in ``dv/lists``. ``make regress`` runs every test of the project, the lists in
``dv/lists`` and those in ``dv/lists/regress``. You run it in full before a
release, and list by list whenever the RTL or model behind a list changes.

At the top level the CI tier (``dv/lists/top.txt``) keeps the end-to-end path,
each corner case of the requirements, each reset in mid-traffic with an access
in the first cycle after it, the verdict budget under AXI backpressure with a
model swap, one R-sync rate, one paced record, and the short tests that keep
the cover points below hit. Most of them are short forms of a regress test,
chosen with the plusarg ``+short``, which runs the same test class on a record
of about 2 to 4 s of ECG with a learning period over its first beat. The
full-length tests keep their names and run in ``make regress``
(``dv/lists/regress/top.txt``). The top-level tests section below gives the
tier of every top-level test. The 14 top-level tests of the CI tier took
2,697 CPU seconds with coverage counting (39 to 373 each), measured test by
test by the ``make test`` runner (``scripts/run_tests.sh``), two at a time on
an 8-core machine loaded by other jobs. You can run one test on its own with

::

   make sim TB=tb_top BUILD=build ARGS="+test=hard_reset +short"

A test prints its steps as it runs and ends with ``TEST PASSED`` or
``TEST FAILED``. A test named in ``dv/known_failures.txt`` is listed in the
known issues and still runs. The file gives the message (an extended regular
expression) with which each such test is expected to fail, and the runner
reports the test as a known failure only when every failure line of its log
matches one of those messages and its post-check passes. A timeout, a crash, a
missing build or any other failure fails the run.

The reset, loader and beats-in-flight tests set ``LEARN_TICKS`` to 768 and
place beats 240 or 300 ms apart from the start of the record. The 384 settled
learning ticks then always hold a complex and the rise of its energy, so the
first verdict comes about one second into the record and again about one
second after every reset.

Cover points
------------

The cover points are the covergroups of the class ``rbl_coverage`` in the
top-level environment. The class is sampled in every clock cycle outside
``rst_ni``, after the scoreboard has seen the same cycle, from the probe
points, the ``reg2hw`` and ``hw2reg`` structs of the register block, the AXI
memory model and the reference model. A hard reset is sampled in the first
cycle the testbench sees ``rst_ni`` low, and a soft reset when its drain
starts. ``make coverage`` builds the testbench with ``--coverage-user``,
merges the counts of every test and lists every bin with its count. A bin
without a hit fails. Every bin is a plain bin or a plain cross, because
Verilator ignores ``binsof``. Because ``make coverage`` counts only the CI tier,
the last column of each table names first the CI tests that hit the bin, and
then the full-length tests of ``make regress`` that hit it too. The full-FIFO cover properties of the RTL are
listed by the same report.

Corner cases of the requirements
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Bin
     - Hit when
     - Tests
   * - ``cg_swap.window.accepted_in_window``
     - a pending model becomes active, and it was accepted while an allocated beat's window was still open
     - ``top_budget_edge_short``; ``top_swap``, ``top_budget_edge`` in ``make regress``
   * - ``cg_swap.older.beat_in_flight``
     - a pending model becomes active while an older beat is still in flight under the previous model
     - ``top_budget_edge_short``; ``top_swap``, ``top_budget_edge``, ``top_budget_random``, ``top_pvc_pause_swap`` in ``make regress``
   * - ``cg_in_flight.rr240.two_in_flight``
     - an allocation leaves two beats in flight, with the fiducial at most 260 ticks after the previous one
     - ``top_budget_edge_short``, ``top_events_short``; ``top_rr240``, ``top_budget_edge``, ``top_snippet_rr240`` in ``make regress``
   * - ``cg_beat.pause.post_rr_timeout``
     - a beat record carries the pause flag, so its post-RR timed out
     - ``top_events_short``; ``top_pause``, ``top_events_pause_model``, ``top_events_pause_plain``, ``top_events_pause_none`` in ``make regress``
   * - ``cg_pacer.qrs.spike_on_qrs``
     - a fiducial carries the pacer flag, so a blanking window touches its fit points or confirmation span
     - ``top_pacer_corners_short``; ``top_pacer_corners`` in ``make regress``
   * - ``cg_pacer.refractory.spike_in_refractory``
     - a pacer mark falls within the refractory period after a fiducial
     - ``top_pacer_corners_short``; ``top_pacer_corners`` in ``make regress``
   * - ``cg_beat.lead_off.lead_off_in_window``
     - a beat record shows lead-off on a lead whose lead-off started inside the beat's window
     - ``top_lead_off_window_short``; ``top_lead_off_window`` in ``make regress``

Beats and verdicts
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Bin
     - Hit when
     - Tests
   * - ``cg_verdict.beat_class.normal``, ``supraventricular``, ``ventricular``, ``fusion``, ``unclassifiable``
     - a verdict under a model has that class
     - ``top_smoke_short`` (fusion), ``top_budget_edge_short`` (normal, unclassifiable), ``top_events_short`` and ``top_pacer_corners_short`` (ventricular), ``top_lead_off_window_short`` and ``top_rsync_60_short`` (supraventricular); ``top_random_models``, ``top_budget_random`` and ``top_events_runs`` in ``make regress``
   * - ``cg_verdict.without_model.no_model``
     - a verdict carries the no-model flag
     - ``top_budget_edge_short``; ``top_events_pause_none`` in ``make regress``
   * - ``cg_verdict.cycles.short_walk``, ``long_walk``
     - a verdict under a model comes 0 to 127, or 128 to 256, cycles after the beat's last post
     - ``top_budget_edge_short`` for both, every CI test with a verdict for the first; ``top_budget_edge`` in ``make regress``
   * - ``cg_verdict.edge_cycles.near_budget``
     - a verdict under a model accepted at exactly the budget comes 192 to 256 cycles after the beat's last post
     - ``top_budget_edge_short``; ``top_budget_edge`` in ``make regress``
   * - ``cg_in_flight.beats.one``, ``two``
     - an allocation leaves one or two beats in flight
     - every test with beats
   * - ``cg_beat.search_back.search_back``
     - a beat record carries the search-back flag
     - ``top_missed_beat_short``; ``top_missed_beat`` and ``top_pvc_pause_swap`` in ``make regress``
   * - ``cg_beat.paced.paced``
     - a beat record carries the pacer flag
     - ``top_pacer_corners_short``; ``top_pacer_corners`` in ``make regress``

Records and rings
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Bin
     - Hit when
     - Tests
   * - ``cg_event.kinds.heart_rate``
     - a heart-rate event record is written to the event ring
     - ``top_events_short``; ``top_events_rate_60``, ``top_records_random`` in ``make regress``
   * - ``cg_event.kinds.pause``
     - a pause event record is written
     - ``top_events_short``; ``top_events_pause_model``, ``top_records_random`` in ``make regress``
   * - ``cg_event.kinds.ventricular_run``
     - a ventricular-run event record is written
     - ``top_events_short``; ``top_events_runs`` in ``make regress``
   * - ``cg_event.kinds.bigeminy``
     - a bigeminy event record is written
     - ``top_events_short``; ``top_events_bigeminy`` in ``make regress``
   * - ``cg_event.kinds.pacer``
     - a pacer event record is written
     - ``top_events_pacer``
   * - ``cg_ring.ring_x_outcome``, all six bins
     - ``RING_DROPS`` or ``RING_FAILED`` of the beat, event or snippet ring counts up
     - ``top_records_busy_short``; ``top_records_busy`` in ``make regress``

Model loads
^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Bin
     - Hit when
     - Tests
   * - ``cg_load.result.accepted``
     - a load is accepted
     - every test that loads a model
   * - ``cg_load.result.read_error`` to ``over_budget``, eleven bins
     - a load ends with reasons 1 to 11 of the model image page
     - ``top_smoke_short``; ``top_load_rejects``, and ``top_swap`` for the CRC and the read error, in ``make regress``
   * - ``cg_load.result.aborted``
     - a soft reset ends a load
     - ``top_soft_reset_short``; ``top_soft_reset`` in ``make regress``

Resets
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Bin
     - Hit when
     - Tests
   * - ``cg_reset.kind_x_alone``, hard and soft
     - a reset finds no load, no AXI burst and no beat in flight
     - ``top_hard_reset_short``, ``top_soft_reset_short``; ``top_hard_reset_fiducial``, ``top_soft_reset_fiducial`` in ``make regress``
   * - ``cg_reset.kind_x_load``, hard and soft
     - a reset finds a model load running or a read burst open
     - ``top_hard_reset_short``, ``top_soft_reset_short``; ``top_hard_reset`` and ``top_soft_reset`` in ``make regress``
   * - ``cg_reset.kind_x_beat_burst``, hard and soft
     - a reset finds a write burst of the beat ring open
     - ``top_hard_reset_short``, ``top_soft_reset_short``; ``top_hard_reset`` and ``top_soft_reset`` in ``make regress``
   * - ``cg_reset.kind_x_snippet_burst``, hard and soft
     - a reset finds a write burst of the snippet ring open
     - ``top_hard_reset_snippet_short``, ``top_records_busy_short``; ``top_hard_reset_snippet``, ``top_records_busy`` in ``make regress``
   * - ``cg_reset.kind_x_window``, hard and soft
     - a reset finds an allocated beat whose window is still open
     - ``top_hard_reset_short``, ``top_soft_reset_short``; ``top_hard_reset_snippet``, ``top_hard_reset``, ``top_soft_reset`` in ``make regress``
   * - ``cg_reset_fiducial.meets.hard_reset_on_fiducial``
     - ``rst_ni`` falls in the cycle in which the detector presents a fiducial
     - ``top_hard_reset_short``; ``top_hard_reset_fiducial`` in ``make regress``
   * - ``cg_reset_fiducial.meets.clear_on_fiducial``, ``clear_after_fiducial``
     - the soft reset clear comes in the cycle of a fiducial, or in the cycle after it
     - ``top_soft_reset_short``; ``top_soft_reset_fiducial`` in ``make regress``

Conditioning
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Bin
     - Hit when
     - Tests
   * - ``cg_filter.setting``, all eight bins
     - a commit takes effect with that high-pass, notch and low-pass selection
     - ``top_filter_settings``
   * - ``cg_filter.hp_bypass``, ``notch_bypass``, ``lp_bypass``
     - a commit takes effect with that section bypassed
     - ``top_filter_settings``
   * - ``cg_filter.coefficients.edited``
     - a commit takes effect after a coefficient write that followed the last ``COND_SELECT`` write
     - ``top_filter_settings``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Corner case
     - Top-level tests
     - Unit tests
   * - A model swap while a beat window is open
     - ``top_budget_edge_short`` in ``make test``, and in ``make regress`` ``top_swap`` (the accept lands inside the newest beat's window), ``top_budget_edge`` and ``top_budget_random`` (swaps at 240 ms RR with AXI stalls) and ``top_pvc_pause_swap``
     - ``tree_swap``, ``tracker_no_model``
   * - 240 ms RR, which puts three beats in flight while post-RR is pending
     - ``top_budget_edge_short`` in ``make test``, and ``top_inflight``, ``top_rr240``, ``top_budget_edge`` and ``top_snippet_rr240`` in ``make regress``, with two beats in flight at most (see below)
     - ``tracker_rr240`` (three beats in flight with post-RR pending), ``tree_latency`` (an older beat's post-RR and a newer beat's catch-up in one tick at the budget edge)
   * - A pause that forces the post-RR timeout
     - ``top_events_short`` in ``make test``, and ``top_pause``, ``top_events_pause_model``, ``top_events_pause_plain`` and ``top_events_pause_none`` in ``make regress``
     - ``tracker_pause``, ``qrs_true_pause``, ``rhythm_pause``
   * - A pacer spike inside the QRS blanking window
     - ``top_pacer_corners_short`` in ``make test``, ``top_pacer_corners`` in ``make regress``
     - ``qrs_blank_on_r``, ``qrs_blank_late``, ``qrs_blank_refractory``, ``pacer_window``
   * - Lead-off in the middle of a window
     - ``top_lead_off_window_short`` in ``make test`` and ``top_lead_off_window`` in ``make regress`` (the lead-off in the mask, the verdict, no false detection after the lead returns, the restore count and the late count)
     - ``tracker_lead_off``, ``qrs_lead_off``

At the top level no legitimate input puts three beats in flight. A beat's
static features are final by 221 ticks after its fiducial and its window is
complete by 159 ticks after it. Its post-RR is posted in the work of the next
allocation, which comes at least 232 ticks after the fiducial, and its verdict
follows within 256 cycles. Records have no backpressure, so the beat leaves
in the tick of the next allocation, while the allocation after that comes at
least 396 ticks after its fiducial. A late search-back beat gives the older
beat its post-RR in the same way. ``top_inflight`` (``make regress``) runs beats 240 ms apart
under a budget-edge model whose last descriptor is an approximation at
window position 255, with AXI stalls on 60 % of the cycles. It counts the
beats in flight as allocations less beat records, fails on three and checks
that every allocation but the first finds two, and that the older beat's
record follows within 1,281 cycles (the tick work, the verdict budget and one
cycle). The three-slot case is covered by ``tracker_rr240``, whose stand-in
tree engine delays the verdicts, and by ``tree_latency``.

Resets
------

The Reset and Soft reset sections of the interface page specify ``rst_ni``,
the soft reset and the outputs in and after each. Each reset is tested alone, in the middle of each kind of
traffic and with an APB access whose setup phase is in the first cycle the
reset allows, which for ``rst_ni`` is the third cycle after it rises and for
the soft reset the cycle after the clear. The access must complete with
``pready`` in its first access cycle. After every reset the test runs on until
new verdicts arrive, and every message, record and load result is compared
with the model.

The full-length tests below run in ``make regress``. In ``make test``,
``top_hard_reset_short`` and ``top_soft_reset_short`` run each reset through
the cases of the first four rows in one record of beats 300 ms apart with a
learning period of 768 ticks and AXI stalls on half the cycles. Each starts
with the reset alone, with the register reads of the fiducial tests from the
first cycle after it, then cuts a model load and a beat record burst as the
full test does, and then meets one fiducial (``rst_ni``) or two (the clear in
the cycle of a fiducial and in the cycle after one). It fails unless every
reset that meets a fiducial does and two verdicts follow the last one.
At its end, ``top_soft_reset_short`` also writes ``MODEL_LOAD`` in the
access right after a soft reset write that stops the filters, which lands in
the drain, and needs ``pslverr`` and no load pulse. It then starts another
soft reset, writes ``MODEL_LOAD`` again with the access phase in the first
cycle after its clear, and needs the write accepted, exactly one
load, a normal result in ``MODEL_STATUS`` and interrupt 5. The test fails if
the write misses that cycle.
``top_hard_reset_snippet_short`` and ``top_records_busy_short`` cut a snippet
burst as the last two rows do, on shorter records.

.. list-table::
   :header-rows: 1
   :widths: 25 15 35 25

   * - Test
     - Reset
     - Traffic cut
     - Checked after the reset
   * - ``top_hard_reset``
     - ``rst_ni``
     - a model load in its read bursts, then a beat record burst with a window open
     - ``ID`` in the first access, loads and beats after a new setup
   * - ``top_soft_reset``
     - soft
     - a model load (aborted with reason 12), then a beat record burst
     - ``ID`` in the first access, the active model kept, beats after the drain
   * - ``top_hard_reset_fiducial``
     - ``rst_ni``
     - nothing, then a fiducial in the cycle ``rst_ni`` falls
     - ``ID``, ``STATUS``, ``IRQ_STATUS``, ``PAUSE`` and ``LEARN_TICKS`` at their reset values from the first cycle after each reset, two verdicts after the reset on the fiducial
   * - ``top_soft_reset_fiducial``
     - soft
     - nothing, then the clear in the cycle of a fiducial, then the clear in the cycle after a fiducial
     - ``STATUS`` bit 0 clear, ``IRQ_STATUS`` bit 10 set, ``CTRL``, ``LEARN_TICKS`` and ``PAUSE`` kept, from the first cycle after each clear, two verdicts after each reset on a fiducial
   * - ``top_soft_reset_phase``
     - soft, ``RUN`` kept
     - nothing, then sixteen clears 0 to 15 cycles after a tick strobe on the tick bus, one in each cycle of the modulator clock, each after 24 ticks of running filters
     - every timing sample, conditioned sample and tick bus entry for 24 ticks after each clear, and at least one clear in a ``mod_bit_valid_o`` cycle, whose captured bit the decimator and the signal quality unit drop
   * - ``top_hard_reset_snippet``
     - ``rst_ni``
     - a snippet burst with W beats owed, with the next beat's window open
     - every record of the three rings after a new setup, with drops and failed records accounted for
   * - ``top_records_busy``
     - soft
     - a snippet burst, with error responses and full rings before it
     - owed W beats sent with zero strobes, every record and counter of the three rings

The detector learns again after every reset, so the top level cannot present
a fiducial in the first cycle after one. The tests above place the reset on
the fiducial instead, and ``tracker_clear`` gives the beat tracker a fiducial
in the first cycle after ``clear_i`` and after ``rst_ni``. The unit tests
``regs_reset_mid_access``, ``regs_soft_reset``, ``record_writer_drain``,
``record_writer_reset``, ``tree_drain_clear``, ``tree_reset``,
``lifting_clear``, ``cond_clear``, ``cond_reset``, ``qrs_clear``,
``qrs_reset``, ``rhythm_clear`` and ``rhythm_reset`` cover each unit's reset
and clear.

Top-level tests
---------------

Every top-level test of the tables below runs in ``make regress`` at its full
length, except ``top_filter_settings``, ``top_events_pacer``,
``top_ring_enable`` and ``top_stop_sweep``, which are short and run as they
are in ``make test``. The CI tier runs the short tests
of the first table in their place. Each of them checks the case named in its
row, compares every message, record and load result with the model like every
other test, and fails on any verdict later than 256 cycles after its beat's
last feature.

.. list-table:: CI tier (``make test``)
   :header-rows: 1
   :widths: 26 22 52

   * - Test
     - Short form of
     - Record and checks
   * - ``top_smoke_short``
     - ``top_smoke``, ``top_load_rejects``
     - every loader reject reason from 1 to 11, each with ``MODEL_STATUS`` read back, then the small model end to end on a random record at 500 to 600 ms RR up to the third beat after learning, with at least two verdicts
   * - ``top_budget_edge_short``
     - ``top_budget_edge``, ``top_swap``, ``top_rr240``
     - beats 240 ms apart with AXI stalls on 30 % of the cycles, the first beat without a model, then three budget-edge models each loaded and swapped in under traffic. It fails unless an allocation finds two beats in flight, every swap comes under traffic, one swap comes while an older beat is in flight and the first beat has no model.
   * - ``top_events_short``
     - ``top_events_pause_model``, ``top_events_runs``, ``top_events_bigeminy``
     - ``N V N V V N`` 250 ms apart with ``RUN_LENGTH`` 2, ``BIGEMINY_LENGTH`` 4 and a heart-rate event on every beat, then a pause past ``PAUSE`` under a model that reads post-RR. It needs one post-RR timeout, one pause event, two run events and two bigeminy events, as the rhythm model expects.
   * - ``top_pacer_corners_short``
     - ``top_pacer_corners``
     - at 550 to 650 ms RR, a spike 15 ms before the first scored R wave, one on the next R wave and one 100 ms after it in the refractory period, then a beat without a spike. Every spike must be marked with no false mark, no fiducial lost or false, and the spike-free beat's R-sync pulse under 50 ms after its apex. The double spike 60 ms before an R wave runs only in the full test.
   * - ``top_lead_off_window_short``
     - ``top_lead_off_window``
     - lead 1 off for 60 ms from 40 ms after the first scored beat, at 550 to 650 ms RR, run for two more beats, with the same checks as the full test
   * - ``top_hard_reset_short``, ``top_soft_reset_short``
     - ``top_hard_reset`` and ``top_hard_reset_fiducial``, ``top_soft_reset`` and ``top_soft_reset_fiducial``
     - see the resets section
   * - ``top_hard_reset_snippet_short``
     - ``top_hard_reset_snippet``
     - the same reset in a snippet burst, with the record ended 2.9 s in, after the first snippet that follows the reset. It needs one snippet after the reset instead of eight in all.
   * - ``top_records_busy_short``
     - ``top_records_busy``
     - the same error responses, full rings and soft reset in a snippet burst on ten beats instead of fourteen, with the readers stopped from 0.7 to 1.7 s after the first beat. Before the readers stop, it also moves the beat ring in mid-traffic. It holds ``WREADY`` and ``BVALID`` low from the cycle a beat record is admitted, clears ``ENABLE`` and needs ``BUSY`` to read 1 and the ``RING_BASE`` and ``RING_SIZE`` writes to be refused. It then releases the bus and polls ``RING_CTRL``, clearing ``RING_ERROR`` when it is set, until ``BUSY`` reads 0. The new place (3 slots at 0x18FC0, across a 4 KB boundary) must then be accepted, and ``ENABLE`` is set again. It fails unless at least one beat record is published in the new ring and matches the model, every data beat written lies in one of the rings, and the old place is not written after the move
   * - ``top_missed_beat_short``
     - ``top_missed_beat``
     - the weak beat that only search-back finds, placed as the second real-time beat after a learning period of 680 ticks over one beat and scaled to 0.33 of the other beats instead of 0.4, with the record ended at the normal beat after it. It fails without a search-back beat.
   * - ``top_rsync_60_short``
     - ``top_rsync_60``
     - R-sync latency and spread at 60 bpm on the mixed record, scored from 250 ms after the learning length up to the third beat, whose post-RR gives the second verdict. It is a known failure on the spread (1.58 ms between a biphasic and a narrow beat, with every latency under 50 ms).
   * - ``top_pacer_record_short``
     - ``top_pacer_record``
     - the paced record at 550 to 650 ms RR with a learning period over its first beat, ended at the third beat after scoring starts, with the detection, mark and ``PACER_COUNT`` checks of the full test

``top_rsync_30``, ``top_pacer_record`` and ``top_events_rate_30`` are long
statistical records, and ``make test`` keeps a shorter test of each of their
targets.

.. list-table:: Signal path and R-sync
   :header-rows: 1
   :widths: 30 55 15

   * - Test
     - Case
     - Tier
   * - ``top_smoke``
     - a random record end to end with a small model, every message compared
     - ``make regress``
   * - ``top_learn_short``, ``top_learn_write``
     - a short ``LEARN_TICKS`` over a known beat, and a write during learning, with the first verdict as the model gives it
     - ``make regress``
   * - ``top_learn_restart``
     - every lead off through a first learning period of 674 ticks and back after the settled part of the second has begun, so both restart at their ends, and a complex under way when the third period ends, which gets no fiducial, verdict or R-sync pulse, while the two beats after it get one each
     - ``make test``
   * - ``top_learn_attach_short``
     - every lead-off comparator set from reset and released at tick 750, with ``LEARN_TICKS`` 674, ``PAUSE`` 400 and ``LEAD_OFF_DEBOUNCE`` 1, then beats every 250 ms with R waves at ticks 1,262 to 2,012. Every fiducial and beat record lies within 3 ticks of an R wave, and every R-sync rise within 3 ticks of its R wave plus the fixed latency of the QRS detector page. No pulse rises before the counted learning ends at tick 1,347, and each later beat gets one fiducial and one pulse
     - ``make test``
   * - ``top_rsync_30``, ``top_rsync_60``, ``top_rsync_120``, ``top_rsync_240``
     - R-sync latency and jitter from the modulator input at 30 to 240 bpm (known failures on the jitter across complex shapes)
     - ``make regress``
   * - ``top_filter_settings``
     - the eight high-pass, notch and low-pass settings, each section bypassed, all three bypassed and an edited coefficient, each committed 40 ticks and compared sample by sample
     - ``make test``
   * - ``top_stop_sweep``
     - ``CTRL.RUN`` cleared so that ``run_i`` falls 0 to 67 cycles after a ``sample_valid_o`` strobe, one stop at each offset, after two ticks of a run (24 ticks for every eighth offset), with ``RUN`` set again after each stop. The strobe is taken 121 cycles before the tick bus strobe, which ``TIME_LO`` read in consecutive cycles confirms. The test fails unless every tick on the tick bus has its timing sample, ``TIME_LO`` equals the ticks counted after every stop and the detector's timing assertion holds
     - ``make test``
   * - ``top_pacer_corners``
     - pacer spikes before, on and after R waves and in the refractory period
     - ``make regress``
   * - ``top_pacer_record``
     - a paced record through the real pacer path and excision, marks counted in ``PACER_COUNT``
     - ``make regress``
   * - ``top_lead_off_window``
     - lead-off for 60 ms inside a beat's window, with the lead restored and joined again without a false detection
     - ``make regress``

.. list-table:: Beat path and models
   :header-rows: 1
   :widths: 30 55 15

   * - Test
     - Case
     - Tier
   * - ``top_random_models``
     - random accepted models of every size
     - ``make regress``
   * - ``top_swap``
     - a load accepted inside a beat's window, a load that clears a pending bank, a CRC failure and a read error
     - ``make regress``
   * - ``top_load_rejects``
     - every reject reason from 1 to 11, each with ``MODEL_STATUS`` read back, then the last good model in use
     - ``make regress``
   * - ``top_early_window``
     - the earliest window placement, with catch-up posts
     - ``make regress``
   * - ``top_rr240``, ``top_pause``, ``top_missed_beat``, ``top_pvc_pause_swap``
     - 240 ms RR, a pause past the pause length, a beat that only search-back finds, and a premature ventricular beat with a pause and a swap
     - ``make regress``
   * - ``top_budget_edge``, ``top_budget_random``
     - models at exactly the verdict budget and random models, swapped back and forth at 240 ms RR under AXI stalls
     - ``make regress``
   * - ``top_inflight``
     - beats in flight at 240 ms RR under a budget-edge model with the latest static feature and heavy AXI stalls
     - ``make regress``

.. list-table:: Records and events
   :header-rows: 1
   :widths: 30 55 15

   * - Test
     - Case
     - Tier
   * - ``top_events_pause_model``, ``top_events_pause_plain``, ``top_events_pause_none``
     - a pause event with a model that reads post-RR, one that does not, and no model
     - ``make regress``
   * - ``top_events_runs``, ``top_events_bigeminy``
     - ventricular runs of several lengths and bigeminy
     - ``make regress``
   * - ``top_events_rate_30``, ``top_events_rate_60``, ``top_events_rate_120``, ``top_events_rate_240``
     - heart-rate events and ``HEART_RATE`` at four rates
     - ``make regress``
   * - ``top_events_pacer``
     - one pacer event record per pacer mark, with beat events disabled
     - ``make test``
   * - ``top_ring_enable``
     - an event ring of six slots enabled again twice, 100 to 20,000 cycles apart, while the response to its first pacer event record is held 60,000 to 120,000 cycles, then five records of the new enable. At every head move, each slot passed must hold data written after the last enable and answered. ``RING_HEAD`` must end at 5 with nothing dropped and every published record equal to the model
     - ``make test``
   * - ``top_records_random``
     - random classes and RR with a pause, a run and snippet requests
     - ``make regress``
   * - ``top_snippet_stall``, ``top_snippet_overtaken``, ``top_snippet_rr240``
     - WREADY held low inside snippet bursts, a snippet overtaken by the history, snippets at 240 ms RR
     - ``make regress``
   * - ``top_records_busy``
     - error responses and drops on every ring, then a soft reset inside a snippet burst
     - ``make regress``

Unit tests
----------

Each unit page lists its tests with their stimulus. ``make test`` runs the
lists in ``dv/lists``, which form the CI tier. ``make regress`` runs those and
the lists in ``dv/lists/regress``, named in the last column: the long
statistical records, and the signal path records that take more than about
100 CPU seconds each. The signal path tests kept in the CI tier take 75 to 100
CPU seconds each. You run ``make regress`` in full before a release, and the
lists behind a changed unit or model whenever that unit or model changes.

.. list-table::
   :header-rows: 1
   :widths: 18 24 40 18

   * - Unit
     - Cases
     - Tests in ``make test``
     - Tests in ``make regress`` only
   * - Registers
     - the register map, access rules, pulses, timebase, interrupts, soft reset, the lead-return registers, ring writes against the busy bit and model loads during a soft reset
     - ``regs_reset``, ``regs_access``, ``regs_errors``, ``regs_pulses``, ``regs_timebase``, ``regs_irq``, ``regs_reset_mid_access``, ``regs_soft_reset``, ``regs_learn_ticks``, ``regs_all_seed7``, ``regs_header``, ``regs_lead_return``, ``regs_ring_busy``, ``regs_load_soft_reset``
     - none
   * - Decimator
     - CIC and FIR response behind the 64-sample excision delay line, saturation, run and clear, timing branch
     - ``decimator_saturation``, ``decimator_sine``, ``decimator_random``, ``decimator_stopband``, ``decimator_run_clear``, ``decimator_timing_impulse``, ``decimator_timing_mains50``, ``decimator_timing_mains60``, ``decimator_timing_switch``, ``decimator_stop_sweep``, ``decimator_stop_restart``
     - none
   * - Pacer detector
     - pulse widths and sizes, railed pulses and rails, biphasic pulses and pulse pairs, noise and bursts, windows, span messages, lead-off, register controls
     - ``pacer_pulses``, ``pacer_small_pulses``, ``pacer_coincidence``, ``pacer_window``, ``pacer_qrs``, ``pacer_muscle``, ``pacer_lead_off``, ``pacer_controls``, ``pacer_wideband_8k``, ``pacer_wideband_16k``, ``pacer_burst_pulses``, ``pacer_random``, ``pacer_noise_pulses``, ``pacer_narrow_pulses``, ``pacer_loud_bursts``, ``pacer_large_pulses``, ``pacer_rail_pulses``, ``pacer_long_rails``, ``pacer_biphasic``, ``pacer_pulse_pairs``, ``pacer_width_change``, ``pacer_width_onset``, ``pacer_rail_flip``, ``pacer_large_biphasic``
     - none
   * - Conditioning engine
     - every setting against a double-precision model, commits, clear and reset, and the lead restore
     - ``cond_random``, ``cond_ecg``, ``cond_step``, ``cond_settings``, ``cond_commits``, ``cond_commit_edge``, ``cond_clear``, ``cond_reset``, ``cond_spacing``, ``cond_saturation``, ``cond_restore``
     - none
   * - Signal quality
     - lead-off, saturation, flat line and noise flags, the restore request and the restore mark
     - ``signal_quality_lead_off``, ``signal_quality_saturation``, ``signal_quality_flat``, ``signal_quality_noise``, ``signal_quality_clean_ecg``, ``signal_quality_random``, ``signal_quality_restore``
     - none
   * - QRS detector
     - detection statistics, apex timing, pauses and search-back, leads, blanking, paced records, settings, clear and reset, the lead join after a return and late real-time beats
     - ``qrs_smoke``, ``qrs_stats_mixed_short``, ``qrs_stats_fast_short``, ``qrs_stats_slow_short``, ``qrs_stats_diagnostic_short``, ``qrs_stats_noisy_short``, ``qrs_stats_dense_short``, ``qrs_broad_premature``, ``qrs_broad_240bpm``, ``qrs_apex_narrow_30bpm``, ``qrs_apex_narrow_60bpm``, ``qrs_apex_narrow_120bpm``, ``qrs_apex_narrow_240bpm``, ``qrs_apex_wide_30bpm``, ``qrs_apex_wide_60bpm``, ``qrs_apex_wide_120bpm``, ``qrs_apex_wide_240bpm``, ``qrs_pause_inside``, ``qrs_pause_inside_weak``, ``qrs_missed_short_pause``, ``qrs_true_pause``, ``qrs_slow_search_back``, ``qrs_cold_30bpm``, ``qrs_rr240``, ``qrs_lead_off``, ``qrs_lead_enable``, ``qrs_lead_return``, ``qrs_blank``, ``qrs_pacer_spikes``, ``qrs_stats_paced_short``, ``qrs_clear``, ``qrs_reset``, ``qrs_learn_flat``, ``qrs_settings_low``, ``qrs_settings_high``, ``qrs_settings_change``, ``qrs_spacing``, ``qrs_clean_30bpm``, ``qrs_apex_narrow_low_noise``, ``qrs_apex_min_delay``, ``qrs_mains_change``, ``qrs_learn_restart``, ``qrs_learn_restart_armed``, ``qrs_blank_late``, ``qrs_blank_refractory``, ``qrs_blank_on_r``, ``qrs_polarity_mode``, ``qrs_learn_quiet_30bpm``, ``qrs_pacer_diastole``, ``qrs_pacer_large_diastole``, ``qrs_pacer_tail_on_t``, ``qrs_energy_spread``, ``qrs_pacer_short_diastole``, ``qrs_pacer_tail_diastole``, ``qrs_pacer_on_t_wave``, ``qrs_pacer_wide_large``, ``qrs_pacer_no_capture``, ``qrs_pacer_weak_paced``, ``qrs_pacer_learning``, ``qrs_pacer_dual_chamber``, ``qrs_pacer_clear``, ``qrs_pacer_lead_off``, ``qrs_pacer_full_scale_diastole``, ``qrs_pacer_full_scale_60hz``, ``qrs_pacer_full_scale_tail``, ``qrs_pacer_negative_tail``, ``qrs_join_quiet``, ``qrs_join_quiet_off``, ``qrs_join_learning``, ``qrs_join_blank``, ``qrs_join_open``, ``qrs_join_timeout``, ``qrs_join_240bpm``, ``qrs_join_two_leads``, ``qrs_join_all_noisy``, ``qrs_late_count``
     - ``qrs_stats_mixed``, ``qrs_stats_fast``, ``qrs_stats_slow``, ``qrs_stats_diagnostic``, ``qrs_stats_noisy``, ``qrs_stats_dense``, ``qrs_stats_paced``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``, ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_pacer_mixed``
   * - QRS detector learning
     - the learning length, writes during learning, the clamp, and the restart of a learning period that has no joined lead or no level
     - ``qrs_learn_default``, ``qrs_learn_short``, ``qrs_learn_longest``, ``qrs_learn_no_complex``, ``qrs_learn_write_below``, ``qrs_learn_write_equal``, ``qrs_learn_write_above``, ``qrs_learn_write_restart``, ``qrs_learn_clamp``, ``qrs_learn_clamp_edge``, ``qrs_learn_clamp_write``, ``qrs_learn_attach``, ``qrs_learn_attach_flat``, ``qrs_learn_attach_off``
     - none
   * - Signal model and signal path
     - the signal path model against the unit models, and the RTL signal path against it
     - ``signal_model_modulator``, ``signal_model_ecg_source``, ``signal_model_ecg_mixed``, ``signal_model_decimator``, ``signal_model_timing_branch``, ``signal_model_pacer``, ``signal_model_cond``, ``signal_model_quality``, ``signal_model_qrs``, ``signal_model_qrs_noisy``, ``signal_model_timing``, ``signal_model_chain``, ``signal_model_apb``, ``signal_model_pacer_chain_short``, ``signal_path_ecg``, ``signal_path_commit``, ``signal_path_run``, ``signal_path_restore_zero``
     - ``signal_path_clear``, ``signal_path_lead_off``, ``signal_path_quality``, ``signal_path_detector``, ``signal_model_rsync``, ``signal_model_pacer_chain``, ``signal_path_rsync_select_00``, ``signal_path_rsync_select_01``, ``signal_path_rsync_select_02``, ``signal_path_rsync_select_03``, ``signal_path_rsync_select_04``, ``signal_path_rsync_select_05``, ``signal_path_rsync_select_06``, ``signal_path_rsync_select_07``, ``signal_path_rsync_min_delay``, ``signal_path_mains_change``, ``signal_path_paced_a``, ``signal_path_paced_b``, ``signal_path_pacer_false``, ``signal_path_pacer_false_b``
   * - Pacer pulse excision
     - the RTL signal path against the excision model on paced records, and the paced detection sweep
     - ``decimator_excision``, ``signal_model_excision``, ``signal_path_paced_sweep_short``
     - ``signal_path_excision_worked``, ``signal_path_excision_fast_overshoot``, ``signal_path_excision_biphasic``, ``signal_path_excision_full_scale``, ``signal_path_excision_full_scale_lead``, ``signal_path_excision_pairs``, ``signal_path_excision_pairs_tails``, ``signal_path_excision_overshoot``, ``signal_path_excision_overshoot_same``, ``signal_path_excision_on_r``, ``signal_path_excision_learning``, ``signal_path_excision_notch``, ``signal_path_excision_clear``, ``signal_path_paced_sweep_00`` to ``signal_path_paced_sweep_07``, ``signal_path_excision_pairs_long``, ``signal_path_excision_full_scale_long``
   * - Lifting engine
     - in-place lifting, exact reconstruction, clear, snippet reads
     - ``lifting_random``, ``lifting_full_scale``, ``lifting_inverse``, ``lifting_clear``, ``lifting_snippet_reader``
     - none
   * - Beat tracker
     - features, slots, post-RR, search-back, lead-off, clear
     - ``tracker_basic``, ``tracker_rr240``, ``tracker_pause``, ``tracker_search_back``, ``tracker_lead_off``, ``tracker_no_model``, ``tracker_clear``, ``tracker_random``
     - none
   * - Tree engine and model store
     - walks, the verdict budget, malformed images, reloads, swaps, drain, clear and reset
     - ``tree_no_model``, ``tree_basic``, ``tree_random``, ``tree_random_seed2``, ``tree_random_seed3``, ``tree_budget_edge``, ``tree_latency``, ``tree_malformed``, ``tree_large``, ``tree_reload``, ``tree_swap``, ``tree_drain_clear``, ``tree_drain_last_word``, ``tree_reset``
     - none
   * - Beat model
     - the beat path model's own parts
     - ``beat_model_crc``, ``beat_model_image``, ``beat_model_tree``, ``beat_model_lifting``, ``beat_model_feature``, ``beat_model_ring``, ``beat_model_axi_memory``
     - none
   * - Rhythm unit
     - pause, runs, bigeminy, heart rate, pacer events, FIFO, clear and reset
     - ``rhythm_pause``, ``rhythm_runs``, ``rhythm_bigeminy``, ``rhythm_heart_rate``, ``rhythm_interrupts``, ``rhythm_pacer``, ``rhythm_enables``, ``rhythm_clamps``, ``rhythm_fifo_full``, ``rhythm_clear``, ``rhythm_reset``, ``rhythm_long_run``, ``rhythm_drop_saturate``, ``rhythm_random``, ``rhythm_random_seed7``
     - none
   * - Record writer
     - rings, errors, full rings and FIFOs, burst limits, drain, snippets, the ring busy bit
     - ``record_writer_basic``, ``record_writer_random``, ``record_writer_random_seed5``, ``record_writer_errors``, ``record_writer_full_ring``, ``record_writer_fifo_full``, ``record_writer_burst_limit_1``, ``record_writer_burst_limit_2``, ``record_writer_burst_clamp_0``, ``record_writer_burst_clamp_9``, ``record_writer_drain``, ``record_writer_drain_seed9``, ``record_writer_enable``, ``record_writer_reset``, ``record_writer_snippet_stall``, ``record_writer_snippet_full``, ``record_writer_snippet_truncate``, ``record_writer_snippet_busy``, ``record_writer_snippet_drain``, ``record_writer_snippet_enable``, ``record_writer_busy``, ``record_writer_busy_error``, ``record_writer_busy_drain``, ``record_writer_reenable_held``, ``record_writer_reenable_many``, ``record_writer_reenable_queued_beat``, ``record_writer_reenable_queued_event``, ``record_writer_reenable_snippet``
     - none
   * - Record model
     - the rhythm and snippet models against their pages and the rhythm RTL
     - ``record_model_rate``, ``record_model_patterns``, ``record_model_timing``, ``record_model_snippet``, ``record_model_classifier``, ``record_model_rhythm_rtl``
     - none

Pacer pulse excision
--------------------

The excision of pacer pulses in the decimator is checked where its output is
used, on the signal path. Every ``signal_path_excision_*`` test (in
``make regress``, about 220 CPU seconds each) runs a paced
record of the mixed ECG source through behavioural modulators into the RTL
chain from the decimator to the QRS detector and into the signal model, and
compares every CIC sample, tick sample, conditioned sample, timing sample,
pacer mark, blanking window and fiducial with the model bit for bit. The model
(``dv/model/rbl_excision_model.svh``) follows the excision section of the
decimator page, so a mismatch in a decimator output points at the excision
unit or its span message. A test also fails when no span was excised. It
prints the spans, the tails and the rejected overshoots, and the detection
figures of the record, which it does not score.

``signal_model_excision`` checks the model itself on CIC samples. Without a
mark every word leaves the line exactly 64 samples later, and a 40 mV, 1 ms
pulse with a -10 mV overshoot of 4 ms on a flat baseline must come out within
2 % of the overshoot (the model gives 831 LSB, 1.1 %). It also checks the ends
of the decay table and the sine against their formulas. It then logs a record
of 60,000 samples with pulses, close pairs, overshoots, a mains change and an
unusable lead, and ``dv/unit/decimator/check_excision_model.py`` recomputes
every word that left the line with ``dv/unit/decimator/excision_model.py``, a
second implementation of the decimator page in Python.

``decimator_excision`` drives span messages straight into the decimator, as
the pacer detector would send them, for paced pulses with overshoots on a
mains signal. Some pulses are followed 12 to 30 samples after their end by a
short one decided 10 samples after its onset, so that a close comes while the
first pulse's decay measurement is pending. One lead is unusable for 60 ticks,
another is railed by some pulses, and the mains setting changes. The
post-check runs the same Python excision on the logged CIC samples, spans,
usable flags and settings, filters the words that leave the line and compares
every tick sample.
The testbench also counts the cycles of each excision job from probes of the
RTL and prints the worst case, which the decimator page gives beside the
counted figures.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Record and pulses
   * - ``signal_path_excision_worked``
     - every pulse 40 mV and 1 ms with a -10 mV overshoot of exactly 4 ms
   * - ``signal_path_excision_fast_overshoot``
     - as above with a 0.25 ms overshoot, faster than the decay table, so every fit is rejected, and a pulse every 0.35 s
   * - ``signal_path_excision_biphasic``
     - biphasic pulses, half of them with an overshoot of 4 to 100 ms and up to a quarter of the pulse
   * - ``signal_path_excision_full_scale``, ``signal_path_excision_full_scale_long``
     - 40 % of the pulses 150 to 300 mV, past full scale, half with overshoots
   * - ``signal_path_excision_full_scale_lead``
     - pulses on lead 0 only, half of them past full scale
   * - ``signal_path_excision_pairs``, ``signal_path_excision_pairs_tails``, ``signal_path_excision_pairs_long``
     - every pulse followed by a second one 4 to 80 ms later, without and with overshoots of 4 to 100 ms, so that a new mark closes inside a decay measurement and two tails share a lead
   * - ``signal_path_excision_overshoot``, ``signal_path_excision_overshoot_same``
     - every pulse with an overshoot of 4 to 100 ms and 2.5 to 25 % of the pulse, of the opposite sign and of the same sign
   * - ``signal_path_excision_on_r``
     - 40 % of the beats with a pulse on the R wave
   * - ``signal_path_excision_learning``
     - a pulse every 0.35 s from 0.4 s through the detector's learning period (``+placed_until``)
   * - ``signal_path_excision_notch``
     - overshoots on every pulse and a change of the notch setting at 2.5 s, which moves the mains tracker's phase step
   * - ``signal_path_excision_clear``
     - a soft reset at 2 s with pulses 12 ms and 90 ms after it

The paced detection sweep (``+test=paced_sweep``) runs ten paced records of
the generator of ``signal_path_paced_a`` through the signal model, with the
pacer detector model marking the pulses and the excision model removing them,
and matches the fiducials with the true beats within 100 ms from 2.8 s on. It
prints every miss and false detection with the nearest pulse, and the totals
per filter setting. It passes when sensitivity and positive predictivity both
reach 99.5 %. ``signal_path_paced_sweep_short`` runs ten records of 6 s at
select 0x00 in ``make test``. ``make regress`` runs ten records of 24 s at each
of the eight settings (``signal_path_paced_sweep_00`` to
``signal_path_paced_sweep_07``), at least 300 beats per setting. Each record
is drawn from its own seed, so you can repeat one with ``+first_record=r
+records=1``.

Design review
-------------

Each row of the design review names the tests that cover its case. The
top-level tests added for resets, loads and filter commits are named in the
rows they also cover, and so are the short top-level tests of ``make test``.
Every other top-level test named here runs in ``make regress``. A known
failure still runs in its tier and is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 54 40

   * - Row
     - Tests
     - Known failures among them
   * - 1
     - ``qrs_apex_narrow_120bpm``, ``qrs_apex_narrow_240bpm``, ``qrs_apex_narrow_30bpm``, ``qrs_apex_narrow_60bpm``, ``qrs_apex_narrow_low_noise``, ``qrs_apex_wide_120bpm``, ``qrs_apex_wide_240bpm``, ``qrs_apex_wide_30bpm``, ``qrs_apex_wide_60bpm``, ``top_rsync_30``, ``top_rsync_60``, ``top_rsync_120``, ``top_rsync_240``, ``top_rsync_60_short``
     - ``top_rsync_30``, ``top_rsync_60``, ``top_rsync_120``, ``top_rsync_240``, ``top_rsync_60_short``
   * - 2
     - ``tracker_basic``, ``tracker_search_back``, ``top_early_window``, ``tree_malformed``
     - none
   * - 3
     - ``tree_random``, ``tree_latency``
     - none
   * - 4
     - ``qrs_pause_inside``, ``qrs_missed_short_pause``, ``qrs_true_pause``, ``tracker_pause``, ``top_pause``, ``top_missed_beat``, ``top_events_short``, ``top_missed_beat_short``
     - none
   * - 5
     - ``tree_budget_edge``, ``tree_latency``, ``top_pvc_pause_swap``, ``top_budget_edge_short``
     - none
   * - 6
     - ``tree_malformed``, ``top_load_rejects``
     - none
   * - 7
     - ``tree_reload``
     - none
   * - 8
     - ``record_writer_errors``
     - none
   * - 9
     - ``top_hard_reset``, ``top_soft_reset``, ``record_writer_drain``, ``tree_drain_clear``, ``tree_drain_last_word``, ``regs_reset_mid_access``, ``regs_soft_reset``, ``top_hard_reset_fiducial``, ``top_soft_reset_fiducial``, ``top_hard_reset_snippet``, ``top_records_busy``, ``top_hard_reset_short``, ``top_soft_reset_short``, ``top_hard_reset_snippet_short``, ``top_records_busy_short``
     - none
   * - 10
     - ``cond_commits``, ``top_filter_settings``
     - none
   * - 11
     - ``lifting_full_scale``, ``lifting_inverse``
     - none
   * - 12
     - ``qrs_slow_search_back``
     - none
   * - 13
     - ``tree_large``
     - none
   * - 14
     - ``decimator_saturation``
     - none
   * - 15
     - ``tracker_no_model``, ``tracker_lead_off``, ``tracker_pause``
     - none
   * - 16
     - ``regs_errors``, ``cond_commit_edge``
     - none
   * - 17
     - ``tree_malformed``, ``top_load_rejects``
     - none
   * - 18
     - ``record_writer_errors``
     - none
   * - 19
     - ``tracker_rr240``
     - none
   * - 20
     - ``decimator_timing_impulse``, ``decimator_timing_mains50``, ``decimator_timing_mains60``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_240bpm``, ``signal_path_rsync_select_00``, ``signal_path_rsync_select_07``, ``top_rsync_30``, ``top_rsync_240``, ``signal_path_rsync_select_01``, ``signal_path_rsync_select_02``, ``signal_path_rsync_select_03``, ``signal_path_rsync_select_04``, ``signal_path_rsync_select_05``, ``signal_path_rsync_select_06``, ``top_rsync_60``, ``top_rsync_120``, ``top_rsync_60_short``
     - ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_240bpm``, ``signal_path_rsync_select_07``, ``top_rsync_30``, ``top_rsync_240``, ``signal_path_rsync_select_01``, ``signal_path_rsync_select_02``, ``signal_path_rsync_select_05``, ``top_rsync_60``, ``top_rsync_120``, ``top_rsync_60_short``
   * - 21
     - ``qrs_apex_narrow_low_noise``, ``qrs_polarity_mode``, ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
   * - 22
     - ``qrs_blank_on_r``, ``qrs_blank_late``, ``qrs_blank_refractory``, ``pacer_window``, ``top_pacer_corners``, ``top_pacer_corners_short``
     - none
   * - 23
     - ``rhythm_pause``, ``tracker_pause``, ``tracker_no_model``, ``top_events_pause_model``, ``top_events_pause_plain``, ``top_events_pause_none``, ``top_events_short``
     - none
   * - 24
     - ``record_writer_snippet_stall``, ``record_writer_snippet_full``, ``record_writer_snippet_truncate``, ``record_writer_snippet_drain``, ``lifting_snippet_reader``, ``top_snippet_stall``, ``top_snippet_overtaken``
     - none
   * - 25
     - ``qrs_apex_min_delay``, ``signal_path_rsync_min_delay``
     - ``signal_path_rsync_min_delay``
   * - 26
     - ``qrs_mains_change``, ``decimator_timing_switch``, ``signal_path_mains_change``
     - ``signal_path_mains_change``
   * - 27
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
   * - 28
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
   * - 29
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
   * - 30
     - ``qrs_polarity_mode``, ``regs_access``
     - none
   * - 31
     - ``qrs_settings_high``, ``regs_access``
     - none
   * - 32
     - ``qrs_settings_high``, ``qrs_rr240``, ``regs_access``
     - none
   * - 33
     - ``qrs_mains_change``
     - none
   * - 34
     - ``signal_path_pacer_false_b``, ``pacer_muscle``, ``pacer_wideband_8k``, ``pacer_wideband_16k``, ``pacer_noise_pulses``, ``pacer_loud_bursts``
     - none
   * - 35
     - ``pacer_small_pulses``, ``pacer_narrow_pulses``
     - none
   * - 36
     - ``qrs_pacer_clear``, ``qrs_pacer_diastole``, ``qrs_pacer_dual_chamber``, ``qrs_pacer_full_scale_60hz``, ``qrs_pacer_full_scale_diastole``, ``qrs_pacer_full_scale_tail``, ``qrs_pacer_large_diastole``, ``qrs_pacer_lead_off``, ``qrs_pacer_learning``, ``qrs_pacer_mixed``, ``qrs_pacer_negative_tail``, ``qrs_pacer_no_capture``, ``qrs_pacer_on_t_wave``, ``qrs_pacer_short_diastole``, ``qrs_pacer_spikes``, ``qrs_pacer_tail_diastole``, ``qrs_pacer_tail_on_t``, ``qrs_pacer_weak_paced``, ``qrs_pacer_wide_large``, ``signal_path_paced_a``, ``signal_path_paced_b``
     - ``qrs_pacer_clear``, ``qrs_pacer_diastole``, ``qrs_pacer_full_scale_60hz``, ``qrs_pacer_full_scale_diastole``, ``qrs_pacer_full_scale_tail``, ``qrs_pacer_large_diastole``, ``qrs_pacer_learning``, ``qrs_pacer_mixed``, ``qrs_pacer_negative_tail``, ``qrs_pacer_no_capture``, ``qrs_pacer_on_t_wave``, ``qrs_pacer_tail_diastole``, ``qrs_pacer_tail_on_t``, ``qrs_pacer_weak_paced``, ``signal_path_paced_a``, ``signal_path_paced_b``
   * - 37
     - ``signal_path_rsync_select_00``, ``signal_path_rsync_select_01``, ``signal_path_rsync_select_02``, ``signal_path_rsync_select_03``, ``signal_path_rsync_select_04``, ``signal_path_rsync_select_05``, ``signal_path_rsync_select_06``, ``signal_path_rsync_select_07``
     - ``signal_path_rsync_select_01``, ``signal_path_rsync_select_02``, ``signal_path_rsync_select_05``, ``signal_path_rsync_select_07``
   * - 38
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
     - ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``, ``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``
   * - 39
     - ``top_lead_off_window``, ``top_lead_off_window_short``
     - ``top_lead_off_window``
   * - 40
     - ``qrs_energy_spread``, ``qrs_pacer_weak_paced``
     - ``qrs_energy_spread``, ``qrs_pacer_weak_paced``

Mutants
-------

``make mutants`` shows that the unit tests catch small faults in the RTL. Each
row of ``dv/mutants.tsv`` is a one-line fault, given as the file, the line
where it was drawn, the old text, the new text and the test that must fail.
For every row the runner copies ``rtl``, ``dv``, ``scripts``, ``sw`` and the
``Makefile`` into ``build/mutants/<row>``, replaces the old text nearest the
drawn line, builds the test's unit bench in the copy and runs that one test.
A row is killed when its test fails by a check, an assertion or the cycle
watchdog of the testbench. A build error, a wall-clock time-out or a line that
is gone is no kill. The time-out is five times the test's CPU seconds in the
last ``make test`` of the same build folder and at least 300 s, or 900 s
without such a run. The target fails on a row that is not killed and has no
waiver, and on more than two waivers.

A copy is built without coverage counters, at ``-O0`` and without Verilator's
DFG pass (``COVERAGE=0``, ``TB_OPT_LEVEL=-O0``,
``EXTRA_VERILATOR_FLAGS=-fno-dfg``). Each copy runs one short test, and the
optimised build of the pacer bench takes about six minutes of CPU because its
stimulus tasks are expanded at every call. The DFG pass numbers its temporary
variables afresh for many faults, which changes the model header and makes
ccache miss every object of the bench. The copies share the ccache folder of
the build folder, and the runner starts the first copy of every bench before
the second copy of any, so that a later copy compiles only the files whose code
the fault changes. The runner prints the build and test CPU seconds of every
row and their sums.

The test of a row is the cheapest test of its unit that fails on the mutant.
The tests of each unit list were built in the same way on the unchanged RTL
and timed, and the row was then run against them in order of CPU time until
one failed. A test listed in ``dv/known_failures.txt`` is never a killer. Each
failure was read in its log, and each is a check of the bench model, an RTL
assertion or a reference mismatch. For the QRS detector only four tests were
tried (``qrs_clean_30bpm``, ``qrs_learn_quiet_30bpm``,
``qrs_missed_short_pause`` and ``qrs_smoke``), and for the pacer detector the
13 cheapest, up to ``pacer_small_pulses``. Rows M13, M15, M32 and M33 still name
the test they were first given, although a cheaper test also kills them:
``qrs_clean_30bpm`` (5.7 s) kills M13 and M15, and ``pacer_width_change``
(5.0 s) kills M32 and M33. Every row is killed by a unit test, so no row needs
a top-level or signal-path test.

Row M42 is not in the table, because the line that it was drawn on is no
longer in the design. The table gives the CPU seconds (user plus system) of
each row's test on the unchanged RTL, and of the build and the test in its copy. They were measured
by ``make mutants BUILD=build JOBS=2`` from an empty ccache on an 8-core
machine shared with other jobs. A first copy of a bench builds the bench from
scratch, and M26 changes the model header.

.. list-table::
   :header-rows: 1
   :widths: 7 22 9 26 9 9 9 9

   * - Row
     - File
     - Kind
     - Test
     - Test on the RTL (s)
     - Build (s)
     - Test (s)
     - Result
   * - M01
     - ``rbl_cic.sv``
     - data
     - ``decimator_run_clear``
     - 8.9
     - 27.1
     - 5.5
     - killed
   * - M02
     - ``rbl_fir_engine.sv``
     - data
     - ``decimator_run_clear``
     - 8.9
     - 4.7
     - 10.2
     - killed
   * - M03
     - ``rbl_fir_engine.sv``
     - control
     - ``decimator_run_clear``
     - 8.9
     - 4.4
     - 0.1
     - killed
   * - M04
     - ``rbl_signal_quality.sv``
     - data
     - ``signal_quality_saturation``
     - 0.0
     - 29.8
     - 0.0
     - killed
   * - M05
     - ``rbl_signal_quality.sv``
     - control
     - ``signal_quality_saturation``
     - 0.0
     - 4.9
     - 0.0
     - killed
   * - M06
     - ``rbl_signal_quality.sv``
     - control
     - ``signal_quality_noise``
     - 0.0
     - 5.1
     - 0.0
     - killed
   * - M07
     - ``rbl_regs.sv``
     - data
     - ``regs_reset``
     - 0.0
     - 36.2
     - 0.0
     - killed
   * - M08
     - ``rbl_regs_irq.sv``
     - control
     - ``regs_soft_reset``
     - 0.0
     - 9.4
     - 0.0
     - killed
   * - M09
     - ``rbl_regs_config.sv``
     - control
     - ``regs_access``
     - 0.0
     - 9.0
     - 0.0
     - killed
   * - M13
     - ``rbl_qrs_decision.sv``
     - data
     - ``qrs_smoke``
     - 26.8
     - 16.3
     - 3.6
     - killed
   * - M14
     - ``rbl_qrs_decision.sv``
     - control
     - ``qrs_missed_short_pause``
     - 14.1
     - 4.6
     - 16.0
     - killed
   * - M15
     - ``rbl_qrs_search.sv``
     - control
     - ``qrs_smoke``
     - 26.8
     - 4.9
     - 8.6
     - killed
   * - M16
     - ``rbl_cond_sequencer.sv``
     - data
     - ``cond_commit_edge``
     - 1.0
     - 16.4
     - 0.0
     - killed
   * - M17
     - ``rbl_cond_engine.sv``
     - control
     - ``cond_commit_edge``
     - 1.0
     - 4.5
     - 0.0
     - killed
   * - M18
     - ``rbl_cond_sequencer.sv``
     - data
     - ``cond_commit_edge``
     - 1.0
     - 4.7
     - 0.0
     - killed
   * - M19
     - ``rbl_lifting_engine.sv``
     - control
     - ``lifting_clear``
     - 0.3
     - 16.8
     - 0.3
     - killed
   * - M20
     - ``rbl_lifting_engine.sv``
     - data
     - ``lifting_clear``
     - 0.3
     - 5.8
     - 0.0
     - killed
   * - M23
     - ``rbl_feature_select.sv``
     - control
     - ``tracker_lead_off``
     - 10.9
     - 18.4
     - 9.1
     - killed
   * - M24
     - ``rbl_beat_tracker.sv``
     - control
     - ``tracker_lead_off``
     - 10.9
     - 6.0
     - 0.1
     - killed
   * - M25
     - ``rbl_tree_engine.sv``
     - data
     - ``tree_no_model``
     - 0.0
     - 46.8
     - 0.0
     - killed
   * - M26
     - ``rbl_tree_engine.sv``
     - control
     - ``tree_no_model``
     - 0.0
     - 43.2
     - 0.0
     - killed
   * - M27
     - ``rbl_tree_engine.sv``
     - control
     - ``tree_no_model``
     - 0.0
     - 10.2
     - 0.8
     - killed
   * - M28
     - ``rbl_loader.sv``
     - data
     - ``tree_malformed``
     - 0.1
     - 8.9
     - 0.0
     - killed
   * - M29
     - ``rbl_model_check.sv``
     - data
     - ``tree_malformed``
     - 0.1
     - 8.7
     - 0.1
     - killed
   * - M30
     - ``rbl_loader.sv``
     - control
     - ``tree_no_model``
     - 0.0
     - 7.9
     - 0.0
     - killed
   * - M31
     - ``rbl_pacer_detector.sv``
     - control
     - ``pacer_controls``
     - 11.8
     - 48.3
     - 10.8
     - killed
   * - M32
     - ``rbl_pacer_detector.sv``
     - data
     - ``pacer_window``
     - 12.7
     - 13.6
     - 12.9
     - killed
   * - M33
     - ``rbl_pacer_detector.sv``
     - control
     - ``pacer_controls``
     - 11.8
     - 14.2
     - 1.7
     - killed
   * - M34
     - ``rbl_rhythm.sv``
     - data
     - ``rhythm_clamps``
     - 0.0
     - 18.5
     - 0.0
     - killed
   * - M35
     - ``rbl_rhythm.sv``
     - control
     - ``rhythm_pause``
     - 0.0
     - 5.0
     - 0.0
     - killed
   * - M36
     - ``rbl_rhythm.sv``
     - control
     - ``rhythm_pause``
     - 0.0
     - 5.3
     - 0.0
     - killed
   * - M37
     - ``rbl_snippet_reader.sv``
     - control
     - ``record_writer_enable``
     - 0.3
     - 17.5
     - 0.4
     - killed
   * - M38
     - ``rbl_snippet_reader.sv``
     - control
     - ``record_writer_enable``
     - 0.3
     - 7.4
     - 0.4
     - killed
   * - M39
     - ``rbl_snippet_reader.sv``
     - data
     - ``record_writer_snippet_enable``
     - 1.5
     - 7.3
     - 2.7
     - killed
   * - M40
     - ``rbl_record_issue.sv``
     - control
     - ``record_writer_drain``
     - 1.1
     - 7.3
     - 1.2
     - killed
   * - M41
     - ``rbl_record_issue.sv``
     - data
     - ``record_writer_snippet_enable``
     - 1.5
     - 6.9
     - 2.4
     - killed
   * - M43
     - ``rbl_beat_slots.sv``
     - control
     - ``tracker_lead_off``
     - 10.9
     - 6.1
     - 0.1
     - killed
   * - M44
     - ``rbl_beat_walk.sv``
     - data
     - ``tracker_lead_off``
     - 10.9
     - 4.8
     - 2.9
     - killed

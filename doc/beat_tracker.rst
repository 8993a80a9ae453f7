Beat tracker
============

The beat tracker (``rbl_beat_tracker``) turns each fiducial into a beat.
It holds up to ``Cfg.Slots`` (3) beats in flight, posts every feature that
the beat's model asks for in the tick where that feature becomes final,
collects the verdict, and sends one beat record per beat in fiducial order.
All history data comes from the lifting engine's feature read port (see the
Lifting engine page), and the feature list comes from the descriptor table of
the model bank that the beat was allocated with (Model image, Feature
descriptor).

Tick work
---------

The tracker does its work once per tick, starting in the cycle after the
lifting engine's ``lift_done_valid_i``. Call the tick index carried by that
strobe the work tick ``T``. The work runs these steps in order and finishes
within 1,024 cycles:

1. Resolve post-RR timeouts and take the pending fiducial, if any.
2. Gather the history words that became final at ``T`` for the beats that
   were in flight before this tick.
3. Sweep the window of a beat allocated in this tick (catch-up).
4. Walk the descriptors of every beat and post what is due.

A fiducial belongs to the work of the first lift-done strobe at or after the
cycle of ``fiducial_valid_i``. ``watermark_i`` is sampled in the cycle of the
strobe. ``pre_fiducial_i`` and ``pause_i`` are sampled when a beat is
allocated and kept with it. A lift-done strobe must not arrive while the
previous work still runs, and at most one fiducial may arrive between two
strobes. Both are asserted.

Beats and slots
---------------

A taken fiducial with tick ``F`` is allocated to the lowest free slot. In
the same work the tracker asserts ``alloc_valid_o`` for one cycle with the
slot, ``bank = alloc_bank_i`` and ``model_valid = alloc_model_valid_i``
sampled in that cycle. The beat keeps that bank until its record leaves.
``alloc_valid_o`` comes before any post of the tick. ``beat_count_o``
counts allocations and wraps.

``bank_busy_o[b]`` is high while any occupied slot holds bank ``b``.

A fiducial that finds no free slot is not allocated. It pulses
``slot_overflow_o`` and increments ``slot_overflow_count_o``, which
saturates at 65,535, and an assertion fires. In normal use this never
happens. A beat receives its last post (post-RR) at the next allocation at
the latest (see Limits), and its verdict follows within the 256-cycle
budget, so the older beats and the new one fit in three slots. The fiducial
still counts as the next fiducial for RR purposes.

The window of a beat starts at ``S = F - P``, where ``P`` is
``pre_fiducial_i`` clamped to 96..128, and covers the 256 ticks ``S`` to
``S + 255``. ``Q`` below is ``pause_i`` clamped to 400..3,000.

Features
--------

Every feature value is a signed 16-bit number. ``sat(v)`` limits ``v`` to
-32,768..32,767. History data (sample, flags, coefficient) at a position is
the word that the read port returns, which is zero for a position not
written since reset or ``clear_i``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Value
     - Final at tick ``E``
   * - 0 pre-RR
     - ``R`` of this fiducial (below), 0 for the first fiducial since reset or ``clear_i``
     - allocation
   * - 1 post-RR
     - see Post-RR
     - data-dependent
   * - 2 local-average RR
     - ``A`` after this fiducial (below)
     - allocation
   * - 3 detail coefficient
     - ``sat(dj(p))``, ``j`` from the level field, ``p`` as below
     - ``p + DetailDelay[j]``
   * - 4 approximation coefficient
     - ``sat(a5(p))``, level 5 whatever the field holds
     - ``p + 62``
   * - 5 band energy
     - ``min(Σ dj(q)^2 >> shift, 32767)`` over the level-``j`` positions ``q`` of the window
     - ``q_last + DetailDelay[j]``
   * - 6 QRS width
     - largest over the three leads of ``|Pmax - Pmin|`` (below)
     - ``F + 31``
   * - 7 QRS amplitude
     - ``min(max - min, 32767)`` of the lead's samples in the QRS span
     - ``F + 31``

Kinds 8 to 15 are never posted. The loader admits leads 0..2 and levels
1..5 only.

Coefficient position
^^^^^^^^^^^^^^^^^^^^

The descriptor position ``pos`` (0..255) is snapped down to the level's grid:
``p`` is the largest position at or below ``S + pos`` that holds the wanted
coefficient. For a level-``j`` detail that is the largest ``p <= S + pos``
with ``p mod 2^j = 2^(j-1)``. For the level-5 approximation it is the largest
multiple of 32 at or below ``S + pos``. ``p`` can therefore lie up to
``2^j - 1`` ticks before the window.

Band energy
^^^^^^^^^^^

The sum runs over every position ``q`` from ``S`` to ``S + 255`` with
``q mod 2^j = 2^(j-1)``, using the 19-bit detail, without saturation. It
is shifted right by the descriptor's shift (0..31). ``q_last`` is the largest
such position.

QRS span
^^^^^^^^

The QRS span is the 64 positions ``F - 32`` to ``F + 31`` of the beat-path
samples. For lead ``l``, ``Pmax(l)`` is the lowest position in the span where
the sample equals the span's maximum and ``Pmin(l)`` the lowest where it
equals the minimum. Width is in ticks (0..63). Amplitude uses the lead of
the descriptor.

RR intervals
^^^^^^^^^^^^

Every taken fiducial, allocated or not, is an RR event. If there was an
earlier fiducial since reset or ``clear_i``, ``R = min(F - F_previous,
32767)``. The tracker keeps the last eight ``R`` values. The first ``R``
fills all eight entries, and each later one replaces the oldest.
``A = (sum of the eight) >> 3``, or 0 while no ``R`` exists.

Post-RR
^^^^^^^

Post-RR of a beat is resolved in the work of tick ``T`` by the first of these,
checked in order:

1. Timeout: the beat was allocated before ``T`` and ``watermark_i >= F + Q``.
   The value is ``Q`` and the beat's pause flag is set.
2. Next fiducial: a fiducial ``F'`` is taken at ``T``. The value is
   ``min(F' - F, 32767)``.

Post-RR is posted in the tick where it is resolved.

Post order
----------

A descriptor of a beat is due at ``T`` when:

* kinds 0 and 2, the beat is allocated at ``T``;
* kind 1, its post-RR is resolved at ``T``;
* kinds 3 to 7, ``E = T``, or ``E <= T`` when the beat is allocated at ``T``
  (catch-up).

In step 4 the tracker takes the beats in fiducial order (the beat allocated at
``T`` last). For each beat with a valid model it goes through descriptor
indices 0 to ``N - 1``, where ``N`` is ``feature_count_i`` of the beat's
bank, and posts every due descriptor with ``post_o.slot``, ``post_o.feature``
(the index) and ``post_o.value``, one per cycle at most. A beat allocated
without a valid model, or with ``N = 0``, gets no posts. Each feature of a
beat is posted exactly once.

Quality mask
------------

The quality mask of lead ``l`` is the OR of the quality flags of that lead
over the window ``S`` to ``S + 255``. It is complete in the work of tick
``S + 255``.

Beat record
-----------

A beat is complete when it has its verdict (``verdict_valid_i`` with its
slot, always accepted), its window is complete, and its post-RR is resolved.
The oldest beat that is complete leaves as ``beat_valid_o`` and ``beat_o``
while no tick work runs, at most one per cycle, and its slot is freed in the
same cycle. A younger complete beat waits for all older ones, so records
leave in fiducial order.

.. list-table::
   :header-rows: 1

   * - ``beat_t`` field
     - Source
   * - ``tick``, ``search_back``, ``late``, ``pacer``
     - the fiducial
   * - ``class_id``, ``score``, ``margin``, ``version``, ``no_model``
     - the verdict
   * - ``pre_rr``, ``average_rr``
     - ``R`` and ``A`` at allocation
   * - ``post_rr``, ``pause``
     - post-RR and its pause flag
   * - ``quality``
     - quality mask, lead ``l`` in ``quality[l]``

Limits
------

Every static feature is final by ``S + 255 + 62 <= F + 221`` because
``P >= 96``. The next allocation comes at least ``RefractoryFloor +
ConfirmTicks = 222`` ticks after ``F``, so once a younger beat is allocated,
an older beat can only receive its post-RR. The tracker asserts this, and it
asserts that no allocation finds every slot full.

Beats in flight
---------------

In the block at most two beats are in flight at a time, although the tracker
has three slots. The third slot is margin. You will not see it used at the
top level with any register setting, accepted model or AXI stall pattern.

The reason is the spacing of fiducials against the life of a beat. Every
static feature of a beat is final by ``S + 317``, which is at most
``F + 221`` because ``P`` is at least 96. Its post-RR is resolved at the
next allocation at the latest. Fiducials are at least 198 ticks apart
(``RefractoryFloor``), and at most one is taken per tick.

The QRS detector decides a real-time beat at least ``ConfirmTicks`` (24)
ticks after its timing apex tick ``Ft`` and reports ``F = Ft -
TimingDelay``. The timing branch is the 21-tap FIR of the decimator page,
whose group delay ``TimingDelay`` is ``(TimingTaps - 1) / 2`` = 10 ticks at
both mains settings, so a real-time fiducial is taken at least 34 ticks
after ``F``. The excision delay line (64 CIC samples, 4.0 ms) lies ahead of
both FIR stages. It delays the tick samples and the timing samples by the
same 32,768 cycles and changes no difference of tick indices, so it adds
nothing here, and neither does the R-sync delay, which only places the
pulse after the decision. A search-back fiducial is taken at its deadline,
at least ``min(rr166, P) + 24`` ticks after the previous apex tick. The
smallest average RR of 198 ticks gives ``rr166`` = 328, so that is at least
352 ticks after the previous apex tick and 362 after the previous fiducial.

The next allocation therefore comes at ``F + 232`` (198 + 34) or later, and
the one after it at ``F + 430`` or later and in a later tick than the next.

A beat thus gets its last post in the work of tick ``W``, the later of
``F + 221`` and the next allocation, and ``W`` comes before the allocation
after next. The work starts 33 cycles after the tick strobe and ends within
1,024 cycles, and the verdict is valid at most 256 cycles after the last
post, so the beat is complete within 1,313 cycles of the strobe of ``W``
and leaves in the next idle cycle. Beat records are never held back,
because the record writer drops and counts a record it has no room for.
The next tick comes 8,192 cycles after the strobe, so the beat has left
before a third one can be allocated.

At 240 ms RR, for example, a beat is alone in the tracker until the next
beat is allocated at ``F + 274`` (240 + 34). That work posts its post-RR, and
it leaves in the same tick, 53 ticks after its last static feature. At the
refractory floor of 198 ticks the margin is 11 ticks. ``top_inflight``
checks at every allocation of its 240 ms record that the work comes at least
34 ticks after its own fiducial and 232 after the one before, that no more
than two beats are in flight, and that the older beat's record leaves within
the tick.

Three slots are in use only where verdicts take longer than a tick or ticks
come closer together than in the block. The tracker test ``tracker_rr240``
(a stand-in tree engine with slow verdicts and ticks spaced by the length
of the work) and the tree engine test ``tree_latency`` (an older beat's
post-RR and a newer beat's catch-up features in one tick at the budget edge)
cover that case.

Reset and clear
---------------

``rst_ni`` and ``clear_i`` free every slot without a record and forget the
pending fiducial, the previous fiducial, the RR history and both counters.
A fiducial presented in the same cycle as ``clear_i`` is not taken.
Every output is zero from the first cycle after either until its first
strobe.
The lifting engine must be cleared in the same cycle so the zero rule of the
read port applies to the same ticks.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``, ``clear_i``
     - in
     - 1
     - clock, asynchronous reset, synchronous clear
   * - ``pre_fiducial_i``
     - in
     - 8
     - window start before the fiducial, clamped to 96..128
   * - ``pause_i``
     - in
     - 12
     - post-RR timeout in ticks, clamped to 400..3,000
   * - ``lift_done_valid_i``, ``lift_done_tick_i``
     - in
     - ``tick_t``
     - start of the tick work
   * - ``fiducial_valid_i``, ``fiducial_i``
     - in
     - ``fiducial_t``
     - fiducials in increasing tick order
   * - ``watermark_i``
     - in
     - ``tick_t``
     - no fiducial at or before it will be reported
   * - ``read_req_o``, ``read_lead_o``, ``read_addr_o``
     - out
     - 1, 2, 12
     - history read request, held until the grant
   * - ``read_gnt_i``, ``read_valid_i``, ``read_data_i``
     - in
     - 1, 1, 39
     - grant, data one cycle after it
   * - ``alloc_bank_i``, ``alloc_model_valid_i``
     - in
     - 1, 1
     - bank for an allocation in this cycle and whether it holds a model
   * - ``bank_busy_o``
     - out
     - 2
     - bank held by a beat in flight
   * - ``desc_bank_o``, ``desc_index_o``, ``desc_i``
     - out, out, in
     - 1, 6, ``descriptor_t``
     - combinational descriptor table read
   * - ``feature_count_i``
     - in
     - 2 x 7
     - feature count ``N`` of each bank
   * - ``alloc_valid_o``, ``alloc_o``
     - out
     - ``alloc_t``
     - allocation
   * - ``post_valid_o``, ``post_o``
     - out
     - ``post_t``
     - feature post
   * - ``verdict_valid_i``, ``verdict_i``
     - in
     - ``verdict_t``
     - verdict of a slot
   * - ``beat_valid_o``, ``beat_o``
     - out
     - ``beat_t``
     - beat record
   * - ``beat_count_o``
     - out
     - 32
     - allocations, wrapping
   * - ``slot_overflow_count_o``, ``slot_overflow_o``
     - out
     - 16, 1
     - fiducials without a slot, saturating, and its pulse

Tests
-----

The unit testbench (``dv/unit/beat_tracker``) runs the tracker with the
lifting engine, a behavioural descriptor table, a stand-in tree engine that
returns each verdict a random number of cycles after the beat's last post,
and a feature model written from this page. It checks every post (tick,
slot, index, value and order), the slot of every allocation, ``bank_busy_o``
at every tick, every record and both counters. The second bank holds fewer
than 64 features with random entries past its count. Ticks follow each
other as soon as the work of the last one is done, so a test covers
thousands of ticks in a few seconds.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``tracker_basic``
     - beats at about 800 ms with negative-offset coefficients at every level, band energies, RR and QRS features
   * - ``tracker_rr240``
     - 240 ms RR with slow verdicts, so three beats are in flight while post-RR is pending
   * - ``tracker_pause``
     - a gap longer than the pause, so post-RR times out
   * - ``tracker_search_back``
     - a fiducial reported hundreds of ticks late, posted entirely in catch-up
   * - ``tracker_lead_off``
     - lead-off on one lead in the middle of a window
   * - ``tracker_no_model``
     - beats without a model and a bank swap between beats
   * - ``tracker_clear``
     - ``clear_i``, and later ``rst_ni``, in the middle of a tick's work with two beats in flight, each followed by a fiducial in the first cycle after it
   * - ``tracker_random``
     - a long random mix of the above, with one ``clear_i`` in the middle of a tick's work
   * - ``tracker_full_scale``
     - full-scale samples alternating every tick, with the phase turned every 64 ticks, so level-1 coefficients pass both 16-bit limits

Results
^^^^^^^

Run with ``BUILD=build_beat bash scripts/run_tests.sh dv/lists/beat_tracker.txt``
(seed 1, random initial state, assertions on). All nine tests pass, and
they also pass with seeds 2 to 10. Every post was compared with the model in
value, slot, index, order and tick.

.. list-table::
   :header-rows: 1

   * - Test
     - Beats
     - Posts checked
     - Records
     - Most cycles of one tick's work
   * - ``tracker_basic``
     - 6
     - 384
     - 6
     - 546
   * - ``tracker_rr240``
     - 14 (three in flight with post-RR pending)
     - 896
     - 14
     - 568
   * - ``tracker_pause``
     - 6
     - 384
     - 6
     - 522
   * - ``tracker_search_back``
     - 5
     - 320
     - 5
     - 907
   * - ``tracker_lead_off``
     - 5
     - 320
     - 5
     - 504
   * - ``tracker_no_model``
     - 8
     - 344
     - 8
     - 504
   * - ``tracker_clear``
     - 12 (4 lost to ``clear_i`` and ``rst_ni``)
     - 696
     - 8
     - 504
   * - ``tracker_random``
     - 40 (1 lost to ``clear_i``)
     - 1,536
     - 39
     - 907
   * - ``tracker_full_scale``
     - 6
     - 384
     - 6
     - 516

In the first eight tests between 7% and 11% of the posts sit at a
saturation limit, so the 16-bit limits of coefficients and band energies are
exercised. In ``tracker_full_scale`` 77 of the 384 posts do, and the test
fails unless at least one coefficient feature is posted at each limit. The
slot overflow counter stayed at zero in every run. A generic Yosys synthesis of the
tracker alone gives 30,248 cells, 4,092 of them flops. About half of the
flops are the 45 band-energy accumulators of 44 bits.

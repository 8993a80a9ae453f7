QRS detector
============

The QRS detector (``rbl_qrs_detector``) finds every QRS complex on the tick
bus, reports its fiducial tick to the beat tracker, drives the R-sync pin and
keeps the beat-free watermark. It uses two signals. A smoothed derivative
energy, summed over the leads in use, decides that a beat is present. A peak
signal, the distance of each conditioned sample from a slow baseline, summed
over the same leads, places the fiducial. A beat is normally decided exactly
24 ticks after its fiducial, and R-sync is asserted a fixed D ticks after the
fiducial, so the pin has a constant latency from the R apex.

All arithmetic below is on integers. ``>>`` is a logical right shift of an
unsigned value and ``>>>`` an arithmetic right shift of a signed value, which
rounds toward minus infinity. Widths are exact, and no result ever overflows
its width.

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
     - logic
     - clock and active-low asynchronous reset
   * - ``clear_i``
     - in
     - logic
     - synchronous return to the reset state
   * - ``tick_valid_i``
     - in
     - logic
     - tick strobe, one cycle per tick
   * - ``tick_i``
     - in
     - ``tick_bus_t``
     - tick index and conditioned samples, valid with the strobe
   * - ``usable_i``
     - in
     - 3 bits
     - leads whose lead-off and saturation flags are clear, valid with the strobe
   * - ``blank_i``
     - in
     - logic
     - blanking of the tick, valid with the strobe
   * - ``lead_enable_i``
     - in
     - 3 bits
     - leads that software allows the detector to use
   * - ``rsync_delay_i``
     - in
     - 6 bits
     - D, ticks from fiducial to R-sync
   * - ``rsync_width_i``
     - in
     - 8 bits
     - R-sync pulse width in ticks
   * - ``refractory_i``
     - in
     - 12 bits
     - refractory period in ticks
   * - ``pause_i``
     - in
     - 12 bits
     - pause length in ticks
   * - ``fiducial_valid_o``
     - out
     - logic
     - one-cycle strobe for each reported fiducial
   * - ``fiducial_o``
     - out
     - ``fiducial_t``
     - last fiducial, held until the next strobe
   * - ``watermark_o``
     - out
     - ``tick_t``
     - beat-free watermark
   * - ``rsync_o``
     - out
     - logic
     - R-sync pulse
   * - ``search_back_count_o``
     - out
     - 16 bits
     - search-back fiducials reported, saturating
   * - ``search_back_drop_count_o``
     - out
     - 16 bits
     - search-back candidates dropped, saturating
   * - ``search_back_drop_o``
     - out
     - logic
     - one-cycle pulse for each dropped candidate

The five register inputs are sampled in the cycle of each tick strobe and
clamped before use:

.. list-table::
   :header-rows: 1

   * - Input
     - Value used
   * - ``rsync_delay_i``
     - D, clamped to 24..32 (``RsyncDelayMin``, ``RsyncDelayMax``)
   * - ``rsync_width_i``
     - clamped to at least 1
   * - ``refractory_i``
     - R, clamped to at least 198 (``RefractoryFloor``)
   * - ``pause_i``
     - P, clamped to 400..3000 (``PauseMin``, ``PauseMax``)
   * - ``lead_enable_i``
     - used as it is

Tick timing
-----------

Ticks must be at least 8 cycles apart, strobe to strobe, and the tick index
must rise by exactly one from each strobe to the next. The first strobe after
reset or ``clear_i`` may carry any index. An assertion checks both rules. The
tick index n below is ``tick_i.index`` of the strobe.

Every output changes only in the cycle ``c + 6``, where ``c`` is the cycle in
which the strobe of the tick that causes the change is high. A fiducial
reported while tick n is processed raises ``fiducial_valid_o`` in cycle
``c(n) + 6`` for that one cycle, with ``fiducial_o``, ``watermark_o`` and the
counters updated in the same cycle. ``rsync_o`` rises in cycle
``c(F + D) + 6`` and falls in cycle ``c(F + D + width) + 6``. The only
exceptions are the resets: ``rst_ni`` clears the outputs at once and
``clear_i`` in the cycle after it is high.

Per-tick signals
----------------

A lead k is in use at tick n when ``usable_i[k] & lead_enable_i[k]`` is set
at the strobe of tick n. Each lead counts its consecutive ticks in use in an
8-bit counter that saturates at 255 and returns to zero on a tick out of use.
The lead has joined at tick n when the counter, including tick n, is 255.
The delay keeps the lead out of both signals while its conditioning filters
recover from lead-off, which otherwise looks like a QRS complex. Let ``x_k[n]`` be the 24-bit signed conditioned sample
``tick_i.sample[k]``. Every per-lead register below is zero after reset.

Energy
^^^^^^

Each lead has a first-order low-pass ``f_k`` (27 bits signed) with a time
constant of 8 ticks, which keeps the energy of wide complexes closer to that
of narrow ones. The slope is taken over two ticks of ``f_k``, so the
detector keeps ``f_k[n-1]`` and ``f_k[n-2]``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Width
   * - low-pass, lead joined
     - ``f_k[n] = f_k[n-1] + x_k[n] - (f_k[n-1] >>> 3)``
     - 27 bits signed
   * - low-pass, lead not joined
     - ``f_k[n] = x_k[n] << 3``
     - 27 bits signed
   * - slope ``a_k[n]``
     - ``|f_k[n] - f_k[n-2]| >> 11``
     - 16 bits unsigned
   * - energy ``e[n]``
     - sum of ``a_k[n]^2`` over the leads joined at n
     - 34 bits unsigned
   * - smoothed energy ``s[n]``
     - ``s[n-1] - (s[n-1] >> 4) + e[n]``
     - 38 bits unsigned

``s`` is a first-order smoother with a 16-tick time constant and a gain of
16. The low-pass follows the sample until the lead joins, so a lead that
returns from lead-off adds no step to the energy.

Peak signal
^^^^^^^^^^^

Each lead has a baseline accumulator ``b_k``, 30 bits signed. Its baseline
value is ``B_k = b_k >>> 6`` (24 bits signed). The baselines follow the
samples only on ticks where no QRS complex can be in progress. This holds at
tick n when learning is still running, or when no detection is open and
``s[n-1] < THR >> 1``, all as they stand before tick n is processed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Width
   * - lead term, lead joined
     - ``|x_k[n] - B_k|``, with ``B_k`` taken before this tick's update
     - 25 bits unsigned
   * - peak signal ``p[n]``
     - sum of the lead terms over the leads joined at n
     - 27 bits unsigned
   * - baseline, lead joined and baselines following
     - ``b_k = b_k + x_k[n] - (b_k >>> 6)``
     - 30 bits signed
   * - baseline, lead joined and baselines held
     - ``b_k`` unchanged
     - 30 bits signed
   * - baseline, lead not joined
     - ``b_k = x_k[n] << 6``
     - 30 bits signed

The baseline follows offset and wander with a time constant of 64 ticks and
is held from before a QRS complex until after it, so it is flat across the
complex and the largest ``p`` falls on the R apex for narrow and wide beats
alike. A lead that joins starts its baseline at its own sample, so it adds
no step to ``p``.

Eligible ticks
^^^^^^^^^^^^^^

The detector keeps an eligibility start ``E`` (48 bits, zero after reset).
Tick n is eligible when learning is over and ``n >= E``, with ``E`` as it
stood before tick n was processed. ``E`` moves forward when a fiducial is
reported (this is the refractory period) and at a pause expiry. Only
eligible ticks can open a detection, hold a peak or be a candidate.

Peak span
^^^^^^^^^

The peak signal is kept as its maximum per 16-tick block. A block holds the
ticks whose indices share every bit above bit 3. The detector keeps three
block entries: the current block and the two blocks before it. Each entry is
empty or holds a value, its tick and the blank bit of that tick.

At tick n, if ``n mod 16 = 0``, the entries shift by one block (the oldest is
lost and the current entry becomes empty). Then, if tick n is eligible,
``p[n]`` is written into the current entry when the entry is empty or
``p[n]`` is strictly greater than its value.

The span maximum at tick n is the largest value over the three entries, taken
after that write, and its tick. On equal values the older tick wins, so the
span maximum is the earliest largest value of the eligible ticks from
``16 * floor(n / 16) - 32`` to n. Every entry is emptied when a fiducial is
reported and at a pause expiry.

Thresholds
----------

The signal level ``SPK`` and the noise level ``NPK`` are 38 bits unsigned and
zero after reset. The threshold is

``THR = max(L, 16)``, where the level threshold is
``L = NPK + ((SPK - NPK) >> 2)`` when ``SPK > NPK``, else ``L = NPK``,

and the search-back threshold is ``THR >> 1``, taken from the floored value.
The floor is needed because the smoother stops falling at 15 when ``e`` is
zero (``s >> 4`` is zero below 16), and a threshold of 15 or less would never
let the detector arm after a quiet learning period. Both are derived from the
levels as they stand before a tick is processed. Every level update is made
from the values before the tick, and all take effect for the next tick.

.. list-table::
   :header-rows: 1

   * - Event
     - Update
   * - end of learning
     - ``SPK = smax >> 1``, ``NPK = smax >> 4``
   * - real-time fiducial
     - ``SPK = SPK + ((epk - SPK) >>> 3)``
   * - search-back fiducial
     - ``SPK = SPK + ((ecand - SPK) >>> 2)``
   * - noise peak with value v
     - ``NPK = NPK + ((v - NPK) >>> 3)``
   * - pause expiry, when ``SPK > NPK``
     - ``SPK = NPK + ((SPK - NPK) >> 1)``

The differences are 39-bit signed values. ``epk``, ``ecand`` and noise peaks
are defined below.

Learning
^^^^^^^^

The first 2,048 ticks after reset or ``clear_i`` are learning ticks, and so
are the 2,048 ticks after a pause expiry that restarts learning (see
deadlines). They are never eligible, and the detector only records ``smax``,
the largest ``s[n]`` over them. The first 384 learning ticks
(``LearnSettleTicks``) are left out of ``smax`` in every learning period.
After a reset the decimator and conditioning filters start from zero state
and ring for a few hundred ticks, and a maximum taken over that ringing can
hold the threshold above every beat for many seconds at 30 bpm. The interval
is kept short because a beat 0.4 s after the start may be the only one in
the learning ticks. While the last learning tick (the 2,048th) is
processed, the levels are set from ``smax``, the anchor becomes that tick's
index as a virtual anchor, ``E`` becomes the index plus one and the
watermark becomes the index.

Noise peaks
^^^^^^^^^^^

Tick n registers a noise peak at tick n-1 with value ``v = s[n-1]`` when all
of these hold:

- ``s[n-1] > s[n-2]`` and ``s[n-1] >= s[n]``
- tick n-1 is past learning and ``n - 1 >= E``, with ``E`` as it stands
  before tick n
- ``blank_i`` was low at tick n-1
- no detection is open before tick n
- ``s[n-1] < THR``

A noise peak with ``v >= THR >> 1`` is also a search-back candidate.

Real-time detection
-------------------

The detector holds an armed bit, clear after reset. Any tick that is not a
learning tick and has ``s[n] < THR`` sets it for the following ticks, including ticks inside
the refractory period. A tick that reports a fiducial clears it, whatever
``s[n]`` is on that tick. A wide complex whose energy already exceeds the
threshold when the refractory period ends can therefore still open a
detection.

A detection opens at tick n (the detection tick ``n0``) when no detection is
open, tick n is eligible, ``blank_i`` is low at the strobe, the detector is
armed and ``s[n] >= THR``. The open detection takes the span maximum at
tick n as its fiducial candidate (value, tick F and blank bit) and sets
``epk = s[n]``.

If the span maximum is more than D ticks old at the detection tick
(``n0 - F > D``, with D of that tick), it is set aside as a fallback, and the candidate becomes
``p[n0]``, ``n0`` and the blank bit of ``n0``. Such a maximum could only give
a late beat. It is often the tail of the previous T wave, and the fallback
lets the complex that follows the crossing take the candidate instead.

While a detection is open, each later tick m does the following, in order:

1. ``epk`` becomes the larger of ``epk`` and ``s[m]``.
2. If ``m <= n0 + 63`` and ``p[m]`` is strictly greater than the candidate
   value, ``p[m]``, m and the blank bit of m become the candidate.
3. If ``m - F >= 24`` (``ConfirmTicks``), the beat is decided at tick m.

Step 3 is also tried at the detection tick itself. The decision tick is
therefore ``max(F + 24, n0)`` for the candidate F, so a normal decision falls
exactly 24 ticks after the fiducial, and the detection is closed by the
decision.

A decision at tick T reports the candidate, or the fallback when there is one
and its value is at least the candidate's. The reported fiducial F carries
the search-back flag clear, the pacer flag set to its blank bit and the late
flag set when ``T - F > D``. A beat that is not late gets an R-sync pulse.

Blanking
^^^^^^^^

A tick whose strobe sees ``blank_i`` high is blanked. A blanked tick cannot
open a detection or register a noise peak, but its peak signal still enters
the span, so the residue of a pacing pulse can become the fiducial. A
fiducial on a blanked tick carries the pacer flag. Such a beat is decided no
earlier than the first unblanked tick, so it gets R-sync only when the
blanking ends within D ticks of the fiducial.

Reporting a fiducial
^^^^^^^^^^^^^^^^^^^^

A real-time or search-back fiducial F reported at tick T does all of this:

- ``fiducial_o`` takes F and its flags and ``fiducial_valid_o`` strobes.
- The watermark becomes F.
- If the anchor was a fiducial (not virtual), the RR interval
  ``F - anchor``, saturated to 4,095, enters the RR history.
- The anchor becomes F (a fiducial anchor), and the search-back stage
  returns to 0.
- ``E = max(F + R, T + 1)``.
- The block entries, the search-back candidate and the armed bit are
  cleared.
- The signal level is updated as in the threshold table.

Fiducials are therefore reported in strictly increasing tick order, at most
one per tick, and two fiducials are always at least R ticks apart.

R-sync
------

A real-time beat that is not late schedules a pulse at tick ``F + D``, with D
taken at the decision. While tick ``F + D`` is processed, which may be the
decision tick itself, a width counter is loaded with the clamped
``rsync_width_i``. While any other tick is processed, the counter counts down
by one if it is not zero. ``rsync_o`` is high while the counter is not zero,
so the pulse covers exactly ``width`` ticks starting at tick ``F + D``, with
the cycle timing given under tick timing. A new pulse that starts while one
is running reloads the counter. Search-back beats and late beats get no
pulse.

The pin is timed from the fiducial, so its latency from the R apex at the
electrodes is D plus the delay of the decimator and conditioning filters. You
can use ``RSYNC_DELAY`` to make that latency equal for the 40 Hz and 150 Hz
low-pass settings.

For one complex shape the latency is fixed to within a tick, because the
fiducial is on the apex of the conditioned complex. Across shapes it is not,
because the conditioning low-pass is not linear phase and delays a narrow
complex more than a wide one. On the unit records with the 40 Hz low-pass,
the fiducial falls 6 ticks after the R wave at the filter input for narrow
complexes and 3 to 5 ticks after it for wide ones, so R-sync on wide beats
comes up to 3 ticks earlier. The detector cannot remove this spread, since
it sees only the filtered samples.

Search-back and pause
---------------------

RR history
^^^^^^^^^^

The detector keeps the last eight RR intervals, 12 bits each, all 1,000 after
reset. The average RR is their sum ``>> 3``, and

``rr166 = avg + (avg >> 1) + (avg >> 3) + (avg >> 5) + (avg >> 7)``

which is 1.664 times the average.

Candidates
^^^^^^^^^^

The detector holds at most one search-back candidate, the largest one since
the last report. A search-back candidate registered at tick n (from a noise
peak at n-1 with value v) replaces the held one when there is none or ``v``
is strictly greater than its value ``ecand``. It then stores ``ecand = v``
and takes the span maximum at tick n, after that tick's write, as its
fiducial and blank bit.

Deadlines
^^^^^^^^^

After learning, the detector always has an anchor A (48 bits), either a
reported fiducial or a virtual anchor, and a search-back stage, 0 or 1. The
elapsed time at tick n is ``n - A``. The deadlines are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Deadline, in elapsed ticks
   * - 0
     - ``min(rr166, P) + 24``
   * - 1
     - ``P + 24``

When the elapsed time reaches the deadline of the current stage (at or past
it), no detection is open after the real-time steps of the tick and no
fiducial was decided in the tick, the detector acts once:

1. If a candidate is held and its window has left the history (``T - F >
   3967``, that is, ``F - 128`` is older than the 4,096 ticks held by the
   history RAM at tick T), the candidate is dropped. The drop counter
   increments, ``search_back_drop_o`` pulses, and the tick goes on as if no
   candidate were held.
2. Else, if a candidate is held, it is reported as a search-back fiducial at
   this tick T with the search-back flag set, the late flag clear and the
   pacer flag set to its blank bit. ``search_back_count_o`` increments.
3. Else, in stage 0 with ``rr166 < P``, the stage becomes 1.
4. Else the pause has expired. The watermark becomes ``A + P``, A becomes
   ``A + P`` as a virtual anchor, the stage becomes 0, ``E = max(E, T + 1)``,
   the block entries are emptied and the signal level decays as in the
   threshold table. The candidate is not held in this case. If ``L`` is
   zero before the tick, learning restarts from its first tick (``smax``
   zero), so that the levels are learned from the record rather than left at
   the floor. This happens when every lead was out of use or flat through
   learning.

A deadline that falls while a detection is open waits until the detection is
decided, and that decision restarts the timer, so a tick holds either a
real-time decision or a search-back decision, never both.

A held candidate always lies after ``E``, which is at least ``A + 1``, and
its deadline comes at most ``P + 24`` ticks after A. With P at most 3,000 a
candidate is therefore at most 3,023 ticks old when it is used, so step 1
never happens with the clamped pause length. The drop logic is kept so that
the counter and the pulse are defined.

Watermark
---------

``watermark_o`` is zero after reset. It changes only at the end of learning
(to the last learning tick), at a reported fiducial (to F) and at a pause
expiry (to ``A + P``). No fiducial at or before the watermark is ever
reported, and the watermark never decreases. After a pause expiry the beat
tracker can close the post-RR of the beat at A, because the watermark has
passed ``A + P``.

Reset and clear
---------------

``rst_ni`` and ``clear_i`` return every register to the state given above:
learning restarts, the levels, smoother, use counters, low-pass filters and
baselines are zero, the RR history holds 1,000, the counters, watermark, ``fiducial_o`` and
``rsync_o`` are zero and no detection, candidate or R-sync pulse is pending.
A tick strobe in the same cycle as ``clear_i`` is ignored, and a tick being
processed when ``clear_i`` rises is abandoned.

Order of work in one tick
-------------------------

For reference, tick n is processed in this order, each step seeing the
results of the steps before it:

1. ``e[n]``, ``s[n]`` and ``p[n]``, then the low-pass and baseline updates.
2. Block shift and write of ``p[n]``.
3. Learning (on learning ticks nothing below runs).
4. Noise peak and search-back candidate at n-1.
5. Open detection update, or a new detection at n.
6. Real-time decision and its report.
7. Search-back deadline.
8. Armed bit (cleared on a report, else set when past learning and
   ``s[n] < THR``), levels, R-sync counter.

Verification
------------

The unit testbench (``dv/unit/qrs_detector``) drives ticks 8 cycles apart
from synthetic three-lead records made by ``scripts/make_ecg.py``. The
generator sums Gaussian P, Q, R, S and T waves with random shapes and lead
projections, adds noise, muscle bursts, baseline wander and mains
interference, passes the record through a causal second-order 0.5 Hz (or
0.05 Hz) high-pass, a 50 or 60 Hz notch and a second-order 40 Hz (or 150 Hz)
low-pass at 1 kHz, and scales 1 mV to 2^20 LSB. It can also add the ringing
of the filters after a reset (a 25 Hz oscillation decaying with a 60 ms time
constant, railed at first). Its R annotations are the ground truth.

The testbench matches each annotation to the nearest fiducial within 100
ticks and prints every miss and every false detection. Beats in the first
2,500 ticks, and in the 2,500 ticks after a clear or reset, are not scored
because the detector is learning (``qrs_cold_30bpm`` scores from tick
2,048). A fiducial is on the apex when it is
within one tick of the largest summed absolute value of the noise-free
conditioned record within 60 ticks of the annotation. Every test also checks
the cycle of each output change, strictly increasing fiducials, the
watermark promise, one R-sync pulse exactly D ticks after every timely
real-time fiducial with the programmed width, and a drop counter of zero.
``qrs_model.py`` is a tick-level model written from this page. It runs on
the same record after the simulation, and every fiducial, watermark change,
R-sync pulse and counter must match it exactly.

You run the tests with ``bash scripts/run_tests.sh dv/lists/qrs_detector.txt``.

.. list-table::
   :header-rows: 1

   * - Test
     - Record
     - Checks
   * - ``qrs_stats_*``, ``qrs_smoke``
     - 60 to 150 s each, random RR 300 to 2000 ms, premature narrow and wide
       beats, noise up to 0.05 mV, wander up to 1 mV, mains up to 0.5 mV,
       muscle bursts, both filter settings
     - sensitivity and positive predictivity at least 99.5%
   * - ``qrs_apex_narrow_*``, ``qrs_apex_wide_*``
     - fixed 30, 60, 120 and 240 bpm, D from 24 to 32
     - every beat real-time, on the apex, R-sync D ticks after it
   * - ``qrs_pause_inside``
     - beat 5 ticks inside a 1,200-tick pause length
     - detected in real time, no pause expiry
   * - ``qrs_pause_inside_weak``
     - weak beat 5 ticks inside the pause length, 1.66 RR above it
     - found by search-back, no pause expiry
   * - ``qrs_missed_short_pause``
     - weak beats, pause length 1,200 below 1.66 RR
     - found by search-back, no pause expiry
   * - ``qrs_true_pause``
     - missing beats, pause length 1,500
     - watermark reaches the beat plus the pause length, two expiries
   * - ``qrs_slow_search_back``
     - 30 bpm, eight weak beats, pause length 3,000
     - all found by search-back, drop counter zero
   * - ``qrs_cold_30bpm``
     - start from reset with the filter ringing, 30 bpm from 0.2 s, RR equal
       to the pause length, normal and wide beats alternating
     - every beat after learning real-time and on the apex, scored from
       tick 2,048, no pause expiry
   * - ``qrs_rr240``
     - RR 240 ms
     - every beat detected in real time
   * - ``qrs_broad_premature``, ``qrs_broad_240bpm``
     - 0.5 to 0.8 mV ventricular complexes with R sigma 22 to 35 ms and large
       opposite T waves, premature or every second beat at 240 bpm
     - sensitivity and positive predictivity
   * - ``qrs_lead_off``, ``qrs_lead_enable``
     - one lead railed and unusable for 40 s, or noise on a disabled lead
     - sensitivity and positive predictivity
   * - ``qrs_lead_return``
     - front end of one lead railed for 2 s before the 0.05 Hz high-pass, so
       the returning lead rings
     - sensitivity and positive predictivity
   * - ``qrs_blank``
     - blanking over the R wave of seven beats
     - those beats carry the pacer flag, no other beat does
   * - ``qrs_pacer_spikes``, ``qrs_stats_paced``
     - 5 mV, 2 ms pacing pulses 40 ms before wide beats, blanked for 22 ticks
     - every paced beat found with the pacer flag and R-sync, no other beat
       flagged
   * - ``qrs_clear``, ``qrs_reset``
     - ``clear_i`` or ``rst_ni`` in mid-record, tick strobe in the first
       cycle after
     - model match across the restart, scoring after relearning
   * - ``qrs_learn_flat``
     - every lead out of use through learning
     - learning restarts, all later beats detected
   * - ``qrs_settings_low``, ``qrs_settings_high``
     - register values below and above their clamps
     - clamped values used, as the model predicts
   * - ``qrs_settings_change``
     - every register input changed in mid-record
     - new values take effect from the next strobe
   * - ``qrs_spacing``
     - ticks 8 to 48 cycles apart at random
     - same results as the model, outputs 6 cycles after each strobe

Results of the last run, on 37 tests and 2,988 scored beats:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - statistical records (20 minutes, 1,626 beats)
     - 0 missed, 0 false, sensitivity and positive predictivity 100%
   * - all tests
     - 0 missed, 0 false, 37 of 37 pass, every run equal to the model
   * - fiducial distance from the apex, directed tests
     - at most 1 tick (wide beats at 30 bpm), else 0
   * - R-sync after the fiducial
     - exactly D ticks in every test
   * - R-sync after the annotated R wave, D = 24, 40 Hz low-pass
     - 27 to 31 ticks
   * - late beats (no R-sync), statistical records
     - 2, both wide premature beats with the 150 Hz low-pass
   * - search-back drops
     - 0

A record with twice the noise of the noisiest test (0.1 mV white noise
and 0.4 mV muscle bursts, 100 s, 147 beats) was also run outside the list.
It gave a sensitivity of 99.3% and a positive predictivity of 89.6%, with
the false detections inside the muscle bursts, so the 99.5% figures above
hold only up to the noise levels of the listed records.

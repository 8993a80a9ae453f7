QRS detector
============

The QRS detector (``rbl_qrs_detector``) finds every QRS complex on the tick
bus, reports its fiducial tick to the beat tracker, drives the R-sync pin and
keeps the beat-free watermark. Detection and timing use different signals. A
smoothed derivative energy of the conditioned samples, summed over the leads
in use, decides that a beat is present. A timing peak signal, built from the
decimator's timing branch, places the fiducial. The timing branch is a fixed
linear-phase FIR (see the decimator page), so its delay is the same for every
complex shape and every high-pass and low-pass setting. The peak signal takes
each lead's deviation from a held baseline in that lead's learned polarity
and sums the leads. The fiducial is the tick of the largest peak value near
the detection, refined to a fraction of a tick by a quadratic fit. A beat is
normally decided exactly 24 ticks after its fiducial, and R-sync rises D
ticks plus the fraction after it, so the pin has a constant latency from the
R apex at the modulator input.

All arithmetic below is on integers. ``>>`` is a logical right shift of an
unsigned value and ``>>>`` an arithmetic right shift of a signed value, which
rounds toward minus infinity. Widths are exact, and no result ever overflows
its width. Differences of tick indices are taken on the full indices.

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
   * - ``timing_valid_i``
     - in
     - logic
     - one-cycle strobe per tick from the decimator's timing branch
   * - ``timing_i``
     - in
     - ``sample_t [NumLeads-1:0]``
     - timing sample per lead, valid with ``timing_valid_i``
   * - ``timing_mains_60_i``
     - in
     - logic
     - mains setting that produced ``timing_i``, 1 for 60 Hz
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
   * - ``blank_valid_i``
     - in
     - logic
     - one-cycle strobe when a pacer blanking window opens or is extended
   * - ``blank_i``
     - in
     - ``blank_t``
     - blanking window, valid with ``blank_valid_i``
   * - ``lead_enable_i``
     - in
     - 3 bits
     - leads that software allows the detector to use
   * - ``polarity_mode_i``
     - in
     - 6 bits
     - timing polarity of lead k in bits [2k+1:2k]: 0 learned, 1 positive, 2
       negative, 3 learned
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
   * - ``learn_ticks_i``
     - in
     - 12 bits
     - learning period in ticks
   * - ``join_quiet_i``
     - in
     - 8 bits
     - quiet span S in ticks before a returning lead joins, 0 for no quiet rule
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
   * - ``late_count_o``
     - out
     - 16 bits
     - real-time fiducials reported with the late flag, saturating
   * - ``joined_o``
     - out
     - 3 bits
     - leads joined to the energy and the peak signal after the last tick

The register inputs are sampled in the cycle of each tick strobe and clamped
before use:

.. list-table::
   :header-rows: 1

   * - Input
     - Value used
   * - ``rsync_delay_i``
     - D, clamped to 25..25 (``RsyncDelayMin``, ``RsyncDelayMax``)
   * - ``rsync_width_i``
     - w, clamped to 1..191 (``RsyncWidthMax``)
   * - ``refractory_i``
     - R, clamped to at least 198 (``RefractoryFloor``)
   * - ``pause_i``
     - P, clamped to 400..3000 (``PauseMin``, ``PauseMax``)
   * - ``learn_ticks_i``
     - learning length, clamped to at least 674 (``LearnTicksMin``)
   * - ``lead_enable_i``, ``polarity_mode_i``, ``join_quiet_i``
     - used as they are

``RsyncDelayMin`` is ``ConfirmTicks + 1``. ``RsyncDelayMax`` is
``(84 - 8 - TimingTaps) / 2 - 2`` = 25, two ticks below the largest D that
keeps the latency of a perfectly placed apex under 50 ms, so that an apex
placed up to two ticks late still meets the limit (see R-sync latency). The 8
is the decimator's excision delay line of 64 CIC samples in half ticks. D is
therefore fixed at 25 for as long as the timing branch carries the 21-tap FIR.
``RsyncWidthMax`` is 191. Two rises are at least ``RefractoryFloor - (RsyncDelayMax -
RsyncDelayMin)`` = 198 ticks apart, because fiducials are at least 198 ticks
apart and D cannot change between them, so every pulse falls before
the next one rises and each beat gives its own edge.

Tick timing
-----------

Tick strobes must be at least 32 cycles apart (``MinTickSpacing``), and the
tick index must rise by exactly one from each strobe to the next. The first
strobe after reset or ``clear_i`` may carry any index. The tick index n below
is ``tick_i.index`` of the strobe, and ``c(n)`` is the cycle of that strobe.

Every output changes only in the output cycle ``u(n) = c(n) + 28``
(``OutputLatency``) of the tick n whose processing causes the change, with
two exceptions: the rising and falling edges of ``rsync_o``, which are timed
in cycles as given under R-sync, and the resets. A fiducial reported while
tick n is processed raises ``fiducial_valid_o`` in cycle ``u(n)`` for that one
cycle, with ``fiducial_o``, ``watermark_o`` and the counters updated in the
same cycle. ``rst_ni`` clears the outputs at once and ``clear_i`` in the
cycle after it is high.

Timing samples
^^^^^^^^^^^^^^

The timing sample of tick n is the timing-branch output whose newest
decimator sample is the decimator sample of tick n. It arrives on
``timing_valid_i`` before the tick bus carries tick n, because the
conditioning engine and signal quality add 121 cycles. This also holds when
the run stops in between, because the decimator finishes the timing passes
of every tick that it has put out. A ``clear_i`` in those cycles drops both
the tick and its timing sample. The detector latches
``timing_i`` and ``timing_mains_60_i`` on ``timing_valid_i`` and uses them
with the next tick strobe. ``timing_valid_i`` must be high exactly once in
the cycles after the previous tick strobe (or after reset or ``clear_i``) and
before the strobe of tick n. Assertions check both halves of this rule. The
setting latched with tick n is the mains setting ``M[n]`` of tick n (0 for
50 Hz, 1 for 60 Hz).

Per-tick signals
----------------

A lead k is in use at tick n when ``usable_i[k] & lead_enable_i[k]`` is set
at the strobe of tick n. Only a joined lead adds to the energy and to the peak
signal. A lead in use from the start of learning joins at its 255th
consecutive tick in use, and a lead that comes back into use joins by the
rules under lead join. Let ``x_k[n]`` be the 24-bit signed conditioned sample
``tick_i.sample[k]`` and ``z_k[n]`` the 24-bit signed timing sample of lead k.
Every per-lead register below is zero after reset.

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
   * - low-pass, lead joined at n or waiting under the quiet rule
     - ``f_k[n] = f_k[n-1] + x_k[n] - (f_k[n-1] >>> 3)``
     - 27 bits signed
   * - low-pass, otherwise
     - ``f_k[n] = x_k[n] << 3``
     - 27 bits signed
   * - slope ``a_k[n]``
     - ``|f_k[n] - f_k[n-2]| >> 11``
     - 16 bits unsigned
   * - energy ``e[n]``
     - sum of ``a_k[n]^2`` over the leads joined at n, or 0 when tick n is
       energy-blanked
     - 34 bits unsigned
   * - smoothed energy ``s[n]``
     - ``s[n-1] - (s[n-1] >> 4) + e[n]``
     - 38 bits unsigned

``s`` is a first-order smoother with a 16-tick time constant and a gain of
16. The low-pass follows the sample while the lead is out of use and until
it joins or starts to wait under the quiet rule, so a lead that returns from
lead-off adds no step to the energy. While the lead waits under the rule,
``a_k[n]`` is computed as for a joined lead but left out of ``e[n]``. The
low-pass runs on energy-blanked ticks as on any other.

Timing peak signal
^^^^^^^^^^^^^^^^^^

Each lead has a baseline accumulator ``b_k``, 30 bits signed, on the timing
samples. Its baseline value is ``B_k = b_k >>> 6`` (24 bits signed). The
baselines follow the samples only on ticks where no QRS complex can be in
progress. This holds at tick n when learning is still running, or when no
detection is open and ``s[n-1] < THR >> 1``, all as they stand before tick n
is processed. The bit is called ``track[n]``.

Each lead also has a polarity ``g_k``. With mode 1 in ``polarity_mode_i`` it
is +1, with mode 2 it is -1, and with mode 0 or 3 it is learned: -1 when the
lead's polarity score ``Q_k`` (below) is negative and +1 otherwise. The mode
is sampled at each tick strobe.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Width
   * - deviation ``d_k[n]``
     - ``z_k[n] - B_k``, with ``B_k`` taken before this tick's update
     - 25 bits signed
   * - lead term ``v_k[n]``
     - ``max(g_k * d_k[n], 0)``, with ``g_k`` as it stands before tick n
     - 25 bits unsigned
   * - peak signal ``p[n]``
     - 0 when tick n is timing-blanked, else the sum of ``v_k[n]`` over the
       leads joined at n
     - 27 bits unsigned
   * - baseline, lead joined and ``track[n]``
     - ``b_k = b_k + z_k[n] - (b_k >>> 6)``
     - 30 bits signed
   * - baseline, lead joined and not ``track[n]``
     - ``b_k`` unchanged
     - 30 bits signed
   * - baseline, lead not joined
     - ``b_k = z_k[n] << 6``
     - 30 bits signed

The baseline removes offset and wander with a time constant of 64 ticks and
is held from before a QRS complex until after it, so it is flat across the
complex. A lead that joins starts its baseline at its own sample, so it adds
no step to ``p``. Because each lead term keeps the lead's own polarity, an R
wave and a deep S wave of similar size cannot trade places from beat to beat,
and the largest ``p`` falls on the extreme in the learned direction. Each
lead term is clipped at zero before the sum, so a beat whose polarity differs
from the learned one in some leads (a ventricular beat, for example) loses
only those leads' terms and is still placed by the others.

Lead polarity
^^^^^^^^^^^^^

Each lead has two extreme registers ``hi_k`` and ``lo_k`` (25 bits unsigned)
and a polarity score ``Q_k`` (30 bits signed), all zero after reset. On a
tick n where lead k is joined and either ``track[n]`` is clear or tick n is a
learning tick with a learning count of at least 384 (``LearnSettleTicks``,
see learning), the extremes take the tick's deviation:
``hi_k = max(hi_k, d_k[n])`` and ``lo_k = max(lo_k, -d_k[n])``, where a
negative argument counts as 0. The extremes are therefore taken over the
ticks of each complex while the baselines are held, and over the settled
part of learning.

``Q_k`` changes as follows, always after this tick's extreme update:

.. list-table::
   :header-rows: 1

   * - Event
     - Update of ``Q_k``
   * - end of learning
     - ``Q_k = hi_k - lo_k``
   * - real-time fiducial reported (late or not), lead joined at T
     - ``Q_k = Q_k - (Q_k >>> 3) + (hi_k - lo_k)``
   * - a tick where lead k has not joined
     - ``Q_k = 0``, before the events of the tick

At the end of learning, at every report and at every pause expiry,
``hi_k`` and ``lo_k`` of every lead return to zero once ``Q_k`` has been
updated. ``Q_k`` is a leaky sum over about eight beats of how much the
positive extreme exceeds the negative one, so a lead whose R and S waves are
nearly equal keeps its polarity through single beats where noise swaps their
sizes. The new ``g_k`` takes effect from the tick after the event. Because
``Q_k`` is cleared while the lead is out, a lead that comes back from
lead-off learns its polarity again from its first beat, in case the
electrode was placed again the other way round.

Learning reads the extremes on the timing samples, whose FIR attenuates a
narrow wave more than a wide one. A lead whose narrow R is only a little
taller than a wider S at the input can therefore learn the S as its dominant
deflection, and every pulse of that lead then comes on the S wave. Where the
lead placement is known, set the lead's mode to 1 or 2 so the learning is not
used.

Blanking windows
----------------

The pacer detector sends a window on ``blank_valid_i`` whenever one opens or
is extended. ``blank_i.energy`` gives an inclusive range of tick indices in
the energy domain, and ``blank_i.timing`` an inclusive range of timing
sample indices, which are also tick indices because timing sample n is used
with tick n. The detector keeps the latest window received. The window in
force for tick n is the latest one received in a cycle before ``c(n)``. A
window received in the cycle of a strobe is in force from the next tick.
Only the latest window received before a strobe is applied, so an earlier
window received between the same two strobes has no effect of its own.
There is no window in force after reset or ``clear_i`` until the first one is
received.

Tick n is energy-blanked when it lies in the energy range of the window in
force for tick n, and timing-blanked when it lies in its timing range. An
energy-blanked tick contributes no energy, cannot open a detection and
cannot register a noise peak. A timing-blanked tick has a peak value of 0.

A window can arrive after some of its ticks were processed. While tick n is
processed, before any other step, the window in force for tick n is also
applied to everything already stored: every stored peak value of a tick in
its timing range becomes 0. This covers the delay line, the three block
entries, the open detection's candidate and its fallback. Applying the same
window on every tick changes nothing after the first time.

A tick m is marked when, while some tick n at or after m was processed, m
lay in the energy range or the timing range of the window in force for n.
The detector keeps ``since`` (16 bits, saturating at 65,535 and set to it
after reset), the number of ticks since the latest marked tick. While tick
n is processed it first becomes ``since + 1`` (saturating), and then, for
each range ``[f, l]`` of the window in force with ``f <= n``, it becomes
``min(since, n - min(l, n))``, with the difference saturated to 65,535. A
real-time beat with timing apex tick ``Ft`` decided at tick T is paced when
``since <= T - Ft + 6`` after that update, that is, when a marked tick lies
in ``Ft - 6 .. T``, which covers its fit points and its confirmation span.
A paced beat carries the pacer flag and gets no R-sync. A search-back beat
always carries the pacer flag clear.

Eligible ticks
--------------

The detector keeps an eligibility start ``E`` (zero after reset). Tick n is
eligible when learning is over and ``n >= E``, with ``E`` as it stood before
tick n was processed. ``E`` moves forward when a fiducial is reported (this
is the refractory period) and at a pause expiry. Only eligible ticks can
open a detection, hold a peak or be a candidate.

Peak span
---------

The peak signal is kept as its maximum per 16-tick block. A block holds the
ticks whose indices share every bit above bit 3. The detector keeps three
block entries: the current block and the two blocks before it. Each entry is
empty or holds a value and its tick.

At tick n, if ``n mod 16 = 0``, the entries shift by one block (the oldest is
lost and the current entry becomes empty). Then, if tick n is eligible,
``p[n]`` is written into the current entry when the entry is empty or
``p[n]`` is strictly greater than its value.

The span maximum at tick n is the largest value over the three entries, taken
after that write, and its tick. On equal values the older tick wins, so the
span maximum is the earliest largest value of the eligible ticks from
``16 * floor(n / 16) - 32`` to n. Every entry is emptied when a fiducial is
reported and at a pause expiry.

Delay line
^^^^^^^^^^

The detector also keeps ``p`` of the last 31 ticks (``RsyncDelayMax + 6``),
eligible or not, for the fit. Entries are zero after reset and ``clear_i``,
so a fit point older than the first tick after a reset reads 0.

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

A learning period normally lasts ``learn_ticks_i`` ticks (the
``LEARN_TICKS`` register, 2,560 after reset). One starts at reset, at
``clear_i`` and after a learning end that does not count (see learning
restart). After such a learning end at tick T, the first learning tick of the
new period is T + 1. Learning ticks are never eligible, and
the detector only records ``smax``, the largest ``s[n]`` over them. The first
384 learning ticks (``LearnSettleTicks``) are left out of ``smax`` in every
learning period. After a reset the decimator and conditioning filters start
from zero state and ring for a few hundred ticks, and a maximum taken over
that ringing can hold the threshold above every beat for many seconds at
30 bpm.

The settled ticks (``learn_ticks_i - 384``) must hold a whole QRS complex and
the rise of its smoothed energy, about 40 ticks after the R wave, so set
``LEARN_TICKS`` to at least 424 ticks plus the longest RR interval you
expect. The default of 2,560 covers 30 bpm (2,000 ticks) and needs no
knowledge of the rhythm, and 1,536 covers every RR interval below 1,100 ms.
The clamp of 674 is this rule at 240 bpm. A shorter setting than the rule
gives is not refused, but its levels can be learned from a P or T wave alone.
The threshold is then low enough that T waves after real complexes can be
reported as fiducials, with R-sync pulses, beat records and RR intervals of
their own, and when the QRS energy is less than about seven times the T-wave
energy this goes on for good. The learned polarity can lock onto the T wave
in the same way.

The learning count is 0 on the first learning tick. A learning tick is the
last one when its count is at least ``learn_ticks_i - 1``, with
``learn_ticks_i`` as sampled with that tick. A value written during learning
therefore applies to the running period: a value at or below the ticks
already counted ends learning on the next learning tick, and a larger value
extends the period. A value written outside learning applies to the next
learning period.

While the last learning tick is processed, the levels are set from
``smax``, the anchor becomes that tick's index as a virtual anchor, ``E``
becomes the index plus one and the watermark becomes the index minus 10
(the larger ``TimingDelay``).

A learning period counts only when it has learned levels from a lead in use.
The detector keeps an unjoined bit U for the running period. A settled
learning tick (one whose learning count is at least 384) on which no lead is
joined sets U. The joined bits are judged as for ``e[n]``, after that tick's
own joins and leaves, so a lead that joins at tick n counts as joined for
tick n and a lead that leaves at tick n does not. ``rst_ni``, ``clear_i`` and
every learning restart clear U, so U is clear on the first learning tick of
every period. The last learning tick is a settled tick and can set U itself.

A learning end does not count when either of these holds after the last
learning tick:

- ``smax < 16``, so that the learned ``NPK`` would be zero
- U is set

The tick then ends with a learning restart (see learning restart). After a
learning end that counts, learning is over until the next reset or
``clear_i``. ``NPK`` is then at least 1, and every later noise peak keeps it
there because its value v is at least 1, so L is never zero on a tick past
learning.

Noise peaks
^^^^^^^^^^^

Tick n registers a noise peak at tick n-1 with value ``v = s[n-1]`` when all
of these hold:

- ``s[n-1] > s[n-2]`` and ``s[n-1] >= s[n]``
- tick n-1 is past learning and ``n - 1 >= E``, with ``E`` as it stands
  before tick n
- tick n-1 was not energy-blanked
- no detection is open before tick n
- ``s[n-1] < THR``

A noise peak with ``v >= THR >> 1`` is also a search-back candidate.

Real-time detection
-------------------

The detector holds an armed bit, clear after reset. Any tick that is not a
learning tick and has ``s[n] < THR`` sets it for the following ticks,
including ticks inside the refractory period. A tick that reports a fiducial
clears it, whatever ``s[n]`` is on that tick, and so does a learning
restart. A wide complex whose energy
already exceeds the threshold when the refractory period ends can therefore
still open a detection.

A detection opens at tick n (the detection tick ``n0``) when no detection is
open, tick n is eligible and not energy-blanked, the detector is armed and
``s[n] >= THR``. The open detection takes the span maximum at tick n as its
candidate (value and timing apex tick ``Ft``) and sets ``epk = s[n]``.

If the span maximum is more than D ticks old at the detection tick
(``n0 - Ft > D``, with D of that tick), it is set aside as a fallback, and
the candidate becomes ``p[n0]`` and ``n0``. Such a maximum could only give a
late beat. It is often the tail of the previous T wave, and the fallback lets
the complex that follows the crossing take the candidate instead.

The span maximum is also set aside in the same way when a marked tick lies
after it, that is, when ``since < n0 - Ft`` after the update of tick ``n0``
(see blanking windows). The timing window of a pacing pulse zeroes the peak
signal from before the pulse to shortly before the apex of the paced complex,
so the span maximum at the detection is then the last tick before the window.
That tick belongs to neither the pulse nor the complex, and without this rule
it would become the fiducial whenever it is at most D ticks old.

While a detection is open, each later tick m does the following, in order:

1. ``epk`` becomes the larger of ``epk`` and ``s[m]``.
2. If ``m <= n0 + 63`` and ``p[m]`` is strictly greater than the candidate
   value, ``p[m]`` and m become the candidate.
3. If ``m - Ft >= 24`` (``ConfirmTicks``), the beat is decided at tick m.

Step 3 is also tried at the detection tick itself. The decision tick is
therefore ``max(Ft + 24, n0)``, so a normal decision falls exactly 24 ticks
after the timing apex tick, and the detection is closed by the decision.

A decision at tick T reports the candidate, or the fallback when there is one
and its value is at least the candidate's. The value compared is the stored
one, after any zeroing by a blanking window.

Reporting a fiducial
^^^^^^^^^^^^^^^^^^^^

The detector works internally on timing apex ticks ``Ft``, which are tick
indices of the timing samples. The reported fiducial tick maps the apex back
onto the time base of the decimator samples and of the conditioned samples:

``F = Ft - TimingDelay[M[T]]``

where ``TimingDelay`` (``rtl/rbl_pkg.sv``, 10 ticks at both mains settings)
is the group delay of the timing branch and ``M[T]`` the mains setting of the
reporting tick T. The conditioning chain adds its own phase delay of a few
ticks, which the beat window absorbs.

A real-time or search-back fiducial with apex tick ``Ft`` reported at tick T
does all of this:

- ``fiducial_o`` takes F, the fraction and the flags, and
  ``fiducial_valid_o`` strobes.
- The watermark becomes F.
- If the anchor was a fiducial (not virtual), the RR interval
  ``Ft - anchor``, saturated to 4,095, enters the RR history.
- The anchor becomes ``Ft`` (a fiducial anchor), and the search-back stage
  returns to 0.
- ``E = max(Ft + R, T + 1)``.
- The block entries, the search-back candidate and the armed bit are
  cleared.
- The signal level is updated as in the threshold table, and a real-time
  report updates the polarity scores.

Fiducials are therefore reported in strictly increasing tick order, at most
one per tick, and two fiducials are always at least R ticks apart.

The flags of a real-time fiducial are:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``late``
     - ``T - Ft > D - 1``, with D of tick T
   * - ``pacer``
     - the beat is paced (see blanking windows)
   * - ``settling``
     - the beat falls in a settling span (see mains setting change)
   * - ``search_back``
     - 0
   * - ``fraction``
     - the sub-tick fraction when the beat is not late, else 0

A real-time beat that is not late, not paced and not settling gets an R-sync
pulse. A search-back fiducial carries ``search_back`` set and every other
flag and the fraction zero, and gets no pulse.

Late beats
^^^^^^^^^^

A late beat is a defect of the detector, because the detector must decide
every real-time beat before its pulse is due. ``late_count_o`` counts the
real-time fiducials reported with ``late`` set, whatever their ``pacer`` and
``settling`` flags. It is 16 bits wide, saturates at 65,535 and increments in
the output cycle of the report, together with ``fiducial_valid_o``. A
fiducial decided at tick T with apex tick ``Ft`` therefore counts when
``T - Ft > D - 1``, with D of tick T, including a decision that reports the
fallback. Search-back fiducials never count, because their ``late`` flag is
zero.

Paced and settling beats are counted too. They get no pulse for reasons of
their own, but the lateness of a decision does not depend on them, and the
paced beats are the broad complexes that are the most likely to be decided
late. Leaving them out would hide exactly the defect that the counter is
there to show. The flags in the beat record tell you which late beats were
also paced or settling.

``rst_ni`` and ``clear_i`` set the counter to zero. A learning restart, a
pause expiry and a register change leave it. The specification's target is
that no record listed under verification gives a late real-time fiducial,
except ``qrs_late_count``, which is built to produce them. The benches take
the late beats from the fiducial stream, so a clear in the middle of a record
does not hide one.

Sub-tick fraction
-----------------

The fraction places the apex of the peak signal between ticks. It is a
least-squares quadratic fit over the 13 ticks ``Ft - 6`` to ``Ft + 6``
(``FitPoints``), computed when a beat that is not late is decided, from the
delay line as it stands after the processing of tick T. With ``y[t] =
p[Ft + t]`` for t from -6 to 6, the slope and curvature sums are

``S1 = sum of t * y[t]`` (34 bits signed)

``S2 = sum of (t * t - 14) * y[t]`` (36 bits signed)

The fitted apex lies ``5.5 * S1 / (-S2)`` ticks after ``Ft``, which is
``45,056 * S1 / (-S2)`` clock cycles. The fraction ``phi`` (``fraction_t``,
13 bits signed) is computed from the magnitudes:

1. If ``S2 >= 0`` (no maximum inside the fit), ``phi = 0``.
2. Else let ``N = 11 * |S1|`` and ``Dn = -S2``. If ``N >= Dn``, the apex is
   half a tick or more from ``Ft`` and ``q = 4096``.
3. Else ``q = floor(4096 * N / Dn)``, which lies in 0..4095.
4. ``phi = min(q, 4095)`` when ``S1 >= 0`` and ``phi = -q`` when ``S1 < 0``.

``phi`` therefore lies in -4096..4095 cycles, so the fit can move the apex at
most half a tick either way. The quotient is formed by a restoring
shift-subtract divider, one quotient bit per cycle, which gives exactly the
truncated value in step 3. Thirteen points keep the error from noise on a
narrow complex (1 mV, sigma 8 ms, 10 uV rms) near 0.03 tick rms, and on the
timing branch, whose FIR already widens every complex by 10 ms, the fit's
own bias stays below 0.02 tick for R waves of sigma 7 ms and wider.

R-sync
------

The pin is driven by rise and fall events. An event at tick k with offset o
(0..8191) happens in cycle ``min(u(k) + o, u(k + 1))``: o cycles after the
output cycle of tick k, or at the output cycle of tick k + 1 if that comes
first. ``rsync_o`` reads 1 from the cycle of a rise event and 0 from the
cycle of a fall event. With ticks 8,192 cycles apart the first term always
applies, so the offset is exact. With the fast tick spacing of the unit testbench the event
falls on tick k + 1.

A real-time beat that gets a pulse, decided at tick T with apex tick ``Ft``
and fraction ``phi``, schedules a rise event at tick ``Ft + D - 1`` with
``o = 4096 + phi``, D taken at tick T. Because the beat is not late, that
tick is T or later. In real time the rise therefore comes exactly

``c(Ft) + 8192 * (D - 1) + 28 + 4096 + phi``

cycles after the cycle origin ``c(Ft)``, the strobe of the apex tick. The
pulse rises D ticks minus half a tick plus the fraction after the fitted
apex, that is, a fixed ``8192 * D - 4068`` cycles after
``c(Ft) + phi``. The half tick keeps the offset of the whole fraction range
inside one tick, so the pulse is never due before the decision.

The rise event sets ``rsync_o`` and schedules a fall event at tick
``Ft + D - 1 + w`` with the same offset, where w is the clamped
``rsync_width_i`` at the strobe of tick ``Ft + D - 1``. The fall event
clears ``rsync_o``. The pulse thus covers exactly w ticks. A rise event
cancels any fall event still pending, so a pulse that starts while another
one is high stretches it. A fall event that has already happened is not
undone. In a cycle with both a rise and a fall event, the rise wins.

R-sync latency
^^^^^^^^^^^^^^

The tick strobe of the detector comes 121 cycles after the decimator's
``sample_valid_o`` (120 in the conditioning engine, 1 in signal quality),
and a feature at the modulator input reaches ``sample_valid_o`` 105,216
cycles later, 32,768 of them in the excision delay line (see the decimator
page). The timing branch adds its group
delay G = (``TimingTaps`` - 1) / 2 = 10 ticks, so the latency from the R apex
at the modulator input to the rising edge of ``rsync_o`` is

``109,461 + 8192 * (G + D - 1)`` cycles, or 13.362 ms + (G + D - 1) ms.

.. list-table::
   :header-rows: 1

   * - Mains setting
     - Timing delay G
     - Latency at D = 25 (reset, the only value)
   * - 50 Hz
     - 10 ticks
     - 47.36 ms
   * - 60 Hz
     - 10 ticks
     - 47.36 ms

The latency does not depend on the high-pass or low-pass setting or on the
heart rate. It is exact for a symmetric complex. Three effects move the fitted
apex from the R apex of other shapes, and they are limitations of this
design:

- The timing FIR averages about 20 ms of input, so an S, q or notch within
  20 ms of the R pulls the apex toward or away from itself. With noise-free
  Gaussian waves, an S of 0.95 times the R 20 ms later moves it 2.4 ticks
  early, a q of 0.5 times the R 18 ms before moves it 1 tick late, and a
  notched R by up to 6 ticks.
- The 13-point fit reads only the top of the complex. On a wide complex
  (sigma 40 ms) noise moves the largest sample by several ticks, and the
  half-tick fraction cannot bring it back: 10 uV rms of noise gives about
  0.5 tick rms and 4.5 ticks peak to peak.
- The held baseline removes the offset of baseline wander but not its slope,
  so 0.5 mV of wander at 0.3 Hz moves the apex of a wide complex by up to
  1.6 ticks either way.

For narrow complexes without a large neighbouring wave the apex error stays
within about 0.3 tick peak to peak at 10 uV rms of noise. The measurement
tests in the verification section report the spread on mixed records.

Mains setting change
--------------------

When ``M[n]`` differs from ``M[n-1]``, tick n is a mains change tick. The
first tick after reset or ``clear_i`` is not one. Every timing sample is the
output of exactly one coefficient set, the one of its own tick, so only a fit
whose points straddle the change mixes the two sets. The detector counts the
ticks since the latest change in an 8-bit counter that saturates at 255 and
starts saturated after reset: it is 0 on a change tick and otherwise rises by
one per tick. A real-time beat decided at tick T with apex tick ``Ft`` is
settling when that counter K at T satisfies ``T - Ft - 6 <= K <= T - Ft + 5``,
that is, when the latest change C lies in ``Ft - 5 .. Ft + 6``. The settling
span of a change therefore covers the beats whose apex tick lies in ``C - 6 ..
C + 5``. A settling beat carries the settling flag and gets no R-sync.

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
and takes the tick of the span maximum at tick n, after that tick's write, as
its apex tick.

Deadlines
^^^^^^^^^

After learning, the detector always has an anchor A (a timing apex tick),
either a reported fiducial or a virtual anchor, and a search-back stage, 0 or
1. The elapsed time at tick n is ``n - A``. The deadlines are:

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

1. If a candidate is held and its window has left the history (``T - Ft >
   3967``), the candidate is dropped. The drop counter increments,
   ``search_back_drop_o`` pulses, and the tick goes on as if no candidate
   were held.
2. Else, if a candidate is held, it is reported as a search-back fiducial at
   this tick T. ``search_back_count_o`` increments.
3. Else, in stage 0 with ``rr166 < P``, the stage becomes 1.
4. Else the pause has expired. The watermark becomes
   ``A + P - TimingDelay[M[T]]``, A becomes ``A + P`` as a virtual anchor,
   the stage becomes 0, ``E = max(E, T + 1)``, the block entries are emptied,
   the extremes return to zero and the signal level decays as in the
   threshold table. The candidate is not held in this case.

A deadline that falls while a detection is open waits until the detection is
decided, and that decision restarts the timer, so a tick holds either a
real-time decision or a search-back decision, never both.

A held candidate always lies after ``E``, which is at least ``A + 1``, and
its deadline comes at most ``P + 24`` ticks after A. With P at most 3,000 a
candidate is therefore at most 3,023 ticks old when it is used, so step 1
never happens with the clamped pause length. The drop logic is kept so that
the counter and the pulse are defined.

Learning restart
^^^^^^^^^^^^^^^^

A learning restart happens at the last learning tick T of a period that does
not count (see learning). It puts the detection state back where ``rst_ni``
and ``clear_i`` put it, and keeps the signal path, the history and the
outputs. Tick T is processed in full as the last learning tick, including the
end of learning and step 9 of the order of work, and the restart is the last
step of the tick. Tick T + 1 is the first learning tick of the new period,
with a learning count of 0. The restart sets the following state:

.. list-table::
   :header-rows: 1

   * - State
     - Value for tick T + 1
   * - learning count and ``smax``
     - 0, learning
   * - unjoined bit U
     - clear
   * - ``SPK`` and ``NPK``
     - 0
   * - armed bit
     - clear
   * - open detection, candidate, fallback and ``epk``
     - none, all zero
   * - block entries
     - empty
   * - extremes ``hi_k`` and ``lo_k``
     - 0
   * - search-back candidate and stage
     - none, stage 0

These registers keep their values, or the values that the end of learning
gave them in tick T:

.. list-table::
   :header-rows: 1

   * - State
     - Value for tick T + 1
   * - anchor, ``E`` and watermark
     - as set by the end of learning in tick T (T as a virtual anchor,
       T + 1 and T - 10). The next end of learning sets all three again.
   * - RR history
     - kept
   * - ``search_back_count_o``, ``search_back_drop_count_o``,
       ``late_count_o``, ``fiducial_o``
     - kept
   * - low-pass filters and their two-tick history, ``s`` and its last two
       values, baselines, polarity scores ``Q_k``
     - kept. ``Q_k`` holds the scores that the end of learning set from the
       extremes in tick T, and the next end of learning sets them again.
   * - use counts, quiet counts and joined bits
     - kept
   * - latched timing sample, window in force, ``since``, mains change
       counter, peak delay line and the previous tick's blanking
     - kept
   * - register settings sampled with tick T
     - kept until the next strobe

No fit and no R-sync event can be pending at a restart, so the restart leaves
the fit and ``rsync_o`` alone. A restart comes only at the end of a learning
period, and learning ticks never decide a beat. A period lasts at least 674
ticks (``LearnTicksMin``), far longer than the fit and than the 215 ticks
(``RsyncDelayMax - 1 + RsyncWidthMax``) from an apex tick to the fall event
of its pulse. No beat has been decided since the last reset or ``clear_i``
either, because learning starts only there and at a restart. Assertions check that the fit
is idle and ``rsync_o`` low at every end of learning, that the armed bit is
clear and no detection open on the first learning tick after every restart,
that U is clear on every tick whose learning count is below 384 and on every
tick past learning, and that L is never zero on a tick past learning.

Because the armed bit is clear when the restarted learning ends, the first
tick past learning cannot open a detection, as after a reset. The detector
arms on the first tick past learning with ``s[n] < THR``, so a complex whose
smoothed energy is already above the threshold at the end of learning is not
detected in real time.

Watermark
---------

``watermark_o`` is zero after reset. It changes only at the end of learning,
at a reported fiducial (to F) and at a pause expiry, to the values given
above. No fiducial at or before the watermark is ever reported, and the
watermark never decreases. After a pause expiry the beat tracker can close
the post-RR of the beat at A, because the watermark has passed its reported
tick plus P. Every end of learning sets it to T - 10, also when learning
restarts, so with every lead out of use it rises by the learning length once
per period.

Lead join
---------

Each lead has a use count ``c_k`` (12 bits), a quiet count ``q_k`` (8 bits)
and a joined bit. ``c_k`` counts the consecutive ticks in use, saturates at
4,095 (``JoinWaitTicks``) and returns to zero on a tick out of use. A tick
out of use also clears ``q_k`` and the joined bit. A joined lead stays joined
for as long as it stays in use. ``q_k`` matters only before the lead joins and
is cleared on the tick after the join.

The quiet rule applies to lead k at tick n when all of these hold, each as it
stands before tick n:

- S (``join_quiet_i``) is not zero
- tick n is not a learning tick
- at least one other lead is joined

A lead waits under the rule at tick n when it is in use, has not joined before
the tick and the rule applies to it. On each tick where lead k is in use and
has not joined before the tick, ``q_k`` is updated as follows, with
``a_k[n]`` of tick n as defined under energy and ``THR`` as it stands before
tick n:

.. list-table::
   :header-rows: 1

   * - Condition at tick n, first that holds
     - New ``q_k``
   * - the quiet rule does not apply to lead k
     - 0
   * - tick n is energy-blanked
     - unchanged
   * - ``a_k[n]^2 <= THR >> 5`` (``JoinQuietShift``)
     - ``q_k + 1``, saturating at 255
   * - otherwise
     - 0

A lead in use that has not joined before tick n joins at tick n when ``c_k``,
including tick n, is at least 255 (``JoinTicks``) and either of these holds:

- the quiet rule does not apply to the lead at tick n
- ``track[n]`` holds, ticks n and n - 1 are neither energy-blanked nor
  timing-blanked, and either ``q_k`` after the update of tick n is at least S
  or ``c_k`` is 4,095

Because learning is over whenever the rule applies, ``track[n]`` here means
that no detection is open before tick n and ``s[n-1] < THR >> 1``. Each tick
counts as blanked by the window in force for it, so a window that arrives
after a tick it covers does not hold back a join on that tick. There is no
tick n - 1 after reset or ``clear_i``, and the first tick counts as if its
previous tick were not blanked.

The lead counts as joined for the whole of tick n, so ``e[n]`` and ``p[n]``
include it, and ``joined_o`` shows the new bit in the output cycle of tick n.

The use count keeps a returning lead out while the signal quality unit
schedules the restore of its conditioning chain, which happens 22 ticks after
the lead is usable again (see the signal quality page), and while the 21-tap
timing FIR still holds decimator samples from before the lead came back. With
n the first tick in use, the last decimator sample that can hold flagged
input is that of tick n + 21, and it leaves the timing FIR after tick n + 41.
The earliest join on the count, at tick n + 254, therefore comes after both.
The quiet rule is added to the use count rather than put in its place. The count
still sets the earliest join where no levels exist to compare with, it
covers the timing branch, which is not restored, and it keeps the join of a
lead in use from the start on the tick where it always was.

The quiet rule makes the lead show that it has settled before it joins. A
lead whose ``a_k^2`` stayed at ``THR >> 5`` would raise ``s`` to at most
half the threshold by itself, because the smoother has a gain of 16, so it
could not open a detection on its own. The noise and T waves of a settled
lead lie well below this level and its QRS complexes well above it, so
``q_k`` restarts at each complex of the lead and grows between complexes. S
must therefore stay shorter than the quiet gap between complexes at the
fastest rate. The reset value of 64 ticks (``JOIN_QUIET``) spans three mains
periods and four time constants of the smoother, and it leaves room between
broad complexes at 240 bpm. The restore itself is a step of the conditioned
sample, so in practice ``q_k`` starts to grow a few tens of ticks after the
restore.

The rule protects the detection that the other leads already give. While no
other lead is joined, the detector sees no energy at all, and a lead that
waited for a quiet span would leave it blind for up to 4 s, long enough for
pause expiries and missed beats. Such a lead therefore joins on its use count
alone, as before. When two
or more leads come back together with no lead joined, the leads that first
reach 255 ticks in use join on their counts, and the others then wait under
the rule.

Under the rule a lead joins only where the detector's own test says that no
complex is in progress, so it does not enter the peak signal in the middle of
a complex and its baseline does not start on an upstroke. It also does not
join on a blanked tick or the tick after one. Its baseline then starts from a
timing sample that no pacer window covers, and the energy-blanked ticks, whose
slope may carry a pacer pulse, hold ``q_k`` without adding to it. The limit
of 4,095 on ``c_k`` bounds the wait. A lead that never finds a quiet span, for
example because the levels were learned from noise alone and lie below the
lead's own noise, still joins at the first tick allowed by the other
conditions once ``c_k`` is 4,095, about 3.8 s after it reached 255.

The rule does not apply while learning, because no levels exist yet, and a
lead then joins on its use count alone. L is zero only during learning,
because a period that learns no levels or has a settled tick without a joined
lead ends with a learning restart, and past learning L is at least 1 (see
learning). A lead in use from reset or ``clear_i`` therefore joins at its 255th
tick, inside the first learning period of at least 674 ticks, with the same
low-pass values as before, and a record in which every lead stays in use
from the start gives exactly the same results as before. A lead that comes
back during learning joins on its use count, and when learning ends before
that count reaches 255, the rule applies from the first tick past learning,
with ``q_k`` starting from zero there. A learning restart leaves
joined leads joined. Each lead has its own counts, so two leads that come back
together join independently, each when its own condition holds.

Reset and clear
---------------

``rst_ni`` and ``clear_i`` return every register to the state given above:
learning restarts, the levels, smoother, use counts, quiet counts, joined
bits, low-pass filters, baselines, extremes, polarity scores and delay line
are zero, the RR history holds 1,000, no window is held, ``since`` and the
mains change counter are saturated, the counters, watermark, ``fiducial_o``
and ``rsync_o`` are zero and no detection, candidate, fit, R-sync event or
latched timing sample is pending. A tick strobe or timing strobe in the same
cycle as ``clear_i`` is ignored, and a tick being processed when ``clear_i``
rises is abandoned.

A learning restart returns only the detection state and keeps the rest (see
learning restart).

Order of work in one tick
-------------------------

Tick n is processed in this order, each step seeing the results of the steps
before it:

1. Zeroing of stored peak values by the window in force, and the ``since``
   and mains change counters.
2. The low-pass ``f_k[n]`` and slope ``a_k[n]`` of every lead, then use
   counts, quiet counts and joins, then ``e[n]``, ``s[n]``, ``d_k[n]`` and
   ``p[n]``, then the baseline and extreme updates.
3. Block shift and write of ``p[n]``, and ``p[n]`` into the delay line.
4. Learning (on learning ticks nothing below runs, except the end of
   learning and the learning restart).
5. Noise peak and search-back candidate at n-1.
6. Open detection update, or a new detection at n.
7. Real-time decision, its fit and its report.
8. Search-back deadline.
9. Armed bit (cleared on a report, else set when past learning and
   ``s[n] < THR``), levels, polarity scores, R-sync events of tick n.
10. Learning restart, at a learning end that does not count.

Structure
---------

The detector is built from seven child modules. ``rbl_qrs_detector`` itself
contains only their instances, the wires between them, the lead selection
(``usable_i & lead_enable_i``) and the checks of the tick strobe spacing and
index step, whose helper flops synthesis drops. Every synthesized register
of the detector is inside a child, and a layout of the detector child by
child leaves out only the three gates of the lead selection.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``rbl_qrs_timing``
     - latched timing samples, blanking windows, ``since`` and mains change
       counters, peak delay line
   * - ``rbl_qrs_front``
     - low-pass, slope, energy and smoother, baselines, extremes, polarity
       scores and the timing peak signal, with ``rbl_qrs_join`` for the lead
       join
   * - ``rbl_qrs_decision``
     - tick capture and clamped settings, learning, signal and noise levels,
       thresholds, armed bit, noise peaks, open detection, real-time decision,
       report flags and watermark
   * - ``rbl_qrs_span``
     - peak span of three 16-tick blocks
   * - ``rbl_qrs_search``
     - search-back candidate, RR history, deadlines and pause expiry
   * - ``rbl_qrs_fit``
     - sub-tick fit of the apex
   * - ``rbl_qrs_output``
     - output cycle, counters and watermark output, with ``rbl_qrs_rsync``
       for the R-sync pulse

Every parameter of a child defaults to the value that the detector passes, so
a child synthesized alone is the one in the design. The types that the detector
and its children share on their ports (the register settings, the event
counters and the lead index) are defined in ``rbl_qrs_pkg``.

Verification
------------

The unit testbench (``dv/unit/qrs_detector``) drives synthetic three-lead
records made by ``scripts/make_ecg.py``. The generator sums Gaussian P, Q, R,
S and T waves with random shapes and lead projections, adds noise, muscle
bursts, baseline wander and mains interference, and scales 1 mV to 2^20 LSB.
It gives the detector two signals from the same input. The conditioned
samples pass a causal second-order 0.5 Hz (or 0.05 Hz) high-pass, a 50 or
60 Hz notch and a second-order 40 Hz (or 150 Hz) low-pass at 1 kHz. The
timing samples pass the timing FIR of the decimator page, with the
coefficients that ``scripts/design_fir.py`` designs, switched per tick with
the mains setting. The generator also gives the blanking windows that the
pacer detector would send and the tick before which each one arrives. Its R
annotations, and the apex of the noise-free input summed over the leads in
each lead's R polarity, are the ground truth.

The records are on the time base of the decimator output, and the kernel
centre of the decimator sample of tick n lies among the CIC samples of tick
n - 8. A pulse that starts at tick s of a record is therefore stamped with the
mark tick s - 8, and with the reset ``PACER_BLANK`` of 24 ticks its window
covers ticks s - 5 to s + 18 in the energy domain and s - 5 to s + 38 in the
timing domain. Windows are merged
by the rules of the pacer detector page. You must keep this geometry when you
add pacing tests, because a window that starts too close to the pulse leaves
the tick before it in the span within D ticks of the detection, and that tick
then becomes the fiducial of the paced beat.

A pulse is 5 mV on every lead for two ticks unless a test gives its height and
width, and it can have an exponential recharge tail of the opposite sign that
carries its charge back. The generator's notch has a quality factor of 30
unless a test sets 10, the value of the conditioning engine, which rings three
times larger and a third as long after a pulse.

Each tick starts with the window that arrives before it, then the timing
sample 3 cycles before the strobe. Ticks are 32 cycles apart unless a test
says otherwise. In the latency tests the ticks around every expected R-sync
rise are 8,192 cycles apart, as in the block, so the rising edge of
``rsync_o`` lands on its real cycle. The latency of a beat is the cycle of
that edge, on a grid of 8,192 cycles per tick, minus the input apex, plus
the 105,337 cycles from the modulator input to the detector's strobe (see
R-sync latency). Every test with ``+measure_latency`` fails a pulsed beat
whose latency reaches 50 ms and a spread of more than 8,192 cycles, each with
its own message, and prints the smallest and largest latency.

The testbench matches each annotation to the nearest fiducial within 100
ticks and prints every miss and every false detection. Beats in the learning
period after a reset, a clear or a restart of learning, and in the 40 ticks
after it, are not scored. A fiducial is on the apex when it is
within one tick of the input apex. Every test also checks the cycle of each
output change, strictly increasing fiducials, the watermark promise, the
flags of search-back fiducials, a rising edge of ``rsync_o`` in the cycle
that the R-sync rules give for every pulsed beat, and a drop counter of
zero. ``qrs_model.py`` is a tick-level model written from this page. It runs
on the same record after the simulation, with the cycle of every strobe, and
every fiducial with its flags and fraction, every watermark change, every
edge of ``rsync_o`` and the counters must match it exactly. The counters
compared include ``late_count_o``, and the joined bits are compared after
every tick.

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
     - fixed 30, 60, 120 and 240 bpm, D from 24 to 32 before the clamp
     - every beat real-time and on the apex, latency below 50 ms for every
       pulsed beat, spread at most 8,192 cycles
   * - ``qrs_apex_mix_30bpm`` to ``qrs_apex_mix_240bpm``
     - narrow, wide, broad ventricular and biphasic (S 0.9 to 0.97 of the R,
       20 ms later) complexes in turn, one lead sign pattern, 0.02 mV noise,
       0.6 mV wander, 0.2 mV mains at 50 or 60 Hz, one record with the
       0.05 Hz high-pass and 150 Hz low-pass
     - latency below 50 ms for every pulsed beat, spread at most 8,192 cycles
   * - ``qrs_apex_narrow_low_noise``
     - narrow complexes only, 0.01 mV noise, wander and mains
     - latency and spread as above, every beat on the apex
   * - ``qrs_apex_min_delay``
     - D of 0, clamped to 25
     - every pulsed beat rises on time, none late
   * - ``qrs_mains_change``
     - mains setting switched 2 ticks before one beat's timing apex, and back
       17 ticks before another's
     - exactly one settling beat, the others pulsed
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
   * - ``qrs_cold_30bpm``, ``qrs_clean_30bpm``
     - start from reset at 30 bpm from 0.2 s, normal and wide beats
       alternating, with the filter ringing or clean and small
     - every beat after learning real-time and on the apex, no T wave
       detected, no pause expiry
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
   * - ``qrs_learn_flat``
     - every lead out of use through learning
     - all later beats detected
   * - ``qrs_learn_restart``
     - every lead out of use for 6 s, longer than the pause length
     - every period without a joined lead restarts learning at its end,
       four learning periods end and no pause expires, all beats after the
       fourth detected
   * - ``qrs_learn_restart_armed``
     - every lead out of use for 1.1 s, learning length 674 and pause
       length 400, so the periods that end at ticks 1,673 and 2,347 restart
       learning. One complex lies in the settled part of the period that
       ends at tick 3,021 and the next, 235 ms later, has its R wave 21
       ticks before that end
     - no fiducial and no R-sync pulse for the complex under way at the
       end, the beats after it detected in real time, as the model gives
   * - ``qrs_learn_attach``
     - every lead out of use from the first tick to tick 749, learning
       length 674 and pause length 400, beats every 250 ms with R waves at
       ticks 1,262 to 2,012
     - learning ends at ticks 673 and 1,347, every fiducial within 3 ticks
       of an input apex and every R-sync rise within 4 ticks of the rise
       that an input apex gives under the R-sync rules, every beat after
       tick 1,347 detected
   * - ``qrs_learn_attach_flat``
     - every lead in use but flat through learning after the filters ring,
       beats every 250 ms from tick 1,850
     - learning ends at ticks 673, 1,347 and 2,021, fiducials and rises as
       above, every beat after tick 2,021 detected
   * - ``qrs_learn_attach_off``
     - every lead out of use for the whole record
     - learning ends every 674 ticks, no fiducial and no pause expiry
   * - ``qrs_blank``
     - windows over the R wave of seven beats, arriving before them
     - those beats paced, no other beat
   * - ``qrs_blank_late``
     - windows over the R wave of four beats, arriving 6 ticks after their
       first tick
     - those beats paced, the stored peaks zeroed as in the model
   * - ``qrs_pacer_spikes``, ``qrs_stats_paced``
     - 5 mV, 2 ms pacing pulses 40 ms before wide beats, windows open
       before the pulse
     - every beat found, paced beats pulsed and without the pacer flag,
       because the window ends before their fit points
   * - ``qrs_blank_refractory``
     - pulses 120 ms after five native R waves
     - no false detection, no beat paced
   * - ``qrs_blank_on_r``
     - pulses 10 ms after four native R waves
     - those beats paced and without R-sync
   * - ``qrs_pacer_diastole``, ``qrs_pacer_large_diastole``
     - 5 mV or 40 mV, 2 ms pulses without capture 500 ms after 15 native R
       waves, notch quality factor 10
     - no false detection, no beat missed
   * - ``qrs_pacer_tail_on_t``
     - 40 mV, 1 ms pulses with a 4 ms recharge tail on the T waves of 15
       beats, notch quality factor 10
     - no false detection, no beat missed
   * - ``qrs_pacer_short_diastole``, ``qrs_pacer_tail_diastole``
     - 40 mV, 0.1 ms pulses, or 20 mV, 0.5 ms pulses with an 8 ms recharge
       tail, 500 or 450 ms after every second R wave, notch quality factor 10
     - no false detection, no beat missed
   * - ``qrs_pacer_on_t_wave``
     - 5 mV, 2 ms pulses 250 ms after every second R wave, notch quality
       factor 10
     - no false detection, no beat missed
   * - ``qrs_pacer_learning``
     - 20 mV, 1 ms pulses with a 4 ms tail 500 ms after every R wave from the
       start of learning, notch quality factor 10
     - no false detection, no beat missed after learning
   * - ``qrs_pacer_wide_large``
     - 40 mV, 1 ms pulses with a 4 ms tail 40 ms before every second beat,
       which is wide, D of 29, notch quality factor 10
     - every beat found, paced beats pulsed and without the pacer flag
   * - ``qrs_pacer_dual_chamber``
     - every beat paced and wide, 10 mV, 0.5 ms pulses with a 4 ms tail 190
       and 40 ms before each R wave, 60 Hz mains, notch quality factor 10
     - every beat found, pulsed and without the pacer flag
   * - ``qrs_pacer_no_capture``
     - 10 mV, 1 ms pulses with a 4 ms tail before every third beat, which
       is wide, every third pulse without a complex after it, notch quality
       factor 10
     - no false detection, no beat missed
   * - ``qrs_pacer_weak_paced``
     - narrow biphasic beats, every third beat a wide paced complex at half
       size after a 5 mV, 2 ms pulse, notch quality factor 10
     - sensitivity and positive predictivity
   * - ``qrs_pacer_mixed``
     - 150 s of narrow biphasic beats with premature beats, noise, wander,
       mains and muscle bursts. Every third beat is a half-size paced wide
       complex, every fifth pulse fails to capture, and 15 % of the cycles
       carry a pulse without capture at a random point. Each pulse is 5 to
       40 mV of either sign, 0.1 to 2 ms wide, with a tail of 0 to 8 ms or
       none
     - sensitivity and positive predictivity
   * - ``qrs_pacer_clear``
     - 20 mV, 1 ms pulses with a 4 ms tail 450 ms after every R wave,
       ``clear_i`` 40 ticks after the end of a timing window
     - model match across the restart, no false detection, scoring after
       relearning
   * - ``qrs_pacer_lead_off``
     - 90 s with premature beats, every third beat paced and wide, pulses
       without capture in 20 % of the cycles and one lead railed and
       unusable for 20 s
     - sensitivity and positive predictivity
   * - ``qrs_pacer_full_scale_diastole``, ``qrs_pacer_full_scale_60hz``
     - 72 mV, 2 ms pulses 500 ms after every second R wave, 0.2 mV of 50 Hz
       or 0.5 mV of 60 Hz mains, notch quality factor 10
     - no false detection, no beat missed
   * - ``qrs_pacer_full_scale_tail``
     - 72 mV, 2 ms pulses with an 8 ms recharge tail 250 ms after every
       second R wave, notch quality factor 10
     - no false detection, no beat missed
   * - ``qrs_pacer_negative_tail``
     - -40 mV, 1 ms pulses with a 4 ms tail 250 ms after every second R
       wave, 0.3 mV of 60 Hz mains, notch quality factor 10
     - no false detection, no beat missed
   * - ``qrs_energy_spread``
     - every third complex broad ventricular at 0.35 of its usual size, RR
       500 to 650 ms
     - sensitivity and positive predictivity
   * - ``qrs_polarity_mode``
     - polarity forced on every lead
     - sensitivity, positive predictivity and the model
   * - ``qrs_clear``, ``qrs_reset``
     - ``clear_i`` or ``rst_ni`` in mid-record, timing sample and strobe in
       the cycles after
     - model match across the restart, scoring after relearning
   * - ``qrs_settings_low``, ``qrs_settings_high``
     - register values below and above their clamps
     - clamped values used, as the model predicts
   * - ``qrs_settings_change``
     - every register input changed in mid-record
     - new values take effect from the next strobe
   * - ``qrs_spacing``
     - ticks 32 to 72 cycles apart at random
     - same results as the model, outputs 28 cycles after each strobe

The lead join and the late counter have the tests below. Each one also
checks every output against the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Record
     - Checks
   * - ``qrs_join_quiet``, ``qrs_join_quiet_off``
     - one lead railed for 200 ms after learning and back with its notch
       ringing (quality factor 10, 0.5 mV of mains), run with S of 64 and of 0
     - with 64 the lead joins at the first tick that the quiet rule allows
       and there is no false detection, with 0 it joins at ``c_k`` = 255
   * - ``qrs_join_learning``
     - a lead back 400 ticks and 100 ticks before the end of learning
     - the first joins on its use count inside learning, the second under the
       quiet rule after it
   * - ``qrs_join_blank``
     - a lead back while pacing pulses open windows every 300 ms
     - ``q_k`` held on energy-blanked ticks, no join on a blanked tick or
       on the tick after one
   * - ``qrs_join_open``
     - a lead whose join falls due while a detection is open
     - the join waits for the first tick with no open detection and
       ``s[n-1] < THR >> 1``
   * - ``qrs_join_timeout``
     - levels learned from noise alone, then, with the other leads joined, a
       lead back with noise above ``THR >> 5``
     - the lead joins when ``c_k`` reaches 4,095
   * - ``qrs_join_240bpm``
     - broad ventricular complexes at 240 bpm, one lead back
     - the lead joins on a quiet span, before ``c_k`` reaches 4,095
   * - ``qrs_join_two_leads``
     - two leads back 10 ticks apart
     - independent joins as the model gives them
   * - ``qrs_join_all_noisy``
     - all three leads back together with noise above ``THR >> 5``
     - with no lead joined the leads join on their use counts, and no pause
       expires
   * - ``qrs_late_count``
     - broad complexes at the smallest D, some of them paced and one in a
       mains settling span, ``clear_i`` in mid-record
     - ``late_count_o`` equals the late real-time fiducials, paced and
       settling ones included, and is zero after the clear

Every test prints the late real-time fiducials of its record. The
statistical records still give one late beat (see the results below), so the
target is not met yet.

Results of the last run, on 70 tests:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - statistical records (``qrs_stats_*``, ``qrs_smoke``, 1,251 beats)
     - 0 missed, 0 false, sensitivity and positive predictivity 100%
   * - paced records (``qrs_stats_paced``, ``qrs_pacer_spikes``, 221 beats)
     - 0 missed, 0 false, 0 late, 0 search-back, no beat paced, every beat
       pulsed
   * - pulses without a complex after them (``qrs_pacer_diastole``,
       ``qrs_pacer_tail_on_t``, ``qrs_pacer_large_diastole``)
     - 15 false detections each, one per pulse. The 5 mV and tail records
       keep every beat (positive predictivity 75.4%), and after the 40 mV
       pulses in diastole 40 of 43 beats are missed.
   * - weak broad ventricular complexes (``qrs_energy_spread``, 98 beats)
     - 6 missed, 0 false, sensitivity 93.9%
   * - paced unit records from ``qrs_pacer_short_diastole`` on (15 tests)
     - ``qrs_pacer_short_diastole``, ``qrs_pacer_wide_large``,
       ``qrs_pacer_dual_chamber`` and ``qrs_pacer_lead_off`` pass. Pulses
       without a complex give false detections (23 in each 40 s record with
       pulses in diastole or on T waves, 38 in ``qrs_pacer_learning``, 67 in
       ``qrs_pacer_clear``, 7 in ``qrs_pacer_no_capture``), and after the
       72 mV pulses of the three ``qrs_pacer_full_scale_*`` records no beat
       is found. ``qrs_pacer_weak_paced`` misses 25 of 80 beats and
       ``qrs_pacer_mixed`` misses 5 and adds 12 false in 140
   * - all other tests
     - 0 missed, 0 false
   * - all tests
     - every run equal to the model, 69 of 88 pass (the 76 of ``make test``
       and the 12 that ``make regress`` adds), and the runner checks a
       failing run against the model too
   * - R-sync latency, narrow complexes at 30, 60, 120 and 240 bpm
       (``qrs_apex_narrow_*``, D = 25)
     - 47.26 to 47.47 ms, spread at most 0.09 ms in each test
   * - R-sync latency, wide complexes at 30, 60, 120 and 240 bpm
       (``qrs_apex_wide_*``, D = 25)
     - 47.13 to 47.38 ms, spread at most 0.13 ms in each test
   * - R-sync latency, narrow complexes with wander and mains
       (``qrs_apex_narrow_low_noise``, D = 25)
     - 47.24 to 47.45 ms, spread 0.22 ms
   * - R-sync latency at the smallest D (``qrs_apex_min_delay``)
     - 47.50 to 47.76 ms, spread 0.26 ms, no beat late
   * - R-sync latency, mixed complexes
     - 45.67 to 47.89 ms at 30 bpm, 46.21 to 47.51 ms at 60 bpm, 45.19 to
       48.06 ms at 120 bpm and 46.09 to 47.62 ms at 240 bpm, all at D = 25,
       with spreads of 2.22, 1.30, 2.87 and 1.53 ms
   * - fitted apex minus input apex, by shape, over the four mixed records
     - narrow -0.28 to +0.11 tick, wide -0.70 to +0.15, broad ventricular
       -0.50 to +0.70, biphasic -2.18 to -0.78
   * - late beats (no R-sync), statistical records
     - 1, a wide premature beat with the 150 Hz low-pass

The four ``qrs_apex_mix_*`` tests fail on the spread alone, because the
timing FIR pulls the apex of the biphasic complexes toward their S wave (see
R-sync latency). Without the biphasic complexes the spread stays within
about 1.2 ticks. The three pulse tests fail because the 24-tick energy window
ends while the notch still rings, and while a recharge tail still swings, so
the slope energy crosses the threshold after the window. A false detection on a
40 mV pulse then lifts ``SPK`` above every later complex. ``qrs_energy_spread``
fails because the threshold follows the narrow complexes, whose smoothed
energy is many times that of the weak broad ones.

Pacer detector
==============

The pacer detector (``rbl_pacer_detector``) finds pacemaker pulses in each
lead's 16 kHz CIC output. A pulse is a steep slope followed, within set width
limits, by a steep slope of the opposite sign. A pulse too large for the CIC
drives its lead past the rail level, and it still counts when the lead comes
back from the rail within the same limits. The unit marks every pulse once,
however many leads see it, and decides each mark only after the longest width
has passed, so that every edge of the pulse lies inside the mark's span. It
counts the marks and gives the QRS detector a blanking window in tick indices
for each mark, so that the pulse's response in the filtered signals is never
taken for a QRS complex.

Every value on this page is an integer and the arithmetic is exact, so you can
reproduce every output bit from the inputs at the accepted strobes.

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
     - clock, active-low asynchronous reset, soft reset
   * - ``run_i``
     - in
     - 1
     - ``CTRL.RUN``, as given to the decimator
   * - ``enable_i``
     - in
     - 1
     - ``PACER_CTRL.ENABLE``
   * - ``slope_threshold_i``
     - in
     - 16
     - ``PACER_SLOPE``, unsigned
   * - ``width_min_i``, ``width_max_i``
     - in
     - 8, 8
     - ``PACER_WIDTH`` fields, 16 kHz samples
   * - ``blank_length_i``
     - in
     - 8
     - ``PACER_BLANK``, ticks
   * - ``timebase_i``
     - in
     - ``tick_t``
     - 48-bit tick timebase of the registers
   * - ``cic_valid_i``, ``cic_i``
     - in
     - 1, ``cic_sample_t``
     - the decimator's ``cic_valid_o`` and ``cic_o``
   * - ``usable_i``
     - in
     - ``[NumLeads-1:0]``
     - the signal quality unit's ``usable_o``
   * - ``lead_enable_i``
     - in
     - ``[NumLeads-1:0]``
     - ``LEAD_ENABLE``
   * - ``mark_valid_o``, ``mark_o``
     - out
     - 1, ``pacer_mark_t``
     - one strobe per detected pulse, with its onset and leads
   * - ``blank_valid_o``, ``blank_o``
     - out
     - 1, ``blank_t``
     - blanking window, asserted with every mark
   * - ``count_o``
     - out
     - 32
     - marks since reset or soft reset, wraps
   * - ``span_o``
     - out
     - ``pacer_span_t``
     - open and close strobes with sample numbers, for the decimator's excision

``mark_o``, ``blank_o`` and ``count_o`` hold their values between strobes.
``rst_ni`` and ``clear_i`` set them to zero.

Samples and time stamps
-----------------------

A CIC strobe is accepted in a cycle in which ``cic_valid_i`` and ``run_i`` are
high and ``clear_i`` is low. The accepted samples of a run are numbered
:math:`n = 0, 1, \ldots`, where a run starts after any cycle in which
``run_i`` is low or ``clear_i`` is high, exactly as in the decimator. Lead
:math:`l` gives :math:`c_l[n]`, and every sample gets a time stamp of two
parts:

- the tick :math:`\tau[n]`, the value of ``timebase_i`` at the strobe
- the phase :math:`\varphi[n] = n \bmod 16`

Because the registers advance the timebase on the decimator's
``sample_valid_o``, which follows the sixteenth CIC sample of a tick by 286
cycles, :math:`\tau[n]` is the index that the tick containing sample
:math:`n` will carry on the tick bus. Time stamps are ordered as the pair
:math:`(\tau, \varphi)`.

``usable_i``, ``lead_enable_i`` and the register inputs are sampled at the
accepted strobe, and an open mark holds the settings it took at its first hit
(see Settings of a mark). Note that ``usable_i`` describes a tick about nine ticks
older than the 16 kHz sample, and that it is low after a reset or a soft reset
until the signal quality unit has delivered its first tick.

Slope, rail and guard
---------------------

For every accepted sample and lead the unit forms the first difference
:math:`d_l[n] = c_l[n] - c_l[n-1]`, with :math:`c_l[-1] = 0`, and compares it
with the lead's threshold

.. math::

   T_l[n] = \max(T, N_l[n])

where :math:`T` is the slope threshold (``PACER_SLOPE``) and :math:`N_l[n]` is
the lead's noise threshold (see Noise level). Sample :math:`n` is railed high
when :math:`c_l[n] \ge 2^{19}` (``PacerRailLevel``, half the CIC full scale)
and railed low when :math:`c_l[n] \le -2^{19}`. Consecutive samples of a lead
railed with the same sign form a railed run. Sample :math:`-1` is not
railed. Sample :math:`n` lies inside a run when samples :math:`n` and
:math:`n-1` are railed with the same sign, and it is a return when sample
:math:`n-1` is railed and sample :math:`n` does not lie inside a run.

- the sample rises when :math:`d_l[n] > T_l[n]` and it does not lie inside a run
- the sample falls when :math:`d_l[n] < -T_l[n]` and it does not lie inside a run

The first sample of a run and the return are therefore tested like any other
sample, and the samples between them never rise or fall, because the
difference of a modulator at its rail carries no pulse edge. A sample that
jumps from one rail to the other is the return of one run and the first
sample of the next. Its difference is tested, and it can give a hit like any
other sample (see Marks for the lead that is still railed when its mark is
decided).

Each lead counts the length :math:`r_l[n]` of its current run, the number of
its samples up to and including sample :math:`n`, or zero when sample
:math:`n` is not railed. The count saturates at 41 and runs whatever the
enables and usable flags are.

A guard counter :math:`g_l` keeps a lead out of use at the start of a run of
accepted samples and after a railed run that lasts longer than the longest width :math:`W_{max}`
(see Width test), because the CIC filling from a zero state and a modulator
leaving a long rail both produce steep slopes of either sign. :math:`g_l` is
64 at the start of every run of accepted samples. Each sample reads :math:`g_l` first and then
sets it to 64 if the sample is railed and :math:`r_l[n] > W_{max}`, or
decrements it if it is above zero. The first 64 samples of a run are
therefore never used. A railed run that reaches :math:`W_{max} + 1` samples
takes the lead out of use from its next sample until 64 samples after its
last railed sample, so neither its return nor the modulator's recovery can
give a hit. A shorter run leaves the guard alone.

Lead :math:`l` is in use at sample :math:`n` when ``enable_i``,
``lead_enable_i[l]`` and ``usable_i[l]`` are high and :math:`g_l` read zero.
A railed sample does not by itself take the lead out of use.

Noise level
-----------

Muscle noise with its power up to several kilohertz gives steep differences
of both signs, and a rise and a fall a few samples apart look like a narrow
pulse. Each lead therefore keeps two leaky sums of :math:`|d_l|`, a short sum
:math:`a_l` over about 32 samples and a long sum :math:`b_l` over about 128
samples. Its noise threshold is seven times the larger of the two means:

.. math::

   N_l[n] = \max\left(\left\lfloor \frac{7 \, a_l[n]}{32} \right\rfloor,
   \left\lfloor \frac{7 \, b_l[n]}{128} \right\rfloor\right)

Here :math:`a_l[n]` and :math:`b_l[n]` are the sums before sample :math:`n`.
They are unsigned values of 25 and 27 bits, zero after a reset, a soft reset
and at the start of every run. Sample :math:`n` updates them to

.. math::

   a_l \leftarrow a_l + |d_l[n]| - \left\lfloor \frac{a_l}{32} \right\rfloor,
   \qquad
   b_l \leftarrow b_l + |d_l[n]| - \left\lfloor \frac{b_l}{128} \right\rfloor

when lead :math:`l` is in use at sample :math:`n`, neither sample :math:`n`
nor sample :math:`n-1` is railed, and the sample neither rises nor falls.
Otherwise both sums keep their values. The rise and fall tests that decide
the update use :math:`T_l[n]`, which comes from the sums before the sample. A
sum cannot exceed its length (32 or 128) times the largest difference that
enters it, and two samples below the rail differ by less than
:math:`2^{20}`, so 25 and 27 bits hold them.

A sample that passes the threshold never enters the sums. These include the
steepest samples of every pulse edge. A railed sample and a return never
enter them either, so a pulse that rails its lead leaves the sums as they
were before it. The rest of an edge adds less than
:math:`T_l` per sample, which lifts :math:`N_l` by less than 7/32 of
:math:`T_l` per sample. In quiet conditions this keeps the threshold below a
pulse's own second edge. Inside a burst, where :math:`N_l` is already close to
the edges of a small pulse, it can cost the pulse. The sums are also updated while a lead is armed and during the
hold-off. A loud burst keeps its leads armed or held most of the time, and a
sum that paused then would not catch up with the burst.

The short sum follows the onset of a burst within a few milliseconds. The long
sum holds the level through the quieter stretches inside a burst, where the
short mean can drop to two thirds of the burst's mean or less while a single
pair of noise values can still reach five times the burst's RMS difference.
The long sum forgets with a time constant of 128 samples (8 ms), so the
threshold returns to :math:`T` about 10 ms after a burst of 100 µV RMS ends
and about 30 ms after one of 500 µV RMS.

Width test
----------

Each lead has an armed flag, a polarity, an age and an onset time stamp. A
shared hold counter :math:`h` blocks arming for a while after a pulse. With
:math:`W_{min} = \max(1, \texttt{width\_min\_i})` and
:math:`W_{max} = \min(40, \texttt{width\_max\_i})`, every accepted sample
updates each lead from the state it had before the sample:

1. A lead not in use is disarmed.
2. An armed lead computes :math:`k = \text{age} + 1`. A sample whose slope is
   opposite to the polarity (falling after a rise, rising after a fall) is a
   hit when :math:`W_{min} \le k \le W_{max}`. A hit disarms the lead. Any
   sample with :math:`k > W_{max}` disarms the lead without a hit. Otherwise
   the age becomes :math:`k`, also after an opposite slope with
   :math:`k < W_{min}`.
3. An unarmed lead whose sample rises or falls, while :math:`h` is zero, is
   armed with that polarity, age 0 and the sample's time stamp as its onset.

A lead disarmed in a sample is not armed again in the same sample. When
:math:`W_{min} > W_{max}` no pulse is ever found.

Railed samples take part in these steps like any other sample. A lead armed
by the leading edge of a pulse that rails it ages through the run, because a
sample inside a run neither rises nor falls, and it gets its hit at the
return, or at the first steep sample of the trailing edge after it, when
that comes at :math:`k \le W_{max}`. A lead whose leading edge is already
railed in its first steep sample is armed by that sample. A run that outlasts
:math:`W_{max}` disarms the lead without a hit and sets the guard, so a lead
that stays at a rail longer than the longest width, such as a lead that
comes off, never gives a mark. A railed run is thus judged exactly like a
pulse below the rail, with its return as the trailing edge.

An early opposite slope is passed over and does not disarm the lead. The
leading edge of a 0.1 ms pulse of about 1.5 mV can pass the threshold in one
sample only, and the first sample of its trailing edge can then pass it at
:math:`k = 1`. The next sample of the trailing edge gives the hit at
:math:`k = 2`.

Marks
-----

The first hit on any lead opens a mark, starts a gather of three samples,
the hit's own and the two after it, and sets :math:`h` to 48. The mark's
leads are those that hit in any of the three samples, and its onset is the
earliest onset among those hits. Below, :math:`n_0` is the number of the
onset's sample in the run. A hit after the gather disarms its lead as usual
and changes nothing in the mark. A lead that becomes disabled or unusable, or
whose guard starts, after its hit stays in the mark.

While the mark is open, every sample in which any lead has a return sets
:math:`h` to 48 again, whatever that lead's enables and guard are. In every
other sample :math:`h` counts down by one while it is above zero. No lead can
therefore arm until 48 samples after the first hit and after the last return
inside the mark's span, which keeps the leads from arming on the recovery of
a modulator after the second phase of a large biphasic pulse.

The mark becomes final in the first sample :math:`n`, at or after the third
sample of its gather, for which

.. math::

   n - n_0 \ge W_{max} + 4

where 4 is ``PacerSettleSamples`` and :math:`W_{max}` is the value that the
mark holds from its first hit. The decision is therefore exactly sample
:math:`n_0 + W_{max} + 4`, and it is never later than :math:`n_0 + 44`. The
samples from :math:`n_0` to the final one form the mark's span.

In the final sample every lead of the mark whose sample is railed
(:math:`r_l[n] > 0`) is taken out of the mark, because a lead still at a rail
when the last edge should have settled has come off and does not carry a
pulse. This covers a lead that jumps from one rail to the other and stays
there, whose jump would otherwise be taken as the trailing edge. If a lead is
left, the unit emits the mark with the remaining leads and the onset found in
the gather. If none is left, the mark is dropped without a strobe, a count or
a window. In both cases the mark is closed, every lead is disarmed and
:math:`h` goes on as above.

A monophasic pulse that passes the width test, and a biphasic pulse whose two
phases together last no longer than the longest width, have every edge within
:math:`W_{max}` samples of the onset. The CIC spreads the last edge over at
most four more samples (125 modulator bits), so every edge of the pulse lies
inside the span before the mark becomes final, and no lead that it railed is
still railed then. The hold covers the whole span, because the span ends at
most 43 samples after the first hit. The second phase of a biphasic pulse
cannot arm a lead, and one pulse gives one mark, whichever leads see it.

While ``enable_i`` stays high, the onsets of consecutive marks are at least
50 samples apart, and so are the marks themselves while :math:`W_{max}` does
not change. A second pulse whose leading edge comes before the hold has
ended gets no mark of its own. Its response is blanked only when the first
window is long enough. A 0.5 ms pulse hits about 9 samples after its onset,
so a second pulse 3 ms (48 samples) after it is not marked, and its response
lies inside the first pulse's window when :math:`L \ge 15` (see Blanking
windows). A second 2 ms pulse that starts just before the hold of a first
2 ms pulse ends needs :math:`L \ge 19`. The reset length of 24 covers both.
An unmarked second pulse is not excised. A second pulse 4 ms after the first
gets its own mark.

In a sample in which ``enable_i`` is low, every lead is disarmed, an open
mark is dropped without a strobe or a count, and :math:`h` is cleared. This
also holds for the sample in which the mark would have become final. A pulse
whose mark is still open when the detector is disabled is therefore handled
like a pulse after the disable, and gets no window. ``clear_i`` restarts the
run in the decimator and in this unit alike. An accepted strobe needs
``clear_i`` low, so a soft reset never meets a decision. The following table
gives the state at the start of every run, whether after a reset, a soft
reset or ``run_i`` low.

.. list-table::
   :header-rows: 1

   * - State
     - Value at the start of a run
   * - previous sample :math:`c_l[-1]`
     - 0, not railed
   * - run length :math:`r_l`
     - 0
   * - guard :math:`g_l`
     - 64
   * - armed flag, polarity, age, onset
     - 0
   * - noise sums :math:`a_l`, :math:`b_l`
     - 0
   * - hold :math:`h`
     - 0
   * - open mark, gathered leads, onset and span
     - none
   * - ``mark_o``, ``blank_o``, ``count_o``, latest window
     - zero after ``rst_ni`` and ``clear_i``, kept when ``run_i`` is low

``mark_valid_o`` is asserted in the cycle after the strobe of the sample in
which the mark becomes final, with ``mark_o.tick`` and ``mark_o.phase`` set to
the onset and ``mark_o.leads`` to the leads of the mark. ``count_o`` is
incremented in the same cycle.

Settings of a mark
------------------

A mark works with one set of settings from its first hit until it closes, as
the other units take theirs at a sample boundary. In the accepted sample in
which a mark opens, the unit takes the four settings below from the register
inputs at that sample's strobe and holds them. In every later sample of the
mark, up to and including the one in which it closes, every rule on this page
uses the held values, for every lead, whether or not that lead is in the mark.

.. list-table::
   :header-rows: 1

   * - Setting
     - Register input
     - Rules that use it while the mark is open
   * - :math:`T`
     - ``slope_threshold_i`` (``PACER_SLOPE``)
     - rise and fall tests of every lead, and through them the noise sums,
       the width test and the last edge of the span message
   * - :math:`W_{min}`
     - ``width_min_i`` (``PACER_WIDTH`` [7:0])
     - width test
   * - :math:`W_{max}`
     - ``width_max_i`` (``PACER_WIDTH`` [15:8])
     - width test, guard and the decision
   * - :math:`L`
     - ``blank_length_i`` (``PACER_BLANK``)
     - the window of the mark

The clamps of :math:`W_{min}`, :math:`W_{max}` and :math:`L` apply to the held
values. A mark closes in the sample in which it becomes final, whether it is
emitted or dropped, in an accepted sample with ``enable_i`` low, and at the
end of its run. In every sample that starts with no mark open, the settings
come from the register inputs at that sample's strobe.

A write of ``PACER_SLOPE``, ``PACER_WIDTH`` or ``PACER_BLANK`` while a mark is
open therefore takes effect in the first accepted sample after the mark
closes. The open mark never sees it, and the next mark opens with it. A write
while no mark is open takes effect from the next accepted sample.
``enable_i``, ``lead_enable_i`` and ``usable_i`` are not held and act in every
sample as given above.

Span message
------------

The decimator's excision needs to know where each pulse starts and where its
last edge lies. ``span_o`` carries both as sample numbers modulo 128, the
same count that the decimator keeps. It is valid for one cycle, the cycle
after the accepted strobe, and both strobe bits are low in every other cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``open``
     - 1
     - the sample opened a mark (its first hit)
   * - ``close``
     - 1
     - the sample emitted a mark, asserted with ``mark_valid_o``
   * - ``onset``
     - 7
     - :math:`n_0 \bmod 128`, the onset of the mark as it stands in this sample
   * - ``last_edge``
     - 7
     - :math:`e \bmod 128`, with ``close`` only

The last edge :math:`e` of a mark is the last sample, from its first hit to
the sample in which it becomes final, in which a lead that is enabled
(``enable_i`` and ``lead_enable_i``) and usable rises or falls past its
threshold :math:`N_l` or is railed. The first-hit sample counts whatever its
leads do. The guard is ignored here, because a railed lead's return belongs
to the pulse. ``onset`` and ``last_edge`` are zero when their strobe is low. A
mark that is dropped because every lead is railed in its final sample gives
an open but no close, and a disable or a clear drops an open mark without a
close. Because the decision comes at :math:`n_0 + W_{max} + 4` and the last
edge is at most that sample, :math:`e - n_0 + 8 \le W_{max} + 12 \le 52`.

Blanking windows
----------------

Every mark also asserts ``blank_valid_o`` and gives a window of inclusive tick
indices in two domains. The energy domain is the tick bus index, which equals
the decimator's sample index. The timing domain is the index of the
decimator's timing branch samples. With :math:`\tau_0` the mark's tick and
:math:`L = \max(1, \texttt{blank\_length\_i})`, the new window is

.. math::

   f = \tau_0 + 7, \qquad \ell = f + L - 1

and it becomes ``blank_o.energy`` = :math:`[f, \ell]` and ``blank_o.timing``
= :math:`[f, \ell + 20]`, unless an earlier window exists since the last
reset or soft reset. With :math:`f_E` and :math:`f_T` the first ticks of the
latest window in the two domains and :math:`\ell_{prev}` its last tick in the
energy domain, the new window is merged with it as follows:

- if :math:`f \le \ell_{prev} + 9`, the energy window becomes
  :math:`[f_E, \max(\ell_{prev}, \ell)]`
- if :math:`f \le \ell_{prev} + 29`, the timing window starts at :math:`f_T`
  instead of :math:`f`

The timing window always ends 20 ticks after the energy window. For the QRS
detector, a tick whose index lies inside the latest window of its domain is
blanked.

Windows merge across a gap of up to eight ticks, and not only when they touch,
because a window can reach the QRS detector almost eight ticks before its first
tick (see below). Ticks of the previous window may then still be on their way,
and replacing that window would unblank them. The merge also blanks the short
gap between the two windows.

Both offsets are derived from the filters in ``rtl/rbl_pkg.sv``. The window
is placed from the mark's onset tick, and the start offset
(``PacerBlankStart``) is the first tick that the pulse, or the line that
excision draws over it, reaches through a decimator tap above 1 % of the
largest tap. The decimator's kernel from a CIC sample to a tick sample, with
the 64-sample excision delay line (``ExcisionDepth``) in front of the FIR
stages, has its centre at tap 203, and taps 117 to 289 are above 1 % of the
largest (``PacerKernelReach`` of 86 taps on each side). A pulse can start up
to three CIC samples before the sample that arms its lead
(``PacerOnsetLead``), and the excised line starts three samples before the
onset. A pulse that rails its lead is steep within 51 modulator bits of its
start, even at a noise threshold of 5,000 LSB, so its onset keeps to this
lead of 96 bits. Tick :math:`\tau_0 + 6` reaches such a sample through tap
114 at most, and tick :math:`\tau_0 + 7` through tap 130 at the earliest
phase, so the offset is 7 and never later than the first tick reached:

.. math::

   \left\lfloor \frac{139 + 64 - 86 - 3}{16} \right\rfloor = 7

The timing branch adds its span (``PacerTimingExtra`` ticks) at the end. The
window length must cover the rest of the pulse's response. Excision removes
the pulse before the FIR stages, so the window only has to cover what
excision leaves. Without excision, a 2 ms pulse would stay above the 1 %
criterion in the decimator output up to :math:`\tau_0 + 21`, because the
line adds four ticks to the figure of :math:`\tau_0 + 17` without it, and a
mark's span ends in tick :math:`\tau_0 + 3` at the latest. The reset length
of 24 ticks ends the energy window at :math:`\tau_0 + 30` and covers that
response. A longer window costs the paced QRS complex that follows the pulse.
In the records its upstroke reaches the decimator output about 30 ticks after
the mark's tick. A second pulse inside the hold of a first one is neither
marked nor excised (see Span message), and its response stays inside the
first window only when :math:`L \ge 19`.

Arrival of a window
-------------------

A window must reach the QRS detector before the detector takes the window's
first tick :math:`f = \tau_0 + 7` from the tick bus, because energy blanking
is never applied to a tick already taken. The mark becomes final
:math:`W_{max} + 4` samples after its onset, so at most
:math:`\varphi_0 + W_{max} + 4 \le 59` samples after the first sample of
tick :math:`\tau_0`, and ``blank_valid_o`` follows one cycle after that
sample's strobe. The tick strobe of tick :math:`f` follows the strobe of
sample :math:`16 \cdot 7 + 15 = 127` of the same count by 286 cycles,
whatever the delay line holds. ``timing_valid_o`` comes 68 cycles later, the
conditioning engine adds 120 cycles and the signal quality unit one cycle
before the tick bus strobe. With the CIC samples 512 cycles apart,
``blank_valid_o`` therefore comes at least

.. math::

   (127 - 59) \cdot 512 + 286 - 1 = 35{,}101

cycles before ``sample_valid_o`` of tick :math:`f`. The worst case is an
onset at phase 15 with :math:`W_{max}` at its clamp of 40.

A window can also come early. A hit needs :math:`W_{max} \ge 1`, so a mark
becomes final at least five samples after its onset, and ``blank_valid_o``
can precede ``sample_valid_o`` of the window's first tick by up to
:math:`16 \cdot (7 + 1) - 1 - 5 = 122` samples and 285 cycles, less than 123
samples and almost eight ticks. The merge margin (``PacerMergeTicks``)
rounds the 123 samples up to whole ticks and adds one tick for the QRS
detector to consume each delivered tick:

.. math::

   \left\lceil \frac{16 \cdot (7 + 1) - 4 - 1}{16} \right\rceil + 1 = 9

where 16 is ``SamplesPerTick``, 7 is ``PacerBlankStart`` and 4 is
``PacerSettleSamples``.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Reset
     - Effect
   * - ``PACER_CTRL.ENABLE``
     - 1
     - 1
     - detector on
   * - ``PACER_SLOPE``
     - 16
     - 2,200
     - slope threshold :math:`T` in CIC LSB
   * - ``PACER_WIDTH`` [7:0]
     - 8
     - 2
     - shortest pulse, used as at least 1
   * - ``PACER_WIDTH`` [15:8]
     - 8
     - 36
     - longest pulse or railed run, used as at most 40
   * - ``PACER_BLANK``
     - 8
     - 24
     - window length in ticks, used as at least 1
   * - ``PACER_COUNT``
     - 32
     - 0
     - ``count_o``, read only

The reset values are chosen for the front-end gain that the records use,
where 1 mV at the electrodes is 1/144 of full scale, or about 7,282 LSB at
the CIC output. A 1 mV edge gives a peak first difference of about 2,400 to
4,400 LSB, depending on the pulse width and its phase against the CIC samples
(the narrowest pulses give the least), and the
modulator's quantization noise alone gives an RMS difference of about 370 LSB,
with rare peaks above 2,000 LSB. The noise is strongest near 8 kHz, so such a
peak is usually followed by one of the opposite sign in the next sample. The
threshold of 2,200 LSB detects every pulse of 0.1 to 2 ms with at least
1.5 mV on one lead in use, in either polarity, with or without a recharge
tail. A pulse of 2 ms gives a hit at an age of 31 to 33 samples and a pulse of
0.1 ms at an age of 2 or 3, because the CIC spreads each edge over three to
four samples. The shortest width of 2 therefore costs no pulse and rejects the
one-sample noise pairs.

A pulse of more than about 72 mV on a lead rails it, unless it is too short
for the CIC to reach the rail level (a 0.1 ms pulse rails from about 88 mV).
From a baseline near zero, the first steep sample of its leading edge lies
one to three samples before the first railed one, so it arms the lead and
sets the onset as for a smaller pulse. The return then gives the hit at an
age of 2 to 4 for a 0.1 ms pulse and 32 to 34 for a 2 ms pulse. With the
longest width of 36, every railed run of up to 2.15 ms counts as a pulse and
none of 2.35 ms or more does. Between the two it depends on the level and on
the phase against the CIC samples. These figures are computed from the CIC
response to a rectangular input without modulator noise. Set a smaller
longest width to reject shorter rails.

A biphasic pulse whose lead is still railed in the decision sample, which
needs both phases together to last longer than the longest width, loses that
lead from its mark, and the mark is dropped when no other lead hit. A lead
that jumps from one rail to the other and stays there, as when an electrode
lifts, gives no mark for the same reason. A pulse large enough to make the
signal quality unit flag saturation on its lead (for example modulator runs
longer than ``RUN_LIMIT``) takes that lead out of use while the flag holds,
from about nine ticks after the pulse, so a second pulse in that time is found
only on the other leads.

The noise threshold :math:`N_l` follows the background. The modulator noise
alone keeps it at about 2,000 to 2,500 LSB, close to :math:`T`, and a quiet
pulse of 1.5 mV still passes it because its smaller edge gives at least about
3,800 LSB. Muscle noise of 100 µV RMS with its power up to several kilohertz
raises :math:`N_l` to about 2,800 to 3,300 LSB, and noise of 200 µV RMS to
about 5,000 LSB. A pulse inside a burst is found when both of
its edges pass :math:`N_l`. The following table gives the marks for bursts
of independent values every 0.125 ms or 0.0625 ms, linearly interpolated,
that start and stop abruptly. A burst onset is counted once per lead.

.. list-table::
   :header-rows: 1

   * - Burst
     - False marks inside bursts
     - False marks at onsets
     - Pulses inside the burst
   * - 100 µV RMS
     - none in about 500 lead-seconds
     - none in about 300 onsets
     - one of about 130 pulses of 1.5 mV on one lead is missed, a pulse of
       0.1 ms whose first edge sample stayed under the threshold and lifted it
   * - 200 µV RMS
     - none in about 400 lead-seconds
     - about one in 80 onsets
     - with 0.0625 ms knots 17 of 60 pulses of 1.5 mV and 2 of 60 of 2 mV are
       missed, with 0.125 ms knots none of 60 of 2 mV
   * - 500 µV RMS
     - not measured
     - about one in two onsets
     - not measured
   * - 1 mV RMS
     - not measured
     - about one per onset
     - not measured

Every false mark in these bursts came within 25 samples of the burst onset,
before the short sum had built up. A burst of 500 µV RMS or more that starts
on all three leads at once gives one mark at its onset in nearly every case.
A pulse of 1.5 mV 20 ms after the end of a burst of up to 500 µV RMS is found,
and after a burst of 1 mV RMS about one in 25 such pulses is missed.

The unit gives no mark for QRS complexes, whose steepest slope stays below
500 LSB per sample, or for a lead that stays at a rail for longer than the
longest width and comes back. A steep
complex raises :math:`N_l` during its upstroke, up to about 5,600 LSB for the
complexes of 2 to 5 mV with a sigma of 3 to 6 ms in ``pacer_qrs``, so a pulse
of 1.5 mV that falls on such an upstroke can be missed.

Verification
------------

The testbench ``dv/unit/pacer_detector/tb_pacer_detector.sv`` builds
three-lead signals at 512 kHz, runs them through behavioural second-order
modulators and an integer CIC model, and drives the unit with the CIC samples
and the timebase as the decimator and the registers would. It logs every
accepted sample with the inputs the unit sampled, every mark and window, and
the pulses it injected. The post-check ``dv/unit/pacer_detector/check_pacer.py``
recomputes every mark, window and count from the log with the rules on this
page and checks that every injected pulse gets exactly one mark and that
nothing else does. Pulses that the page does not promise, such as small
pulses inside loud bursts, are logged as unscored. Missed pulses inside
bursts and false marks within 25 samples of a burst onset are accepted up to
the rates of the noise table in Registers, rounded up. The CIC strobes come every 16 cycles in the testbench,
which the unit accepts because it handles a sample in one cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``pacer_pulses``
     - 36 paced beats, pulses of 0.1 to 2 ms and 1.5 to 20 mV, both polarities, half with a recharge tail, 30 µV noise
     - pass, 36 marks, none missed or false
   * - ``pacer_small_pulses``
     - as above at 1.5 to 1.6 mV on one lead, the other leads at half to all of it or nothing
     - pass, 36 marks, none missed or false
   * - ``pacer_coincidence``
     - 24 pulses on one, two or three leads with mixed polarities
     - pass, one mark each with the right leads
   * - ``pacer_window``
     - pulse pairs 4 to 80 ms apart, each followed by a biphasic pulse
     - pass, 30 marks, windows merged in both domains, in the timing domain only, or not at all, biphasic pulses marked once
   * - ``pacer_qrs``
     - 40 complexes of 2 to 5 mV, half of them with a sigma of 3 to 6 ms, at 240 beats per minute
     - pass, no mark
   * - ``pacer_muscle``
     - 12 bursts of 50 to 100 µV RMS broadband noise for 0.2 to 0.5 s
     - pass, no mark
   * - ``pacer_lead_off``
     - steps to 1.0, -1.0, 0.95 and 0.6 of full scale and back after 10 to 100 ms, and steps to within 0.4 of full scale that stay
     - pass, no mark
   * - ``pacer_controls``
     - enable off, lead masks, usable flags, width limits at 0, 8, 10 and 200, window lengths 0 and 255, the largest threshold, a stop and a clear in the middle of a pulse, enable toggled in a gather, a disable and a clear inside the span of a 100 mV pulse, a one-sample disable at 11 offsets around the decision, the longest width changed from 36 to 10 and from 10 to 40 inside a span, lead enable and usable dropped after the hit
     - pass, 13 marks, marks only where the settings allow, one disable in the decision sample
   * - ``pacer_wideband_8k``
     - 12 bursts of 1.5 s on every lead with independent values every 0.125 ms, 100 µV RMS on every second burst and 50 to 100 µV on the others, sharp complexes beneath (54 lead-seconds)
     - pass, no mark
   * - ``pacer_wideband_16k``
     - as above with independent values every 0.0625 ms
     - pass, no mark
   * - ``pacer_burst_pulses``
     - 24 pulses of 1.5 mV on one lead only, 0.1 and 2 ms, both polarities, 2 to 10 ms before, inside or 2 to 10 ms after a 100 µV burst on that lead, at either value spacing
     - pass, 23 marks. The 0.1 ms pulse inside a burst with values every 0.125 ms is missed, within the miss rate of the 100 µV row above, and every pulse before or after a burst is found
   * - ``pacer_noise_pulses``
     - 24 bursts of 0.2 to 0.5 s on every lead at 100 and 200 µV RMS and either value spacing, each with a pulse of 1.5 to 5 mV inside (2 to 5 mV at 200 µV), an unscored 1.5 mV pulse inside every 200 µV burst, and a 1.5 mV pulse 20 ms after every burst
     - pass, every scored pulse found, one false mark at the onset of a 200 µV burst, within the onset rate above
   * - ``pacer_narrow_pulses``
     - 48 pulses of 0.1 ms at exactly 1.5 mV on one lead, the other leads flat, both polarities, a quarter with a recharge tail
     - pass, 48 marks, none missed or false
   * - ``pacer_loud_bursts``
     - 16 bursts of 0.3 s that start abruptly on every lead at 0.5 and 1 mV RMS and either value spacing, each followed 20 ms later by a 1.5 mV pulse
     - pass, every pulse found, one false mark at the onset of every burst (16 at 48 lead onsets), within the onset rates above
   * - ``pacer_large_pulses``
     - 24 pulses of 40 to 140 mV, half on one lead only and half with copies of 0.2 to 0.5 of the amplitude on the other leads
     - pass, 24 marks, none missed or false, the 8 pulses on one lead only that rail it included
   * - ``pacer_random``
     - 60 beats with RR intervals of 0.45 to 0.9 s, sharp (sigma 4 to 6 ms, 1 to 5 mV) or wide complexes, 25 paced with pulses of 0.1 to 2 ms and 1.5 to 10 mV, 29 bursts of 50 to 100 µV at either value spacing, 18 lead-off steps to ±1.0, 0.95, 0.6 and ±0.4 of full scale
     - pass, 25 marks, none missed or false
   * - ``pacer_rail_pulses``
     - 24 rails of 100 to 140 mV and 0.1 to 2 ms, both signs, on one lead or with copies on the others
     - pass, every rail marked once
   * - ``pacer_long_rails``
     - rails of 2.4 and 2.5 ms and six 200 ms lead-offs at 1.0, -1.0 and 0.95 of full scale, each followed by a pulse 2 ms and one 8 ms after the return
     - pass, no mark for a rail, the pulse inside the guard unmarked, the later one marked
   * - ``pacer_biphasic``
     - biphasic pulses of up to 1.1 + 1.1 ms and 0.3 + 1.9 ms, with the first or the second phase railed
     - pass, one mark per pulse whose span holds both phases
   * - ``pacer_pulse_pairs``
     - second pulse 3 ms and 4 ms after the first
     - pass, the second pulse marked only at 4 ms
   * - ``pacer_width_change``
     - longest width set to 4, 200, 20, 0 or 10 while a mark is open, and to 4 while a lead is armed
     - pass, every decision at the sample the rule gives
   * - ``pacer_width_onset``
     - 32 pulses of 0.5 ms and 5 mV on one lead, with ``PACER_WIDTH`` (both fields), ``PACER_SLOPE`` or ``PACER_BLANK`` written 3 samples before the pulse, while its lead is armed, 11 to 41 samples after its start while the mark is open, or just after the mark closes, and set back 100 samples later
     - pass, 26 marks, each decided at its onset plus the held longest width plus 4, with its last edge and window from the settings of its first hit, and no mark for the 6 pulses that a write before the hit rules out
   * - ``pacer_rail_flip``
     - 12 steps to one rail (137 mV for 1 ms or 100 mV for 1.5 ms) followed by a 200 ms lead-off at the other rail, in both sign orders, alone and with a 30 mV copy on another lead
     - pass, no mark alone, a mark with the copy's lead only otherwise (6 marks, 6 dropped)
   * - ``pacer_large_biphasic``
     - biphasic pulses of 0.5 + 0.5, 1 + 1, 1 + 1.5 and 1 + 1.75 ms at 100 mV, each followed by a 5 mV pulse 2.5 or 4 ms after the return, and a second 2 ms pulse 4 or 4.5 ms after a railed 2 ms pulse at ``PACER_BLANK`` 19 and 24
     - pass, 38 marks, 12 marks dropped for a railed lead, 12 hold reloads

Every test is bit-exact against the model. The tests run with a random
initial state and assertions on. The unit also runs at the top level in
``top_pacer_corners`` and ``top_pacer_record`` and on the signal-path bench.
The post-check prints for each test how many marks were dropped for a railed
lead, how many hold reloads happened and how many disables met an open mark.

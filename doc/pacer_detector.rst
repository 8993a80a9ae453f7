Pacer detector
==============

The pacer detector (``rbl_pacer_detector``) finds pacemaker pulses in each
lead's 16 kHz CIC output. A pulse is a steep slope followed, within set width
limits, by a steep slope of the opposite sign. The unit marks every pulse once,
however many leads see it, counts the marks and gives the QRS detector a
blanking window in tick indices for each mark, so that the pulse's response in
the filtered signals is never taken for a QRS complex.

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
accepted strobe. Note that ``usable_i`` describes a tick about nine ticks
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
the lead's noise threshold (see Noise level).

- the sample rises when :math:`d_l[n] > T_l[n]`
- the sample falls when :math:`d_l[n] < -T_l[n]`
- the sample is railed when :math:`|c_l[n]| \ge 2^{19}`, half the CIC full scale

A guard counter :math:`g_l` keeps a lead out of use near a rail and at the
start of a run, because a railed modulator and the CIC filling from a zero
state both produce steep slopes of either sign. :math:`g_l` is 64 at the start
of every run. Each sample reads :math:`g_l` first and then sets it to 64 if the
sample is railed, or decrements it if it is above zero. The first 64 samples
of a run are therefore never used, and neither are a railed sample and the 64
samples after it.

Lead :math:`l` is in use at sample :math:`n` when ``enable_i``,
``lead_enable_i[l]`` and ``usable_i[l]`` are high, :math:`g_l` read zero and
the sample is not railed.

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

when lead :math:`l` is in use at sample :math:`n` and the sample neither
rises nor falls. Otherwise both sums keep their values. The rise and fall
tests that decide the update use :math:`T_l[n]`, which comes from the sums
before the sample. A sum cannot exceed its length (32 or 128) times the
largest difference that enters it, and a lead in use has
:math:`|d_l| < 2^{20}`, so 25 and 27 bits hold them.

A sample that passes the threshold never enters the sums. These include the
steepest samples of every pulse edge. The rest of an edge adds less than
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

An early opposite slope is passed over and does not disarm the lead. The
leading edge of a 0.1 ms pulse of about 1.5 mV can pass the threshold in one
sample only, and the first sample of its trailing edge can then pass it at
:math:`k = 1`. The next sample of the trailing edge gives the hit at
:math:`k = 2`.

Marks
-----

The first hit on any lead starts a gather of three samples, the hit's own and
the two after it, and sets :math:`h` to 48. In the third sample of the gather
the unit emits one mark. Its leads are those that hit in any of the three
samples, and its onset is the earliest onset among those hits. In the same
sample every lead is disarmed. :math:`h` then counts down by one in every
later sample, so no lead can arm until 48 samples after the first hit. A
pacing pulse of up to 40 samples, including the second phase of a biphasic
pulse, therefore gives one mark, whichever leads see it. While ``enable_i``
stays high, consecutive marks are more than 48 accepted samples apart.

In a sample in which ``enable_i`` is low, every lead is disarmed and the
gather and :math:`h` are cleared. At the start of a run the same state is
cleared.

``mark_valid_o`` is asserted in the cycle after the strobe of the third
gather sample, with ``mark_o.tick`` and ``mark_o.phase`` set to the onset and
``mark_o.leads`` to the leads of the mark. ``count_o`` is incremented in the
same cycle.

Blanking windows
----------------

Every mark also asserts ``blank_valid_o`` and gives a window of inclusive tick
indices in two domains. The energy domain is the tick bus index, which equals
the decimator's sample index. The timing domain is the index of the
decimator's timing branch samples. With :math:`\tau_0` the mark's tick and
:math:`L = \max(1, \texttt{blank\_length\_i})`, the new window is

.. math::

   f = \tau_0 + 3, \qquad \ell = f + L - 1

and it becomes ``blank_o.energy`` = :math:`[f, \ell]` and ``blank_o.timing``
= :math:`[f, \ell + 20]`, unless an earlier window exists since the last
reset or soft reset. With :math:`f_E` and :math:`f_T` the first ticks of the
latest window in the two domains and :math:`\ell_{prev}` its last tick in the
energy domain, the new window is merged with it as follows:

- if :math:`f \le \ell_{prev} + 5`, the energy window becomes
  :math:`[f_E, \max(\ell_{prev}, \ell)]`
- if :math:`f \le \ell_{prev} + 25`, the timing window starts at :math:`f_T`
  instead of :math:`f`

The timing window always ends 20 ticks after the energy window. For the QRS
detector, a tick whose index lies inside the latest window of its domain is
blanked.

Windows merge across a gap of up to four ticks, and not only when they touch,
because a window can reach the QRS detector almost four ticks before its first
tick (see below). Ticks of the previous window may then still be on their way,
and replacing that window would unblank them. The merge also blanks the short
gap between the two windows.

Both offsets are derived from the filters in ``rtl/rbl_pkg.sv``. The start
offset (``PacerBlankStart``) is the first tick that the pulse reaches through
a decimator tap above 1 % of the largest tap. The decimator's kernel from a
CIC sample to a tick sample has 279 taps with its centre at tap 139, and taps
53 to 225 are above 1 % of the largest (``PacerKernelReach`` of 86 taps on
each side). A pulse can start up to three CIC samples before the sample that
arms its lead (``PacerOnsetLead``). Tick :math:`\tau_0 + 2` reaches such a
sample through tap 50 at most, and tick :math:`\tau_0 + 3` through tap 66 at
the earliest phase, so the offset is 3 at every phase. The timing branch adds
its 21-tap span (``TimingTaps - 1`` ticks) at the end. The window length must
cover the rest of the pulse's response. A 2 ms pulse stays above the 1 %
criterion in the decimator output up to :math:`\tau_0 + 17`, and the reset
length of 24 ticks ends the energy window at :math:`\tau_0 + 26`. The
window therefore covers the pulse in the decimator output and the short
response of the high-pass and low-pass, but not the ringing of the mains
notch, which decays with a time constant of about 64 ms, nor a recharge tail.
A longer window costs the paced QRS complex that follows the pulse. In the
records its upstroke reaches the decimator output about 26 ticks after the
mark's tick. Note that a pulse without a complex after it can therefore leave
enough slope energy after the window for the QRS detector to report a beat
(see Known issues, Missed targets and weaknesses).

Arrival of a window
-------------------

A mark is emitted at most :math:`\varphi_0 + W_{max} + 2 \le 57` samples
after the first sample of its tick, and the first blanked tick is delivered by
the decimator 63 samples plus 286 cycles after it. Since the decimator's
samples are 512 cycles apart, ``blank_valid_o`` comes at least 3,357 cycles
before ``sample_valid_o`` of the window's first tick, at least 3,425 cycles
before that tick's ``timing_valid_o``, and further still before the tick bus
delivers it. This is why the register clamps :math:`W_{max}` to 40.

A window can also come early. The first hit comes at least one sample after
the onset and the mark two samples later, so ``blank_valid_o`` can precede
the window's first tick by up to 60 samples and 286 cycles, almost four
ticks. The merge margin of five ticks (``PacerMergeTicks``) covers this and
leaves the QRS detector one tick to consume each delivered tick.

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
     - longest pulse, used as at most 40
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
500 LSB per sample, or for a lead that steps to a rail and back. A steep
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
     - enable off, lead masks, usable flags, width limits at 0, 8, 10 and 200, window lengths 0 and 255, the largest threshold, a stop and a clear in the middle of a pulse, enable toggled in a gather
     - pass, marks only where the settings allow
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
     - fail, 16 marks. The 8 pulses on one lead only from 74.8 mV up rail their lead and are missed (see Known issues)
   * - ``pacer_random``
     - 60 beats with RR intervals of 0.45 to 0.9 s, sharp (sigma 4 to 6 ms, 1 to 5 mV) or wide complexes, 25 paced with pulses of 0.1 to 2 ms and 1.5 to 10 mV, 29 bursts of 50 to 100 µV at either value spacing, 18 lead-off steps to ±1.0, 0.95, 0.6 and ±0.4 of full scale
     - pass, 25 marks, none missed or false

Every test is bit-exact against the model. The tests run with a random
initial state and assertions on. The unit has not yet run at the top level.

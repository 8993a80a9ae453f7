Decimator
=========

The decimator (``rbl_decimator``) drives the modulator clock, captures one
bit per lead from each delta-sigma modulator and turns the three bitstreams
into 24-bit samples at 1 kHz. Each lead has its own fourth-order CIC filter
that decimates by 32 to 16 kHz. One FIR engine with a single multiplier then
runs two decimate-by-4 stages for all three leads: 16 kHz to 4 kHz with 31
taps, and 4 kHz to 1 kHz with 63 taps that also flattens the passband of the
CIC and the first stage. The 1 kHz output strobe defines the tick of the whole
block. The 16 kHz CIC output is also available for the pacer path.

The FIR engine does not read the CIC output directly. Each lead's CIC samples
pass through a delay line of 64 samples (4.0 ms) in ``rbl_excision``, which
replaces every marked pacer pulse by a straight line and subtracts its
decaying overshoot before the affected words leave the line (see Pacer pulse
excision). Between pulses the line is an exact delay.

A third pass on the same engine feeds the R-sync timing branch. It filters
each lead's tick samples with a fixed 21-tap linear-phase FIR that rejects
the mains frequency and its harmonics. The branch has no high-pass and no
selectable low-pass, so its delay is 10 ticks at both mains settings.

Every value below is an integer, and the arithmetic is exact. You can
reproduce every output bit from the captured bits with the formulas on this
page and the coefficient table.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - 8.192 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset
   * - ``clear_i``
     - in
     - 1
     - soft reset, one cycle
   * - ``run_i``
     - in
     - 1
     - ``CTRL.RUN``, filters run while high
   * - ``mod_clk_o``
     - out
     - 1
     - 512 kHz modulator clock
   * - ``mod_data_i``
     - in
     - ``[NumLeads-1:0]``
     - modulator bit per lead, asynchronous
   * - ``mod_bit_valid_o``
     - out
     - 1
     - one cycle per modulator bit
   * - ``mod_bit_o``
     - out
     - ``[NumLeads-1:0]``
     - captured bit per lead, 1 means +1
   * - ``cic_valid_o``
     - out
     - 1
     - one cycle per 16 kHz sample
   * - ``cic_o``
     - out
     - ``cic_sample_t``
     - CIC output per lead, 22-bit signed
   * - ``sample_valid_o``
     - out
     - 1
     - one cycle per tick
   * - ``sample_o``
     - out
     - ``dec_sample_t``
     - 24-bit sample and saturated flag per lead
   * - ``mains_60_i``
     - in
     - 1
     - mains setting of the conditioning engine's active bank, 1 for 60 Hz
   * - ``span_i``
     - in
     - ``pacer_span_t``
     - span message of the pacer detector, valid in the cycle after ``cic_valid_o``
   * - ``usable_i``
     - in
     - ``[NumLeads-1:0]``
     - the signal quality unit's ``usable_o``, sampled with ``cic_valid_o``
   * - ``timing_valid_o``
     - out
     - 1
     - one cycle per tick, 68 cycles after ``sample_valid_o``
   * - ``timing_o``
     - out
     - ``sample_t [NumLeads-1:0]``
     - timing branch sample per lead, 24-bit signed
   * - ``timing_mains_60_o``
     - out
     - 1
     - mains setting that produced ``timing_o``

Every data output holds its value until the next strobe of its valid signal.

Modulator clock and capture
---------------------------

A 4-bit phase counter is reset to zero and counts every cycle, and
``mod_clk_o`` is its top bit. The clock is therefore low for the first 8
cycles after reset and then alternates, high for 8 cycles and low for 8.
Neither ``run_i`` nor ``clear_i`` touches the phase counter, so the modulator
always sees an unbroken clock.

``mod_data_i`` passes through a two-flop ``rbl_sync``. At the clock edge on
which ``mod_clk_o`` falls, eight edges after the edge on which it rose, the
synchronizer output is captured into ``mod_bit_o`` and ``mod_bit_valid_o`` is
asserted for that first low cycle. The captured value is ``mod_data_i`` as it
stood at the sixth clock edge after the rising edge of ``mod_clk_o``. The
modulator must hold its bit stable from the fourth edge after the rising edge
until the falling edge, so a late change can only move the synchronizer by
one edge and never changes the captured bit. ``mod_bit_valid_o`` strobes
every 16 cycles from the first falling edge on, whatever ``run_i`` and
``clear_i`` do.

Run and clear
-------------

The filters run while ``run_i`` is high and ``clear_i`` is low. In every cycle
in which ``run_i`` is low or ``clear_i`` is high, the CIC registers, the bit
and sample counters and the FIR history fill counts are cleared, and a
stage-1 or stage-2 pass that is under way is dropped without an output. The
timing passes of a tick whose ``sample_valid_o`` has appeared are part of
that tick. A stop lets them run to the end, and only ``clear_i`` or
``rst_ni`` drops them (see Timing). The modulator clock and
``mod_bit_valid_o`` carry on.

A bit is accepted in a ``mod_bit_valid_o`` cycle in which ``run_i`` is high and
``clear_i`` is low. Bits of a run are numbered from 0, and the input to the
filters is

.. math::

   x[n] = \begin{cases} +1 & \text{bit } n \text{ is 1} \\ -1 & \text{bit } n \text{ is 0} \\ 0 & n < 0 \end{cases}

so the filters start every run from a zero state. The FIR histories are not
written on a clear. Each stage counts the samples written since the run
started, and a tap that reaches behind the first of them reads zero.

A ``cic_valid_o`` or ``sample_valid_o`` strobe appears when the filters ran
in every cycle up to the one before it. A strobe that falls due in the first
cycle of a stop or a clear therefore still appears, because its value was
complete a cycle earlier.

``rst_ni`` sets ``cic_o``, ``sample_o``, ``timing_o``,
``timing_mains_60_o`` and ``mod_bit_o`` to zero, and ``clear_i`` sets
``cic_o``, ``sample_o``, ``timing_o`` and ``timing_mains_60_o`` to zero. While ``run_i`` is low,
``cic_o`` and ``sample_o`` keep their last values, and ``timing_o`` changes at
most once, with the timing sample of the last tick before the stop.

CIC
---

Each lead has four integrators and four combs of 22 bits. On every accepted
bit, the integrators are updated in order, each from the new value of the one
before:

.. math::

   I_1 \leftarrow I_1 + x[n], \quad I_2 \leftarrow I_2 + I_1, \quad I_3 \leftarrow I_3 + I_2, \quad I_4 \leftarrow I_4 + I_3

After bit :math:`32j+31`, the four combs each subtract the value they saw 32
bits earlier, and the result is CIC sample :math:`c[j]`. This equals

.. math::

   c[j] = \sum_{k=0}^{124} g[k]\, x[32j+31-k], \qquad \sum_k g[k] z^{-k} = \left( \sum_{i=0}^{31} z^{-i} \right)^4

The sum of :math:`g` is :math:`2^{20}`, so :math:`|c[j]| \le 2^{20}`. The
integrators wrap modulo :math:`2^{22}`, which leaves the comb output exact,
and a 22-bit two's complement value holds :math:`+2^{20}`, so a constant run
of ones or zeros gives exactly :math:`\pm 2^{20}` and never wraps.

Pacer pulse excision
--------------------

A pacer pulse rings the FIR stages, the notch and the high-pass for hundreds
of milliseconds after its blanking window has ended. ``rbl_excision``
therefore removes each marked pulse from the CIC samples before the FIR
engine reads them. It keeps the last 64 samples of each lead
(``ExcisionDepth``), so that it can rewrite the words of a pulse after the
pacer detector has decided its mark. It replaces the pulse's span by a
straight line from the clean baseline before it to the settled signal after
it, measures the overshoot that follows the span and subtracts a decaying
tail fitted to it. A mains estimate is taken out of every level it compares
and put back on every word it writes. Excision is always on. Every word is
final before it leaves the line, so the FIR engine sees a plain delayed read
and its timing is unchanged.

Every value in this section is an integer and the arithmetic is exact.
Differences of sample numbers are taken modulo 128 as signed values.

Delay line
^^^^^^^^^^

Samples are numbered :math:`n = 0, 1, \ldots` from the start of the run, as
in the pacer detector, and both units pass sample numbers modulo 128. Each
lead :math:`l` has the words :math:`w_l[j]` of the last 64 samples. When CIC
sample :math:`n` arrives, the word leaving the line is

.. math::

   d_l[n] = \begin{cases} w_l[n-64] & n \ge 64 \\ 0 & n < 64 \end{cases}

and it goes to the FIR engine with the same strobe. The new word is the CIC
sample less the running tails of the lead,

.. math::

   w_l[n] = \mathrm{clamp}\Big(c_l[n] - \sum_{s} \rho(V_{l,s})\Big), \qquad
   \rho(V) = (V + 2^7) \gg 8, \qquad
   \mathrm{clamp}(x) = \min(\max(x, -2^{20}), 2^{20})

where the sum runs over the lead's two tail slots and :math:`\rho` is taken
for each slot on its own (see Tails). Every word written to the line, by the
input or by a correction, is clamped in the same way, so the stage ranges
under FIR stages still hold. A clamp does not set the saturation flag. Here
and below :math:`\gg` is an arithmetic right shift.

Each lead's 64 words of 22 bits sit in their own ``rbl_ram_sp`` at address
:math:`j \bmod 64`, which the wrapper places on a ``fakeram7_128x64`` macro
(1,408 bits).

Mains tracker
^^^^^^^^^^^^^

The levels that excision compares carry up to a few hundred microvolts of
mains, which would bias the line and the overshoot. With :math:`s = 5` at 50
Hz and :math:`s = 6` at 60 Hz, the phase of sample :math:`j` is

.. math::

   p(j) = (j \cdot s) \bmod 1600

which is exact for 50.000 and 60.000 Hz at 16 kHz. The tracker is not
specified for other mains frequencies. The sine table has :math:`S[i] =
\lfloor 32767 \sin(2\pi i / 1600) + 0.5 \rfloor` and is stored as the
quarter wave :math:`S[0]` to :math:`S[400]`. Each lead has two weights
:math:`a_l` (cosine) and :math:`b_l` (sine) of 36 bits and a slow mean
:math:`\mu_l` of 34 bits, all zero at the start of a run. The mains estimate
of lead :math:`l` at sample :math:`j` with the setting :math:`s` is

.. math::

   \hat m_l(j) = \big(a_l\, S[(p(j) + 400) \bmod 1600] + b_l\, S[p(j)]\big) \gg 27

with the weights as they stand. The tracker learns from the word leaving the
line. For every strobe :math:`n \ge 64`, after every other step of that
strobe, with :math:`y = d_l[n]`, :math:`j = n - 64` and :math:`s` from
``mains_60_i`` at the strobe:

.. math::

   \mu_l &\leftarrow \mu_l + y - (\mu_l \gg 12) \\
   e &= y - (\mu_l \gg 12) - \hat m_l(j) \\
   a_l &\leftarrow a_l + \big(e\, S[(p(j)+400) \bmod 1600]\big) \gg 15 \\
   b_l &\leftarrow b_l + \big(e\, S[p(j)]\big) \gg 15

where :math:`\hat m_l(j)` uses the weights before the update. The weights
adapt with a time constant of about 0.5 s, and because they learn from the
excised output, a pulse never enters them. The pulse jobs below use the
weights as they stand after the update of the previous strobe, and the
setting :math:`s` that ``mains_60_i`` had at the mark's first hit (the open
strobe). A span's decay measurement keeps the setting of its span.

Span
^^^^

The pacer detector sends an open strobe at the first hit of a mark, and a
close strobe with the onset :math:`o` and the last edge :math:`e` when it
emits the mark (see the pacer detector's Span message). At a close in sample
:math:`n`,

.. math::

   B = \max(o, n - 44) - 4, \qquad C = e + 4, \qquad L = C - B

:math:`B` is the last sample that no edge of the pulse reaches
(``OnsetLead``) and :math:`C` the first sample after the CIC has settled
from the last edge (``SettleSamples``). The detector decides a mark at most
44 samples after its onset, so the bound on :math:`o` never acts on its
marks, and :math:`1 \le L \le 52`. The baseline reaches back to
:math:`B - 7`, at most 55 samples before the close. All three leads are
excised at every close, whichever leads hit, because a pulse below the
threshold on one lead still rings that lead's notch. In the close sample each
lead takes the baseline sums

.. math::

   S_l = \sum_{k=0}^{7} w_l[B-k], \qquad M_l = \sum_{k=0}^{7} \hat m_l(B-k)

and its baseline at any sample :math:`j` is
:math:`\beta_l(j) = (S_l \gg 3) + \hat m_l(j) - (M_l \gg 3)`.

Line fill
^^^^^^^^^

In the first sample :math:`n \ge C`, which is the close sample itself when
:math:`C` has already arrived, each lead's overshoot is

.. math::

   A_l = w_l[C] - \beta_l(C)

:math:`A_l` is set to 0 when :math:`|A_l| < 256` (``OvershootMin``, about 35
µV at the output), when :math:`|w_l[C]| \ge 2^{19}` (a railed lead) or when
``usable_i[l]`` is low at this strobe. With the end points without mains
:math:`x_0 = w_l[B] - \hat m_l(B)` and :math:`x_1 = w_l[C] - A_l - \hat
m_l(C)`, for :math:`k = 1` to :math:`L`

.. math::

   w_l[B+k] \leftarrow \mathrm{clamp}\Big(x_0 + \Big\lfloor \frac{(x_1 - x_0)\, k}{L} \Big\rfloor + \hat m_l(B+k)\Big)

The floor is taken towards minus infinity. The word :math:`C` thus becomes
:math:`w_l[C] - A_l`. The decay measurement of the span is then pending, with
its start at :math:`C`. An estimate with a model of the modulator and the
CIC, not a test of this repository, finds that noise alone gives
:math:`|A_l| \ge 256` on about 39 % of the marks without an overshoot, and
that about 2 % of them get a tail of about 40 µV.

Decay measurement
^^^^^^^^^^^^^^^^^

The measurement is made in sample :math:`m = C + 39` with the gap
:math:`g = 32` (``DecayGap``). A close of the next mark while it is pending
makes it at once, in the close sample :math:`m`, before the new span's sums.
The gap is then the largest of 32, 16 and 8 for which :math:`C + g + 7 \le
B'`, with :math:`B'` the new span's start. An open strobe alone changes
nothing. For each lead with :math:`A_l \ne 0`,

.. math::

   W_0 = A_l + \sum_{k=0}^{7} \big(w_l[C+k] - \beta_l(C+k)\big), \qquad
   W_1 = \sum_{k=0}^{7} \big(w_l[C+g+k] - \beta_l(C+g+k)\big)

so :math:`W_0` sees the raw word at :math:`C`. Both are negated when
:math:`A_l < 0`, so that a decaying overshoot gives :math:`W_0 > W_1 > 0`.
When :math:`W_0 > 0` and :math:`W_0 \le W_1 \le W_0 + (W_0 \gg 3)`, the
decay is too slow to measure and :math:`W_1` is set to :math:`W_0 - 1`,
which selects the longest time constant. Otherwise the lead gets no tail
unless :math:`0 < W_1 < W_0`. The ratio and the table index are

.. math::

   q = \Big\lfloor \frac{2^{16}\, W_1}{W_0} \Big\rfloor, \qquad
   i = \big|\{\, j : b_{g,j} \le q \,\}\big|

with the ratio bounds :math:`b_{g,j}` of the gap (see Decay table). A ratio
below :math:`b_{g,0}` decays faster than the table reaches, and the lead gets
no tail. An accepted index is kept for the lead. When no gap fits at a close,
every lead with :math:`A_l \ne 0` gets a tail with its kept index, which is 0
at the start of a run.

Tails
^^^^^

A lead that gets a tail starts it at :math:`V = A_l \cdot 2^8` (8 bits below
the LSB) with the factor :math:`f_i` and the age 0. Every step of a tail is

.. math::

   V \leftarrow \mathrm{sgn}(V) \cdot \big((|V| f) \gg 18\big), \qquad \text{age} \leftarrow \text{age} + 1

so the magnitude falls on every step. After the step :math:`V` is set to 0
when :math:`|V| < 2^8` or when the age has reached 16,384 (``TailLimit``).
A slot is free when its :math:`V` is zero.

A new tail is stepped once and then corrects the words :math:`C+1` to
:math:`m` in place, in order, as :math:`w_l[j] \leftarrow
\mathrm{clamp}(w_l[j] - \rho(V))` with a step after each word, until
:math:`V` reaches zero. The words :math:`m+1` to :math:`m+3` are stored as
usual and then corrected in the same way, each in its own sample. In sample
:math:`m + 4` (``TailHandover``), before the input word is formed, the tail
takes a slot and is part of the input sum from then on. It takes slot 0 when
that is free, else slot 1 when that is free. When both are in use, the slot
with the smaller :math:`|V|` (slot 1 on a tie) is added into the other one,
which keeps its own factor and age, and the new tail takes the freed slot
with its age. A tail that has reached zero takes no slot.

In every strobe at which ``usable_i[l]`` is low, before anything else, both
slots of lead :math:`l` and its tail waiting for the hand-over are set to
zero. The words already corrected stay as they are.

Order within a sample
^^^^^^^^^^^^^^^^^^^^^

The steps of one strobe take effect in this order, each on the results of the
ones before:

1. the clear of an unusable lead's tails
2. the hand-over of a new tail
3. the input word, then its correction by a tail not yet handed over
4. the measurement at a close
5. the close of a span
6. the line fill
7. the measurement in sample :math:`C + 39`
8. the word leaving the line and the tracker update

Decay table
^^^^^^^^^^^

The table has 64 time constants :math:`\tau_i = 32 \cdot 64^{i/63}`
samples (2 to 128 ms, steps of 6.8 %), the factors and, for each gap
:math:`g` of 8, 16 and 32, 63 ratio bounds at the geometric means of
neighbouring time constants:

.. math::

   f_i = \lfloor 2^{18} e^{-1/\tau_i} + 0.5 \rfloor, \qquad
   b_{g,j} = \lfloor 2^{16} e^{-g / \sqrt{\tau_j \tau_{j+1}}} + 0.5 \rfloor

in double precision. ``scripts/excision_table.py`` computes them and the
quarter-wave sine and writes ``rtl/rbl_excision_table.sv``. Run it again
after a change to any of these constants.

Constants and widths
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``ExcisionDepth``
     - 64
     - samples in the delay line
   * - ``OnsetLead``, ``SettleSamples``
     - 4, 4
     - clean samples before the onset and settling after the last edge
   * - onset reach
     - 44
     - oldest onset a close uses, in samples before the close
   * - base sum, decay windows
     - 8, 8 samples
     - lengths of :math:`S`, :math:`M`, :math:`W_0`, :math:`W_1`
   * - ``DecayGap``
     - 32, 16, 8
     - gap between the decay windows, the shorter two only at a close
   * - ``OvershootMin``
     - 256 LSB
     - smallest overshoot that is kept
   * - ``TailLimit``
     - 16,384 samples
     - longest tail
   * - ``TailHandover``
     - 4 samples
     - from the measurement to the tail's first input sum

.. list-table::
   :header-rows: 1

   * - Value
     - Bits
   * - line word :math:`w`, :math:`d`
     - 22
   * - overshoot :math:`A`, saturated at :math:`\pm(2^{22}-1)`, which a clamped word never reaches
     - 23
   * - tail :math:`V`
     - 32
   * - weights :math:`a`, :math:`b`, slow mean :math:`\mu`
     - 36, 36, 34
   * - mains estimate :math:`\hat m`, baseline sums :math:`S`, :math:`M`
     - 26, 25, 29
   * - decay sums :math:`W_0`, :math:`W_1`, line values
     - 30

Assertions check that the overshoot (``rbl_excision_fill``) and the mains
estimate (``rbl_excision_mains``) stay within these widths. The tracker
(``rbl_excision_tracker``) checks the ranges that its recursions can reach
with every word within :math:`\pm 2^{20}`. The slow mean settles at 4,096
times the word, so :math:`|\mu_l| \le 2^{32}`. Each update moves the
estimate :math:`2^{-12}` of the way towards :math:`y - (\mu_l \gg 12)`,
which is within :math:`\pm 2^{21}`, and a weight is about :math:`2^{12}`
times its share of the estimate, so the weights stay near :math:`2^{33}`.
The check allows :math:`|a_l|, |b_l| \le 2^{34}` to cover the truncated
steps.

Schedule
^^^^^^^^

``rbl_excision`` holds the sequencer, the strobe registers and the output
words. Each pulse job has its own states in a child, and the sequencer stays
in one state of its own while the child runs the job. The children are:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``rbl_excision_fill``
     - span of each close, the mains and word sums of its baseline, and the line fill
   * - ``rbl_excision_decay``
     - pending measurement, gap choice, decay sums, ratio and table search, kept indices
   * - ``rbl_excision_tails``
     - tail slots, hand-over and in-place corrections
   * - ``rbl_excision_line``
     - the three line RAMs and their one port
   * - ``rbl_excision_mains``
     - the shared multiplier, the mains estimate and the tracker
   * - ``rbl_excision_tracker``, in ``rbl_excision_mains``
     - weights and slow means
   * - ``rbl_excision_phase``, in ``rbl_excision_mains``
     - phase counters and the lookups of the generated ``rbl_excision_table``
   * - ``rbl_excision_divider``
     - restoring divider

The distance modulo 128 (``ahead``), the word clamp (``clamp_word``) and the
tail magnitude (``tail_magnitude``) are defined once in ``rbl_pkg``.

One sequencer serves the three leads with one 36 by 19-bit signed multiplier,
whose product is registered before any sum, and one restoring divider. Every
product is one pass: :math:`|V| \cdot f`, :math:`a \cdot S`, :math:`b \cdot
S` and :math:`e \cdot S`. Each 512-cycle slot starts at the CIC strobe with
the slot work, which runs ahead of every pulse job:

- for each lead, the clear and the hand-over, the input word and the steps of
  its two tails (two passes, three cycles)
- the triggers of the strobe and a copy of the weights when the strobe starts
  a close, a fill or a measurement (one cycle)
- for each lead, the tracker update (four passes, five cycles)
- for each lead, a read of the word that leaves at the next strobe into the
  output register (two cycles)

The slot work takes 32 cycles. It starts within four cycles of the strobe,
or after the word sums of a close when they are under way, so it ends at
most about 90 cycles after the strobe (``a_slot_budget`` checks that it ends
before the next one). The pulse jobs take the rest of the slot, and each
uses the weight copy of the strobe that started it, so its result does not
depend on how long it takes. They run in this order: the measurement, the
mains sums of a close, the in-place corrections of a new tail, the word sums
of a close, the fill.

.. list-table::
   :header-rows: 1

   * - Job, three leads
     - Passes
     - Counted cycles
     - Measured cycles
     - Deadline
   * - measurement, with the divisions and the table search
     - 99
     - 228
     - 228 (263 from the strobe)
     - end of its own slot (``a_measure_in_slot``)
   * - mains sums of a close
     - 48
     - 72
     - 72 (120)
     - end of its own slot
   * - in-place correction, at most 42 words a lead
     - 126
     - 378
     - 253 (1,579)
     - before sample :math:`m + 4` (``a_handover_complete``)
   * - word sums of a close
     - 0
     - 48
     - 48 (385)
     - before the fill
   * - fill, :math:`L = 52`
     - 324
     - 580
     - 463 (652), at :math:`L \le 39`
     - before word :math:`B + 1` leaves, at least 11 slots (``a_line_reach``)

The fill and the correction give way to the slot work between two words, and
the fill gives way to the correction. The heaviest strobe, a close that also
makes a measurement and starts its fill, is followed by about 1,300 cycles
of jobs, which end within three slots. The counted cycles follow from the
states of the sequencer and its children.

The measured cycles are the worst case of the test ``decimator_excision``
(``make test``, from ``dv/lists/excision.txt``), whose ten spans reach
:math:`L = 39`. The testbench counts, from probes of the RTL, the cycles that
the sequencer spends in the states of each job. The figure in parentheses
runs from the CIC strobe that started the job to its last cycle, and for a
correction from the strobe of its measurement. The testbench prints both
figures at the end of the test.

Run and clear
^^^^^^^^^^^^^

While ``run_i`` is low or ``clear_i`` is high, the sample count, the phase
counters, every tail, kept index, weight, mean, pending span and measurement
and the sequencer are cleared, and ``rst_ni`` does the same. The words of the
line are not cleared, because :math:`d_l[n]` reads zero until sample 64, and
no step reads a word older than the run.

FIR stages
----------

The coefficients are in ``rtl/rbl_fir_table.sv``, which
``scripts/design_fir.py`` generates. Entry ``tap_i = k`` with ``stage_i = 0``
is :math:`h_1[k]` for :math:`0 \le k \le 30`, and with ``stage_i = 1`` it is
:math:`h_2[k]` for :math:`0 \le k \le 62`. Both sets are 18-bit signed and
symmetric. Their sums are exact:

.. math::

   \sum_k h_1[k] = 2^{18}, \qquad \sum_k h_2[k] = 9 \cdot 2^{16}

Stage 1 produces :math:`s[m]` after every fourth CIC sample, and stage 2
produces the tick sample :math:`y[t]` after every fourth stage-1 sample.
Stage 1 reads the words :math:`d[j]` that leave the excision delay line
(:math:`d[j] = c[j-64]` when no pulse is marked). Samples before the start of
the run are zero.

.. math::

   s[m] = \left\lfloor \frac{\sum_{k=0}^{30} h_1[k]\, d[4m+3-k] + 2^{15}}{2^{16}} \right\rfloor

   y[t] = \left\lfloor \frac{\sum_{k=0}^{62} h_2[k]\, s[4t+3-k] + 2^{17}}{2^{18}} \right\rfloor

The floor is an arithmetic right shift, so both stages round half up. The sums
are exact in a 46-bit accumulator, whose largest value is below
:math:`2^{42.1}`. The stage-1 result is at most 5,343,104 in magnitude and
needs no saturation. It is stored in 24 bits.

Output and saturation
---------------------

The tick sample of lead :math:`l` is :math:`y[t]` clamped to
:math:`[-2^{23}, 2^{23}-1]`. ``sample_o.saturated[l]`` is set for that tick
exactly when the clamp changed the value.

The DC gain is 9 from a CIC sample to the output, which puts a full-scale
input (every bit 1) at :math:`9 \cdot 2^{20} = 9{,}437{,}184`, or
:math:`1.125 \cdot 2^{23}`. A constant stream of ones therefore settles at
8,388,607 with the flag set, and a stream of zeros at -8,388,608 with the flag
set. A modulator input whose average stays within :math:`\pm 8/9` of full
scale (about 0.889) never clips, which covers the stable range of a
second-order modulator.

Timing branch
-------------

Each lead's clamped tick sample :math:`y[t]` (the value in ``sample_o``) also
enters a 32-word ring of its own in the FIR history, and the engine filters it
once per tick:

.. math::

   u[t] = \left\lfloor \frac{\sum_{k=0}^{20} h_M[k]\, y[t-k] + 2^{19}}{2^{20}} \right\rfloor

Samples before the start of the run are zero, as in the other stages. The
timing sample of lead :math:`l` is :math:`u[t]` clamped to
:math:`[-2^{23}, 2^{23}-1]`, and it carries the index of tick :math:`t`, the
newest sample it contains. The clamp has no flag. The sums are exact in the
46-bit accumulator, whose largest value is below :math:`2^{43.1}`.

:math:`M` is the mains setting, sampled from ``mains_60_i`` in the cycle after
the ``sample_valid_o`` strobe of tick :math:`t`, and ``timing_mains_60_o``
reports it with the sample. Connect ``mains_60_i`` to the conditioning
engine's ``mains_60_o``. A commit that takes effect at tick :math:`t` then
applies to the timing sample of tick :math:`t` and to the conditioned sample
of tick :math:`t` alike. The ring holds tick samples rather than filter
state, so the first timing sample after a change is already the new set's
complete output, and the delay does not change.

Both coefficient sets are 18-bit signed, symmetric (:math:`h_M[20-k] =
h_M[k]`) and sum to exactly :math:`2^{20}`, so the DC gain is one. The 50 Hz
set is a 20-tap moving sum convolved with (1, 1), which puts zeros on every
multiple of 50 Hz up to 500 Hz. The 60 Hz set puts unit-circle zero pairs on
60 to 480 Hz, and its four remaining zeros come from a least-squares fit for
a flat passband up to 25 Hz. Both are scaled and rounded, and the rounding
residue goes into the centre tap.

.. list-table::
   :header-rows: 1

   * - :math:`k`
     - :math:`h_{50}[k]`
     - :math:`h_{60}[k]`
   * - 0
     - 26,214
     - -9,403
   * - 1
     - 52,429
     - 15,997
   * - 2
     - 52,429
     - 38,255
   * - 3
     - 52,429
     - 66,823
   * - 4
     - 52,429
     - 67,975
   * - 5
     - 52,429
     - 60,667
   * - 6
     - 52,429
     - 64,414
   * - 7
     - 52,429
     - 61,745
   * - 8
     - 52,429
     - 63,916
   * - 9
     - 52,429
     - 61,996
   * - 10
     - 52,426
     - 63,806

``rtl/rbl_pkg.sv`` gives the length as ``TimingTaps`` (21) and the delay in
ticks per setting as ``TimingDelay`` (10 at 50 Hz and 10 at 60 Hz). A
feature at the modulator input therefore reaches the timing sample whose
index is about 18.81 ticks later.

Timing
------

Cycle numbers below count from the ``mod_bit_valid_o`` cycle that carries the
named bit.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``cic_valid_o`` with :math:`c[j]`
     - 2 after bit :math:`32j+31`
   * - ``sample_valid_o`` with :math:`y[t]`
     - 288 after bit :math:`512t+511`
   * - ``timing_valid_o`` with :math:`u[t]`
     - 356 after bit :math:`512t+511`

While the filters run, ``cic_valid_o`` strobes every 512 cycles and
``sample_valid_o`` every 8,192 cycles. The first tick of a run comes 288
cycles after its 512th accepted bit. The FIR engine needs 285 cycles for the
six passes of a tick and starts the three timing passes in the second cycle
after ``sample_valid_o``. They take 63 cycles, the pipeline three more, and
``timing_valid_o`` follows exactly 68 cycles after ``sample_valid_o``. The
engine is idle when the next CIC sample arrives, so the spacing never varies.
Every ``sample_valid_o`` is followed by ``timing_valid_o`` exactly 68 cycles
later, also when ``run_i`` falls in between, and the timing sample has the
same value as without the stop. A ``clear_i`` from the ``sample_valid_o``
cycle up to the cycle before the timing strobe drops that tick's timing
sample, as the clear also drops the tick in the rest of the signal path. A
run that is started again within the 68 cycles begins from a zero state as
usual. The finishing passes read the timing ring with the fill count of
their own tick, and the first CIC sample of the new run comes at least 498
cycles after the restart, so the two never meet.

The CIC and both FIR stages have linear phase. Their group delay is 4,510
modulator bits (62 in the CIC, 480 in stage 1, 3,968 in stage 2), and the
delay line adds 2,048 bits (64 CIC samples), which is 12.8086 ms or 12.8086
ticks in all. Tick :math:`t` therefore represents the input at bit
:math:`512t - 6047` of the run. With the capture and the 288-cycle engine
latency, a feature at the modulator input appears at ``sample_valid_o``
about 12.844 ms later. The delay line adds exactly 32,768 cycles to every
path after the CIC and changes no strobe time.

Frequency response
------------------

``scripts/design_fir.py`` designs the stages with SciPy (Remez for stage 1,
least squares for stage 2 against the inverse of the CIC and stage-1
passband), quantizes them and prints these figures for the quantized
coefficients, relative to the DC gain.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - passband 0 to 150 Hz
     - -0.0013 to +0.0009 dB
   * - stopband from 500 Hz, at every rate up to 256 kHz
     - below -84.3 dB
   * - worst alias into 0 to 150 Hz after decimation
     - -98.5 dB
   * - DC gain, bit stream of ones to output
     - 9,437,184

The script also prints the timing sets.

.. list-table::
   :header-rows: 1

   * - Figure
     - 50 Hz set
     - 60 Hz set
   * - delay
     - 10 ticks
     - 10 ticks
   * - -3 dB corner
     - 22.10 Hz
     - 26.76 Hz
   * - mains and every harmonic up to 500 Hz
     - below -108.4 dB
     - below -107.4 dB
   * - largest gain above 1.1 times the mains frequency
     - -13.4 dB
     - -13.0 dB
   * - white-noise gain
     - 0.2208
     - 0.2431

History RAM
-----------

Each lead has its own FIR history of 128 words of 24 bits. Words 0 to 31 hold
the stage-1 ring of CIC samples, words 32 to 95 the stage-2 ring of stage-1
results and words 96 to 127 the timing ring of tick samples. ``rbl_ram_sp``
places each history on one ``fakeram7_128x64`` macro and leaves its upper 40
bits unused.

A CIC sample write, a write-back and a tap read never meet on one lead's
history in the same cycle, and every tap cycle reads the history of its lead.
The engine takes the read data only in the cycle after that read, so it does
not depend on what the macro returns after a write or idle cycle. The
assertions ``a_one_access`` and ``a_tap_read`` check both rules.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells after synthesis
     - Area (um2)
     - Measured by
   * - ``rbl_fir_engine``
     - 9,734, three macros included
     - 2,095, of which 1,032 for the macros
     - synthesis step of ``make pnr UNIT=rbl_fir_engine``
   * - ``rbl_decimator``
     - 18,967, three macros included
     - 3,159
     - the flow's ``synth`` target with ``syn/pnr/config.mk`` and ``RBL_UNIT=rbl_decimator``

The area counts each macro at 344 um2, the area in its Liberty file, while
its LEF gives 16.72 by 21.60 um (361 um2).

Registers
---------

The decimator has no registers of its own. ``CTRL.RUN`` drives ``run_i`` and
a soft reset pulses ``clear_i``. Every ``sample_valid_o`` strobe advances the
48-bit timebase.

Verification
------------

The testbench ``dv/unit/decimator/tb_decimator.sv`` drives each lead from a
behavioural second-order modulator (or a fixed or random bit source) one cycle
after every rising edge of ``mod_clk_o``. It checks every captured bit against
the bit the modulator drove, the 8,192-cycle tick spacing and the saturation
rules, and logs every accepted bit and output with its cycle. The post-check
``dv/unit/decimator/check_decimator.py`` recomputes every CIC, tick and
timing sample bit-exactly from the logged bits and mains settings with the
formulas on this page, checks the port timing above and measures tone levels
in the output. It also checks that
the table matches a fresh run of the design script.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``decimator_saturation``
     - ones on lead 0, zeros on lead 1, a 0.85 full-scale 5 Hz sine on lead 2, 250 ticks
     - pass, leads 0 and 1 on their rails with the flag from tick 20, lead 2 never clips
   * - ``decimator_sine``
     - 0.5 at 40 Hz, 0.3 at 120 Hz, 0.8 at 7 Hz, 1,100 ticks
     - pass, gains +0.0004, +0.0004 and 0.0000 dB
   * - ``decimator_random``
     - random three-tone input with dither on leads 0 and 1, random bits with railed stretches on lead 2, running from the first cycle after reset, 300 ticks
     - pass, lead 2 clips on both rails
   * - ``decimator_stopband``
     - 0.5 at 700, 1,030 and 4,010 Hz, 1,100 ticks
     - pass, aliases at -113.3, -114.6 and -106.4 dB
   * - ``decimator_run_clear``
     - stop in the middle of the stage-2 passes, clear and reset in the middle of a pass, a 700-cycle stop, a clear
     - pass, no CIC sample or tick while stopped, six runs each exact from a zero state
   * - ``decimator_timing_impulse``
     - 1 ms pulses at 0.5 of full scale every 100 ticks, 650 ticks at 50 Hz, then 650 at 60 Hz
     - pass, each pulse's centroid 10.0000 ticks later in the timing samples at both settings
   * - ``decimator_timing_mains50``
     - 50, 150 and 250 Hz, then 5, 100 and 200 Hz, 1,100 ticks each
     - pass, harmonics -114.6 to -108.2 dB against the tick samples, 5 Hz at -0.14 dB as designed
   * - ``decimator_timing_mains60``
     - 60, 180 and 300 Hz, then 5, 120 and 240 Hz, 1,100 ticks each
     - pass, harmonics -130.5 to -108.0 dB against the tick samples, 5 Hz at -0.10 dB as designed
   * - ``decimator_timing_switch``
     - setting changed 0, 1, 2, 40, 67 and 5,000 cycles after a tick strobe, a clear 30 cycles into the timing passes
     - pass, every timing sample exact with the setting it reports
   * - ``decimator_stop_sweep``
     - a stop from every cycle 0 to 67 after a tick strobe, each for one cycle, up to the timing strobe or for 100 cycles, two ticks into each run
     - pass, every stopped tick's timing sample 68 cycles after its strobe and exact, every new run exact from a zero state
   * - ``decimator_stop_restart``
     - one-cycle stops 0 and 67 cycles after a tick strobe with 25 ticks after each, a stop one cycle before the strobe, clears with a stop in the same cycle, in the next cycle, 67 and 68 cycles after the strobe and just after a one-cycle stop
     - pass, every timing sample exact, kept after each stop and dropped by each clear up to 67 cycles after its tick strobe
   * - ``decimator_excision``
     - paced pulses with overshoots and span messages, close pairs, a railed lead, an unusable lead and a mains change, about 1,000 ticks
     - pass, every tick sample exact against the Python excision model over 10 spans and 25 tails, job cycles in the schedule above

Every test is bit-exact against the model. The tests run with a random initial
state and assertions on. A gate-level run has not been made.

Only ``decimator_excision`` sends span messages, so every other decimator test
sees the delay line as an exact delay of 64 samples. Excision on the whole
signal path is checked on the signal-path bench, where the tests of
``dv/lists/excision.txt`` compare every conditioned sample, tick-bus sample,
timing sample and pacer window of paced records with the signal model.

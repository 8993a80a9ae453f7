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
and sample counters, the FIR history fill counts and the FIR sequence are
cleared, and a pass that is under way is dropped without an output. The
modulator clock and ``mod_bit_valid_o`` carry on.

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
``cic_o`` and ``sample_o`` keep their last values.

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
Samples before the start of the run are zero.

.. math::

   s[m] = \left\lfloor \frac{\sum_{k=0}^{30} h_1[k]\, c[4m+3-k] + 2^{15}}{2^{16}} \right\rfloor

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
Like the other strobes, ``timing_valid_o`` appears only when the filters ran
in every cycle up to the one before it. A stop or a clear in the 68 cycles
after ``sample_valid_o`` therefore drops that tick's timing sample.

The CIC and both FIR stages have linear phase. Their group delay is 4,510
modulator bits (62 in the CIC, 480 in stage 1, 3,968 in stage 2), which is
8.8086 ms or 8.8086 ticks. Tick :math:`t` therefore represents the input at
bit :math:`512t - 3999` of the run. With the capture and the 288-cycle engine
latency, a feature at the modulator input appears at ``sample_valid_o``
about 8.844 ms later.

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
     - pass, no output while stopped, six runs each exact from a zero state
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

Every test is bit-exact against the model. The tests run with a random initial
state and assertions on. A gate-level run has not been made.

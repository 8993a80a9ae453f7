Signal quality
==============

The signal quality unit (``rbl_signal_quality``) adds four flags per lead to
every conditioned sample and drives the tick bus. The flags are lead-off,
saturation, flat line and muscle noise (``quality_t``). Lead-off and
saturation are decided for every tick. Flat line and muscle noise are decided
once per block of ticks and hold until the next block ends. The unit also
drives ``usable_o``, the leads that the QRS detector may use in that tick.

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
   * - ``lead_off_i``
     - in
     - ``[NumLeads-1:0]``
     - lead-off comparator per lead, asynchronous, 1 means off
   * - ``mod_bit_valid_i``, ``mod_bit_i``
     - in
     - 1, ``[NumLeads-1:0]``
     - captured modulator bits from the decimator
   * - ``debounce_i``
     - in
     - 8
     - ``LEAD_OFF_DEBOUNCE``, ticks
   * - ``run_limit_i``
     - in
     - 16
     - ``RUN_LIMIT``, modulator bits
   * - ``flat_threshold_i``
     - in
     - 24
     - ``FLAT_THRESHOLD``
   * - ``noise_threshold_i``
     - in
     - 32
     - ``NOISE_THRESHOLD``
   * - ``in_valid_i``, ``in_i``
     - in
     - 1, ``cond_sample_t``
     - conditioned sample, one per tick
   * - ``tick_valid_o``, ``tick_o``
     - out
     - 1, ``tick_bus_t``
     - tick bus
   * - ``usable_o``
     - out
     - ``[NumLeads-1:0]``
     - leads with lead-off and saturation both clear

Ticks and timing
----------------

Every ``in_valid_i`` cycle is one tick. Ticks are counted from 0 after reset
or a clear, and that count, not ``in_i.index``, sets the block boundaries.
``tick_valid_o`` is asserted exactly one cycle after ``in_valid_i``. In that
cycle ``tick_o.index``, ``tick_o.sample`` and ``tick_o.beat_sample`` equal the
fields of ``in_i`` from the ``in_valid_i`` cycle, ``tick_o.quality`` holds the
flags of the tick and ``usable_o[l]`` is high when lead :math:`l` has neither
lead-off nor saturation set. All outputs hold until the next strobe.

``in_valid_i`` may be asserted in consecutive cycles, so the minimum spacing is
one cycle. The register inputs are read in the ``in_valid_i`` cycle.

Lead-off
^^^^^^^^

``lead_off_i`` passes through a two-flop ``rbl_sync``, and its output in the
``in_valid_i`` cycle is the sampled value :math:`L` of the tick. Each lead
keeps a flag :math:`F` and an 8-bit count :math:`C`, both zero after reset or
a clear. Let :math:`D` be ``debounce_i``, or 1 when ``debounce_i`` is zero.
At each tick:

- if :math:`L = F`, then :math:`C \leftarrow 0`
- else if :math:`C + 1 \ge D`, then :math:`F \leftarrow L` and :math:`C \leftarrow 0`
- else :math:`C \leftarrow C + 1`

The lead-off flag of the tick is the new :math:`F`. The flag thus changes in
the :math:`D`-th consecutive tick that samples the new value, and any tick
that samples the old value restarts the count.

Saturation
^^^^^^^^^^

The saturation flag of a tick is set when ``in_i.saturated[l]`` is set or when
a long modulator run was seen since the previous tick.

Each lead keeps a 16-bit run length :math:`R` (zero after reset or a clear)
and the previous bit :math:`P`. On every ``mod_bit_valid_i`` cycle, with
:math:`b` = ``mod_bit_i[l]``:

- if :math:`R \ne 0` and :math:`b = P`, then :math:`R \leftarrow \min(R + 1, 65535)`
- else :math:`R \leftarrow 1`
- then :math:`P \leftarrow b`

A bit whose new :math:`R` is greater than ``run_limit_i`` is a hit. A hit in
any ``mod_bit_valid_i`` cycle after the previous ``in_valid_i`` cycle, up to
and including the current one, sets the flag of the current tick. Runs are
counted across tick boundaries, so a run that began in an earlier tick sets
the flag as soon as its total length passes the limit, and keeps setting it
in every tick in which it grows further. A ``run_limit_i`` of 65535 disables
the check.

Flat line
^^^^^^^^^

Flat line is decided over blocks of 2,048 ticks: block :math:`k` holds ticks
:math:`2048k` to :math:`2048k + 2047`. In the last tick of a block, the flag of
each lead is set when the largest ``in_i.sample[l]`` of the block minus the
smallest, computed without overflow, is less than ``flat_threshold_i``. The
flag is zero until the first block ends and otherwise holds the result of the
last completed block. A block of 2,048 ticks always holds at least one QRS
complex at 30 beats per minute or faster, so a live lead never looks flat.

Muscle noise
^^^^^^^^^^^^

With :math:`x[i]` = ``in_i.sample[l]`` of tick :math:`i`, the second
difference is

.. math::

   d[i] = \begin{cases} x[i] - 2x[i-1] + x[i-2] & i \ge 2 \\ 0 & i < 2 \end{cases}

and it uses the two previous ticks whatever block they fall in. Muscle noise is
decided over blocks of 256 ticks: in the last tick of each block, the flag is
set when the sum of :math:`|d[i]|` over the block's 256 ticks is greater than
``noise_threshold_i``. The sum is at most :math:`2^{33}` and is computed in 34
bits, so it never wraps. The flag is zero until the first block ends and
otherwise holds the result of the last completed block.

Reset defaults
--------------

The thresholds assume that 1 mV at the electrodes spans 65,536 LSB of the
conditioned sample (about 1/144 of the modulator's full scale). Scale them
with your front end's gain.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset
     - Meaning at 65,536 LSB per mV
   * - ``LEAD_OFF_DEBOUNCE``
     - 16
     - 16 ms
   * - ``RUN_LIMIT``
     - 64
     - runs of 65 or more equal modulator bits
   * - ``FLAT_THRESHOLD``
     - 0x002000 (8,192)
     - 0.125 mV peak to peak over 2.048 s
   * - ``NOISE_THRESHOLD``
     - 0x00060000 (393,216)
     - about 0.05 mV RMS of 20 to 150 Hz noise

A clean 1 mV ECG from 30 to 240 beats per minute, with 0.5 mV of baseline
wander and 0.05 mV of residual mains at 60 Hz, gives a block range of at least
85,000 LSB and a second-difference sum below 140,000 LSB, so it raises
neither flag.

Reset and clear
---------------

``rst_ni`` and ``clear_i`` set every flag, count and run length to zero,
restart the tick count and set ``tick_o`` and ``usable_o`` to zero.
``tick_valid_o`` is low in the cycle after a clear even if ``in_valid_i`` was
high with it.

Verification
------------

The testbench ``dv/unit/signal_quality/tb_signal_quality.sv`` contains a
behavioural model of the rules on this page. It compares the whole tick bus
and ``usable_o`` with the model after every tick, and each directed test also
checks that its flags changed at the intended tick.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``signal_quality_lead_off``
     - debounce of 5 at 4 and 5 ticks, a one-tick glitch restarting the count, debounce 0 and 1, lead-off in the middle of a flat and noise window
   * - ``signal_quality_saturation``
     - decimator flag for one tick, runs of 8 and 9 against a limit of 8, a run of 9 split 5 and 4 across a tick, a hit in the tick's own cycle, limit 65535
   * - ``signal_quality_flat``
     - block ranges of 999, 1,000 and 1,001 against a threshold of 1,000, full-scale swing
   * - ``signal_quality_noise``
     - block sums of 3,996, 4,000 and 4,004 against a threshold of 4,000, full-scale alternation without wrap
   * - ``signal_quality_clean_ecg``
     - reset defaults with a clean ECG at 30, 120 and 240 beats per minute (no flag), then a flat lead and a lead with 0.05 mV RMS of white noise (flagged)
   * - ``signal_quality_random``
     - 40,000 ticks at spacings of 1 to 5 cycles, random runs, bouncing comparators, a clear with a tick in its cycle, a reset with a tick in the first cycle after it

Every test passes with a random initial state and assertions on.

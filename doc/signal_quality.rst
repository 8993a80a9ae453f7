Signal quality
==============

The signal quality unit (``rbl_signal_quality``) adds four flags per lead to
every conditioned sample and drives the tick bus. The flags are lead-off,
saturation, flat line and muscle noise (``quality_t``). Lead-off and
saturation are decided for every tick. Flat line and muscle noise are decided
once per block of ticks and hold until the next block ends. The unit also
drives ``usable_o``, the leads that the QRS detector may use in that tick,
and ``restore_o``, which asks the conditioning engine to restore a lead's
filter chain when the lead comes back into use.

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
     - leads with lead-off and saturation both clear, the restore mark not counted
   * - ``restore_o``
     - out
     - ``[NumLeads-1:0]``
     - leads whose conditioning chain the next tick restores
   * - ``restore_count_o``
     - out
     - ``[NumLeads-1:0][7:0]``
     - restore requests per lead, wrapping

Ticks and timing
----------------

Every ``in_valid_i`` cycle is one tick. Ticks are counted from 0 after reset
or a clear, and that count, not ``in_i.index``, sets the block boundaries.
``tick_valid_o`` is asserted exactly one cycle after ``in_valid_i``. In that
cycle ``tick_o.index``, ``tick_o.sample`` and ``tick_o.beat_sample`` equal the
fields of ``in_i`` from the ``in_valid_i`` cycle, ``tick_o.quality`` holds the
flags of the tick and ``usable_o[l]`` is high when lead :math:`l` has neither
lead-off nor saturation set, where saturation that comes from the restore mark
alone does not count. All outputs hold until the next strobe.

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
a long modulator run was seen since the previous tick. It is also set on the
usable ticks of a returning lead up to its restore (see Restore request).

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

Restore request
^^^^^^^^^^^^^^^

A lead that was flagged and is usable again gets its conditioning chain
restored once the decimator output is free of the flagged input (see the
conditioning engine page). Each lead keeps a return bit W, a 5-bit return
count N, which reaches at most 21, and a restore mark M, all zero after reset
or a clear. With U the lead's value of ``usable_o`` for the tick, the unit
updates W and N at each tick as follows:

- if U is 0, then W becomes 1 and N becomes 0
- else if W is 1 and N + 1 equals 22 (``RestoreDelay``), the tick raises a
  restore request, and W and N become 0
- else if W is 1, then N becomes N + 1

``restore_o[l]`` is high from the ``tick_valid_o`` cycle of a tick that raises
a request for lead l until the next ``tick_valid_o``, and low otherwise. The
conditioning engine samples it with its next ``in_valid_i``, so the lead is
restored in the program of the following tick, the restore tick. When n is
the first usable tick after one or more flagged ticks, the request is raised
with tick n + 21 and the chain is restored in tick n + 22, provided that ticks
n to n + 21 are all usable. A flagged tick in between starts the wait again.

The delay of 22 ticks is the shortest that keeps every flagged input out of
the restore. By the formulas of the decimator page, the decimator sample of
tick m reads stage-1 samples 4m - 59 to 4m + 3, which read the words 16m - 263
to 16m + 15 that leave the excision delay line. The line delays by 64 samples,
so these are CIC samples 16m - 327 to 16m - 49, and the sample of tick m is
computed from modulator bits 512m - 10557 to 512m - 1537. In the block, the
``in_valid_i`` of tick t comes 408 cycles after bit 512t + 511 (288 cycles in
the decimator and 120 in the conditioning engine), so the run hits of tick t
cover every bit up to 512t + 536. The decimator flag of tick t comes from its
own sample, whose bits end at bit 512t - 1537, well before the bounds below.
The lead-off comparator is sampled only once per tick, in the same cycle as
the run hits. With a debounce of 2 or more, tick n - 1 has already sampled the
electrode as connected, which bounds the flagged input at bit 512n + 24. With
a debounce of 0 or 1, only the sample of tick n does, at bit 512n + 536. The
sample of tick n + 22 starts at bit 512n + 707, after both bounds, while the
sample of tick n + 21 starts at bit 512n + 195.

In the block, ``restore_o`` of tick m - 1 changes 121 cycles after the
conditioning engine's ``in_valid_i`` of that tick, at least 7 cycles before
the engine's next ``in_valid_i``, because the engine's ticks are at least 128
cycles apart.

The request is taken when the lead's usable value returns, not when lead-off
or saturation alone ends. While lead-off is still set the electrode is off,
and while saturation is still set the input is still on a rail, so a restore
then would take the steady state of a sample that means nothing. A lead that
is flagged again in the restore tick itself is still restored in that tick,
because its request came with the tick before, and its next return raises
another request. A pacer pulse that drives the modulator past full scale for
more than ``RUN_LIMIT`` bits also flags its lead, so that lead is restored 22
ticks after the flag clears, like any other return.

The restore mark keeps the settling ticks out of clean beat records. Ticks n
to n + 21 carry the decimator's settling and the old ringing of the chain, and
the restore tick carries the step to the restored value, but the lead's own
lead-off and saturation tests pass them all. M is updated at each tick as
follows:

- if U is 0, then M becomes 1
- else if ``restore_o[l]`` was high before the tick, so the previous tick
  raised the request, then M becomes 0

In a tick in which U is 1 and M is 1 before the update, the saturation flag of
the lead in ``tick_o.quality`` is set. Ticks n to n + 22 therefore report
saturation, the restore tick included, and the flag clears from tick n + 23
on. Beat quality masks, ``QUALITY`` and the rhythm unit see the mark like
any other saturation. It never reaches ``usable_o``, because U must follow the
lead's own flags to count the return, so the QRS detector uses the lead
during the mark as before. A flagged tick reports lead-off and saturation
exactly as it did without the mark.

A lead that is usable from the first tick after a reset or a clear has W and
M at 0 and is not restored until it has been flagged, so a lead that never
goes off keeps its samples and flags as before. The soft reset leaves no
flagged input behind, because its clear also empties the decimator's filters,
which start again from zero (see the decimator page).

``restore_count_o[l]`` counts the requests of lead l in 8 bits, wraps at 256
and changes in the ``tick_valid_o`` cycle of the request. The engine carries
out every request in the next tick unless a clear comes first, which also
sets the counts to zero.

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
restart the tick count and set ``tick_o``, ``usable_o``, ``restore_o``, the
return bits, the return counts, the restore marks and ``restore_count_o`` to
zero.
``tick_valid_o`` is low in the cycle after a clear even if ``in_valid_i`` was
high with it.

Verification
------------

The testbench ``dv/unit/signal_quality/tb_signal_quality.sv`` contains a
behavioural model of the rules on this page. It compares the whole tick bus,
``usable_o``, ``restore_o`` and ``restore_count_o`` with the model after every
tick, and each directed test also checks that its flags changed at the
intended tick.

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
   * - ``signal_quality_restore``
     - ``restore_o``, ``restore_count_o`` and the restore mark for a return from lead-off alone, from the decimator flag alone, from a modulator run alone and from overlapping causes, a flagged tick when N is 20 and when N is 21, a flagged restore tick, requests of two leads in one tick, the count wrapping after 256 requests, a clear with a request high

The signal path test ``signal_path_restore_zero`` runs the decimator, the
conditioning engine and this unit against the signal model. Leads 1 and 2
carry constant levels and return from lead-off together in four rounds, with
debounces of 1, 2, 0 and 4 and the standard sections at three settings. Both
are released 18 cycles before the lead-off sample of a tick, lead 1 moves to
a new level in that cycle and lead 2 moved 2,112 bits earlier. The test
checks that both leads are restored in one tick and read exactly 0 in every
conditioned sample from that tick on.

Every test passes with a random initial state and assertions on.

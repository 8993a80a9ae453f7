Conditioning engine
===================

The conditioning engine (``rbl_cond_engine``) filters the three decimated
leads once per tick. Every lead passes through a second-order high-pass, a
second-order notch and a second-order low-pass, in that order, and every
section can be bypassed. The sections use the modified delta-operator state
form of the thesis *A Delta-Operator Control System Processor* (chapter 4.4),
in which the states have the magnitude of the input, so corner frequencies
thousands of times below the 1 kHz sample rate keep both their coefficients
and their small signals.

One multiply-shift-accumulate datapath does all the arithmetic. A microprogram
of 32 instructions per lead is run for each lead in turn after every
``in_valid_i``. The sequencer stalls an instruction whose operand is still
being computed in the pipeline, so the microprogram is written in plain
dependency order. The three leads share one set of coefficients.

Section arithmetic
------------------

A section has the input ``v``, two states ``x1`` and ``x2`` and five
coefficients ``a1``, ``a2``, ``d``, ``c1`` and ``c2``. For each tick the engine
computes, with the states of the previous tick::

   sigma = v - x1 - x2
   y     = d * sigma + c1 * x1 + c2 * x2
   x1    = x1 + a1 * x2
   x2    = x2 + a2 * sigma

The output ``y`` is the input of the next section. The states are updated in
place in reverse order (thesis chapter 4.4.2): ``x1`` is updated first because
it needs the old ``x2``, and ``sigma`` carries the old ``x1`` into the update
of ``x2``, so only one state set is stored. At DC ``x2`` is zero and ``x1``
equals the input. A high-pass section has ``c1 = c2 = 0``, so its DC gain is
exactly zero whatever the other coefficients are.

In delta-operator terms (``delta = z - 1``) the section is::

   H(delta) = (d delta^2 + c2 a2 delta + c1 a1 a2) / (delta^2 + a2 delta + a1 a2)

A z-domain biquad ``(b0 + b1 z^-1 + b2 z^-2) / (1 + p1 z^-1 + p2 z^-2)`` maps
to ``a2 = p1 + 2``, ``a1 = (1 + p1 + p2) / a2``, ``d = b0``,
``c2 = (2 b0 + b1) / a2`` and ``c1 = (b0 + b1 + b2) / (a1 a2)``.

Number formats
--------------

States, ``sigma``, section outputs and every intermediate sum are signed
fixed-point words of 52 bits with 24 fraction bits. The 24-bit input sample
``s`` enters as ``s * 2^24``, so the word holds 4 overflow bits above the
input range (plus or minus 16 times full scale).

A coefficient is a signed 12-bit mantissa ``m`` and a 5-bit right shift ``e``
with the value ``m * 2^-e``. The design script picks for each coefficient the
largest shift whose rounded mantissa still fits. The data word of
``COND_COEF_DATA`` is:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - mantissa ``m``, two's complement
   * - 20:16
     - shift ``e``, 0 to 31
   * - others
     - read as zero, ignored on write

The microprogram also uses the unit coefficients +1 and -1 (``m`` = 1024 or
-1024 with ``e`` = 10). They are exact.

Rounding and saturation
-----------------------

Every instruction forms one product term from a 52-bit operand ``x`` and a
coefficient ``(m, e)``::

   p    = m * x                                  (exact)
   term = sat52(floor((p + 2^(e-1)) / 2^e))      (e > 0)
   term = sat52(p)                               (e = 0)

``sat52`` clamps to the 52-bit range, from ``-2^51`` to ``2^51 - 1``. The first
instruction of an accumulation loads the term and every further instruction
adds its term, ``acc = sat52(acc + term)``. The last instruction writes the
accumulator to its destination. Rounding is therefore half up, once per
product, and nothing else rounds inside the chain. Products with the unit
coefficients are exact, so ``sigma`` and the copies are exact.

The output of a lead is rounded and clamped to 24 bits::

   sample = sat24(floor((acc + 2^23) / 2^24))

Word length
-----------

The fraction width follows the rule of thesis chapter 4.5.2: ``x2`` must
respond to a 1-LSB change of the input, which needs ``log2(1/a2)`` fraction
bits, and ``x1`` needs ``log2(1/(a1 a2))``. The 0.05 Hz high-pass has
``a1 a2 = 9.9e-8``, which asks for 23.3 bits, so the word has 24.

An error analysis confirms that this is ample. Each rounded product adds an
error of at most half a fraction LSB. Its effect on the output is bounded by
the L1 norm of the impulse response from the point where it enters to the
chain output. The design script (``scripts/design_cond.py --bound``) sums
these norms over all five rounded products of every section, with the later
sections included, for every setting. The worst bound is:

.. list-table::
   :header-rows: 1

   * - Fraction bits
     - Worst error bound, output LSB
   * - 12
     - 0.77
   * - 14
     - 0.19
   * - 16
     - 0.048
   * - 20
     - 0.003
   * - 24
     - 0.0002

With 24 fraction bits the output therefore differs from an exact computation
with the same quantized coefficients by at most the final rounding (0.5 LSB)
plus 0.0002 LSB, as long as nothing saturates. The 0.05 Hz high-pass is the
largest contributor, because an error in its ``x1`` has a DC gain of ``1/a1``
(about 4,500).

The overflow bits cover the state gains of the standard sections. The
largest is the notch ``x1``, whose peak gain is the notch quality factor (10
at 50 Hz, 12 at 60 Hz), so a full-scale sinusoid at the notch frequency stays
inside 16 times full scale. Inputs that exceed the range saturate and do not
wrap.

Microprogram
------------

Each lead runs the same 32 instructions. ``V`` and ``SIGMA`` are working
registers shared by the leads, ``IN`` is the lead's captured input sample and
``OUT`` its output register. ``X1`` and ``X2`` are the states of the section
named in the row. An instruction marked *first* starts an accumulation and
one marked *last* writes it.

.. list-table::
   :header-rows: 1

   * - Step
     - Operation
   * - 0
     - ``V = IN``
   * - 1 to 10
     - high-pass section, in the order below
   * - 11 to 20
     - notch section
   * - 21 to 30
     - low-pass section
   * - 31
     - ``OUT = V``, rounded to 24 bits

The ten steps of a section are:

.. list-table::
   :header-rows: 1

   * - Step
     - Operand
     - Coefficient
     - Accumulation
   * - 1
     - ``V``
     - +1
     - first
   * - 2
     - ``X1``
     - -1
     -
   * - 3
     - ``X2``
     - -1
     - last, to ``SIGMA``
   * - 4
     - ``X1``
     - ``c1``
     - first
   * - 5
     - ``X2``
     - ``c2``
     -
   * - 6
     - ``SIGMA``
     - ``d``
     - last, to ``V``
   * - 7
     - ``X1``
     - +1
     - first
   * - 8
     - ``X2``
     - ``a1``
     - last, to ``X1``
   * - 9
     - ``X2``
     - +1
     - first
   * - 10
     - ``SIGMA``
     - ``a2``
     - last, to ``X2``

Note that ``y`` is accumulated as ``c1 x1 + c2 x2 + d sigma``. The order of
terms matters only when a partial sum saturates.

A bypassed section skips its ten steps, so its output is its input and its
states hold their values until the bypass is removed. The leads run in the
order 0, 1, 2.

Coefficient banks
-----------------

The engine holds an active bank, which the microprogram reads, and a shadow
bank, which software edits. Each bank holds 15 coefficients and the three
bypass bits. A commit copies the whole shadow bank into the active bank, so
the shadow always equals the active set plus the edits made since the last
commit, and a later commit never reverts an earlier one. Filter states are
kept across a commit.

``COND_COEF_INDEX`` addresses the shadow bank as follows. Indices not listed
read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Index
     - Section
     - Coefficients, in index order
   * - 0 to 4
     - high-pass
     - ``a1``, ``a2``, ``d``, ``c1``, ``c2``
   * - 8 to 12
     - notch
     - ``a1``, ``a2``, ``d``, ``c1``, ``c2``
   * - 16 to 20
     - low-pass
     - ``a1``, ``a2``, ``d``, ``c1``, ``c2``

The port behaviour is:

.. list-table::
   :header-rows: 1

   * - Request
     - Effect
   * - ``select_write_i``
     - loads the standard coefficients of the three settings in ``select_i`` [2:0] and the bypass bits ``select_i`` [6:4] into the shadow bank, replacing every earlier edit
   * - ``coef_write_i``
     - writes ``coef_data_i`` into the shadow coefficient at ``coef_index_i``
   * - ``coef_data_o``
     - shadow coefficient at ``coef_index_i``, combinational
   * - ``commit_i``
     - requests a commit

A commit takes effect in the first cycle, at or after the request, in which
``in_valid_i`` is high. At that clock edge the shadow bank is copied into the
active bank and the program of that tick, which starts in the next cycle,
uses the new coefficients. ``commit_pending_o`` is high from the cycle after
the request up to and including the cycle of the copy, and ``committed_o``
is high for one cycle in the cycle after the copy. A commit requested in the
same cycle as ``in_valid_i`` therefore takes effect for that tick and
``commit_pending_o`` does not rise. A request that arrives while a program
runs waits for the next tick, so no tick is ever computed with a mix of the
two banks.

The register block refuses ``COND_SELECT``, ``COND_COEF_DATA`` and
``COND_COMMIT`` writes while a commit is pending, and the engine asserts that
no ``select_write_i``, ``coef_write_i`` or ``commit_i`` arrives while
``commit_pending_o`` is high.

After reset both banks hold the high-pass at 0.5 Hz, the notch at 50 Hz and
the low-pass at 40 Hz, none bypassed, which is ``COND_SELECT`` = 0x01.

Standard sections
-----------------

``scripts/design_cond.py`` designs the sections with SciPy (Butterworth
high-pass and low-pass, and a notch with a 5 Hz bandwidth), maps them to the
delta form and quantizes them. ``rtl/rbl_cond_table.sv`` is generated from the
same script. The table gives the data words.

.. list-table::
   :header-rows: 1

   * - Section
     - ``select_i`` bit
     - ``a1``
     - ``a2``
     - ``d``
     - ``c1``
     - ``c2``
   * - high-pass 0.05 Hz
     - [0] = 0
     - 0x170747
     - 0x160747
     - 0x0A0400
     - 0x000000
     - 0x000000
   * - high-pass 0.5 Hz
     - [0] = 1
     - 0x13048A
     - 0x12048D
     - 0x0B07FB
     - 0x000000
     - 0x000000
   * - notch 50 Hz
     - [1] = 0
     - 0x0B060E
     - 0x0D0413
     - 0x0B07E0
     - 0x0A0400
     - 0x0B060E
   * - notch 60 Hz
     - [1] = 1
     - 0x0B068A
     - 0x0D056A
     - 0x0B07E0
     - 0x0A0400
     - 0x0B068A
   * - low-pass 40 Hz
     - [2] = 0
     - 0x0D04DA
     - 0x0C05A4
     - 0x1106D7
     - 0x0A0400
     - 0x0D04DA
   * - low-pass 150 Hz
     - [2] = 1
     - 0x0C06B3
     - 0x0A0502
     - 0x0D0432
     - 0x0A0400
     - 0x0C06B3

The frequency responses of these quantized sections and the group delay of
the chain are listed in the conditioning filter response page. At QRS
frequencies (10 to 20 Hz) the whole chain delays the signal by at most
7.4 ms with the 40 Hz low-pass and at most 2.9 ms with the 150 Hz low-pass.
The 40 Hz low-pass alone accounts for 5.9 to 6.6 ms of that.

Output
------

At ``in_valid_i`` the engine captures ``in_i`` and ``timebase_i``. After the
program of all three leads, ``out_valid_o`` is high for one cycle and
``out_o`` changes to the new values in that cycle. It holds them until the
next strobe.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``out_o.index``
     - ``timebase_i`` in the ``in_valid_i`` cycle
   * - ``out_o.sample[l]``
     - 24-bit output of the chain of lead ``l``
   * - ``out_o.beat_sample[l]``
     - ``sample[l] >>> beat_shift_i`` (arithmetic), clamped to 16 bits, with ``beat_shift_i`` taken in the cycle before the strobe
   * - ``out_o.saturated[l]``
     - ``in_i.saturated[l]`` of the ``in_valid_i`` cycle

``out_valid_o`` is high exactly 120 cycles after ``in_valid_i`` (a strobe in
cycle t gives the output in cycle t + 120), whatever the bypass bits and
coefficients. The program itself takes at most 119 cycles, and a bypassed
section only shortens it, so the output waits for a fixed count instead. The
interval between two ``in_valid_i`` strobes must be at least 128 cycles, and
the engine asserts it. The decimator delivers one every 8,192 cycles.

Lead restore
------------

When a lead comes back from lead-off or from a rail, its states still hold
the response to the rail, and the chain would ring for a long time. The
signal quality unit therefore raises ``restore_i[l]`` for the first tick
whose decimator sample of lead l holds no modulator bit taken while the lead
was flagged (see the signal quality page). The engine samples
``restore_i`` in the ``in_valid_i`` cycle. In the program of that tick, it
restores every section of lead l that is not bypassed to the steady state of
the section's present input.

In a restore tick each such section takes ``x1 = v`` and ``x2 = 0`` before its
ten steps, where ``v`` is the section's input in that tick, and then runs as
usual. With ``term`` the rounded product of the rounding rules, the steps
give::

   sigma = v - v - 0                              = 0
   y     = term(c1, v) + term(c2, 0) + term(d, 0) = term(c1, v)
   x1    = v + term(a1, 0)                        = v
   x2    = 0 + term(a2, 0)                        = 0

A product with a zero operand is zero for every coefficient, and the unit
products are exact. The restored state is therefore ``x1 = 1 * v`` with no
rounding and ``x2 = 0``, for every section and every coefficient set. The
only rounding is the section output ``term(c1, v)``, rounded half up like any
other product. These constants follow from the form of the section. In exact
arithmetic at a constant input, ``x1`` stands still only when ``x2`` is zero
and ``x2`` stands still only when ``sigma`` is zero, which forces
``x1 = v``. No table holds them and the design script does not compute them.
The state ``(v, 0)`` is also a fixed point of the integer arithmetic as long
as no sum saturates, so a following tick with the same input gives the same
states and the same output, and a restored lead with a constant input stays
still. Note that a lead left to settle by itself can come to rest anywhere in
the small dead band that the rounding of ``a1 x2`` and ``a2 sigma`` leaves
around that point, while the restore writes the point itself.

The restore works down the chain, because the input of each section is the
output of the section before it in the same tick. With the standard
sections, where the high-pass has ``c1 = 0`` and the notch and low-pass have
``c1 = 1`` exactly, a lead with the 24-bit input sample u is restored as
follows:

.. list-table::
   :header-rows: 1

   * - Sections in use
     - Restored states
     - Output sample in the restore tick
   * - high-pass, with or without the others
     - high-pass ``(u * 2^24, 0)``, notch and low-pass ``(0, 0)``
     - 0
   * - notch and low-pass, or one of them
     - each section in use ``(u * 2^24, 0)``
     - u
   * - none
     - no state changes
     - u

A bypassed section is skipped in a restore tick as in any other tick. Its
states keep their values, and the next section is restored from the
bypassed section's input. If you remove the bypass later, that section starts
from its old states, as it always has.

Every section is restored, not the high-pass alone. Restoring only the
high-pass would set its output to zero while the notch still holds the
rail's response, so the notch input would step by most of full scale and
ring for several hundred milliseconds. Restoring all three from the same
tick's input leaves no step between the sections. The output sample does
step in the restore tick, from the last ringing value to the steady-state
value, and that step reaches the muscle-noise sum of the signal quality
unit, the history and the snippets like any other sample. The signal
quality unit marks the restore tick and the ticks before it as saturated.

Note that the restore takes the section input of one sample, so it writes
the steady state only for a constant input. Whatever the input holds at the
restore sample beyond its baseline is treated as a step and decays with the
section's own time constants. In the double-precision model of the standard
sections with the 0.5 Hz high-pass, a restore on the apex of a 1 mV R wave
(a Gaussian with a standard deviation of 8 ms) leaves -0.71 mV at the output
20 ticks later, -0.66 mV after 100 ticks and +0.18 mV after 900 ticks. With
the 0.05 Hz high-pass the decay time constant is 4.5 s. Mains interference
in the input is not part of the restored state either. The notch starts
from ``(v, 0)``, so the mains passes it at first with its full amplitude and
then decays with the notch time constant of about 64 ticks. A chain
left unrestored after a rail is still far worse.

The restore adds no instruction. When step 1 of a restored section issues,
``X1`` takes the value of ``V`` and ``X2`` takes zero in the same cycle. The
sequencer already holds step 1 until ``V`` is written, and nothing in the
pipeline writes that section's states at that time. The states and working
registers are flip-flops in the datapath, so the two writes need no port of
their own and can share a cycle with the write-back of step 8 or step 10 of
the section before, which goes to other states. The program length and the
120-cycle output latency do not change.

The restore uses the active bank of its tick, like the rest of the program. A
commit that takes effect in the restore tick (copied in its ``in_valid_i``
cycle) therefore applies to the restore, bypass bits included. A commit still
pending in the restore tick takes effect at a later tick and keeps the
restored states, and because ``(v, 0)`` is the steady state under every
coefficient set, the chain stays settled. Only the ``c1`` of each section and
the bypass bits can change its outputs. The standard sections have the same
``c1`` at both settings.

Each lead is restored on its own request. Two or three leads can be restored
in the same tick, each in its own turn of the program, and the restore of
one lead leaves the others alone. A lead is restored only after it was
flagged with lead-off or saturation, so a lead that never goes off gives the
same samples as before.

Reset and clear
---------------

``rst_ni`` zeros every state, the working registers and ``out_o``, stops the
program, clears a pending commit and loads the reset coefficients into both
banks. ``clear_i`` zeros the states, the working registers and ``out_o`` and
stops a running program, so that tick produces no ``out_valid_o``. It keeps
both coefficient banks and a pending commit, because these follow the
registers, which a soft reset keeps. An ``in_valid_i`` in the cycle of
``clear_i`` is ignored, and so is ``restore_i`` with it. One in the next cycle
starts a normal tick from zero states. The engine keeps no restore state
between ticks, so nothing of a restore is left pending after a reset or a
clear.

Verification
------------

The unit testbench (``dv/unit/cond_engine``) starts from a random initial
state with assertions on and checks the bank protocol, the coefficient
readback, the exact output latency and the beat-path samples on every cycle.
It writes every input and output sample to its output folder, and
``check_cond.py`` runs two models over them: a double-precision model of the
same quantized coefficients, against which the target is 2 LSB, and an
integer model of the arithmetic on this page, which must match exactly. The
worst error against the double-precision model is also held to the 0.501 LSB
that the word-length analysis predicts.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Ticks
     - Worst error, LSB
   * - ``cond_random``
     - random walk and noise, reset settings, random spacing
     - 6,000
     - 0.500
   * - ``cond_ecg``
     - ECG-like waves with wander, 50 Hz mains and noise, 0.05 Hz high-pass
     - 20,000
     - 0.500
   * - ``cond_step``
     - 1-LSB step into the 0.05 Hz high-pass alone, then a -1-LSB step into the full chain
     - 16,000
     - 0.500
   * - ``cond_settings``
     - all 64 settings and bypass combinations, committed at random offsets from a tick
     - 19,200
     - 0.500
   * - ``cond_commits``
     - two commits to different sections, coefficient edits, a select after edits, unmapped indices
     - 3,000
     - 0.500
   * - ``cond_commit_edge``
     - commits from 3 cycles before to 3 cycles after a tick, and 60 cycles after one, during its program
     - 1,500
     - 0.500
   * - ``cond_clear``
     - ``clear_i`` during programs, between ticks, with a tick and with a commit pending
     - 4,000
     - 0.500
   * - ``cond_reset``
     - ``rst_ni`` during traffic with an edited shadow bank, a tick in the first cycle after it
     - 3,000
     - 0.500
   * - ``cond_spacing``
     - ticks exactly 128 cycles apart, beat shift 0 and 15
     - 2,000
     - 0.500
   * - ``cond_saturation``
     - full-scale square wave (outputs on the rails), then gains of 2047 that saturate the sums, checked against the integer model only
     - 4,000
     - 0.500
   * - ``cond_restore``
     - each lead railed at each sign and restored at every setting and bypass combination, a commit in the restore tick or the tick after it, two leads restored in one tick, ``clear_i`` in the ``in_valid_i`` cycle of a restore tick, random ``restore_i`` between ticks
     - 12,739
     - 0.500

Every sample of every test matched the integer model.

The double-precision model applies the same restore at the same sample
(``x1 = v`` and ``x2 = 0`` for every section in use), so the 2-LSB target
covers the restore ticks too. ``cond_restore`` also checks that a constant
input after a restore gives a constant output from the restore tick on.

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
     - 1
     - clock, active-low asynchronous reset
   * - ``clear_i``
     - in
     - 1
     - synchronous clear of the signal path
   * - ``timebase_i``
     - in
     - ``tick_t``
     - tick index, captured at ``in_valid_i``
   * - ``select_i``, ``select_write_i``
     - in
     - 7, 1
     - ``COND_SELECT`` value and its write strobe
   * - ``coef_index_i``
     - in
     - 8
     - ``COND_COEF_INDEX``
   * - ``coef_data_i``, ``coef_write_i``
     - in
     - 32, 1
     - ``COND_COEF_DATA`` write value and strobe
   * - ``commit_i``
     - in
     - 1
     - ``COND_COMMIT`` write of 1
   * - ``beat_shift_i``
     - in
     - 4
     - ``BEAT_SHIFT``
   * - ``commit_pending_o``
     - out
     - 1
     - a commit is pending
   * - ``coef_data_o``
     - out
     - 32
     - ``COND_COEF_DATA`` read value
   * - ``committed_o``
     - out
     - 1
     - one-cycle pulse when a commit takes effect
   * - ``mains_60_o``
     - out
     - 1
     - notch setting of the active bank (1 for 60 Hz), which selects the decimator's timing branch coefficients; it changes in the cycle after ``in_valid_i`` of the tick where a commit takes effect and is 0 after reset
   * - ``in_valid_i``, ``in_i``
     - in
     - 1, ``dec_sample_t``
     - decimated sample, one per tick
   * - ``restore_i``
     - in
     - ``[NumLeads-1:0]``
     - leads to restore in the program of this tick, sampled with ``in_valid_i``
   * - ``out_valid_o``, ``out_o``
     - out
     - 1, ``cond_sample_t``
     - conditioned sample, one per tick

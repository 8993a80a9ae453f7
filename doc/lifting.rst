Lifting engine
==============

The lifting engine (``rbl_lifting_engine``) keeps the sample history of every
lead and runs a five-level integer LeGall 5/3 wavelet transform on it in
place, one step at a time as samples arrive. Each lead has its own
4,096-word ``rbl_ram_sp`` of 39-bit words (two ``fakeram7_2048x39`` macros)
addressed by the tick index modulo 4,096. The three RAMs run the same
sequence in lockstep. The same RAMs serve feature reads from the beat tracker
and snippet reads from the snippet reader through a fixed-priority read port.

History word
------------

The word layout is the one in the Roblin-ECG design, History RAM. The sample
write of tick ``n`` stores, at address ``n mod 4096``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value written with the sample
   * - 15:0
     - beat-path sample
     - ``tick_i.beat_sample[lead]``, never changed afterwards
   * - 34:16
     - coefficient
     - the sample, sign-extended to 19 bits, then overwritten in place by the lifting steps
   * - 38:35
     - quality flags
     - ``tick_i.quality[lead]``, never changed afterwards

Transform
---------

Positions are absolute tick indices. Let ``tz(p)`` be the number of trailing
zero bits of position ``p``. Once final, position ``p`` holds:

.. list-table::
   :header-rows: 1

   * - ``tz(p)``
     - Coefficient
     - Final after the lifting of tick
   * - 0
     - level-1 detail ``d1(p)``
     - ``p + 1``
   * - 1
     - level-2 detail ``d2(p)``
     - ``p + 4``
   * - 2
     - level-3 detail ``d3(p)``
     - ``p + 10``
   * - 3
     - level-4 detail ``d4(p)``
     - ``p + 22``
   * - 4
     - level-5 detail ``d5(p)``
     - ``p + 46``
   * - 5 or more
     - level-5 approximation ``a5(p)``
     - ``p + 62``

These delays are ``DetailDelay`` and ``ApproxDelay5`` in ``rbl_pkg``. They
follow from the dependencies below: ``aj(p)`` is final at ``p + 2^(j+1) - 2``
and ``dj(p)`` at ``p + 3 * 2^(j-1) - 2``.

Let ``a0(p)`` be the sample of position ``p``. For each level ``j`` from 1
to 5, with ``h = 2^(j-1)``, the predict and update steps are

::

   dj(p) = a(j-1)(p) - ((a(j-1)(p - h) + a(j-1)(p + h)) >>> 1)       for p mod 2^j = h
   aj(p) = a(j-1)(p) + ((dj(p - h) + dj(p + h) + 2) >>> 2)            for p mod 2^j = 0

where ``>>>`` is an arithmetic shift right, that is division rounded toward
minus infinity. The arithmetic is exact; no intermediate value is
truncated.

Approximations below level 5 exist only for a few ticks. ``aj(p)`` for
``j < 5`` is overwritten by the level ``j + 1`` step at ``p``, so you can read
only details of every level and level-5 approximations, and only once they
are final. A final value stays until the sample of tick ``p + 4096``
overwrites the word.

Boundary after reset
^^^^^^^^^^^^^^^^^^^^

Let ``f`` be the index of the first tick after ``rst_ni`` or ``clear_i``. Every
value at a position below ``f`` (samples, approximations and details alike) is
taken as zero, whatever the RAM holds, and no step writes a position below
``f``. The transform of the samples from ``f`` on is therefore fixed by those
samples alone, and the inverse below rebuilds them exactly.

Inverse
^^^^^^^

For ``j`` from 5 down to 1, with the same zero rule below ``f``:

::

   a(j-1)(p) = aj(p) - ((dj(p - h) + dj(p + h) + 2) >>> 2)            for p mod 2^j = 0
   a(j-1)(p) = dj(p) + ((a(j-1)(p - h) + a(j-1)(p + h)) >>> 1)        for p mod 2^j = h

All level-``j`` updates are undone before any level-``j`` predict.

Range
^^^^^

The sum of absolute weights of a coefficient's equivalent filter is at most
2.82 (level-5 detail) and 1.71 for the level-5 approximation, so a 16-bit
input gives coefficients of magnitude at most about 92,400, below 2^17. The
19-bit field never overflows, and the engine asserts that every written
coefficient fits.

Tick sequence
-------------

The tick bus strobe ``tick_valid_i`` starts the sequence of tick ``n``. The
three leads share one sequencer and each lead uses only its own RAM.

1. The cycle after the strobe, the sample word of tick ``n`` is written.
2. For each level ``j`` from 1 to ``L``, where ``L`` is the smaller of 5 and
   ``tz(n + 2)`` (5 when ``n + 2`` is a multiple of 32), the engine takes six
   cycles. It reads ``a(j-1)`` at ``pa = n - 2^(j+1) + 2``, ``a(j-1)`` at
   ``pd = pa + h``, ``a(j-1)`` at ``pd + h`` and ``dj`` at ``pa - h``, then
   writes ``dj(pd)`` and ``aj(pa)``. The next level reads what this level
   wrote.
3. ``done_valid_o`` is asserted for one cycle with ``done_tick_o = n``,
   exactly 32 cycles after ``tick_valid_i``.

The last write comes ``1 + 6 * L`` cycles after ``tick_valid_i``, at most 31
cycles, so even with five levels it is done in the cycle before
``done_valid_o``. Because ``done_valid_o`` always waits for the five-level
case, units downstream see the same timing on every tick, well inside the
256-cycle budget. Every coefficient that the table above calls final after
tick ``n`` can be read from the cycle of ``done_valid_o`` on, and the RAMs
serve reads again from the cycle after the last write. ``done_tick_o`` holds
its value until the next strobe and is zero from reset or ``clear_i`` to the
first one.

The tick index must increase by one from one strobe to the next and ticks
must be at least 40 cycles apart. Both are asserted.

Read port
---------

Feature reads and snippet reads share the RAMs with the sequence. Each is a
request/grant port. A requester drives ``*_req_i`` with a lead and an
address and holds them until ``*_gnt_o``. The word arrives on ``*_rdata_o``
with ``*_rvalid_o`` exactly one cycle after the grant and is valid only in
that cycle.

.. list-table::
   :header-rows: 1

   * - Priority
     - Requester
     - Granted when
   * - 1
     - tick sequence
     - always (it owns the RAMs from the cycle after ``tick_valid_i`` to its last write)
   * - 2
     - ``feature_req_i``
     - the sequence is not using the RAMs
   * - 3
     - ``snippet_req_i``
     - the sequence is not using the RAMs and no feature request is present

A grant is combinational, so a request in an idle cycle is granted in that
same cycle. A read granted in the cycle of ``tick_valid_i`` still sees the
RAM before the new sample. No grant is given while ``clear_i`` is high.

The returned word is all zero when its address has not received a sample
write since reset or ``clear_i``, which matches the boundary rule. A word is
counted as written when it is among the last ``k`` ticks written, where ``k``
is the number of ticks since reset or ``clear_i``, at most 4,096.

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
     - synchronous return to the reset state, the next tick becomes ``f``
   * - ``tick_valid_i``, ``tick_i``
     - in
     - ``tick_bus_t``
     - tick bus strobe and payload
   * - ``done_valid_o``, ``done_tick_o``
     - out
     - ``tick_t``
     - every lifting write of the tick is done
   * - ``feature_req_i``, ``feature_lead_i``, ``feature_addr_i``
     - in
     - 1, 2, 12
     - feature read request, lead (0..2) and address
   * - ``feature_gnt_o``, ``feature_rvalid_o``, ``feature_rdata_o``
     - out
     - 1, 1, 39
     - grant, read data valid, history word
   * - ``snippet_req_i``, ``snippet_lead_i``, ``snippet_addr_i``
     - in
     - 1, 2, 12
     - snippet read request, lead and address
   * - ``snippet_gnt_o``, ``snippet_rvalid_o``, ``snippet_rdata_o``
     - out
     - 1, 1, 39
     - grant, read data valid, history word

Assertions
----------

The engine asserts that ticks are consecutive and spaced as above, that no
coefficient leaves its 19-bit range, that a request stays stable until its
grant, that a lead is below 3, and that ``done_valid_o`` comes once per tick.
It also asserts that a snippet read is granted only in a cycle that neither
the sequence nor a feature request wants, and that a feature request is
granted in every cycle the sequence leaves free, so snippet reads never
delay the lifting or a feature read.

Tests
-----

The unit testbench (``dv/unit/lifting_engine``) drives ticks at the minimum
spacing and checks the engine against a whole-array transform written from
this page, not from the RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``lifting_random``
     - random samples from a random start tick; every coefficient read at its finality tick and again later equals the reference; random feature and snippet reads in between
   * - ``lifting_full_scale``
     - alternating full-scale input and the worst-case sign pattern of each level's filter; no coefficient overflows and every value matches
   * - ``lifting_inverse``
     - the final coefficients of 3,000 ticks, inverted as above, give back every sample exactly
   * - ``lifting_clear``
     - ``clear_i`` and reset in mid-sequence, then reads in the first cycle after each; the boundary rule restarts at the next tick
   * - ``lifting_snippet_reader``
     - own bench (``tb_snippet_reader``) with ``rbl_snippet_reader`` on the snippet port: a beat every 240 ticks, ticks 200 cycles apart, feature reads after every done strobe and at random times, the snippet words taken with random stalls; every snippet word equals the driven beat-path samples, every feature request is granted in the first cycle outside the sequence, ``done_valid_o`` keeps its 32 cycles, no snippet is truncated

Results
^^^^^^^

Run with ``BUILD=build_beat bash scripts/run_tests.sh dv/lists/lifting_engine.txt``
(seed 1, random initial state, assertions on). All five tests pass, and they
also pass with seeds 2 to 10.

.. list-table::
   :header-rows: 1

   * - Test
     - Measured
   * - ``lifting_random``
     - 30,174 word checks without a mismatch, 724 cycles with feature and snippet requests together, 12,278 request cycles held by the sequence
   * - ``lifting_full_scale``
     - peak magnitudes 65,535, 81,919, 90,111, 91,903 and 92,399 for details of levels 1 to 5 and 55,924 for the level-5 approximation
   * - ``lifting_inverse``
     - 8,214 samples (3 leads of 2,738) rebuilt exactly
   * - ``lifting_clear``
     - zero words in the first cycle after ``clear_i`` and after ``rst_ni``, both later segments exact
   * - ``lifting_snippet_reader``
     - 40 snippets of 389 words exact, 30,720 snippet reads, 1,787 refused for the sequence and 15,143 for feature reads, 575,815 feature reads never refused outside the sequence

``done_valid_o`` came exactly 32 cycles after ``tick_valid_i`` on every tick.
A generic Yosys synthesis of the engine alone gives 3,416 cells, 605 of them
flops, plus the six RAM macros.

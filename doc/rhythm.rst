Rhythm and event unit
=====================

The rhythm unit (``rbl_rhythm``) watches the stream of beat records and the
pacer marks and turns them into event records. It keeps the heart rate, looks
for pauses, ventricular runs and ventricular bigeminy, and reports every pacer
pulse. Each event carries a kind, the 48-bit tick of the beat or mark that
completed it and a 32-bit value (``event_t``). The record writer places the
events in the event ring (ring 1) as four-word event records.

Beat records enter a small beat queue in the cycle of their strobe. A
sequencer takes one record at a time from the queue, updates the rhythm
state, runs the heart-rate division when a heart-rate event is due and then
offers the beat's events to the event FIFO, one per cycle. Pacer marks are
offered to the same FIFO directly. The FIFO sends at most one event every
eight cycles to the record writer. An event that finds the FIFO full is
dropped and counted, and the rhythm state is updated whether its events are
kept or not.

Beat classes
------------

Every rule below looks at the beat as one of three types:

* ``V``, a qualifying ventricular beat: class 2, ``no_model`` clear, not
  paced and not poor quality,
* ``N``, a qualifying normal beat: class 0, ``no_model`` clear, not paced and
  not poor quality,
* ``X``, any other beat.

A beat is paced when its ``pacer`` flag is set. A beat is poor quality when
lead-off or saturation is set for any lead in its quality mask, that is, when
the beat window of some lead touched a tick with either flag. Flat line and
muscle noise are left out, so that the muscle noise that is common in
ambulatory recordings does not cut every run.

.. list-table::
   :header-rows: 1

   * - Beat
     - Ventricular run
     - Bigeminy pattern
   * - class 2, with a model, good quality, not paced
     - extends the run
     - counts as ``V``
   * - class 0, with a model, good quality, not paced
     - ends the run
     - counts as ``N``
   * - class 1 (supraventricular), 3 (fusion) or 4 (unclassifiable)
     - ends the run
     - ends the pattern
   * - poor quality, any class
     - ends the run
     - ends the pattern
   * - paced, any class
     - ends the run
     - ends the pattern
   * - evaluated with no model (``no_model`` set)
     - ends the run
     - ends the pattern
   * - search-back fiducial
     - by its class, quality and pacer flag as above
     - by its class, quality and pacer flag as above
   * - pause flag set
     - by its class, quality and pacer flag as above
     - by its class, quality and pacer flag as above

The ``late`` and ``settling`` flags, the scores, the margin and the model
version have no effect. Every beat record, of any type, counts towards the
heart-rate interval, and a beat with its ``pause`` flag set gives a pause
event whatever its type.

Paced beats end runs and patterns because a ventricular paced beat is
usually classified as class 2 but is not ectopy. Unclassifiable beats, poor
quality beats and beats with no model end them because their class cannot be
trusted. A run that is cut by one of them and then continues is reported
again as a new run.

Events
------

.. list-table::
   :header-rows: 1

   * - Kind
     - Event
     - Tick
     - Value
   * - 1
     - heart rate
     - the beat that completed the interval
     - [15:0] heart rate ``H`` in 1/16 beats per minute, [31:16] the beat's ``average_rr`` ``A`` in ticks
   * - 2
     - pause
     - the beat whose post-RR timed out
     - [15:0] the beat's ``post_rr`` in ticks, [31:16] zero
   * - 3
     - ventricular run
     - the beat that reached the run length or ended the run
     - [15:0] run length in beats, [30:16] zero, [31] 0 when the run reached ``RUN_LENGTH``, 1 when it ended
   * - 4
     - bigeminy
     - the beat that reached the pattern length or ended the pattern
     - [15:0] pattern length in beats, [30:16] zero, [31] 0 when the pattern reached ``BIGEMINY_LENGTH``, 1 when it ended
   * - 5
     - pacer pulse
     - the mark's ``tick``
     - [3:0] the mark's ``phase``, [6:4] the mark's ``leads``, [31:7] zero

The 16 kHz time of a pacer pulse is ``16 * tick + phase``. The pause value is
the post-RR timeout that was in force for the beat (``PAUSE`` clamped to
400..3,000 ticks), so it is a lower bound of the pause. The full interval is
the pre-RR of the next beat record.

A beat can give up to four events. They are offered in the order heart rate,
pause, ventricular run, bigeminy. A beat gives at most one ventricular run
event and at most one bigeminy event.

Heart rate
----------

The unit counts beat records in an 8-bit counter ``C``. For every record,
``C`` is incremented, and when the new value is at least
``HEART_RATE_INTERVAL`` a heart-rate event is due and ``C`` returns to 0. The first heart-rate event
after reset therefore comes with the ``HEART_RATE_INTERVAL``-th record.

The heart rate is computed from ``A``, the ``average_rr`` field of the beat
that completed the interval (the mean of the last eight RR intervals in
ticks, as the beat tracker defines it):

.. code-block:: text

   H = 0                                                  when A = 0
   H = min(floor((960000 + floor(A / 2)) / A), 65535)     otherwise

``H`` is in units of 1/16 beat per minute, so 60 beats per minute (``A`` =
1,000) gives 960 and 240 beats per minute (``A`` = 250) gives 3,840. ``A`` is
taken as a 16-bit unsigned number and the dividend is at most 992,767, which
fits in 20 bits. The quotient saturates at 65,535 for ``A`` below 15, which
never occurs with the refractory floor of 198 ticks.

The division is a restoring shift-subtract division that takes exactly 20
cycles. It runs for every due heart-rate event, including one whose kind is
disabled. ``heart_rate_o`` (``HEART_RATE``) takes ``H`` when the division
ends and holds it until the next one, so it always shows the heart rate of
the most recent interval, whether its event was kept, dropped or disabled.

Pause
-----

A beat record with ``pause`` set gives one pause event. The flag is set by
the beat tracker when the beat's post-RR timed out, so the event comes for
the last beat before the pause, with or without a model.

Ventricular run
---------------

The unit keeps the run length ``R`` (16 bits, saturating at 65,535) and a
flag ``Rr`` that records whether the current run was reported. For each beat:

* ``V``: ``R`` becomes ``min(R + 1, 65535)``. If ``Rr`` is clear and the new
  ``R`` is at least ``RUN_LENGTH``, a run event with the new ``R`` and bit 31
  clear is due and ``Rr`` is set.
* ``N`` or ``X``: if ``Rr`` is set, a run event with ``R`` and bit 31 set is
  due. ``R`` returns to 0 and ``Rr`` is cleared.

A run shorter than ``RUN_LENGTH`` (a couplet, with the reset value) ends
without an event. A run is reported once when it reaches the length and once
when it ends, so you get two events for each run however long it lasts.
Because the test is "at least", lowering ``RUN_LENGTH`` while a run is in
progress reports that run at its next ``V`` beat.

Bigeminy
--------

The unit keeps the pattern length ``L`` (16 bits, saturating at 65,535), the
type ``T`` of the last beat in the pattern (``N`` or ``V``) and a flag ``Lr``
that records whether the pattern was reported. A pattern is a sequence of
qualifying beats in which ``N`` and ``V`` alternate, and it may start with
either. For each beat:

* ``X``: if ``Lr`` is set, a bigeminy event with ``L`` and bit 31 set is due.
  ``L`` returns to 0 and ``Lr`` is cleared.
* ``N`` or ``V`` equal to ``T`` while ``L`` is not 0 (two normal beats or two
  ventricular beats in a row): if ``Lr`` is set, a bigeminy event with ``L``
  and bit 31 set is due. A new pattern starts with this beat: ``L`` becomes 1,
  ``T`` the beat's type and ``Lr`` is cleared.
* ``N`` or ``V`` while ``L`` is 0: ``L`` becomes 1 and ``T`` the beat's
  type.
* ``N`` or ``V`` different from ``T`` while ``L`` is not 0: ``L`` becomes
  ``min(L + 1, 65535)`` and ``T`` the beat's type. If ``Lr`` is clear and
  the new ``L`` is at least ``BIGEMINY_LENGTH``, a bigeminy event with the
  new ``L`` and bit 31 clear is due and ``Lr`` is set.

With the reset length of 6 the pattern is reported at its third ventricular
beat when it starts with a normal beat (``N V N V N V``). The run and the
pattern are independent: a ``V V`` couplet ends a bigeminy pattern and
starts a run.

Pacer pulses
------------

Every pacer mark gives one pacer event while kind 5 is enabled. Marks bypass
the beat queue, so a pacer event usually reaches the ring long before the
record of the paced beat.

Enables
-------

``EVENT_ENABLE`` bit ``k - 1`` enables kind ``k``. An event of a disabled
kind is not offered to the FIFO and is not counted as a drop. The rhythm
state, the heart-rate counter, the division and ``HEART_RATE`` are updated
as if every kind were enabled, so enabling a kind in the middle of a run
reports the run's end correctly.

Timing
------

The unit works cycle by cycle as follows, with cycle numbers relative to the
strobe. Every rule is exact, so a model can predict which events are dropped.

#. A beat strobe in cycle ``t`` pushes the record into the beat queue.
#. In a cycle ``s`` in which the sequencer is idle and the queue is not
   empty, the sequencer takes the oldest record. A record pushed in
   cycle ``t`` can be taken at ``s = t + 1`` at the earliest. In cycle ``s``
   the registers ``EVENT_ENABLE``, ``HEART_RATE_INTERVAL``, ``RUN_LENGTH``
   and ``BIGEMINY_LENGTH`` are sampled and the rhythm state is updated.
#. When a heart-rate event is due, the division runs in cycles ``s + 1`` to
   ``s + 20`` and ``HEART_RATE`` shows ``H`` from cycle ``s + 21``. The
   first event can be offered in cycle ``s + 21``. With no heart-rate event
   due, the first event can be offered in cycle ``s + 1``.
#. The enabled due events are offered one per cycle in order. A cycle in
   which a pacer event is offered offers no beat event, and the beat's next
   event waits for the following cycle.
#. The sequencer is idle again in the cycle after its last event was offered,
   or in the cycle after the division ends when it offers no event, or in
   cycle ``s + 1`` when no division runs and it offers no event.
#. A mark strobe in cycle ``m`` offers its pacer event in cycle ``m + 1``.
   ``EVENT_ENABLE`` is sampled for it in cycle ``m``.
#. An offered event is pushed when the FIFO holds fewer than its depth
   (``Cfg.EventFifoDepth``, 4) events at the start of the cycle. Otherwise it
   is dropped and ``EVENT_DROPS`` is incremented, saturating at 65,535. An
   event taken out of the FIFO in the same cycle does not make room for it.
#. The FIFO gives up its oldest event in cycle ``p`` when it is not empty
   and no event was taken out in cycles ``p - 7`` to ``p - 1``. The event
   appears on ``event_valid_o`` and ``event_o`` in cycle ``p + 1``. An event
   pushed in cycle ``x`` can be taken out at ``p = x + 1`` at the earliest.
   ``event_o`` holds its value until the next strobe.

With the unit idle, a beat strobe in cycle ``t`` gives its first event at
cycle ``t + 4`` with no heart-rate event due, and at ``t + 24`` with one. A
mark strobe in cycle ``m`` gives its event at ``m + 3``.

The eight-cycle spacing keeps the output rate under what the record writer
can write with no AXI stall. An event record takes the writer five cycles and
an interleaved beat record ten more, so a burst of events from one beat is
held here instead of overflowing the writer's own event FIFO, which drops
records without telling this unit.

Limits
------

The beat queue holds ``Cfg.Slots + 1`` records (4). The beat tracker sends
at most ``Cfg.Slots`` records between two tick works, 8,192 cycles apart, and
the unit needs at most 25 cycles for a record plus one for each pacer event
in between, so the queue never overflows in the block. A record that arrives
while the queue is full is lost and an assertion fires.

Marks must be at least two cycles apart. The pacer detector sends one per
pulse, hundreds of cycles apart at the least.

Reset and clear
---------------

``rst_ni`` and ``clear_i`` empty the beat queue and the FIFO, forget a mark
not yet offered, stop a division in progress and return ``C``, ``R``,
``Rr``, ``L``, ``T``, ``Lr``, ``HEART_RATE`` and ``EVENT_DROPS`` to 0. A
run or pattern in progress ends without an event. ``event_valid_o`` and
``event_o`` are zero from the first cycle after either until the first
event. A beat or mark strobe in the cycle of ``clear_i`` is ignored.

Registers
---------

The fields are held in the register block and clamped there, so they read
back the clamped value. The unit applies the same clamps to its inputs. The
reset values are the ``Rhythm*Reset`` constants of ``rbl_pkg``.

.. list-table::
   :header-rows: 1

   * - Register
     - Access
     - Reset
     - Fields
   * - ``EVENT_ENABLE``
     - RW
     - 0x1F
     - [4:0] bit ``k - 1`` enables event kind ``k``
   * - ``HEART_RATE_INTERVAL``
     - RW
     - 60
     - [7:0] beats per heart-rate event, clamped to at least 1
   * - ``RUN_LENGTH``
     - RW
     - 3
     - [7:0] ventricular beats that make a run, clamped to at least 2
   * - ``BIGEMINY_LENGTH``
     - RW
     - 6
     - [7:0] alternating beats that make a bigeminy pattern, clamped to at least 4
   * - ``HEART_RATE``
     - RO
     - 0
     - [15:0] ``H`` of the last heart-rate interval, 1/16 beat per minute
   * - ``EVENT_DROPS``
     - RO
     - 0
     - [15:0] events dropped for a full FIFO, saturating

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
   * - ``beat_valid_i``, ``beat_i``
     - in
     - 1, ``beat_t``
     - beat record from the beat tracker, valid-only
   * - ``mark_valid_i``, ``mark_i``
     - in
     - 1, ``pacer_mark_t``
     - pacer mark from the pacer detector, valid-only
   * - ``event_enable_i``
     - in
     - 5
     - ``EVENT_ENABLE``
   * - ``heart_rate_interval_i``
     - in
     - 8
     - ``HEART_RATE_INTERVAL``, clamped to at least 1
   * - ``run_length_i``
     - in
     - 8
     - ``RUN_LENGTH``, clamped to at least 2
   * - ``bigeminy_length_i``
     - in
     - 8
     - ``BIGEMINY_LENGTH``, clamped to at least 4
   * - ``event_valid_o``, ``event_o``
     - out
     - 1, ``event_t``
     - event to the record writer, valid-only, at least eight cycles apart
   * - ``heart_rate_o``
     - out
     - 16
     - ``HEART_RATE``
   * - ``drop_count_o``
     - out
     - 16
     - ``EVENT_DROPS``

Verification
------------

The unit testbench (``dv/unit/rhythm``) drives beat records and pacer marks
straight into the unit. A cycle model written from this page predicts
``event_valid_o``, ``event_o``, ``heart_rate_o`` and ``drop_count_o`` in
every cycle, so every event, every drop and the timing rules above are
checked. The directed tests also compare the events with lists written by
hand from the rules. Run the tests with
``BUILD=build bash scripts/run_tests.sh dv/lists/rhythm.txt`` (seed 1,
random initial state, assertions on). All of them pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Beats
     - Events
     - Drops
   * - ``rhythm_pause``
     - pauses with no model, with a model and on a ventricular beat
     - 4
     - 3
     - 0
   * - ``rhythm_runs``
     - a couplet, runs of 3 and 4, runs of 4 to 6 at a length of 5, the length lowered in a run
     - 36
     - 10
     - 0
   * - ``rhythm_bigeminy``
     - patterns ended by ``N N``, by ``V V`` and by a supraventricular beat, lengths 6 and 4
     - 29
     - 6
     - 0
   * - ``rhythm_heart_rate``
     - 30, 60, 120 and 240 beats per minute, rounding, a zero average, saturation
     - 39
     - 15
     - 0
   * - ``rhythm_interrupts``
     - each beat kind of the table inside a reported run and a reported pattern
     - 221
     - 54
     - 0
   * - ``rhythm_pacer``
     - every phase, and a mark at each cycle offset around a beat with several events
     - 90
     - 76
     - 0
   * - ``rhythm_enables``
     - all 32 enable masks
     - 320
     - 176
     - 0
   * - ``rhythm_clamps``
     - register values below their clamps
     - 8
     - 4
     - 0
   * - ``rhythm_fifo_full``
     - bursts of beats with several events each and marks, then a run checked against the kept state
     - 324
     - 205
     - 277
   * - ``rhythm_clear``
     - ``clear_i`` in a reported run and at each cycle offset of a beat's work, a beat in the cycle after
     - 310
     - 121
     - 0
   * - ``rhythm_reset``
     - ``rst_ni`` at cycle offsets of a beat's work, a beat in the first cycle after it
     - 100
     - 37
     - 0
   * - ``rhythm_long_run``
     - a run and a pattern of more than 65,535 beats
     - 131,082
     - 4
     - 0
   * - ``rhythm_drop_saturate``
     - more than 65,535 drops
     - 88,632
     - 23,030
     - 65,603
   * - ``rhythm_random``, ``rhythm_random_seed7``
     - random classes, flags, quality, marks, register changes and clears, with dense stretches
     - 20,000 each
     - 6,752 and 5,917
     - 211 and 168

A generic Yosys synthesis of the unit alone gives about 2,900 cells, 1,074 of
them flops, most of them in the beat queue and the event FIFO.

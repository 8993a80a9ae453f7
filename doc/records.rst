Records and rings
=================

The block writes three kinds of record into three rings in system memory:
beats (ring 0), events (ring 1) and snippets (ring 2). Each ring is an array
of ``RING_SIZE`` fixed-size records starting at ``RING_BASE``. The block owns
``RING_HEAD`` and software owns ``RING_TAIL``. The ring is empty when head
equals tail. It has room for a new record when ``RING_SIZE`` is at least 2
and the slot after the last slot given to a record, published or not, modulo
the size, differs from the tail. With no record in flight that slot is the
head plus one, so one record slot always stays unused.

Writing
-------

A record that arrives while its ring is disabled, has no room or finds the
ring's FIFO full is dropped. A dropped record increments ``RING_DROPS`` and
raises interrupt 3. Every record produced, dropped or not, takes the next
16-bit sequence number of its ring, so a gap in the sequence shows a drop.
Sequence numbers restart at 0 when the ring is enabled.

A record is written as INCR bursts of at most 16 words with every strobe set,
and no burst crosses a 4 KB boundary. Up to ``WRITE_BURSTS`` bursts are
outstanding. Once every burst of a record has a response, and every earlier
record of the ring has been published, the head moves past the record and
the record's interrupt is raised.

A burst with a response other than OKAY marks its record failed. A failed
record still takes its slot and the head still moves past it. When its last
response arrives it increments ``RING_FAILED`` and raises interrupt 4. When
the head reaches it and ``RING_ERROR`` is empty, the record's index is
latched there. If ``RING_ERROR`` already holds an index, the
head stops before the failed record until software clears ``RING_ERROR``, so
the index of every failed record can be read. Records that arrive meanwhile
are written while there is room and dropped after that.

Beat record
-----------

Nine words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - sequence number
   * - 0
     - 23:16
     - record type, 1
   * - 0
     - 29:24
     - flags: [24] search-back, [25] late, [26] pacer, [27] no model, [28] pause (post-RR timed out), [29] settling after a mains setting change
   * - 1
     - 31:0
     - fiducial tick [31:0]
   * - 2
     - 15:0
     - fiducial tick [47:32]
   * - 2
     - 18:16
     - class: 0 normal, 1 supraventricular ectopic, 2 ventricular ectopic, 3 fusion, 4 unclassifiable
   * - 2
     - 31:20
     - quality mask, lead k in bits [23+4k:20+4k] as ``quality_t``
   * - 3
     - 15:0, 31:16
     - score 0, score 1
   * - 4
     - 15:0, 31:16
     - score 2, score 3
   * - 5
     - 15:0, 31:16
     - score 4, margin
   * - 6
     - 15:0, 31:16
     - model version, pre-RR in ticks
   * - 7
     - 15:0, 31:16
     - post-RR in ticks, local-average RR in ticks
   * - 8
     - 31:0
     - sub-tick position of the R apex in clock cycles after the fiducial tick, signed, -4096 to 4095

Event record
------------

Four words: word 0 holds the sequence number in [15:0], the record type 2 in
[23:16] and the event kind in [31:24]; words 1 and 2 hold the tick; word 3
holds the value.

Snippet record
--------------

A snippet record holds a four-word header (sequence number and record type 3,
fiducial tick, window start) and 256 beat-path samples of each lead, two to a
word, lead by lead. Snippet production is not built yet.

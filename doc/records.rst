Records and rings
=================

The block writes three kinds of record into three rings in system memory:
beats (ring 0), events (ring 1) and snippets (ring 2). Each ring is an array
of ``RING_SIZE`` fixed-size records starting at ``RING_BASE``. The block owns
``RING_HEAD`` and software owns ``RING_TAIL``. The ring is empty when head
equals tail. It has room for a new record when ``RING_SIZE`` is at least 2
and the slot after the last slot given to a record, published or not, modulo
the size, differs from the tail. With no record in flight that slot is the
head plus one, so one record slot always stays unused. Every tick in a record
is a value of the 48-bit timebase that ``TIME_LO`` and ``TIME_HI`` show.

Writing
-------

A record that arrives while its ring is disabled, has no room or finds the
ring's FIFO full is dropped. A snippet is admitted or dropped as a whole
when it is offered, before any of its samples is read, and it is dropped
while the previous snippet is still being written. A dropped record increments ``RING_DROPS`` and
raises interrupt 3. Every record produced, dropped or not, takes the next
16-bit sequence number of its ring, so a gap in the sequence shows a drop.
Sequence numbers restart at 0 when the ring is enabled. A soft reset keeps
them, together with the head and the ring counters.

A record is written as INCR bursts of at most 16 words with every strobe set,
and no burst crosses a 4 KB boundary. Up to ``WRITE_BURSTS`` bursts are
outstanding. Once every burst of a record has a response, and every earlier
record of the ring has been published, the head moves past the record and
the record's interrupt is raised.

A record whose every burst address was issued before a soft reset started is
completed and published as usual. The soft reset drops every other record
that is queued or arrives before the clear, counts it in ``RING_DROPS`` and
gives its slot out again. Such a record may have written part of its slot
before the soft reset, and its W beats sent during the drain carry no
strobes. The slot lies beyond the head and is written again by the next
record.

A burst with a response other than OKAY marks its record failed. A failed
record still takes its slot and the head still moves past it. When its last
response arrives it increments ``RING_FAILED`` and raises interrupt 4. When
the head reaches it and ``RING_ERROR`` is empty, the record's index is
latched there. If ``RING_ERROR`` already holds an index, the
head stops before the failed record until software clears ``RING_ERROR``, so
the index of every failed record can be read. Records that arrive meanwhile
are written while there is room and dropped after that. Records admitted
before the ring is disabled are written and published by the same rules,
and a record that arrives while the ring is disabled is dropped and counted
in ``RING_DROPS`` whether the ring has room or not.

Beat record
-----------

Nine words. Every bit not listed is zero.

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
     - quality mask, lead k in bits [23+4k:20+4k], with lead-off, saturation, flat line and muscle noise from the lowest bit up, each set when the beat window of the lead touched a tick with that flag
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

Four words. The kinds and their values are listed in Rhythm and event unit,
section Events.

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
     - record type, 2
   * - 0
     - 31:24
     - event kind, 1 to 5
   * - 1
     - 31:0
     - tick [31:0]
   * - 2
     - 15:0
     - tick [47:32]
   * - 3
     - 31:0
     - value

Word 2 bits [31:16] are zero.

Snippet record
--------------

A snippet record holds the beat-path samples of every lead over the window
of one beat, 389 words in all (1,556 bytes per slot). The window is the 256
ticks from ``S = F - P`` to ``S + 255``, where ``F`` is the beat's fiducial
tick and ``P`` is ``PRE_FIDUCIAL`` clamped to 96..128 when the beat record
arrives. The record writer page, section Snippet reader, tells which beats
get a snippet.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - sequence number of the snippet ring
   * - 0
     - 23:16
     - record type, 3
   * - 0
     - 31:24
     - ``P``, so the window starts at the fiducial tick minus this value
   * - 1
     - 31:0
     - fiducial tick [31:0]
   * - 2
     - 15:0
     - fiducial tick [47:32]
   * - 2
     - 31:16
     - sequence number that the beat record took in the beat ring
   * - 3
     - 11:0
     - quality mask of the beat record, lead k in bits [3+4k:4k] in the same bit order as in the beat record
   * - 3
     - 18:16
     - class of the beat record
   * - 4 to 387
     - 31:0
     - samples, lead 0 in words 4 to 131, lead 1 in words 132 to 259, lead 2 in words 260 to 387
   * - 388
     - 15:0
     - status: sequence number, equal to word 0
   * - 388
     - 24:16
     - status: intact sample words ``N``, 0 to 384
   * - 388
     - 31
     - status: truncated

Sample ``j`` (0 to 255, tick ``S + j``) of lead ``l`` is in word
``4 + 128 l + floor(j / 2)``, in bits [15:0] when ``j`` is even and [31:16]
when ``j`` is odd. A sample is the 16-bit beat-path sample of the history
word (bits [15:0]), in two's complement. A tick that the history has not
written since reset or ``clear_i`` reads as zero. Every bit not listed is
zero.

The status word is the last word written, so once the head has moved past
the record you can trust it. When the truncated bit is clear, ``N`` is 384
and every sample is valid. When it is set, the history overwrote a sample
before it could be read. Words 4 to ``3 + N`` hold valid samples and every
later sample word is zero. A snippet with an error response is handled like
any failed record, and none of its words can be trusted, the status word
included.

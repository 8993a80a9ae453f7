Record writer
=============

The record writer (``rbl_record_writer``) turns beat and event records into
AXI4 write bursts and keeps the three rings that software reads. It owns the
AW, W and B channels of the block's AXI manager and never drives the read
channel. Each ring has its own bookkeeping instance (``rbl_ring_state``) that
holds the sequence number, the ring pointers, the counters and the error
register. The record formats and the ring rules are given in the records
page.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``beat_valid_i``, ``beat_i``
     - in
     - beat record from the beat tracker, valid-only
   * - ``event_valid_i``, ``event_i``
     - in
     - event record, valid-only (tied to zero in ``rbl_top`` until the rhythm unit is built)
   * - ``ring_enable_i``, ``ring_base_i``, ``ring_size_i``, ``ring_tail_i``
     - in
     - ring registers, held in ``rbl_regs``
   * - ``drops_clear_i``, ``failed_clear_i``, ``error_clear_i``
     - in
     - single-cycle clears per ring from register writes
   * - ``write_bursts_i``
     - in
     - bursts outstanding at most, clamped to 1..\ ``Cfg.WriteBursts``
   * - ``ring_head_o``, ``ring_drops_o``, ``ring_failed_o``, ``ring_error_valid_o``, ``ring_error_index_o``
     - out
     - ring status read through ``RING_HEAD``, ``RING_DROPS``, ``RING_FAILED`` and ``RING_ERROR``
   * - ``ring_record_o``, ``ring_drop_o``, ``ring_error_o``
     - out
     - single-cycle pulses for interrupts 0 to 2, 3 and 4
   * - ``drain_i``, ``drained_o``, ``clear_i``
     - in, out, in
     - soft reset handshake with ``rbl_regs``
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - AXI4 manager, AW, W and B channels

Admission
---------

A record is admitted or dropped in the cycle it arrives. Every record produced
takes the ring's next sequence number, so a dropped record leaves a gap. A
record is admitted when all of the following hold in its arrival cycle:

- the ring is enabled,
- no soft reset is draining,
- the ring's record FIFO has a free entry (``Cfg.BeatFifoDepth`` for beats,
  ``Cfg.EventFifoDepth`` for events), and
- the ring has room for it.

The room check counts every slot already given to a record that is not yet
published, not only the published head. The writer keeps a reserve index, the
slot the next admitted record will take. The ring has room when
``RING_SIZE`` is at least 2 and the reserve index plus one, modulo
``RING_SIZE``, differs from ``RING_TAIL``. When nothing is in flight the
reserve index equals ``RING_HEAD``, so this is the rule of the records page.
A ``RING_TAIL`` write is seen by the room check of the next cycle, whatever
the head does in the same cycle.

An admitted record is formatted at once, with its sequence number and slot,
and is placed in the FIFO. A dropped record increments ``RING_DROPS`` and
pulses ``ring_drop_o``. Beat and event records that arrive in the same cycle
are handled independently.

Writing
-------

The writer takes one record at a time from the FIFOs, serving the rings round
robin. A record starts at ``RING_BASE`` plus its slot times the record size
(32 bytes for a beat, 16 bytes for an event, 1,552 bytes for a snippet). It is
written as INCR bursts of 4-byte beats with every strobe set and ID 0. A burst
ends at the end of the record, after 16 beats, or at a 4 KB boundary,
whichever comes first, so a beat record whose slot straddles a 4 KB boundary
is written as two bursts.

An address is issued only while fewer than ``WRITE_BURSTS`` bursts are
awaiting their response. A burst's W beats follow its AW in order and may be
presented while the AW still waits for ``AWREADY``. Bursts are never
interleaved. ``BREADY`` is high whenever a response is owed.

A record leaves its FIFO when its last W beat is sent. The next record starts
in the cycle after that, while the responses of the earlier ones may still be
outstanding. The AW valid is registered, so two address bursts are at least
two cycles apart.

Publication
-----------

Responses arrive in issue order because every burst uses one ID. A record is
complete when the response to its last burst has been taken. Records of one
ring complete in slot order, and the head moves past one complete record per
cycle. ``ring_record_o`` pulses in the cycle after the response that
completes the record, and ``RING_HEAD`` shows the new index one cycle later.

A response other than OKAY marks its record failed. When the failed record
completes, ``RING_FAILED`` increments and ``ring_error_o`` pulses, in the cycle
of the response. When the head reaches a failed record and ``RING_ERROR`` is
empty, the record's index is latched in ``RING_ERROR`` and the head moves past
it. If ``RING_ERROR`` is occupied, the head stops before the failed record
until you clear ``RING_ERROR``. In the cycle after the clear pulse, the held
record's index is latched and the head moves past it. Records that arrive
meanwhile are still written while the ring has room.

The writer remembers up to ``Cfg.WriteBursts + 1`` failed records per ring
that the head has not yet passed. To stay within that, it starts a record only
while the records in flight plus the failed records waiting at the head are
fewer than that number. If many records fail while the head is held, the
ring's records wait in its FIFO and further arrivals are dropped for a full
FIFO.

Drain and soft reset
--------------------

While ``drain_i`` is high the writer admits no record and starts no record or
address burst. An AW that is already valid waits for its ready. Every W beat
owed for an issued AW is sent with the record's data and full strobes,
because the record stays in its FIFO until its last beat is sent. Every
outstanding response is taken, and records that complete during the drain are
published as usual. ``drained_o`` is high once no AW is valid, no W beat is
owed and no response is outstanding.

``clear_i`` then drops every record still in the FIFOs, including a record
whose first bursts were written, adds their number to ``RING_DROPS`` and
pulses ``ring_drop_o``. The reserve index returns to the last completed
record, so the slots of the dropped records are given out again. A soft reset
keeps the rest of the ring state. ``RING_HEAD``, the sequence numbers,
``RING_DROPS``, ``RING_FAILED``, ``RING_ERROR`` and a head held before a failed
record all survive it, so software sees the soft reset only as a gap in the
sequence numbers. Note that a burst of a dropped record may have written part
of its slot. That slot is beyond the head and is written again by the next
record.

Enabling a ring
---------------

A rising ``RING_CTRL.ENABLE`` sets the head, the reserve index and the
sequence number of the ring to 0 in that cycle, and ``rbl_regs`` sets
``RING_TAIL`` to 0. A record that arrives in that cycle is the first of the
new ring. Records admitted before the enable that are still waiting in the
FIFO are discarded when they reach the front and counted in ``RING_DROPS``.
Records already being written are finished on the bus, but their responses
no longer move the head. Clearing ``RING_CTRL.ENABLE`` only stops admission.
Records admitted earlier are still written and published.

Verification
------------

The testbench in ``dv/unit/record_writer`` drives random beat and event
records, a software process that advances ``RING_TAIL`` and clears the
registers, and a behavioural AXI memory with random AW, W and B stalls and
injected SLVERR responses. A cycle model of the rings written from the records
page and this page predicts every admission, sequence number, slot,
``RING_DROPS``, ``RING_FAILED``, ``RING_ERROR``, drop and error pulse exactly,
and checks every publication against the memory contents and the hold rule.
Every test below passes, each in under a second of wall time.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the model
   * - ``basic``
     - low rate, no stalls, no errors
     - bursts split at 4 KB
   * - ``random``
     - random rates, stalls, 4% error responses, counter clears
     - tail writes in a head update cycle, error responses seen
   * - ``errors``
     - 30% error responses, slow ``RING_ERROR`` clears, ``RING_FAILED`` started near its maximum
     - head held by a second failure, at least two failed records, ``RING_FAILED`` saturates
   * - ``full_ring``
     - rings of 5 and 3 records, software stopped for half the run, ``RING_DROPS`` started near its maximum
     - drops for room on both rings, ``RING_DROPS`` saturates
   * - ``fifo_full``
     - high rates, slow memory
     - drops for a full FIFO
   * - ``burst_limit``
     - ``WRITE_BURSTS`` of 0, 1, 2 and 9, long response delays
     - bursts outstanding reach the clamped limit and never pass it
   * - ``drain``
     - soft reset drains at random times and after the first burst of a split record, memory not reset
     - memory idle at ``drained_o``, drains in mid-burst, records cut short
   * - ``enable``
     - event ring disabled under traffic, enabled when idle with an event in the same cycle, enabled again with four events queued behind a stalled beat
     - the queued events are dropped and the ring restarts at slot 0 and sequence 0
   * - ``reset``
     - ``rst_ni`` in mid-traffic with the memory reset, records from the first cycle after reset
     - no AXI valid or ready in reset

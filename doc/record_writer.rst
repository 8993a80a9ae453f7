Record writer
=============

The record writer (``rbl_record_writer``) turns beat, event and snippet
records into AXI4 write bursts and keeps the three rings that software
reads. It owns the AW, W and B channels of the block's AXI manager and never
drives the read channel. Each ring has its own bookkeeping instance
(``rbl_ring_state``) that holds the sequence number, the ring pointers, the
counters and the error register. Snippet words come from the snippet reader
(``rbl_snippet_reader``, described below), which picks beats by a register
policy and reads their samples from the history RAM. The record formats and
the ring rules are given in the records page.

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
   * - ``beat_sequence_o``
     - out
     - 16 bits, the sequence number that a beat record arriving in this cycle takes
   * - ``event_valid_i``, ``event_i``
     - in
     - event record, valid-only
   * - ``snippet_valid_i``
     - in
     - a snippet is offered to ring 2 in this cycle, valid-only
   * - ``snippet_accept_o``, ``snippet_sequence_o``
     - out
     - in the cycle of the offer: the snippet is admitted, and the 16-bit sequence number it takes
   * - ``snippet_word_valid_i``, ``snippet_word_i``
     - in
     - one 32-bit word of the admitted snippet into the snippet FIFO, in record order, valid-only
   * - ``snippet_word_taken_o``
     - out
     - one word left the snippet FIFO (sent on W or discarded)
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
   * - ``ring_busy_o``
     - out
     - per ring, from a flop, read through ``RING_CTRL.BUSY``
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
- no soft reset is draining and ``clear_i`` is low,
- the ring's record FIFO has a free entry (``Cfg.BeatFifoDepth`` for beats,
  ``Cfg.EventFifoDepth`` for events), or for a snippet, no earlier snippet
  is held by the writer, and
- the ring has room for it.

A snippet is held by the writer from the cycle after its admission to the
cycle in which its last word leaves the snippet FIFO, both included, or
until ``clear_i``. Because the snippet reader supplies the words of one
record at a time, the offer of a snippet is the arrival, and a snippet is
admitted or dropped as a whole before any of its samples is read.

The room check counts every slot already given to a record that is not yet
published, not only the published head. The writer keeps a reserve index, the
slot the next admitted record will take. The ring has room when
``RING_SIZE`` is at least 2 and the reserve index plus one, modulo
``RING_SIZE``, differs from ``RING_TAIL``. When nothing is in flight the
reserve index equals ``RING_HEAD``, so this is the rule of the records page.
A ``RING_TAIL`` write is seen by the room check of the next cycle, whatever
the head does in the same cycle.

An admitted beat or event record is formatted at once, with its sequence
number and slot, and is placed in its FIFO. A dropped record increments
``RING_DROPS`` and pulses ``ring_drop_o``. Records of different rings that
arrive in the same cycle are handled independently.

Writing
-------

A record starts at ``RING_BASE`` plus its slot times the record size (36
bytes for a beat, 16 bytes for an event, 1,556 bytes for a snippet). It is
written as INCR bursts of 4-byte beats with every strobe set and ID 0. A
burst ends at the end of the record, after 16 beats, or at a 4 KB boundary,
whichever comes first, so a record whose slot straddles a 4 KB boundary has
a burst cut there and the bursts after it count their 16 words from the cut.

Beat and event records are written one at a time from their FIFOs, the two
rings served round robin. A beat or event record leaves its FIFO when its
last W beat is sent, and the next one starts in the cycle after that.
Snippet bursts are fitted between them. An address is issued only while
fewer than ``WRITE_BURSTS`` bursts are awaiting their response, and the AW
valid is registered, so two address bursts are at least two cycles apart.
In each cycle in which an address can be issued, the writer picks:

1. the next burst of the current beat or event record, if it has one, or
2. the next burst of the held snippet when all of these hold: every W beat of
   the previous snippet burst has been sent, the snippet FIFO holds every
   word of the burst, and the bursts awaiting a response are fewer than
   ``WRITE_BURSTS`` minus one, or none at all.

A burst's W beats follow its AW in order and may be presented while the AW
still waits for ``AWREADY``. Bursts are never interleaved on W. ``BREADY`` is
high whenever a response is owed.

At most one snippet burst has W beats owed at any time, and a beat or event
burst wins every address slot it competes for. Data of at most one snippet
burst is therefore sent on W after a beat or event record arrives, or after
the previous beat or event record's last W beat if that comes later, and
before the record's own last W beat. Unless ``WRITE_BURSTS`` is 1, the spare
response slot keeps a beat or event address from waiting for snippet
responses. A record that waits because its own ring holds too many failed
records (see Publication) is not covered by this bound.

Snippet pacing
--------------

The snippet FIFO holds ``SnippetFifoDepth`` (32) words. The reader produces
the words of a record in record order, in chunks of 16 words (the last
chunk has 5). It starts a chunk only while at least 16 FIFO entries are
unclaimed, and it claims the words of the chunk when it starts it. A
word stays claimed until it leaves the FIFO, which ``snippet_word_taken_o``
reports. A chunk therefore never overfills the FIFO, the reader never reads
the history faster than the bus takes words, and a stalled bus stops the
reads instead of cutting the record. Because a burst needs at most 16 words
and a chunk is started whenever 16 entries are free, the writer and the
reader never wait on each other for good.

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
meanwhile are still written while the ring has room. A snippet with an error
response on any of its bursts is failed as a whole and still completes, so
the head always moves past an admitted snippet.

The writer remembers up to ``Cfg.WriteBursts + 1`` failed records per ring
that the head has not yet passed. To stay within that, it starts a record only
while the records in flight plus the failed records waiting at the head are
fewer than that number. A snippet starts with its first address. If many
records fail while the head is held, the ring's records wait in its FIFO and
further arrivals are dropped for a full FIFO.

Ring busy
---------

Each ring state keeps a count of its admitted records that are neither
complete nor discarded. An admission adds one, and a completion (of any
enable) or a discard subtracts one, so the count covers records in the FIFO,
a held snippet and records awaiting responses. ``ring_busy_o`` is a flop that
holds, from the cycle after each edge, whether any of these holds:

- the count is not zero,
- the head differs from the next slot to complete, so a complete record
  still waits for its head step (also when the head is held before a failed
  record), or
- ``RING_ERROR`` holds a failure.

The flop takes the next values of the count, the pointers and the error
register, so it always equals this function of the registers it follows and
adds no logic to the register read path. With the timing of the Publication
section this gives the following cycles, for an admission in cycle ``a``, a
completing response in cycle ``b`` and a clear pulse in cycle ``k``:

.. list-table::
   :header-rows: 1

   * - Event
     - ``ring_busy_o``
   * - a record admitted in cycle ``a``
     - 1 from ``a + 1``
   * - the response completing the last record, OKAY, in cycle ``b``
     - 0 from ``b + 2``, the first cycle in which ``RING_HEAD`` shows the final index
   * - the same response with an error and ``RING_ERROR`` empty
     - stays 1, because the record's index is latched in ``RING_ERROR`` in the cycle ``RING_HEAD`` moves
   * - ``error_clear_i`` in cycle ``k`` with no failed record held at the head
     - 0 from ``k + 1``, the first cycle in which ``RING_ERROR`` reads clear
   * - the response completing the last record of an earlier enable in cycle ``b``
     - 0 from ``b + 1``
   * - the discard of the last record of an earlier enable in cycle ``b``
     - 0 from ``b + 1``
   * - ``clear_i`` in cycle ``k``
     - 0 from ``k + 1`` unless ``RING_ERROR`` holds a failure or the head still steps past records completed before the clear

The drain never waits for ``ring_busy_o``. Because no response is
outstanding when ``clear_i`` comes, the clear sets the count to 0, and every
record it drops is counted in ``RING_DROPS`` as below. The head has then
reached the last completed record unless it is held before a failed record,
which needs ``RING_ERROR`` to be occupied. Assertions check that the count
never goes below zero or above its bound and is 0 after a clear, and that
the flop matches its function.

Drain and soft reset
--------------------

While ``drain_i`` is high the writer admits no record and starts no record or
address burst. An AW that is already valid waits for its ready. Every W beat
owed for an issued AW is sent. A record that still has a burst whose address
was never issued cannot complete, so a W beat of such a record that is first
presented while ``drain_i`` is high carries ``WSTRB`` zero and leaves memory
untouched. A beat presented before ``drain_i`` rose keeps its data and
strobes until it is taken. The beats of a record whose every address was
issued carry its data with every strobe set, and that record is published
as usual when its responses arrive. Every outstanding response is taken.
``drained_o`` is high once no AW is valid, no W beat is owed and no response
is outstanding.

``clear_i`` then drops every record still in the beat and event FIFOs,
including a record whose first bursts were written, and a held snippet whose
last word has not been sent. It adds their number to ``RING_DROPS`` and
pulses ``ring_drop_o``. The snippet FIFO and the snippet reader are emptied
in the same cycle. The reserve index returns to the last completed record,
so the slots of the dropped records are given out again. A soft reset keeps
the rest of the ring state. ``RING_HEAD``, the sequence numbers,
``RING_DROPS``, ``RING_FAILED``, ``RING_ERROR`` and a head held before a
failed record all survive it, so software sees the soft reset only as a gap
in the sequence numbers. Note that a burst of a dropped record sent before
the drain may have written part of its slot. That slot is beyond the head and
is written again by the next record.

Enabling a ring
---------------

A rising ``RING_CTRL.ENABLE`` sets the head, the reserve index and the
sequence number of the ring to 0 in that cycle, and ``rbl_regs`` sets
``RING_TAIL`` to 0. A record that arrives in that cycle is the first of the
new ring. Records admitted before the enable that are still waiting in the
FIFO are discarded when they reach the front and counted in ``RING_DROPS``.
A snippet admitted before the enable whose first address has not been
issued is discarded when that address would be issued. Its words are then
taken from the snippet FIFO as they arrive without being written, and it
counts in ``RING_DROPS`` once. Records already being written are finished on
the bus, in their slots under the unchanged ``RING_BASE``, but their
responses no longer move the head. These records keep ``ring_busy_o`` high
until each has completed or been discarded. A complete record still waiting
for its head step, and failed records waiting at the head, are forgotten by
the enable without being published, and ``RING_ERROR`` keeps its value.
Clearing ``RING_CTRL.ENABLE`` only stops admission. Records admitted earlier
are still written and published under the rules of the Publication section,
and ``RING_BASE`` and ``RING_SIZE`` cannot change until ``ring_busy_o`` falls.

The records of earlier enables are counted, not tagged, so they are told apart
from the current ones however many enables pass while they are queued or on
the bus. At a rising enable the ring state takes its count of admitted records
that are neither complete nor discarded, less a record admitted in that cycle,
as its count of earlier records. Records of one ring leave in admission order,
so a completion that comes while this count is not zero belongs to an earlier
enable and only lowers the count, as every discard does. In the same way the
stage counts the entries of each record FIFO that were queued before the last
rising enable and discards at the front while that count is not zero, and the
enable marks a held snippet stale if its first address has not been issued.

Snippet reader
--------------

The snippet reader (``rbl_snippet_reader``) sees every beat record, in the
same cycle and with the same strobe as the writer, and picks beats for
snippets by the policy registers.

.. list-table::
   :header-rows: 1

   * - Register field
     - Meaning
   * - ``SNIPPET_POLICY[4:0]``
     - class mask, bit ``c`` picks every beat of class ``c``
   * - ``SNIPPET_POLICY[15:8]``
     - ``N``, pick every Nth beat record, 0 turns it off
   * - ``SNIPPET_REQUEST[0]``
     - write 1 to pick the next beat record
   * - ``SNIPPET_TRUNCATED[15:0]``
     - snippets overtaken by the history, saturating at 65,535, cleared by ``rst_ni`` only

A beat record that arrives in cycle ``c`` is picked when any of these holds
in cycle ``c``:

- its class bit is set in the class mask,
- ``N`` is not 0 and the beat counter plus one is at least ``N``, or
- a request is pending, or ``request_i`` is high in cycle ``c``.

The beat counter counts beat records. With ``N`` equal to 0 it stays at 0.
Otherwise a beat record sets it to 0 when the Nth rule picks the beat, and
adds one to it when it does not, whatever the other rules decide. Every beat
record clears the pending request, and ``request_i`` sets it in any cycle
without a beat record. ``rst_ni`` and ``clear_i`` set the counter to 0 and
clear the request, and no beat is offered in the cycle after ``clear_i``.

A picked beat is offered to ring 2 in cycle ``c + 1``. The header is taken
in cycle ``c``: the fiducial tick, class and quality mask from ``beat_i``,
the beat sequence number from ``beat_sequence_o``, and ``P`` from
``pre_fiducial_i`` clamped to 96..128. An offer made while the reader still
works on an earlier snippet is dropped by the writer, because that snippet
is still held there.

Reading the history
^^^^^^^^^^^^^^^^^^^

After an admission, the reader produces the 389 words of the record as the
records page lays them out, under the pacing rule above. Header words need
no read. Each sample word takes two reads from the lifting engine's snippet
port, the even sample first, in the order lead 0 samples 0 to 255, lead 1,
then lead 2. Sample ``j`` of lead ``l`` is read from lead ``l`` at address
``(S + j) mod 4096``. The port has the lowest priority, so a snippet read
never delays a lifting access or a feature read. The reader issues at most
one read per cycle.

A sample of tick ``t`` is overtaken when, in the cycle its read is granted,
the tick index of the latest ``tick_valid_i`` strobe before that cycle is at
least ``t + 4096``. The difference is taken modulo 2^48 and a difference of
2^47 or more counts as negative. When the reader finds the first overtaken
sample of a record, it stops reading. The word that holds that sample and
every later sample word are written as zero, ``N`` in the status word is the
number of sample words before it, and the truncated bit is set.
``SNIPPET_TRUNCATED`` increments in the next cycle. The record is still
written in full and published, so the head never stops on it.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk_i``, ``rst_ni``, ``clear_i``
     - in
     - clock, asynchronous reset, soft reset clear
   * - ``class_mask_i``, ``every_i``, ``request_i``
     - in
     - 5, 8 and 1 bits, policy registers, the request as a single-cycle pulse
   * - ``pre_fiducial_i``
     - in
     - 8 bits, ``PRE_FIDUCIAL``
   * - ``tick_valid_i``, ``tick_index_i``
     - in
     - tick bus strobe and its 48-bit tick index
   * - ``beat_valid_i``, ``beat_i``, ``beat_sequence_i``
     - in
     - beat record and the sequence number it takes, from ``beat_sequence_o``
   * - ``snippet_valid_o``
     - out
     - offer to the writer, registered
   * - ``snippet_accept_i``, ``snippet_sequence_i``
     - in
     - admission result and sequence number, in the cycle of the offer
   * - ``read_req_o``, ``read_lead_o``, ``read_addr_o``
     - out
     - 1, 2 and 12 bits, to the lifting engine's snippet port, held until granted
   * - ``read_gnt_i``, ``read_rvalid_i``, ``read_rdata_i``
     - in
     - grant, data valid one cycle later, 39-bit history word
   * - ``word_valid_o``, ``word_o``
     - out
     - snippet words to the writer
   * - ``word_taken_i``
     - in
     - from ``snippet_word_taken_o``, returns one word of credit
   * - ``truncated_count_o``
     - out
     - 16 bits, ``SNIPPET_TRUNCATED``

Verification
------------

The testbench in ``dv/unit/record_writer`` drives random beat and event
records, a software process that advances ``RING_TAIL`` and clears the
registers, and a behavioural AXI memory with random AW, W and B stalls and
injected SLVERR responses. A cycle model of the rings written from the records
page and this page predicts every admission, sequence number, slot,
``RING_DROPS``, ``RING_FAILED``, ``RING_ERROR``, drop and error pulse exactly,
and checks every publication against the memory contents and the hold rule.
It also predicts ``ring_busy_o`` in every cycle from its own ring state:
admitted records not yet past the head, a set ``RING_ERROR``, and records of
an earlier enable that are still queued or awaiting their responses. The
model follows a record of an earlier enable to its slot only when all of its
data was sent before the enable, so the tests enable a ring again only then.
It matches data beats to address bursts, so it follows the interleaving of
snippet bursts with the other records.
The snippet tests add a snippet reader fed by a behavioural history with its
own tick strobes and random grant stalls. The model predicts every policy
pick, each snippet's header, samples, truncation and intact word count from
the grants it sees, ``SNIPPET_TRUNCATED``, the strobes of every W beat, and
checks that no beat or event record waits for more than one snippet burst as
stated above.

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
   * - ``snippet_stall``
     - snippets under a policy that changes every 5,000 cycles, ``WREADY`` held low for 200 to 800 cycles about every 700 cycles
     - the snippet FIFO fills to 32 words and no further, history reads pause for the stalls, every snippet published whole
   * - ``snippet_full``
     - snippet ring of 3 records, software stopped for half the run
     - snippet drops for room and for a held snippet
   * - ``snippet_truncate``
     - ticks every 40 cycles, most windows within 150 ticks of the 4,096-tick horizon, ``WREADY`` held low for up to 1,500 cycles
     - truncated and whole snippets published, zero words after the intact ones, ``SNIPPET_TRUNCATED`` as predicted
   * - ``snippet_busy``
     - all three rings, random AW, W and B stalls, 0.5% error responses, history grants in 40% of cycles
     - error responses on every ring, failed snippets published and the head moved past them
   * - ``snippet_drain``
     - soft resets at random and on 2% of the snippet bursts that leave part of the record, 1% error responses
     - drains with a snippet burst in flight, zero strobes, held snippets counted as dropped
   * - ``snippet_enable``
     - snippet ring disabled and enabled again in the two cycles after each of five admissions
     - the five held snippets are discarded unwritten and counted, later snippets start again at slot 0
   * - ``reenable_held``
     - event ring of 6 slots enabled again twice, 200 cycles apart, while the response of its first event is held, then five events answered one response at a time
     - the earlier response leaves the head at 0, and each later event moves it once, to 5
   * - ``reenable_many``
     - as ``reenable_held`` with 300 enables
     - as ``reenable_held``
   * - ``reenable_queued_beat``, ``reenable_queued_event``
     - a beat (an event) queued behind a stalled event (beat) across two enables of its ring, then three records
     - the queued record is dropped unwritten and counted once, and busy falls with the head at 3
   * - ``reenable_snippet``
     - snippet ring enabled again twice within four cycles of each of three admissions
     - the three held snippets are discarded unwritten and counted
   * - ``busy``
     - an event in the cycle its ring is disabled, then an enable while an event awaits its response, then random traffic
     - busy rises in the cycle after the admission and falls in the first cycle with the final head, the earlier event is written in its slot and not published, and busy falls in the cycle after its response
   * - ``busy_error``
     - one failed event with the ring disabled, then a failed event held at the head with three events behind it, then random traffic
     - busy stays high while ``RING_ERROR`` is set and falls in the cycle after the clear pulse, and after the held failure it falls in the first cycle with the final head and a clear error register
   * - ``busy_drain``
     - soft resets with responses held past the drain start, one of them with a failure latched, a failed beat held at the head and four bursts outstanding
     - busy is low in the cycle after a clear with no failure, and after a clear with a failure it stays high with ``RING_ERROR`` kept until both failures are cleared

Results
^^^^^^^

These figures come from ``make test`` (the ``record_writer_*`` tests, seed 1,
random initial state, assertions on). Every test passes, and the
``random``, ``errors``, ``drain``, ``enable`` and six snippet tests also pass
with seeds 2 to 7. Each takes under 1.5 s of CPU time.

.. list-table::
   :header-rows: 1

   * - Test
     - Measured
   * - ``snippet_stall``
     - 74 snippets published of 407 offered, 179 stalls, reads paused for up to 774 cycles, FIFO at most 32 words
   * - ``snippet_full``
     - 31 published, 167 dropped for room, 79 dropped while a snippet was held
   * - ``snippet_truncate``
     - 28 published, 10 of them truncated, reads paused for up to 1,274 cycles
   * - ``snippet_busy``
     - 57 error responses (23, 26 and 8 on rings 0 to 2), 7 failed snippets published
   * - ``snippet_drain``
     - 157 drains, 113 of them with a snippet burst in flight, 1,375 beats with zero strobes, 130 snippets dropped by the clear

In every snippet test, no beat or event record waited for more than one
snippet burst (thousands of records watched per test). A generic Yosys
synthesis gives 13,782 cells and 3,599 flops for the writer, of which 1,024
flops hold the snippet FIFO, and 1,545 cells and 280 flops for the snippet
reader.

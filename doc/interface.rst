Roblin-ECG interface
====================

This page specifies what is seen at the ports and registers of ``rbl_top``.
The model image is specified in Model image, and the records and rings in
Records and rings.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``rbl_pkg::DefaultCfg``
     - configuration struct ``rbl_cfg_t``
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``rbl_pkg::apb_req_t``, ``rbl_pkg::apb_rsp_t``
     - APB4 request and response structs
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``rbl_pkg::axi_req_t``, ``rbl_pkg::axi_rsp_t``
     - AXI4 request and response structs

.. list-table:: ``rbl_cfg_t``
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``Leads``
     - 3
     - leads (the design is built for exactly 3)
   * - ``WindowTicks``
     - 256
     - beat window
   * - ``HistoryDepth``
     - 4096
     - history words per lead
   * - ``Slots``
     - 3
     - beats in flight
   * - ``MaxTrees``
     - 64
     - trees per model
   * - ``LaneNodes``
     - 2112
     - node words per lane and bank
   * - ``MaxFeatures``
     - 64
     - feature descriptors per model
   * - ``BeatFifoDepth``, ``EventFifoDepth``
     - 4, 4
     - record FIFO depths
   * - ``WriteBursts``
     - 4
     - AXI write bursts outstanding at most
   * - ``ReadBursts``
     - 2
     - AXI read bursts outstanding at most

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - 8.192 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset, asserted together with the reset of the AXI interconnect port
   * - ``mod_clk_o``
     - out
     - 1
     - 512 kHz modulator clock, clk/16, 50% duty, from a flop
   * - ``mod_data_i``
     - in
     - 3
     - modulator bit per lead, synchronized, 1 means +1
   * - ``lead_off_i``
     - in
     - 3
     - lead-off comparator per lead, asynchronous, 1 means off
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - struct
     - APB4 completer, 12-bit address, 32-bit data
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - struct
     - AXI4 manager, 32-bit address and data, 4-bit ID
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of enabled status bits
   * - ``rsync_o``
     - out
     - 1
     - R-sync pulse

Modulator timing
^^^^^^^^^^^^^^^^

``mod_clk_o`` is low for 8 cycles and high for 8 cycles and starts low when
reset ends. The modulator is expected to change ``mod_data_i`` shortly after
the rising edge of ``mod_clk_o``. The decimator captures its synchronized copy
on the falling edge, 8 cycles after each rising edge. The value captured is
``mod_data_i`` at the sixth clock edge after the rising edge, so the bit must
be stable from the fourth clock edge after the rising edge until the falling
edge.

AXI4
^^^^

The record writer drives the write channels and the model loader the read
channels. Every burst is INCR with 4-byte beats, at most 16 beats long, and
never crosses a 4 KB boundary. Every ID is 0, so the responses of a channel
return in order, and the lock, cache, protection and QoS fields are zero. At
most ``WRITE_BURSTS`` write bursts and 2 read bursts (``Cfg.ReadBursts``)
await their response. A W beat can be presented before its burst's AW
handshake. ``r_ready`` is high in every cycle after reset, and ``b_ready`` is
high while a write response is owed.

During a soft reset the W beats of a record that can no longer complete are
sent with ``wstrb`` zero, so the interconnect must accept a beat without
strobes. A write response other than OKAY marks its record failed, and a read
response other than OKAY rejects the load with reason 1.

Reset
^^^^^

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer. Number the rising edges of ``clk_i`` from the first one at which
the synchronizer samples ``rst_ni`` high. The block leaves reset at edge 2,
and its registers first change at edge 3. ``pready`` is low while ``rst_ni``
is low and up to edge 3, so an access phase that is open before edge 3 waits
and completes with ``pready`` in the cycle after edge 3. ``r_ready`` rises at
edge 3. ``irq_o``, ``rsync_o`` and the AXI valid outputs are low in reset and
stay low until the block has something to signal. After reset every register
holds the value of the Reset column of the register map.

APB4
----

Every access completes with ``pready`` in its access phase, so transfers take
two cycles. Writes need ``pstrb`` equal to ``4'hF``. A write with any other
strobe, an access to an address that is not in the map (an address that is
not a multiple of 4 included), a write to a read-only register and a write
that the register refuses are completed with ``pslverr`` and change nothing.
A read never has a side effect except ``TIME_LO``. A read of a write-only
register returns zero without ``pslverr``. ``pprot`` is ignored. Fields not
listed read as zero and ignore writes.

A write takes effect at the clock edge that ends its access phase. The next
access reads the new value, and a unit uses it from the cycle after the access
phase in whatever work it does from then on. The units that take a register
only at a strobe or hold it for a while are named under Requests that meet.

Write pulses to the units (a section select, a coefficient write, a commit, a
load start, a snippet request, a counter or error clear) leave the register
block in the cycle after the access phase. The unit's busy status (commit
pending, loading) rises in the cycle after the pulse, so the next access
already sees it. A commit that meets the tick strobe is done at once instead
(see below).

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x52424C01
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``RUN``, the decimator and the pacer detector run while it is 1. While it is 0 no tick is produced and the timebase stops. [1] ``SOFT_RESET``, write 1 to start a soft reset, reads 1 while it runs
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] soft reset busy, [1] commit pending, [2] model loading, [3] model pending, [4] valid, an accepted model is active, [5] active bank
   * - 0x010
     - ``TIME_LO``
     - RO
     - 0
     - timebase [31:0], counted in ticks of 1 ms (8,192 cycles). Every tick in a record is a timebase value. A read latches [47:32] into ``TIME_HI``
   * - 0x014
     - ``TIME_HI``
     - RO
     - 0
     - [15:0] timebase [47:32] latched by the last ``TIME_LO`` read
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [11:0] one bit per interrupt source, write 1 to clear
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [11:0] one bit per interrupt source
   * - 0x030
     - ``BEAT_COUNT``
     - RO
     - 0
     - [31:0] fiducials allocated to a beat slot, wraps, cleared by a soft reset
   * - 0x034
     - ``SLOT_OVERFLOW``
     - RO
     - 0
     - [15:0] fiducials with no free slot, saturating, cleared by a soft reset
   * - 0x038
     - ``SEARCH_BACK``
     - RO
     - 0
     - [15:0] search-back fiducials, saturating, cleared by a soft reset
   * - 0x03C
     - ``SEARCH_BACK_DROP``
     - RO
     - 0
     - [15:0] search-back candidates dropped, saturating, cleared by a soft reset
   * - 0x040
     - ``COND_SELECT``
     - RW
     - 0x01
     - [0] ``HP_HIGH`` (0.5 Hz, else 0.05 Hz), [1] ``NOTCH_60`` (60 Hz, else 50 Hz), [2] ``LP_HIGH`` (150 Hz, else 40 Hz), [4] ``HP_BYPASS``, [5] ``NOTCH_BYPASS``, [6] ``LP_BYPASS``. A write loads the standard coefficients of the new setting into the shadow bank and discards the coefficient writes made since the last commit. The filters change only at the next commit
   * - 0x044
     - ``COND_COMMIT``
     - WO
     - 0
     - [0] write 1 to request a commit
   * - 0x048
     - ``COND_COEF_INDEX``
     - RW
     - 0
     - [7:0] shadow coefficient index 8s + c, with section s (0 high-pass, 1 notch, 2 low-pass) and coefficient c (0 to 4 for ``a1``, ``a2``, ``d``, ``c1``, ``c2``)
   * - 0x04C
     - ``COND_COEF_DATA``
     - RW
     - reset bank
     - shadow coefficient at ``COND_COEF_INDEX``, [11:0] mantissa and [20:16] right shift as in Conditioning engine. An index outside the map reads zero and ignores writes without ``pslverr``. After reset both banks hold the coefficients of ``COND_SELECT`` = 0x01
   * - 0x050
     - ``BEAT_SHIFT``
     - RW
     - 8
     - [3:0] right shift from the 24-bit conditioned sample to the 16-bit beat-path sample
   * - 0x060
     - ``LEAD_OFF_DEBOUNCE``
     - RW
     - 16
     - [7:0] ticks, 0 acts as 1
   * - 0x064
     - ``RUN_LIMIT``
     - RW
     - 64
     - [15:0] modulator bits
   * - 0x068
     - ``FLAT_THRESHOLD``
     - RW
     - 0x002000
     - [23:0], see Signal quality
   * - 0x06C
     - ``NOISE_THRESHOLD``
     - RW
     - 0x00060000
     - [31:0], see Signal quality
   * - 0x070
     - ``QUALITY``
     - RO
     - 0
     - [4k+3:4k] flags of lead k in the last tick: [4k] lead-off, [4k+1] saturation, [4k+2] flat line, [4k+3] muscle noise. Zero from a soft reset until the next tick
   * - 0x074
     - ``LEAD_RESTORES``
     - RO
     - 0
     - [8k+7:8k] conditioning restores requested for lead k, wraps, cleared by a soft reset
   * - 0x080
     - ``RSYNC_DELAY``
     - RW
     - 25
     - [5:0] D, ticks from fiducial to R-sync, clamped to 25..25, so every write reads back 25
   * - 0x084
     - ``RSYNC_WIDTH``
     - RW
     - 10
     - [7:0] pulse width in ticks, clamped to 1..191
   * - 0x088
     - ``REFRACTORY``
     - RW
     - 200
     - [11:0] ticks, clamped to at least 198
   * - 0x08C
     - ``PAUSE``
     - RW
     - 2000
     - [11:0] ticks, clamped to 400..3000
   * - 0x090
     - ``LEAD_ENABLE``
     - RW
     - 0x7
     - [2:0] leads used by the detector
   * - 0x094
     - ``RSYNC_POLARITY``
     - RW
     - 0
     - [2k+1:2k] R-sync polarity of lead k: 0 or 3 learned, 1 positive, 2 negative
   * - 0x098
     - ``LEARN_TICKS``
     - RW
     - 2560
     - [11:0] ticks of each QRS detector learning period, clamped to at least 674
   * - 0x09C
     - ``RSYNC_LATE``
     - RO
     - 0
     - [15:0] real-time beats decided too late for their R-sync pulse, paced and settling ones included, saturating, cleared by a soft reset
   * - 0x0A0
     - ``PRE_FIDUCIAL``
     - RW
     - 96
     - [7:0] window start before the fiducial in ticks, clamped to 96..128
   * - 0x0A4
     - ``JOIN_QUIET``
     - RW
     - 64
     - [7:0] ticks of quiet slope that a returning lead needs before it joins the QRS detector, 0 for no quiet rule
   * - 0x0A8
     - ``LEAD_JOINED``
     - RO
     - 0
     - [2:0] leads joined to the QRS detector after the last tick, cleared by a soft reset
   * - 0x0C0
     - ``MODEL_ADDR``
     - RW
     - 0
     - [31:2] image byte address, read when a load starts
   * - 0x0C4
     - ``MODEL_LOAD``
     - WO
     - 0
     - [0] write 1 to start a load. Any write is refused while a load runs, and a write of 1 also while a soft reset runs
   * - 0x0C8
     - ``MODEL_STATUS``
     - RO
     - 0
     - [0] loading, [1] pending, [2] valid, an accepted model is active, [3] active bank, [11:8] reason of the last load, [31:16] active version. An accepted model is pending until the next fiducial is allocated, when it becomes active. A soft reset clears [1:0], writes reason 12 if a load was running and keeps the rest
   * - 0x0CC
     - ``MODEL_PENDING``
     - RO
     - 0
     - [15:0] version of the pending model, 0 while none is pending
   * - 0x100 + 0x20 r
     - ``RING_CTRL``
     - RW
     - 0
     - [0] ``ENABLE`` of ring r (0 beats, 1 events, 2 snippets), [1] ``BUSY`` (read-only), records of the ring still to be written or published, or a failure held in ``RING_ERROR``
   * - 0x104 + 0x20 r
     - ``RING_BASE``
     - RW
     - 0
     - [31:2] byte address, refused while ``ENABLE`` or ``BUSY`` reads 1
   * - 0x108 + 0x20 r
     - ``RING_SIZE``
     - RW
     - 0
     - [15:0] slots in records, refused while ``ENABLE`` or ``BUSY`` reads 1. The ring holds at most ``RING_SIZE`` minus 1 records, so a size below 2 drops every record
   * - 0x10C + 0x20 r
     - ``RING_HEAD``
     - RO
     - 0
     - [15:0] index of the next record the block will publish, kept by a soft reset
   * - 0x110 + 0x20 r
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] index of the next record software will read, refused unless below ``RING_SIZE``
   * - 0x114 + 0x20 r
     - ``RING_DROPS``
     - RW
     - 0
     - [31:0] records dropped, saturating, any write clears. A soft reset keeps the count and adds the records it drops
   * - 0x118 + 0x20 r
     - ``RING_FAILED``
     - RW
     - 0
     - [31:0] records with an error response, saturating, any write clears, kept by a soft reset
   * - 0x11C + 0x20 r
     - ``RING_ERROR``
     - RW
     - 0
     - [31] valid, [15:0] index of the first failed record, write [31] = 1 to clear, kept by a soft reset
   * - 0x160
     - ``WRITE_BURSTS``
     - RW
     - ``Cfg.WriteBursts``
     - [3:0] write bursts outstanding at most, clamped to 1..``Cfg.WriteBursts``
   * - 0x180
     - ``PACER_CTRL``
     - RW
     - 1
     - [0] ``ENABLE`` of the pacer detector
   * - 0x184
     - ``PACER_SLOPE``
     - RW
     - 2200
     - [15:0] slope threshold on the first difference of the 16 kHz CIC output. A write takes effect from the next 16 kHz sample, or, while a pacer mark is open, from the first sample after it closes
   * - 0x188
     - ``PACER_WIDTH``
     - RW
     - 0x2402
     - [7:0] shortest pulse in 16 kHz samples, clamped to at least 1, and [15:8] longest, clamped to at most 40. A write takes effect as for ``PACER_SLOPE``
   * - 0x18C
     - ``PACER_BLANK``
     - RW
     - 24
     - [7:0] blanking length in ticks, clamped to at least 1. A write takes effect as for ``PACER_SLOPE``
   * - 0x190
     - ``PACER_COUNT``
     - RO
     - 0
     - [31:0] pacer pulses detected, wraps, cleared by a soft reset
   * - 0x1A0
     - ``EVENT_ENABLE``
     - RW
     - 0x1F
     - [4:0], bit k-1 enables event kind k (1 heart rate, 2 pause, 3 ventricular run, 4 bigeminy, 5 pacer)
   * - 0x1A4
     - ``HEART_RATE_INTERVAL``
     - RW
     - 60
     - [7:0] beats between heart-rate events, clamped to at least 1
   * - 0x1A8
     - ``RUN_LENGTH``
     - RW
     - 3
     - [7:0] ventricular beats that make a run, clamped to at least 2
   * - 0x1AC
     - ``BIGEMINY_LENGTH``
     - RW
     - 6
     - [7:0] alternating beats that make bigeminy, clamped to at least 4
   * - 0x1B0
     - ``HEART_RATE``
     - RO
     - 0
     - [15:0] current heart rate in 1/16 beats per minute (see Rhythm and event unit), cleared by a soft reset
   * - 0x1B4
     - ``EVENT_DROPS``
     - RO
     - 0
     - [15:0] events dropped in the rhythm unit, saturating, cleared by a soft reset
   * - 0x1C0
     - ``SNIPPET_POLICY``
     - RW
     - 0
     - [4:0] class mask, bit c picks every beat record of class c, [15:8] N, picks every Nth beat record (0 off)
   * - 0x1C4
     - ``SNIPPET_REQUEST``
     - WO
     - 0
     - [0] write 1 to take a snippet of the next beat record
   * - 0x1C8
     - ``SNIPPET_TRUNCATED``
     - RO
     - 0
     - [15:0] snippets overtaken by the history, saturating, kept by a soft reset and cleared only by ``rst_ni``

Clamped fields read back the clamped value.

Interrupts
----------

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Event cycle
   * - 0
     - a beat record was published
     - record writer ``ring_record_o[0]``
   * - 1
     - an event record was published
     - record writer ``ring_record_o[1]``
   * - 2
     - a snippet record was published
     - record writer ``ring_record_o[2]``
   * - 3
     - a record was dropped
     - record writer ``ring_drop_o``
   * - 4
     - a record received an error response
     - record writer ``ring_error_o``
   * - 5
     - a model was accepted
     - model store ``accepted_o``
   * - 6
     - a model was rejected
     - model store ``rejected_o``
   * - 7
     - a pending model became active
     - model store ``swapped_o``
   * - 8
     - a fiducial found no free slot
     - beat tracker ``slot_overflow_o``
   * - 9
     - a search-back candidate was dropped
     - QRS detector ``search_back_drop_o``
   * - 10
     - a soft reset finished
     - the cycle of the clear
   * - 11
     - a filter commit took effect
     - conditioning engine ``committed_o``

The event cycle of a source is the cycle in which the unit output of the
table is high, as its unit's page times it. The ``IRQ_STATUS`` bit reads 1
from the cycle after the event cycle. Interrupt 11, for example, reads 1 from
the second cycle after the commit's copy cycle, because ``committed_o`` is
high in the cycle after the copy. A source sets its ``IRQ_STATUS`` bit
whatever ``IRQ_ENABLE`` holds, and the bit stays set until software clears
it. ``irq_o`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``, so it follows the bit in the same cycle.

Start-up
--------

After ``rst_ni`` you start the block as follows:

#. Read ``ID`` (0x52424C01) once the reset has ended.
#. For each ring in use, write ``RING_BASE`` and ``RING_SIZE`` and then set
   ``RING_CTRL.ENABLE``.
#. Write the image address to ``MODEL_ADDR`` and 1 to ``MODEL_LOAD``.
   Interrupt 5 or 6 reports the result. An accepted model becomes active at
   the next fiducial (interrupt 7), and beats before that carry the no-model
   flag.
#. If the filter setting must change, write ``COND_SELECT`` and then
   ``COND_COMMIT``. The commit takes effect at the first tick after ``RUN`` is
   set.
#. Write ``IRQ_ENABLE`` and then 1 to ``CTRL.RUN``.

The QRS detector reports no beat during its first learning period of
``LEARN_TICKS`` ticks. You then read the records from ``RING_TAIL`` up to
``RING_HEAD`` and write the new tail.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``IRQ_STATUS`` write of 1 and a new event of the same source in one cycle
     - the bit stays set
   * - two interrupt sources in one cycle
     - each sets its own bit. Events of one source in one cycle (drops in two rings, for example) set its bit once
   * - ``TIME_LO`` read in the cycle the timebase carries into bit 32
     - ``TIME_LO`` and the latched ``TIME_HI`` are one value of the timebase, taken in the same cycle
   * - commit pulse of ``COND_COMMIT`` and the conditioning engine's tick strobe in one cycle
     - the commit takes effect for that tick, whose program starts in the next cycle, and ``STATUS`` bit 1 does not rise. A commit never takes effect inside a program
   * - ``COND_SELECT``, ``COND_COEF_DATA`` or ``COND_COMMIT`` write while a commit is pending
     - refused with ``pslverr``
   * - ``COND_COMMIT`` write while ``CTRL.RUN`` is 0
     - no tick starts, so the commit stays pending, and the writes above are refused, until the first tick after ``RUN`` is set
   * - ``MODEL_LOAD`` while a bank is pending
     - the pending bank is cleared and the load starts
   * - load pulse of ``MODEL_LOAD`` and a swap due in one cycle (a beat allocation with a bank pending)
     - the swap is made and the pending model becomes active (interrupt 7), and the load targets the bank that the swap has just made inactive
   * - ``MODEL_LOAD`` write of 1 while a soft reset runs (``STATUS`` bit 0 reads 1 in the access phase)
     - refused with ``pslverr``. A write whose access phase is in the first cycle in which ``STATUS`` bit 0 reads 0 is accepted, and its load runs to its normal end with its status and interrupt
   * - ``MODEL_LOAD`` while a load is running
     - refused with ``pslverr``
   * - ``MODEL_ADDR`` write while a load is running
     - accepted. The running load keeps the address it started with, and the next load uses the new one
   * - ``RING_TAIL`` write and a head update in one cycle
     - order is free, both take effect, and the room check of the next record sees both
   * - ``RING_BASE`` or ``RING_SIZE`` write while ``ENABLE`` or ``BUSY`` of the ring reads 1 in the access phase
     - refused with ``pslverr``, so the base and size never change under an admitted record. A write whose access phase is in the first cycle in which ``BUSY`` reads 0 is accepted
   * - ``RING_TAIL`` write while ``ENABLE`` reads 0 and ``BUSY`` reads 1
     - accepted, as at other times
   * - ``RING_TAIL`` write of a value not below ``RING_SIZE``
     - refused with ``pslverr``
   * - ``RING_CTRL.ENABLE`` set from 0 to 1, also while ``BUSY`` reads 1
     - accepted. Head and tail become 0. Records admitted under the earlier enable are handled as the record writer page describes: those already being written are finished in their slots of the unchanged ring, those still queued are discarded, and none of them is published. ``BUSY`` stays 1 until the last of them is written or discarded, and while ``RING_ERROR`` holds a failure
   * - ``CTRL`` write while a soft reset runs
     - ``RUN`` takes the new value, ``SOFT_RESET`` is unaffected, no ``pslverr``
   * - ``COND_COMMIT`` write of 0 or ``MODEL_LOAD`` write of 0
     - no effect, no ``pslverr`` (unless refused as above)
   * - ``RING_ERROR`` write with bit 31 clear
     - no effect, no ``pslverr``
   * - ``RING_DROPS`` or ``RING_FAILED`` write and a dropped or failed record
     - the clear pulse restarts the count, so a record counted up to and including the access-phase cycle is cleared and one in the cycle after it or later is counted
   * - ``RING_ERROR`` clear and the latch of a failed index in one cycle
     - the new index is kept and bit 31 stays 1. A head held before a failed record moves on in the cycle after the clear pulse and latches that record
   * - ``WRITE_BURSTS`` lowered below the number of write bursts awaiting a response
     - no burst is cut. No new address is issued until fewer bursts than the new value await a response
   * - ``SNIPPET_REQUEST`` write and a beat record in the cycle the request pulse leaves the register block
     - the request takes that beat record
   * - ``SNIPPET_POLICY`` or ``PRE_FIDUCIAL`` write and a beat record
     - the snippet reader uses the values that the registers hold in the cycle the beat record arrives
   * - ``SNIPPET_REQUEST`` write while a request is pending
     - no effect beyond the pending request, which takes the next beat record
   * - ``SNIPPET_REQUEST`` write while a soft reset runs
     - the request is lost. The clear empties the snippet reader, and a beat record that takes the request during the drain is dropped with its snippet. A write whose access phase is in the cycle of the clear is kept and takes the next beat record
   * - soft reset while a snippet is written
     - the snippet is dropped and counted in ``RING_DROPS`` of ring 2, as Records and rings describes
   * - soft reset while a model load runs
     - the load ends with reason 12 (aborted) and interrupt 6, a pending bank is cleared and the active model is kept. A load whose CRC word arrives in or before the access phase of the ``CTRL`` write ends with its own result, and the clear drops its bank if it is still pending. A CRC word that arrives later is dropped, and the load ends with reason 12
   * - soft reset while a filter commit is pending
     - the soft reset neither cancels nor delays the commit. It takes effect at the next tick that the engine starts, during the drain or after the clear (a tick in the cycle of the clear is not started), and until then ``COND_SELECT``, ``COND_COEF_DATA`` and ``COND_COMMIT`` writes are refused
   * - ``LEARN_TICKS`` write while the detector learns
     - the running learning period ends at the new length, or on the next learning tick when that many ticks have already passed
   * - ``LEARN_TICKS`` write and a detector tick
     - the detector samples the register in the cycle of its tick strobe, 121 cycles after the timebase takes the tick's index. A write whose access phase comes before that cycle applies to that tick, and one whose access phase is in that cycle or later applies from the next tick
   * - ``RSYNC_WIDTH``, ``REFRACTORY``, ``PAUSE``, ``LEAD_ENABLE``, ``RSYNC_POLARITY`` or ``JOIN_QUIET`` write and a detector tick
     - as for ``LEARN_TICKS``, the detector samples the register in the cycle of its tick strobe
   * - ``PACER_WIDTH`` write of a shortest width above the longest
     - accepted as written, and no pulse passes the width test
   * - ``PACER_SLOPE``, ``PACER_WIDTH`` or ``PACER_BLANK`` write while a mark is open
     - the open mark keeps the values that the pacer detector took in the sample of its first hit, for every lead, and becomes final exactly at its onset plus the held longest width plus 4 samples. The write takes effect in the first 16 kHz sample after the mark closes, so the next mark opens with it
   * - ``PACER_CTRL.ENABLE`` cleared while a mark is open, also in its decision sample
     - the mark is dropped without an event, a count or a window
   * - a late fiducial, a restore request or a join and the soft reset's clear in one cycle
     - the clear wins, and ``RSYNC_LATE``, ``LEAD_RESTORES`` and ``LEAD_JOINED`` read zero
   * - read of ``RSYNC_LATE``, ``LEAD_RESTORES`` or ``LEAD_JOINED`` and a change of its value
     - ``prdata`` is the unit's value in the access-phase cycle. A change made at the clock edge that ends the access phase is not seen, and a read whose access phase comes in the cycle after that edge returns the new value

Ring busy and moving a ring
---------------------------

``RING_CTRL.BUSY`` reads 1 while the ring has an admitted record whose head
step (or ``RING_ERROR`` latch) has not happened yet, and while ``RING_ERROR``
holds a failure. A record is admitted in the cycle it arrives, under the
rules of the record writer page, and ``BUSY`` reads 1 from the next cycle. A
``RING_CTRL`` write that clears ``ENABLE`` in access phase ``t`` still admits
a record that arrives in cycle ``t``, so a read whose access phase is at
``t + 1`` or later sees ``BUSY`` for every admitted record. When the response
that completes the last record is taken in cycle ``b``, ``RING_HEAD`` reads
its final value from ``b + 2`` and ``BUSY`` reads 0 from the same cycle. A
record of an earlier enable is never published, so ``BUSY`` reads 0 from
``b + 1`` when it is the last one, or from the cycle after it is discarded. A
write of ``RING_ERROR`` with bit 31 set whose access phase is in cycle ``k``
makes ``RING_ERROR`` read clear from ``k + 2``, and ``BUSY`` reads 0 from
that cycle when no record is behind it. ``BUSY`` never reads 0 while
``RING_HEAD`` can still move or ``RING_ERROR`` is set. Writes to bit 1 are
ignored, and ``BUSY`` does not depend on ``ENABLE``.

To move or resize a ring:

1. Write ``RING_CTRL`` with ``ENABLE`` clear.
2. Read ``RING_CTRL`` until ``BUSY`` reads 0. If ``RING_ERROR`` bit 31 reads
   1 meanwhile, read the index and write ``RING_ERROR`` with bit 31 set, as
   often as it is set again.
3. Read the records of the old ring up to the final ``RING_HEAD``, because
   head and tail become 0 when the ring is enabled again.
4. Write ``RING_BASE`` and ``RING_SIZE``.
5. Write ``RING_CTRL`` with ``ENABLE`` set.

A ``RING_CTRL`` write that sets ``ENABLE`` is accepted without waiting for
``BUSY``, so step 2 and step 3 also apply when you enable a ring again at its
old place, to avoid losing the records still in flight.

Soft reset
----------

A write of 1 to ``CTRL.SOFT_RESET`` starts the drain described in Roblin-ECG
design, section Resets. The same write also sets ``RUN`` from bit 0, so write
0x3 to keep the filters running. Every register can be accessed while the soft
reset runs, and the first access after it needs nothing special.

Ring register writes follow the same rules during a soft reset as at other
times, and the soft reset keeps their values. The drain waits only for the bus
to go quiet, never for ``BUSY`` or a ``RING_ERROR`` write. The clear empties
the record writer, so ``BUSY`` reads 0 from the cycle after the clear unless
``RING_ERROR`` holds a failure, which the soft reset keeps, or the head is
still stepping past records that completed before the clear.

Count cycles from the access phase of the write as cycle 0. ``CTRL`` bit 1 and
``STATUS`` bit 0 read 1 from cycle 1. The units are cleared in the single
cycle after the first cycle, from cycle 1 on, in which the record writer and
the loader are both idle, so the clear comes in cycle 2 at the earliest. Both
bits read 1 up to and including the cycle of the clear. In the cycle after the
clear the bits read 0, interrupt 10 is set, and the counters below read their
cleared values.

.. list-table::
   :header-rows: 1

   * - After a soft reset
     - Registers
   * - kept
     - every RW register, ``IRQ_STATUS``, the timebase (``TIME_LO``, ``TIME_HI``), ``SNIPPET_TRUNCATED``, ``RING_HEAD``, ``RING_DROPS`` (with the records that the soft reset drops added), ``RING_FAILED``, ``RING_ERROR``, ``STATUS`` bits 1, 4 and 5, and ``MODEL_STATUS`` bits 2 and 3 and the active version of the model, which stays active
   * - cleared
     - ``BEAT_COUNT``, ``SLOT_OVERFLOW``, ``SEARCH_BACK``, ``SEARCH_BACK_DROP``, ``QUALITY``, ``LEAD_RESTORES``, ``RSYNC_LATE``, ``LEAD_JOINED``, ``PACER_COUNT``, ``HEART_RATE``, ``EVENT_DROPS``, ``MODEL_PENDING``, ``STATUS`` bits 2 and 3, and ``MODEL_STATUS`` bits 0 and 1
   * - set
     - ``MODEL_STATUS`` reason 12 if a load was running, which is otherwise kept

A lead that is usable after the soft reset is not restored, because the clear
also empties the decimator and the conditioning states, which start again
from zero.

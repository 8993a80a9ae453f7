Roblin-ECG design
=================

Roblin-ECG is one synchronous block on a single 8.192 MHz clock (``clk_i``)
with one active-low asynchronous reset (``rst_ni``) and a soft reset register
bit. Every unit is time-multiplexed against a fixed schedule: a modulator bit
arrives every 16 cycles, a 16 kHz sample every 512 cycles and a 1 kHz output
sample, called a tick, every 8,192 cycles. The unit sections that follow this
page give each algorithm bit-exactly. This page gives the schedule, the
messages between units and the rules that span units.

Block diagram
-------------

::

   mod_data_i --> decimator --1 kHz--> cond_engine --> signal_quality --tick bus--+--> qrs_detector --fiducial, watermark--> beat_tracker
                   |  |                                                           |      ^  ^  |                                |   ^
                   |  +--timing branch--------------------------------------------|------+  |  +--> rsync_o             posts   |   | verdicts
                   +--16 kHz--> pacer_detector --blanking windows-------------------|---------+                                 v   |
                                     |                                            +--> lifting_engine (history RAM)      tree_engine <--nodes-- model_store <--AXI R
                                     |                                                   ^ feature reads, snippet reads
                                     +--pacer marks--> rhythm <--beat records-- beat_tracker --beat records--> record_writer --AXI AW/W/B-->
                                                         |                                                     ^   ^
                                                         +--events---------------------------------------------+   +-- snippet_reader

Units
-----

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Job
   * - ``u_regs``
     - ``rbl_regs``
     - APB4 registers, 48-bit tick timebase, interrupts, soft reset sequence
   * - ``u_decimator``
     - ``rbl_decimator``
     - modulator clock, input capture, CIC per lead, pacer pulse excision on a 4.0 ms delay line, shared FIR engine for both decimation stages and the timing branch
   * - ``u_cond_engine``
     - ``rbl_cond_engine``
     - delta-operator high-pass, notch and low-pass per lead
   * - ``u_signal_quality``
     - ``rbl_signal_quality``
     - lead-off, saturation, flat line and muscle noise flags
   * - ``u_qrs_detector``
     - ``rbl_qrs_detector``
     - QRS detection, fiducials, search-back, watermark, R-sync
   * - ``u_lifting_engine``
     - ``rbl_lifting_engine``
     - sample history and in-place LeGall 5/3 lifting
   * - ``u_beat_tracker``
     - ``rbl_beat_tracker``
     - beat slots, features, beat records
   * - ``u_tree_engine``
     - ``rbl_tree_engine``
     - boosted tree evaluation, verdicts in fiducial order
   * - ``u_model_store``
     - ``rbl_model_store``
     - model banks, AXI loader, image checks, bank swap
   * - ``u_pacer_detector``
     - ``rbl_pacer_detector``
     - pacer pulse marks and detector blanking windows from the 16 kHz CIC output
   * - ``u_rhythm``
     - ``rbl_rhythm``
     - heart rate, pause, ventricular run, bigeminy and pacer events
   * - ``u_snippet_reader``
     - ``rbl_snippet_reader``
     - snippet choice and history reads for snippet records
   * - ``u_record_writer``
     - ``rbl_record_writer``
     - AXI write manager and the three rings

Tick schedule
-------------

The decimator raises ``sample_valid_o`` once per tick. In that cycle the
timebase register holds the index of the new tick and increments after it.
The decimator's timing branch sample of the same tick follows 68 cycles after
``sample_valid_o`` and reaches the QRS detector before the tick bus does. The
pacer detector works on every 16 kHz CIC sample and sends each blanking
window at least 35,101 cycles before the decimator sample of its first tick.
The conditioning engine captures the timebase with the sample and runs its
microprogram, which finishes within 1,024 cycles. Signal quality adds the
flags and drives the tick bus one strobe per tick. The QRS detector and the
lifting engine both start on the tick bus strobe. The detector reports a
fiducial and updates the watermark 28 cycles after the strobe. The lifting
engine raises ``done_valid_o`` with the tick index exactly 32 cycles after
the strobe, once every lifting step of that tick is written. The beat tracker
runs its per-tick work after that, so every coefficient final at a tick can
be read in that tick, and a fiducial and watermark reported for a tick are
taken in the work of the same tick.

Tick-rate interfaces are valid-only. The producer's schedule guarantees the
spacing, and each consumer states the minimum spacing it needs and asserts
it. Cycle-rate interfaces use valid-only where the consumer can never be busy
(feature posts, allocations, verdicts, beat records, which are dropped and
counted when the writer has no room) and valid/ready elsewhere. Every data
output of a valid-only interface holds its value until the next strobe.

Messages
--------

The types are in ``rbl_pkg``.

.. list-table::
   :header-rows: 1

   * - Message
     - From, to
     - Type
     - Rate
   * - decimated sample
     - decimator to conditioning engine
     - ``dec_sample_t``
     - one per tick
   * - pacer span
     - pacer detector to decimator
     - ``pacer_span_t``
     - one open and one close per mark, each one cycle after a CIC strobe
   * - conditioned sample
     - conditioning engine to signal quality
     - ``cond_sample_t``
     - one per tick
   * - tick bus
     - signal quality to detector and lifting engine
     - ``tick_bus_t``
     - one per tick
   * - restore request
     - signal quality to conditioning engine
     - ``[NumLeads-1:0]``
     - one per tick
   * - fiducial
     - detector to beat tracker
     - ``fiducial_t``
     - one per tick at most
   * - beat-free watermark
     - detector to beat tracker
     - ``tick_t``
     - updated each tick
   * - lifting done
     - lifting engine to beat tracker
     - ``tick_t``
     - one per tick
   * - allocation
     - beat tracker to tree engine and model store
     - ``alloc_t``
     - one per tick at most
   * - feature post
     - beat tracker to tree engine
     - ``post_t``
     - one per cycle at most
   * - verdict
     - tree engine to beat tracker
     - ``verdict_t``
     - one per cycle at most
   * - beat
     - beat tracker to record writer
     - ``beat_t``
     - one per cycle at most

Fiducials and the watermark
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A fiducial names the tick of an R peak. Fiducials are reported in strictly
increasing tick order. The watermark is a tick index W with the promise that
no fiducial at or before W will ever be reported. It never decreases.

Beat slots
^^^^^^^^^^

The beat tracker owns ``Cfg.Slots`` slots. A fiducial allocates the lowest
free slot, in the tracker's per-tick work of the tick in which it arrives. The
allocation message names the slot, the model bank that the model store chose
for the beat and whether that bank holds an accepted model. The model store
makes a pending bank active in the cycle of the allocation that takes it.

The tree engine frees its own copy of the slot when it issues the verdict.
The tracker keeps the slot until the beat record is complete, which needs the
verdict, the end of the window (for the quality mask) and post-RR (the next
fiducial or the pause timeout). It then sends the beat record and frees the
slot, so the tracker never allocates a slot that the tree engine still uses.
Beat records leave in fiducial order.

History RAM
^^^^^^^^^^^

Each lead has a history of ``Cfg.HistoryDepth`` words addressed by the tick
index modulo the depth. A word holds:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - beat-path sample, signed
   * - 34:16
     - lifting coefficient, signed, in place
   * - 38:35
     - quality flags of the tick (``quality_t``: noise, flat, saturation, lead-off from bit 38 down)

The read port that the beat tracker uses is a request/grant port. A request
is held until ``gnt`` and the data returns with ``rvalid`` exactly one cycle
after the grant. The lifting engine's own accesses have priority, then
feature reads, then snippet reads.

Model bank tables
^^^^^^^^^^^^^^^^^

The model store presents, for each bank, whether it holds an accepted model,
its version and its tree count. The descriptor table and the tree table are
read combinationally through an index and bank select. A node read presented
on a lane in one cycle returns its word in the next cycle. The loader writes
only a bank that is neither active nor in use by a beat, so reads never
collide with loader writes.

R-sync latency
--------------

R-sync rises D ticks (``RSYNC_DELAY``) after the fiducial tick, and the
fiducial is the tick of the R apex in the timing branch. The latency from the
R apex at the modulator input is the decimator delay, plus the timing branch's
group delay G = 10 ticks, plus D - 1 ticks and the detector's output cycle.
The decimator delay includes the pacer excision delay line of 64 CIC samples,
exactly 32,768 cycles or 4.0 ms. The QRS detector page gives the latency as
``109,461 + 8192 * (G + D - 1)`` cycles, which is 47.36 ms at D = 25. The
delay line leaves no room for a larger D under 50 ms with the 21-tap timing
FIR, so ``RSYNC_DELAY`` is clamped to 25..25 (see the known issues).

RAMs
----

Every RAM array sits behind ``rbl_ram_sp``, a single-port wrapper with one
cycle of read latency. ``rdata_o`` is registered and carries the word read in
the previous cycle. In flops and in the macro simulation models it holds its
value through write and idle cycles, but the macros themselves need not, so a
user must take ``rdata_o`` only in the cycle after its read.

The wrapper chooses the implementation from the array size. An array of at
most 128 words and 64 bits is placed on one ``fakeram7_128x64`` macro once it
holds more than 1,024 bits, because in flops it takes about 0.8 um2 a bit,
against 530 um2 for the macro with its 2 um placement halo. An array that
does not fit that macro and holds more than 4,096 bits is tiled on 2,048-word
``fakeram7_2048x39`` macros. Any other array is built from flops.

.. list-table::
   :header-rows: 1

   * - Instance
     - Words x width
     - Count
     - Implementation
   * - ``rbl_fir_engine`` history
     - 128 x 24
     - 3
     - one ``fakeram7_128x64`` each
   * - ``rbl_model_store`` node words 0 to 2,047
     - 2,048 x 32
     - 4
     - one ``fakeram7_2048x39`` each
   * - ``rbl_model_store`` node words 2,048 to 2,111
     - 64 x 32
     - 4
     - one ``fakeram7_128x64`` each
   * - ``rbl_lifting_engine`` history
     - 4,096 x 39
     - 3
     - two ``fakeram7_2048x39`` each
   * - ``rbl_excision`` delay line
     - 64 x 22
     - 3
     - one ``fakeram7_128x64`` each

The area figures come from the flow's ``synth`` target with
``syn/pnr/config.mk`` and ``RBL_UNIT=rbl_ram_sp``, which synthesizes the
wrapper with its default parameters (64 words of 32 bits). Before the
``fakeram7_128x64`` mapping this array was built from flops and took 12,169
cells and 1,686 um2. The LEF of ``fakeram7_128x64`` gives 16.72 by 21.60 um
(361 um2). The reduced model store that ``make pnr`` lays out keeps its 16
node words past 2,048 (512 bits) in flops.

Resets
------

``rst_ni`` is synchronized by ``rbl_reset_sync`` (asserted asynchronously,
released on the second clock edge) and resets every flop of the block. It
must be asserted together with the reset of the AXI interconnect port, so no
AXI transfer survives it.

The soft reset bit starts a drain. While draining, the record writer and the
loader issue no new address, send every owed W beat (with WSTRB zero where
the data is gone) and accept every outstanding B and R response. Once both
are idle, the registers raise ``clear`` for one cycle, which returns every
unit except the registers to its reset state. Register contents, including
the timebase, are kept. The model store keeps its accepted banks, so the
active model survives a soft reset. A load in progress is rejected with the
aborted reason and a pending bank is cleared.

Probe points
------------

The top-level testbench observes the messages between units at these
instance ports, which keep their names.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``u_cond_engine.out_valid_o``, ``out_o``
     - conditioned samples
   * - ``u_signal_quality.tick_valid_o``, ``tick_o``
     - tick bus
   * - ``u_qrs_detector.fiducial_valid_o``, ``fiducial_o``, ``watermark_o``
     - fiducials and watermark
   * - ``u_tree_engine.alloc_valid_i``, ``alloc_i``
     - allocations
   * - ``u_tree_engine.post_valid_i``, ``post_i``
     - feature posts
   * - ``u_tree_engine.verdict_valid_o``, ``verdict_o``
     - verdicts
   * - ``u_beat_tracker.beat_valid_o``, ``beat_o``
     - beat records before the writer

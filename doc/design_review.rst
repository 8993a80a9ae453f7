Design review
=============

The architecture was reviewed before design work by reviewers who worked
concrete cases through the requirements and the plan. A second reading of the
plan against the requirements added five cases (rows 15 to 19). Every case
below held for the plan and was fixed in it. The last column names the test
or run that covers the case, as registered in ``dv/lists``. A row whose test
does not exist yet says so, and the known-issues page lists it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Timing the fiducial and R-sync from the smoothed derivative energy gives a latency that moves with QRS shape (36 to 56 ms) and about 20 ticks of jitter, and the smoother delay was missing from the budget.
     - high
     - Energy only detects. The fiducial is the largest value of a peak signal built from the conditioned samples, R-sync fires exactly D ticks after it, and late or search-back beats get a flag and no pulse.
     - ``qrs_apex_narrow_*`` and ``qrs_apex_wide_*`` at 30, 60, 120 and 240 bpm (fiducial on the apex, R-sync exactly D after it), ``top_rsync_30``, ``top_rsync_60``, ``top_rsync_120``, ``top_rsync_240`` (latency and jitter from the modulator input, which fail on the jitter across complex shapes listed in the known issues)
   * - 2
     - A feature that is final before its beat is allocated is never posted, so the beat's trees block and in-order retirement hangs. Catch-up of a level-2 approximation would read a level-3 value, because lifting overwrites it in place.
     - high
     - Catch-up posts every descriptor already final at allocation. The loader rejects approximation descriptors below level 5.
     - ``tracker_basic`` and ``tracker_search_back`` (coefficients of every level at early window positions, posted in catch-up), ``top_early_window``, ``tree_malformed`` (level-2 approximation rejected)
   * - 3
     - A post that lands in the cycle a walker reads a node testing that feature is missed, and the tree blocks forever.
     - high
     - The walker checks the posted-feature bitmap with the same-cycle post bypassed in, and an assertion checks that no tree waits on a posted feature.
     - ``tree_random`` and ``tree_latency`` (posts at every phase against walks in flight), with the assertion that no tree waits on a posted feature in every tree engine and top-level test
   * - 4
     - The post-RR timeout fires before a late peak is confirmed and before search-back finds a missed beat, giving false pauses and a wrong post-RR.
     - high
     - The detector takes both decisions at the smaller of 1.66 x average RR and the pause length, plus the confirmation lag, and reports either a search-back fiducial or a watermark past the pause.
     - ``qrs_pause_inside``, ``qrs_missed_short_pause``, ``qrs_true_pause``, ``tracker_pause``, ``top_pause``, ``top_missed_beat``
   * - 5
     - An older beat's post-RR walk and a newer beat's features post in the same tick, and the newer verdict lands more than 256 cycles after its last feature, also across a swap.
     - high
     - The loader's budget per lane is max(P new, P active) + F new + 32 cycles at most 256.
     - ``tree_budget_edge`` (accept at the edge, reject one read over), ``tree_latency``, ``top_pvc_pause_swap``, and the cycles from last post to verdict printed by every top-level test
   * - 6
     - A child pointer back to its own node or into another tree passes the depth stack and CRC, and the walk loops or exceeds the budget.
     - high
     - Fixed preorder layout with an implied left child, the right child checked against the index where the left subtree closes, and roots at the next free index.
     - ``tree_malformed`` (self loop, cross-tree pointer, wrong right offset, depth 7, bad feature index, bad CRC)
   * - 7
     - A new load starts while a passed bank is pending and a fiducial swaps in a half-written bank, or a failed load corrupts the pending bank.
     - high
     - Starting a load clears a pending bank, and a swap needs a pending bank and an idle loader.
     - ``tree_reload`` (second load before any fiducial, fiducials during it, CRC failure)
   * - 8
     - After one write error response the head can never move past that record, so the ring fills and stops.
     - high
     - The head moves past a record once all its bursts have any response. A failed record is counted, latched and raises an interrupt, and every record carries a sequence number.
     - ``record_writer_errors``
   * - 9
     - A reset in mid-burst while the interconnect is not reset leaves owed W beats and stale responses that corrupt later transfers.
     - high
     - rst_ni is asserted with the interconnect port's reset. Soft reset drains AXI first.
     - ``top_hard_reset``, ``top_soft_reset``, ``record_writer_drain``, ``tree_drain_clear``, ``regs_reset_mid_access``, ``regs_soft_reset``
   * - 10
     - Swapping coefficient banks on commit brings back a stale bank on the second commit and reverts the first change.
     - medium
     - A commit copies the shadow bank into the active bank.
     - ``cond_commits`` (two commits to different sections)
   * - 11
     - A history word with a 20-bit coefficient is 40 bits, one more than the macro.
     - medium
     - The coefficient is 19 bits, enough for the level-5 detail of a 16-bit input.
     - ``lifting_full_scale``, ``lifting_inverse``
   * - 12
     - With a 2,048-tick history a search-back candidate at 30 bpm has left the history and is dropped.
     - medium
     - 4,096 ticks of history per lead.
     - ``qrs_slow_search_back`` (30 bpm with missed beats, drop counter zero)
   * - 13
     - 33 trees of 121 nodes and 31 single-leaf trees (4,024 nodes) cannot be split into two 2,048-node lanes.
     - low
     - Lanes of 2,112 nodes.
     - ``tree_large`` (the 4,024-node model accepted)
   * - 14
     - A 21-bit CIC wraps on a run of 125 or more ones and the saturation flag cannot see it.
     - low
     - 22-bit CIC registers.
     - ``decimator_saturation``
   * - 15
     - A beat whose trees read only pre-RR retires before its pause or its end of window is known, so a pause event and a late lead-off flag are lost.
     - high
     - The beat tracker sends the beat record only once it has the verdict, the end of the window and post-RR (or its timeout), so the record carries the full quality mask and the pause flag.
     - ``tracker_no_model``, ``tracker_lead_off`` (lead-off after the verdict lands in the mask), ``tracker_pause``
   * - 16
     - A tick boundary while software rewrites a second section after requesting a commit activates a half-written set.
     - high
     - Shadow writes, section selects and commits are refused with PSLVERR while a commit is pending, and STATUS shows the pending commit.
     - ``regs_errors`` (writes refused while a commit is pending), ``cond_commit_edge``, and the conditioning engine's assertion that no write arrives while a commit is pending
   * - 17
     - A descriptor far past the window keeps beats in their slots until the slots run out, and an undefined descriptor is never posted and stops retirement.
     - high
     - Coefficient descriptors name a position inside the 256-tick window, so no offset can leave it, and the loader rejects undefined kinds, leads and levels and classes above 4.
     - ``tree_malformed`` (undefined kind, lead and level, class above 4)
   * - 18
     - A second failed record before software reads the error register loses its index, and a partly failed snippet looks valid.
     - medium
     - The head stops before a failed record while the error register is occupied, until software clears it.
     - ``record_writer_errors`` (second failure while the error register is occupied)
   * - 19
     - An older beat waiting for a late static feature holds a finished younger verdict for thousands of cycles.
     - high
     - The window starts at least 96 ticks before the fiducial and the refractory period is at least 198 ticks, so every static feature is final by 221 ticks after the fiducial, before the earliest next allocation at 222 ticks. The beat tracker asserts it.
     - ``tracker_rr240``, and the beat tracker's assertion in every tracker and top-level test

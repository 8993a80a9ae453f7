Design review
=============

The architecture was reviewed before design work by reviewers who worked
concrete cases through the requirements and the plan. A second reading of the
plan against the requirements added five cases (rows 15 to 19). The R-sync
timing was then revised, because the first build missed the jitter target,
and the revision and the units still to be built were reviewed the same way
(rows 20 to 26). The detector's timing specification was reviewed on its own
before its RTL was written (rows 27 to 33). The pacer detector's noise
threshold was reviewed the same way before its RTL (rows 34 and 35). After the
paced records and the R-sync jitter missed their targets, the signal path was
revised again (pacer pulse excision, a timing signal without the mains
average, a fit that follows the complex width, and a broad-complex detection
channel) and reviewed before any RTL (rows 36 to 40). That revision is not
built yet, so its rows name the tests planned for it, and the known-issues
page lists them. The programmable learning length was reviewed the same way
before its RTL (rows 41 to 45), and so were the lead-return restore and join
rule and the late-beat counter (rows 46 to 53), which build the fix of row 39.
The pacer detector's rail rule and its later decision of a mark were reviewed
the same way before their RTL (rows 54 to 58), and so was pacer pulse excision
in the decimator (rows 59 to 69). A code review of the RTL as built found the
learning restart and the pacer setting cases (rows 70 and 71). Two register
cases that lost or misplaced data, a model load written during a soft reset
and a ring moved while its records were still in flight, were fixed by a
change that was reviewed before its RTL (rows 72 to 78).
Every case below held for the plan, and each
row gives its fix or the reason for none. The last column names the test or
run that covers the case, as registered in ``dv/lists``. A test marked
``make regress`` runs only there, and every other test is in ``make test``. A row whose test does
not exist yet says so, and the known-issues page lists it.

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
     - ``qrs_apex_narrow_*`` and ``qrs_apex_wide_*`` at 30, 60, 120 and 240 bpm (fiducial on the apex, R-sync exactly D after it), ``top_rsync_30``, ``top_rsync_60``, ``top_rsync_120``, ``top_rsync_240`` in ``make regress`` and ``top_rsync_60_short`` in ``make test`` (latency and jitter from the modulator input, which fail on the jitter across complex shapes listed in the known issues)
   * - 2
     - A feature that is final before its beat is allocated is never posted, so the beat's trees block and in-order retirement hangs. Catch-up of a level-2 approximation would read a level-3 value, because lifting overwrites it in place.
     - high
     - Catch-up posts every descriptor already final at allocation. The loader rejects approximation descriptors below level 5.
     - ``tracker_basic`` and ``tracker_search_back`` (coefficients of every level at early window positions, posted in catch-up), ``top_early_window`` (``make regress``), ``tree_malformed`` (level-2 approximation rejected)
   * - 3
     - A post that lands in the cycle a walker reads a node testing that feature is missed, and the tree blocks forever.
     - high
     - The walker checks the posted-feature bitmap with the same-cycle post bypassed in, and an assertion checks that no tree waits on a posted feature.
     - ``tree_random`` and ``tree_latency`` (posts at every phase against walks in flight), with the assertion that no tree waits on a posted feature in every tree engine and top-level test
   * - 4
     - The post-RR timeout fires before a late peak is confirmed and before search-back finds a missed beat, giving false pauses and a wrong post-RR.
     - high
     - The detector takes both decisions at the smaller of 1.66 x average RR and the pause length, plus the confirmation lag, and reports either a search-back fiducial or a watermark past the pause.
     - ``qrs_pause_inside``, ``qrs_missed_short_pause``, ``qrs_true_pause``, ``tracker_pause``, ``top_pause`` and ``top_missed_beat`` in ``make regress``, ``top_events_short`` and ``top_missed_beat_short`` in ``make test``
   * - 5
     - An older beat's post-RR walk and a newer beat's features post in the same tick, and the newer verdict lands more than 256 cycles after its last feature, also across a swap.
     - high
     - The loader's budget per lane is max(P new, P active) + F new + 32 cycles at most 256.
     - ``tree_budget_edge`` (accept at the edge, reject one read over), ``tree_latency``, ``top_pvc_pause_swap`` (``make regress``), and the cycles from last post to verdict printed by every top-level test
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
     - ``top_hard_reset`` and ``top_soft_reset`` in ``make regress``, ``top_hard_reset_short`` and ``top_soft_reset_short`` in ``make test``, ``record_writer_drain``, ``tree_drain_clear``, ``regs_reset_mid_access``, ``regs_soft_reset``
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
   * - 20
     - A delay equalizer after the conditioning chain at 0.5 Hz and 40 Hz costs about 19 ms to flatten the chain down to 3 Hz, so the latency reaches 51.6 ms, and the high-pass still moves the apex of a wide complex (sigma 40 ms) about 7 ms earlier.
     - high
     - No equalizer. Timing has its own branch: the decimator output through a fixed linear-phase FIR that rejects the mains frequency and its harmonics, with no high-pass or selectable low-pass, and a held baseline in the detector. Its delay is 10 ticks at every filter setting.
     - ``decimator_timing_impulse``, ``decimator_timing_mains50``, ``decimator_timing_mains60``, ``qrs_apex_mix_30bpm`` to ``qrs_apex_mix_240bpm`` (``make regress``), ``signal_path_rsync_select_00`` to ``signal_path_rsync_select_07`` (``make regress``, every filter setting), ``top_rsync_30`` to ``top_rsync_240`` in ``make regress`` and ``top_rsync_60_short`` in ``make test`` (latency and spread; the known-issues page lists those that fail on the spread)
   * - 21
     - The fiducial on the largest absolute value swaps between an R wave of +1.0 mV and an S wave of -0.95 mV 20 ms later, and a three-point fit on a narrow complex with 10 uV rms noise is off by about 0.45 tick rms.
     - high
     - Each lead's peak term keeps its learned dominant polarity, and the apex is refined by a 13-point least-squares quadratic fit.
     - ``qrs_apex_narrow_low_noise``, ``qrs_polarity_mode``, ``qrs_apex_mix_*`` (``make regress``)
   * - 22
     - An undersensed pacer spike 10 ms after a native R wave leaves an artefact inside the confirmation span, takes the fiducial and fires R-sync 10 ms late.
     - high
     - Blanked ticks are zero in the detection energy and in the timing peak signal, and a beat whose fit points or confirmation span touch a blanking window gets no R-sync and the pacer flag.
     - ``qrs_blank_on_r``, ``qrs_blank_late``, ``qrs_blank_refractory``, ``pacer_window``, ``top_pacer_corners`` in ``make regress``, ``top_pacer_corners_short`` in ``make test``
   * - 23
     - With no model loaded, or a model that reads no post-RR, a rhythm unit fed by verdicts, which retire at once, never sees a pause.
     - high
     - The rhythm unit works from beat records, which wait for the verdict, the window end and post-RR or its timeout.
     - ``rhythm_pause``, ``tracker_pause``, ``tracker_no_model``, ``top_events_pause_model``, ``top_events_pause_plain`` and ``top_events_pause_none`` in ``make regress``, ``top_events_short`` in ``make test``
   * - 24
     - A 384-word snippet under a 40-cycle WREADY stall overflows a small FIFO mid-record, so the head stops for good or software reads a valid header over stale words.
     - high
     - A snippet is admitted or dropped whole before its first read, its reads are paced by FIFO credit, and a snippet overtaken by the history is completed with a truncated flag in a status word written last.
     - ``record_writer_snippet_stall``, ``record_writer_snippet_full``, ``record_writer_snippet_truncate``, ``record_writer_snippet_drain``, ``lifting_snippet_reader``, ``top_snippet_stall`` and ``top_snippet_overtaken`` (``make regress``)
   * - 25
     - With D equal to W and a fraction of -0.3 tick, the pulse is due before the decision that allows it, so about half the beats lose their pulse or fire late.
     - medium
     - D is clamped to at least W + 1 (25), and the detector page states the cycle origin of the fraction.
     - ``qrs_apex_min_delay``, ``signal_path_rsync_min_delay`` (``make regress``)
   * - 26
     - A filter commit while a QRS complex is in the chain changes the delay of that one complex.
     - medium
     - Moot for the high-pass and low-pass, which the timing branch does not use. A beat whose fit points straddle a mains setting change gets no R-sync and the settling flag.
     - ``qrs_mains_change``, ``decimator_timing_switch``, ``signal_path_mains_change`` (``make regress``)
   * - 27
     - The 21-tap timing FIR merges an R wave with an S, q or notch within 20 ms and moves the apex by up to 2.4 ticks (6 ticks on a notched R), so a mixed record spreads by about 3.4 ticks with no noise at all.
     - high
     - None in this design. The timing FIR stays, and the detector page states the limitation. The known-issues page lists the measured spread and the next step, which is a timing signal without the 20 ms average.
     - ``qrs_apex_mix_*`` (``make regress``, known failures)
   * - 28
     - On a wide complex (sigma 40 ms) with 10 to 20 uV rms noise, the 13-point fit and its half-tick clamp give 4.5 to 10 ticks of spread.
     - high
     - None in this design. A fit of a wide complex over its flanks does not end within the confirmation lag, so the detector page states the limitation and the known-issues page lists it.
     - ``qrs_apex_mix_*`` (``make regress``, broad complexes)
   * - 29
     - The held baseline removes the offset of 0.5 mV wander at 0.3 Hz but not its slope, which moves the apex of a wide complex by up to 1.6 ticks.
     - high
     - None in this design. The detector page states the limitation.
     - ``qrs_apex_mix_*`` (``make regress``, records with wander)
   * - 30
     - Learned polarity locks onto a wide S wave after the timing FIR, and pulses land 23 to 27 ticks late.
     - high
     - ``RSYNC_POLARITY`` forces each lead's polarity, and a lead's learned polarity restarts whenever the lead leaves use.
     - ``qrs_polarity_mode``, ``regs_access``
   * - 31
     - At D = 31 the latency margin to 50 ms is 0.64 ms, smaller than the apex errors.
     - high
     - D is clamped to 25 to 29, which gives 43.4 to 47.4 ms for a symmetric complex.
     - ``qrs_settings_high``, ``regs_access``
   * - 32
     - A pulse width of 250 ticks at 240 bpm keeps ``rsync_o`` high, so later beats give no edge.
     - medium
     - The width is clamped to 1 to 191 ticks.
     - ``qrs_settings_high``, ``qrs_rr240``, ``regs_access``
   * - 33
     - The settling span after a mains change takes the pulse from clean beats whose fit points all use one setting.
     - low
     - Only a beat whose fit points straddle the change is settling.
     - ``qrs_mains_change``
   * - 34
     - Broadband muscle noise of 100 µV RMS with independent values every 0.125 ms gives steep differences of both signs, and a rise and a fall a few samples apart pass the 2,200 LSB threshold and the shortest width of 2. A higher fixed threshold or a shortest width of 3 costs the 1.5 mV or the 0.1 ms pulses.
     - high
     - Each lead's threshold rises to seven times the larger of its mean first difference over about 32 and about 128 samples. Samples past the threshold stay out of both means, and the means are also updated while a lead is armed and during the hold-off, so a loud burst cannot freeze them. An abrupt burst of 200 µV RMS or more can still give a mark in its first 25 samples, which the pacer page lists.
     - ``signal_path_pacer_false_b`` (``make regress``), ``pacer_muscle``, ``pacer_wideband_8k``, ``pacer_wideband_16k``, ``pacer_noise_pulses``, ``pacer_loud_bursts``
   * - 35
     - The leading edge of a 0.1 ms pulse of about 1.5 mV can pass the threshold in one sample only, and the first sample of its trailing edge then passes it at an age of 1, below the shortest width. Disarming the lead there loses the pulse.
     - high
     - An opposite slope before the shortest width is passed over, and the next sample of the trailing edge gives the hit.
     - ``pacer_small_pulses``, ``pacer_narrow_pulses``
   * - 36
     - A 40 mV, 1 ms pulse with a -10 mV overshoot of 4 ms time constant. Excision that ends at the trailing edge leaves the overshoot, whose first difference (about 1,140 LSB) stays below the pacer slope threshold and which carries most of the area that rings the notch, so false detections follow for about 84 ticks. A biphasic pulse is marked at its phase change and its second phase passes, and a straight line to the first sample after the edge lands on the overshoot.
     - high
     - The overshoot is modelled as one exponential from the last edge, measured per pulse and subtracted at 16 kHz. The straight line ends on the corrected sample, a mark is final only after the width limit passes with no further edge, the delay line grows to about 3.5 ms and the mains estimate is frozen over pacer windows.
     - Not built yet. Planned: paced unit and signal-path records with overshoots of 4 to 100 ms of both signs, biphasic pulses, a pulse on an R wave and one on a T wave. Today ``qrs_pacer_*``, ``signal_path_paced_a`` (``make regress``) and ``signal_path_paced_b`` (``make regress``) show the fault (known failures).
   * - 37
     - A broad complex (sigma 22 to 35 ms) ends 55 to 88 ticks after its apex and its falling half-peak crossing comes 26 to 41 ticks after it, while the pulse is due about 36 ticks after the apex, so a fit that needs a baseline after the complex or the falling width cannot finish in time.
     - high
     - The fit uses only samples that exist before the pulse is due: a baseline extrapolated from before the complex, the width measured on the rising side, and an asymmetric span that ends in time for the fit, the divider and D.
     - Not built yet. Planned: R-sync tests at the largest and smallest D with broad and narrow complexes mixed, every real-time beat pulsed. Today ``signal_path_rsync_select_*`` (``make regress``) show beats without a pulse (known failures).
   * - 38
     - Without the 20 ms average the timing signal's noise grows by about the square root of 21, and the largest raw sample of a sigma 40 ms complex moves by 4.5 ticks peak to peak at 10 uV, so the coarse tick, RR, window start and feature offsets scatter and a late noise maximum restarts confirmation.
     - high
     - The fiducial tick is picked and confirmed on a copy smoothed to the width of the complex, and the fit on the unsmoothed signal refines it by up to half its span. The jitter target applies to complexes with an R wave (QRS narrower than 120 ms), and broad complexes are pulsed and reported on their own against their computed bound.
     - Not built yet. Planned: jitter records at 10 and 50 uV, 30 to 240 bpm and every filter setting, with broad complexes reported apart. Today ``qrs_apex_mix_*`` (``make regress``) measure the spread (known failures).
   * - 39
     - A lead rails at about 144 mV for 60 ms and returns. Restoring only the high-pass drops the notch input by about 0.8 of full scale, which rings for about 330 ms at 50 Hz with a slope some 20 times a QRS upstroke, and gives a false beat when the lead joins.
     - medium
     - Every section of the lead's conditioning chain is restored to the steady state of its present input, timed to the decimator output, and the lead joins the detection energy only after its own slope energy has stayed at noise level for a set span.
     - ``cond_restore`` (railed at each sign, high-pass in use and bypassed, a commit in the restore tick), ``signal_quality_restore``, ``qrs_join_quiet``, ``qrs_join_quiet_off``, ``qrs_join_240bpm``, ``signal_path_lead_off`` (``make regress``), ``top_lead_off_window`` in ``make regress``, ``top_lead_off_window_short`` in ``make test``
   * - 40
     - A 160 ms complex of the same amplitude as a narrow biphasic one carries about a tenth of its slope energy, and by the largest D it has reached only 0.06 to 0.16 of the learned signal level against a threshold at a quarter. A longer integrator cannot make up a deficit that grows with width.
     - medium
     - A second detection channel matched to broad complexes, with its own learned level and its decision time checked against D.
     - Not built yet. ``qrs_energy_spread`` and ``qrs_pacer_weak_paced`` show the fault (known failures) and will cover the fix at the largest D and the 40 Hz setting.
   * - 41
     - ``LEARN_TICKS`` = 512 at 60 bpm: the settled ticks 384 to 511 hold only the first beat's T wave, so the levels are learned from it, and when the QRS energy is below about 6.6 times the T-wave energy every later T wave becomes a fiducial with an R-sync pulse, a record and an RR interval of 300 ms. Every value below 674 misses a complex at 240 bpm.
     - medium
     - The floor is 674 ticks (384 left out, 250 ticks of RR at 240 bpm and 40 ticks of energy rise). The detector page gives the rule for a setting (424 ticks plus the longest RR) and states what a learning period without a complex does.
     - ``regs_learn_ticks`` (clamp and read-back), ``qrs_learn_clamp``, ``qrs_learn_clamp_edge``, ``qrs_learn_clamp_write``, ``qrs_learn_no_complex`` (a P and a T wave taken, against the model)
   * - 42
     - The detector bench skipped a fixed 2,600 ticks. With a length of 4,095 it scores beats inside learning as misses, and with a short length it hides the T-wave detections of row 41.
     - medium
     - The bench skips each learning period plus 40 ticks.
     - ``qrs_learn_short``, ``qrs_learn_longest``, ``qrs_learn_no_complex``
   * - 43
     - A write of 4,096 (4.096 s) keeps bits 11 to 0, which are zero, so it lands on the floor, the riskiest value, while a clamp to 512..4095 reads as saturating.
     - low
     - The register row states the field and the floor only, and bits above 11 are ignored as in every field.
     - ``regs_learn_ticks`` (a write above the field)
   * - 44
     - After a pause expiry that restarts learning at tick T, the text allowed either T or T + 1 as the first learning tick, which moves the end of learning, the anchor and the watermark by one tick.
     - low
     - Tick T is processed as a tick past learning and T + 1 is the first learning tick.
     - ``qrs_learn_write_restart``, ``qrs_learn_restart``
   * - 45
     - A write in the cycle the detector samples a tick could not be placed from the ports.
     - low
     - The interface page gives the sampling cycle, 121 cycles after the timebase takes the tick's index, and which tick a write applies to.
     - ``qrs_learn_write_below``, ``qrs_learn_write_equal``, ``qrs_learn_write_above``, ``top_learn_write`` (``make regress``)
   * - 46
     - All three leads return together with muscle noise whose slope stays above the quiet level (RR 800 ticks, pause length 2,000). If every lead waits for the quiet rule, none joins before its use count reaches 4,095, the energy stays zero, the pause expires twice and about five beats are missed with every quality flag clear.
     - medium
     - The quiet rule applies only while at least one other lead is joined. With no lead joined, a lead joins on its use count alone, as before.
     - ``qrs_join_all_noisy``, ``qrs_join_two_leads``
   * - 47
     - The ticks between a lead's return and its restore carry railed input and then the step of the restore, but every flag of the lead is clear, so a beat window over them reports the lead clean.
     - medium
     - Signal quality keeps a restore mark per lead, set on every unusable tick and cleared after the restore tick, and ORs it into the lead's saturation flag but not into ``usable_o``.
     - ``signal_quality_restore``, ``signal_path_lead_off`` (``make regress``)
   * - 48
     - A lead could join on the tick a detection opens or a few ticks before it, so its baseline is taken inside the complex, and a join at s + 19 after a pacer pulse starts its baseline from a timing-blanked sample.
     - medium
     - Under the quiet rule a lead joins only when no complex is in progress (no open detection and the smoothed energy of the previous tick below half the threshold) and neither the tick nor the one before is energy- or timing-blanked. A window that arrives after the tick it covers is not covered, and the detector page says so.
     - ``qrs_join_open``, ``qrs_join_blank``
   * - 49
     - With a lead-off debounce of 0 or 1 the comparator is sampled once per tick, so a clear sample at tick n bounds the flagged input only at bit 512n + 536. The decimator sample of tick m spans bits 512m - 10557 to 512m - 1537 with the 64-sample excision delay line, so a restore in tick n + 21, whose sample starts at bit 512n + 195, still holds bits taken with the electrode off.
     - low
     - The restore comes 22 ticks after the return (``RestoreDelay``), whose sample starts at bit 512n + 707.
     - ``signal_quality_restore``, ``signal_path_restore_zero``
   * - 50
     - The restore takes one raw sample as the steady state, so a restore on an R apex leaves about -0.71 mV 20 ticks later at the 0.5 Hz high-pass, and mains returns through the notch with its 64-tick time constant.
     - low
     - Stated as a limitation on the conditioning page and in the known issues. The join rule waits out what remains.
     - ``cond_restore``, ``qrs_join_quiet``
   * - 51
     - A target of a zero late count at the end of a record misses late beats before a clear in the middle of the record.
     - low
     - The benches count late real-time fiducials from the fiducial stream, and ``RSYNC_LATE`` is compared with the model in every detector test. ``qrs_late_count`` is built to produce late beats and is left out of the target.
     - ``qrs_late_count``, every detector test
   * - 52
     - No test reached the new registers over APB, and the register header and the known issues were left out of the change.
     - low
     - Register tests over APB for reset values, a write to a read-only register, read-back and the first access after each reset; the header and the known issues follow the change.
     - ``regs_lead_return``
   * - 53
     - A read of ``RSYNC_LATE``, ``LEAD_RESTORES`` or ``LEAD_JOINED`` in the cycle its value changes could return either value, and the order of work left open whether the quiet count uses the slope of tick n or of tick n - 1.
     - low
     - A read returns the value before the change, and the interface page says so. The quiet count of tick n uses the slope of tick n with the threshold before the tick's update.
     - ``regs_lead_return``, ``qrs_join_quiet``
   * - 54
     - An electrode lifts and the input steps to +137 mV for 1.0 ms, then swings to -137 mV and stays there. The jump to the low rail is tested, falls, and hits at an age of 17, so a mark, a count and a 24-tick window come out while the lead is still railed at the decision. The same happens for +100 mV for 1.5 ms and with the signs reversed.
     - medium
     - In the sample in which a mark becomes final, every lead of the mark that is railed in that sample is taken out of it, and a mark with no lead left is dropped without a strobe, a count or a window. A biphasic pulse whose lead is still railed then, which needs its phases to last longer than the longest width, loses that lead, and the pacer page says so.
     - ``pacer_rail_flip`` (rail-to-rail steps of both sign orders, alone and with a 30 mV copy on another lead), ``pacer_large_pulses``
   * - 55
     - A biphasic pulse of 1 + 1 ms at 100 mV hits at its phase change, so arming resumes only 32 samples (2.0 ms) after the return from the second rail, short of the 3 ms modulator recovery that the hold-off was meant to cover.
     - low
     - While a mark is open, every return from a rail on any lead sets the hold-off to 48 again, so no lead arms until 48 samples after the last return inside the span. The window arrival is unchanged.
     - ``pacer_large_biphasic`` (0.5 + 0.5, 1 + 1, 1 + 1.5 and 1 + 1.75 ms at 100 mV, each with a 5 mV pulse 2.5 or 4 ms after the return)
   * - 56
     - A 100 mV pulse of 0.1 ms hits at its onset plus 2, and ``PACER_CTRL.ENABLE`` falls or a soft reset arrives 20 samples later. The open mark is dropped, which it was before only in the first three samples after the hit.
     - low
     - None for the disable, which stops blanking for every later pulse as well, and the pacer page states that a pulse whose mark is still open is handled like a pulse after the disable. A soft reset restarts the decimator, the conditioning and the QRS detector together with this unit, so the pulse reaches no detector unblanked.
     - ``pacer_controls`` (a disable and a clear inside the span of a 100 mV pulse, and a disable in its decision sample)
   * - 57
     - A 2 ms pulse that hits at its onset plus 34 suppresses the mark of a second 2 ms pulse 81 samples after the onset, and that pulse's response reaches tick :math:`\tau_0 + 21`, past a window shorter than 19 ticks.
     - low
     - The pacer page states that an unmarked second pulse is blanked only when ``PACER_BLANK`` is at least 19 ticks for two 2 ms pulses and at least 15 for two 0.5 ms pulses 3 ms apart. The reset value is 24.
     - ``pacer_large_biphasic`` (second pulse inside the hold-off, which checks the missing mark but not that the window covers the pulse's response), ``pacer_window``
   * - 58
     - A railed pulse is steep within 51 modulator bits of its start at a noise threshold of 5,000 LSB, not 48, and the extra decision delay of a 2 ms pulse is 4 to 7 samples, not 5.
     - low
     - The figures are corrected. The onset lead of three samples (96 bits) still covers the start.
     - ``pacer_large_pulses``
   * - 59
     - A new mark that opens within 39 samples of the previous span's end cuts that span's decay measurement, and when no gap of 32, 16 or 8 samples fits before the new pulse the overshoot gets no tail, although its span end was already drawn to the baseline. A 2 ms pulse with a -10 mV, 4 ms overshoot followed by a pulse 48 samples after its onset keeps about 40 % of its residual.
     - medium
     - Each lead keeps the factor index of its last accepted tail (index 0 after reset), and an overshoot whose measurement finds no gap gets a tail with that index. A mark cuts a pending measurement only when it is emitted, so a mark that is later dropped cuts nothing.
     - ``decimator_excision`` (short pulses decided 10 samples after their onset, so the close comes while a measurement is pending), ``signal_model_excision``
   * - 60
     - An overshoot faster than the fastest table entry (a -10 mV overshoot of 0.25 ms) gives a ratio below every bound and is given the 2 ms tail, which adds an error larger than the overshoot it was meant to remove.
     - high
     - A fit is accepted only when the ratio reaches the first bound of the gap used. Otherwise no tail is started, and the fast overshoot, gone within about 10 samples, stays in the output.
     - ``signal_path_excision_fast_overshoot`` (``make regress``)
   * - 61
     - A pulse on a rising or falling R wave makes the level at the span end, less the baseline before the span, look like an overshoot, so a 1.5 mV R wave under the span can leave up to 0.22 mV of tail or a step.
     - medium
     - None in this design. The known-issues page lists it with the measured residual.
     - ``signal_path_excision_on_r`` (``make regress``) (RTL against the model, which reports the residual; the weakness itself is listed)
   * - 62
     - A lead that comes off in the middle of a span has its railed level taken as a 2^20 overshoot and gets a 128 ms tail, which corrupts the lead for about a second after it reconnects.
     - medium
     - A lead that is railed or not usable at the span end gets no overshoot and no tail, and a lead's tails are cleared in every sample in which it is not usable.
     - ``decimator_excision`` (a lead made unusable for 60 ticks during the pulses), ``signal_path_excision_full_scale_lead`` (``make regress``)
   * - 63
     - After reset the FIR engine reads 64 line words that were never written, which are X in the gate-level reset check and arbitrary values on silicon, and a burst of them unsettles the 0.05 Hz high-pass for tens of seconds.
     - high
     - The write pointer and a fill counter are reset, and the line reads 0 until it has been written through once after a reset or a soft reset. Tails, pending flags and measurement state are reset.
     - ``signal_path_excision_clear`` (``make regress``, soft reset between pulses, every output compared with the model), ``decimator_run_clear``
   * - 64
     - An edge between the mark's decision and the end of the 48-sample hold (the late trailing edge of a biphasic pulse wider than the longest width) is neither excised nor able to open a mark.
     - low
     - The decimator page states that one span covers a pulse whose last edge comes at most the longest width after its onset, both phases and the gap included. Listed in the known issues.
     - None yet (listed)
   * - 65
     - With the decision kept at onset + longest width + 4, the span reaches 52 samples and the baseline 55 words back, exactly the oldest word of a 56-word line, and the blanking window start of mark tick + 6 did not count the later decision.
     - low
     - The line is 64 samples deep (4.0 ms), the onset used for a span is clamped so that the baseline never reaches past the line, and the window start is derived from the delay line as tick + 7 with merges across 9 and 29 ticks. The pacer and decimator pages give the figures.
     - ``pacer_window``, ``pacer_rail_pulses``, ``signal_path_excision_worked`` (``make regress``, the residual stays inside the window)
   * - 66
     - The tail values and mains weights do not fit one pass of a 24 x 18 multiplier, so the stated multiply counts per slot were half the real ones.
     - low
     - The unit shares one 36 x 19 multiplier, the decimator page gives its schedule per 16 kHz slot, and assertions check that each job finishes in its slot.
     - Every excision test, with the slot assertions on
   * - 67
     - Raising ``RUN_LIMIT`` to 2,000 bits relies on a modulator that recovers from overload within a pulse, and stops a real overload shorter than 3.9 ms from being flagged.
     - medium
     - ``RUN_LIMIT`` keeps its reset value of 64 bits. A pulse past full scale that flags saturation is listed with its figure in the known issues.
     - ``signal_path_excision_full_scale_lead`` (``make regress``, the weakness itself is listed)
   * - 68
     - Rounding a tail step to nearest stops a tail longer than about 512 samples from ever falling below 1 LSB, so it runs to its limit and holds a slot for a second.
     - low
     - Each step rounds the magnitude toward zero, so the magnitude falls on every step and the tail ends below 1 LSB.
     - ``signal_path_excision_overshoot`` (``make regress``), ``signal_path_excision_overshoot_same`` (``make regress``, tails of 4 to 100 ms), ``decimator_excision``
   * - 69
     - The R-sync latency bound was given three ways, and with the delay line the largest D of 29 gives 51.36 ms with the 21-tap timing FIR.
     - low
     - One formula in cycles on the QRS detector page, with the 32,768 cycles of the line. With the present timing branch it leaves D = 25 only, so ``RSYNC_DELAY`` is clamped to 25..25 until the timing branch without the average is built.
     - ``regs_access`` (the clamp), ``top_rsync_60`` in ``make regress`` and ``top_rsync_60_short`` in ``make test`` (latency from the modulator input under 50 ms)
   * - 70
     - Every lead leaves use for longer than the pause length, so a pause expiry with zero levels restarts learning. The armed bit, set on the quiet ticks before the expiry, is kept. When a complex is under way as the restarted period ends, its smoothed energy is already above the threshold on the first tick past learning, and a detection opens at once with its candidate on the downslope and an R-sync pulse. After a reset this cannot happen, because the bit starts clear.
     - medium
     - A learning restart is the last step of its tick and returns the detection state to its reset value: armed bit clear, no open detection, candidate or fallback, levels zero, block entries empty, extremes zero and no search-back candidate. The signal path, the RR history, the anchor, the watermark, the joined leads and the counters are kept, and no fit or R-sync event can be pending. The QRS detector page lists each register.
     - ``qrs_learn_restart_armed`` (unit, ``make test``), ``top_learn_restart`` (top level, a restarted learning period that ends with a complex in progress, ``make test``)
   * - 71
     - ``PACER_WIDTH`` is read in every sample, also while a mark is open. A 1 + 1 ms biphasic pulse hits at its phase change, about 16 samples after its onset, and a write that lowers the longest width from 36 to 10 in the next samples makes the mark final two samples after the hit, before the second phase ends, so the span sent to the excision leaves out the trailing edge. A write of ``PACER_SLOPE`` or ``PACER_BLANK`` in the same span changes the other leads' hits in the gather or the window.
     - low
     - The pacer detector takes ``PACER_SLOPE``, both fields of ``PACER_WIDTH`` and ``PACER_BLANK`` in the sample where a mark opens and holds them until the mark closes, for every lead. A write while a mark is open takes effect in the first sample after it closes. Assertions check that the held settings do not change while a mark is open.
     - ``pacer_width_onset`` (unit, ``make test``)
   * - 72
     - A ``MODEL_LOAD`` write of 1 during a soft reset completes without ``pslverr``, but the loader never starts, so software that waits for the load interrupt waits for good.
     - high
     - The write is refused with ``pslverr`` while ``STATUS`` bit 0 reads 1 in the access phase. A write of 0 is not refused.
     - ``regs_load_soft_reset`` (unit, ``make test``)
   * - 73
     - A ``RING_BASE`` or ``RING_SIZE`` write after ``ENABLE`` is cleared, with records still queued or on the bus, sends later bursts of those records to slots of the new ring and steps the head with the new size, and no register shows when the last record is done.
     - high
     - ``RING_CTRL.BUSY`` reads 1 while the ring has an admitted record whose head step has not happened, and base and size writes are refused while ``ENABLE`` or ``BUSY`` reads 1. The interface page gives the procedure to move a ring.
     - ``regs_ring_busy`` and ``record_writer_busy`` (unit, ``make test``)
   * - 74
     - If ``BUSY`` covered only records in flight, a failed last record would latch ``RING_ERROR`` and let ``BUSY`` fall while a failure behind it still holds the head. A new size and enable then take the old record's head step on the new ring.
     - high
     - ``BUSY`` also reads 1 while ``RING_ERROR`` holds a failure, so the base, size and head cannot change before software clears it.
     - ``record_writer_busy_error`` (unit, ``make test``)
   * - 75
     - A soft reset drain that waited for ``BUSY`` would hang on a head held by a failure, and a response counted after the clear would wrap the count and hold ``BUSY`` for good.
     - high
     - The drain ends when the bus is quiet, the clear sets the count to 0, and ``RING_ERROR`` survives the soft reset as before. Assertions check the count for underflow and for 0 after the clear.
     - ``record_writer_busy_drain`` (unit, ``make test``)
   * - 76
     - The cycles at which ``BUSY`` rises and falls, and the first cycle in which a ``MODEL_LOAD`` write is accepted after a soft reset, had two readings, so a poll could pass one cycle early or a load could be swallowed by the loader's clear.
     - medium
     - ``BUSY`` reads 1 from the cycle after an admission, which includes a record that arrives in the access phase of the disabling write, and 0 from the first cycle in which ``RING_HEAD`` is final and ``RING_ERROR`` reads clear. ``STATUS`` bit 0 and the loader's clear come from the same flop, so a write in the first cycle in which the bit reads 0 starts a load.
     - ``record_writer_busy`` (rise and fall cycles), ``regs_ring_busy`` (writes in the last busy cycle and the first idle one), ``regs_load_soft_reset`` (a load pulse for a write in the first cycle after the clear)
   * - 77
     - Ring register writes during a soft reset were not defined.
     - medium
     - The soft reset keeps every ring register, so writes during it follow the rules that apply at other times.
     - ``regs_load_soft_reset`` (ring base, tail and enable writes during a soft reset)
   * - 78
     - A ring enabled again while records of the earlier enable are in flight resets head and tail, so those records are never published and the old ring's unread records are lost to software.
     - low
     - The enable is still accepted. ``BUSY`` stays 1 until those records are written or discarded, and the procedure tells you to wait for ``BUSY`` and to read the old ring up to its final head before you enable it again.
     - ``record_writer_busy`` (an enable with records of the earlier enable on the bus), ``record_writer_enable``
   * - 79
     - A soft reset whose drain rises in the cycle of a load's last image word (the CRC) lets the loader take that word, so the load is accepted with reason 0 and interrupt 5, and the clear then drops the pending bank without a reject or a swap.
     - medium
     - The loader drops a beat that arrives in the first cycle of the drain, and a failed load that ends in that cycle takes reason 12, so a load running when the drain rises always ends aborted.
     - ``tree_drain_last_word`` (unit, ``make test``: the drain one word before, with and one word after the last word)
   * - 80
     - Every lead is off from reset and comes back shortly after the first learning period ends, with learning length 674 and pause length 400. Lead 0 joins on its use count alone, because the quiet rule needs L above zero, and the detector is armed at the floor threshold of 16. The P wave of the first beat crosses it, so a fiducial with an R-sync pulse comes five ticks before the pause expiry that would have restarted learning, and later detections open on complex tails and miss three beats. Learning restarted only at a pause expiry with zero levels, while detection ran at the floor as soon as a lead joined.
     - high
     - A learning period counts only when it has learned levels from a lead in use. A period whose ``smax`` is below 16, or that had a settled learning tick without a joined lead (the unjoined bit), ends with a learning restart at its last tick, which keeps the anchor, ``E`` and watermark that the end of learning set. The pause-expiry restart is removed, and an assertion checks that L is never zero past learning. The QRS detector page gives the rule.
     - ``qrs_learn_attach`` (unit, ``make test``), ``top_learn_attach_short`` (top level, ``make test``)

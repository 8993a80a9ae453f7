Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. Each line gives the reason. A test named here runs in ``make test`` and
is reported as a known failure, which does not fail the run.

Every feature of the requirements is built. The later work that the
requirements name (a fourth lead, respiration, atrial fibrillation, motion
gating, QT and ST measurement) is not.

Missed targets and weaknesses
-----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - R-sync jitter across complex shapes
     - The target is one tick peak to peak from 30 to 240 bpm. Two designs were built. The first timed R-sync from the conditioned apex and spread by 3.4 to 5.3 ms, because the conditioning filters are not linear phase. The second, now in place, times it from the linear-phase timing branch with a 13-point sub-tick fit. Narrow complexes now stay within 0.22 ms (``qrs_apex_narrow_low_noise``) and the latency no longer depends on the high-pass and low-pass settings, but mixed records still spread by 1.30 to 2.87 ms (``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``, ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``), and every latency stays under 50 ms. The causes are rows 27 to 29 of the design review: the 21-tap mains-rejecting FIR pulls the apex of a biphasic or notched complex by up to 2.4 ticks, a 13-point fit on a wide complex is swamped by noise, and the held baseline keeps wander's slope. The next step is a timing signal without the 20 ms average (the decimator output less an estimate of the mains component), a fit whose span follows the complex width, and a sloped baseline. The four tests fail on the spread alone.
   * - R-sync pulses withheld on the full signal path
     - On the signal path bench many beats of the mixed records are decided later than D ticks after their fiducial and get no pulse (for example 2 of 5 in ``signal_path_rsync_select_01`` and 1 of 5 in ``signal_path_rsync_select_07``), and a ventricular beat whose axis opposes a lead's learned polarity adds nothing to that lead's peak term. The pulsed beats spread by 0.4 to 2.3 ms across the eight filter settings (``signal_path_rsync_select_00`` to ``signal_path_rsync_select_07``), at the smallest D (``signal_path_rsync_min_delay``, 1.5 ms) and across a mains change (``signal_path_mains_change``, 2.3 ms). ``signal_model_rsync`` shows the same on the model alone. These tests fail on the spread or on too few pulsed beats.
   * - QRS statistics on paced records through the real pacer path
     - With the pacer detector's windows from the modulator input, ``signal_path_paced_a`` gives 15 of 15 beats with 2 false detections (positive predictivity 88.2 %) and ``signal_path_paced_b`` misses 2 of 17 beats (sensitivity 88.2 %), against 99.5 % each. The detector's own paced records with the specified window geometry (``qrs_stats_paced``, 158 beats) pass at 100 %. The causes are not yet known.
   * - Pacer tests at the top level
     - ``top_pacer_corners`` and ``top_pacer_record`` fail: the top-level pacer model expects blanking windows that the RTL gives at other ticks (for example energy 5091..5122 expected, 8661..8684 got), and ``top_pacer_record`` misses one of four beats and adds one false detection. Which side departs from the pacer page is not yet known.
   * - Detection after lead-off in the middle of a window
     - ``top_lead_off_window`` shows the lead-off in the beat record's quality mask and the verdict comes, but the detector adds one false detection after the lead returns (positive predictivity 66.7 % on its three detections).
   * - Event and snippet tests at the top level
     - ``top_events_pause_model``, ``top_events_pause_plain`` and ``top_events_pause_none`` pass, so a pause writes one pause event with and without post-RR in the model and with no model. ``top_events_runs``, ``top_events_bigeminy``, ``top_events_rate_30``, ``top_events_rate_60``, ``top_events_rate_120``, ``top_events_rate_240``, ``top_records_random``, ``top_snippet_stall``, ``top_snippet_overtaken``, ``top_records_busy`` and ``top_snippet_rr240`` were added with their models but had not finished a first run when this list was written, so they are listed until a run shows them passing. The rhythm unit matches the event model bit for bit on 3,000 random records (``record_model_rhythm_rtl``), and the snippet path passes its unit tests.
   * - R-sync polarity learned from the timing branch
     - The timing FIR attenuates a narrow R wave more than a wide S wave, so a lead whose R is only slightly taller than a wider S can learn the S. ``RSYNC_POLARITY`` forces the polarity of such a lead.
   * - QRS detection in heavy muscle noise
     - A record with 0.1 mV white noise and 0.4 mV muscle bursts, twice the noise of the noisiest listed record, gave 99.3 % sensitivity and 89.6 % positive predictivity, with the false detections inside the bursts. The 99.5 % figures hold up to the noise of the listed records.
   * - Pacer pulse energy after the blanking window
     - A 5 mV pulse keeps the detector's slope energy at about a third of the threshold for about 9 ticks after the 24-tick window ends. The listed paced records pass, but the margin is thin.
   * - Smallest pacer pulse
     - The pacer detector promises pulses of 1.5 mV on one lead. A pulse of 2 mV that projects to 1 mV on every lead was found 59 times in 60.
   * - Pause event value
     - A pause event carries the pause length register, which is a lower bound of the pause. The real gap is the next beat record's pre-RR.
   * - One snippet at a time
     - The snippet path holds one snippet until its last word is written. A beat chosen meanwhile is dropped and counted in ``RING_DROPS`` of the snippet ring.

   * - Test time
     - The target is ``make test`` in ten minutes on 8 cores and a whole ``.ci/run`` within an hour on 2 cores. The top-level bench runs at 0.009 to 0.012 simulated seconds per wall second, because the Verilated design itself takes most of the time (the record writer, beat tracker and tree engine flop arrays are evaluated every cycle), so ``make test`` takes about 50 minutes on 8 cores and a 2-core run would take several hours. Speeding up the design's per-cycle evaluation is the remaining work.
   * - Three beats in flight at 240 ms RR
     - At 240 ms RR a beat retires as soon as its post-RR and verdict are in, so at most two beats were in flight in ``top_budget_edge`` and ``top_rr240``. The three-slot case needs a shorter RR than the refractory period allows or a late search-back beat.

Coverage gaps
-------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Wider R-sync delays on paced records
     - The detector sets aside a span maximum that has a marked tick after it. Its effect at D = 29 was checked with the detector's Python model on three paced records, but no listed test runs a paced record at D = 29.

Checks not run
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - ``make coverage``, ``make formal``
     - Not set up yet.
   * - ``make pnr`` and the gate-level run from X
     - Not set up yet. ``make synth`` runs the synthesis and slow-corner timing only.

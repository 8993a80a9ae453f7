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
   * - Pacer marks in broadband noise
     - Bursts of 100 uV rms broadband noise give false pacer marks (4 in ``signal_path_pacer_false``, 4 in 60 s of ``signal_model_pacer_chain``). The listed records without such bursts give none.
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

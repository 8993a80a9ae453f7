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
     - With the pacer detector's windows from the modulator input, ``signal_path_paced_a`` gives 15 of 15 beats with 2 false detections (positive predictivity 88.2 %) and ``signal_path_paced_b`` misses 2 of 17 beats (sensitivity 88.2 %), against 99.5 % each. The window placement is right in both domains: the ticks before the window carry none of the pulse. There are two causes. First, the conditioned samples carry a pulse's response well past the 24-tick energy window, because the conditioning engine's mains notch (quality factor 10) rings with a time constant of about 64 ms and a recharge tail adds a swing of the opposite sign. The smoothed slope energy then crosses the threshold after the window. Both false detections in ``signal_path_paced_a`` follow pulses on T waves (13.9 mV and 61 mV at lead 0): one is reported at the T-wave apex just before the window, the other at the first tick after the timing window. The detector's own paced records pass only because every pulse there sits just before a complex or inside the refractory period. ``qrs_pacer_diastole`` shows that a 5 mV, 2 ms pulse in diastole already gives a false detection, ``qrs_pacer_tail_on_t`` does the same with recharge tails on T waves, and ``qrs_pacer_large_diastole`` shows that the energy of such a false detection raises the signal level so far that most later beats are missed. A blanking window long enough for the notch would also blank the paced complex, so the fix needs a detection energy that does not ring, for example one taken from the timing branch after a pulse. Second, the misses in ``signal_path_paced_b`` are not caused by pacing. Its narrow biphasic complexes reach up to 18 times the smoothed energy of its wide, ventricular and paced complexes, so the threshold stays above the weak ones. The paced beat at 3.676 s falls in the same search-back interval as a larger one and is lost, and the ventricular beat at 11.312 s peaks at 14,139 against a threshold of 28,891, below the search-back threshold too. ``qrs_energy_spread`` reproduces this with weak broad ventricular complexes.
   * - Paced record at the top level
     - ``top_pacer_record`` misses one of four beats and adds one false detection (sensitivity and positive predictivity 75 %). Every mark, window and fiducial equals the model, so the design follows the pacer and detector pages. The false detection at tick 5437 follows a 34 mV pulse on a T wave, as in ``signal_path_paced_a``. The missed beat at 3.385 s is the first paced beat after learning, and its pulse's window ends 42 ticks before it. The threshold learned from the record's narrow biphasic complexes stays above it, as in ``signal_path_paced_b``.
   * - Detection after lead-off in the middle of a window
     - ``top_lead_off_window`` shows the lead-off in the beat record's quality mask and the verdict comes, but the detector adds one false detection after the lead returns (positive predictivity 66.7 % on its three detections). The lead rails at full scale for 60 ms and joins the detector 255 ticks after it is back in use. At that tick the 0.5 Hz high-pass output is still recovering from the rail with a slope like a QRS upstroke, and the false fiducial falls on the join. The RTL follows the QRS detector page here. A join rule that also waits for the lead's slope to settle is the likely fix. The unit records do not show it, because their full scale is 8 mV against about 144 mV in the block, so a railed lead there is only a few times a QRS complex.
   * - R-sync polarity learned from the timing branch
     - The timing FIR attenuates a narrow R wave more than a wide S wave, so a lead whose R is only slightly taller than a wider S can learn the S. ``RSYNC_POLARITY`` forces the polarity of such a lead.
   * - QRS detection in heavy muscle noise
     - A record with 0.1 mV white noise and 0.4 mV muscle bursts, twice the noise of the noisiest listed record, gave 99.3 % sensitivity and 89.6 % positive predictivity, with the false detections inside the bursts. The 99.5 % figures hold up to the noise of the listed records.
   * - Pacer pulse energy after the blanking window
     - See the paced records above. With the notch of the conditioning engine, a pulse in diastole leaves slope energy above the threshold after the 24-tick window (``qrs_pacer_diastole``, ``qrs_pacer_large_diastole``, ``qrs_pacer_tail_on_t``).
   * - Smallest pacer pulse
     - The pacer detector promises pulses of 1.5 mV on one lead. A pulse of 2 mV that projects to 1 mV on every lead was found 59 times in 60.
   * - Pacer mark in a muscle noise burst
     - ``signal_path_pacer_false_b`` gives one false mark in a 100 µV RMS burst on lead 0, and none at its lead-off steps (0.4, 0.6 and -0.95 of full scale) or near its narrow complexes at the 150 Hz low-pass. ``signal_path_pacer_false`` has the same bursts with another seed and gives no mark. The burst noise has its power up to 4 kHz, where it gives first differences of about 515 LSB RMS at the CIC output, and a rise and a fall one noise knot apart pass the shortest width of 2. The pacer page now limits its promise to muscle noise band-limited to about 500 Hz and gives the rate seen with noise up to 4 kHz. Rejecting such noise as well needs a higher slope threshold or a shortest width of 3, and either costs the 0.1 ms or the 1.5 mV pulses.
   * - Pause event value
     - A pause event carries the pause length register, which is a lower bound of the pause. The real gap is the next beat record's pre-RR.
   * - One snippet at a time
     - The snippet path holds one snippet until its last word is written. A beat chosen meanwhile is dropped and counted in ``RING_DROPS`` of the snippet ring.

   * - Test time
     - The target is ``make test`` in ten minutes on 8 cores and a whole ``.ci/run`` within an hour on 2 cores. The suite needs about 15,000 to 16,000 CPU seconds, of which the top-level tests take about 10,000 (340 to 380 CPU seconds for 4 s of ECG) and the signal path tests about 3,700, so ``make test`` takes about 50 minutes on 8 cores and a 2-core run takes several hours. Two attempts were made. The first gave the long benches C++ ``-O2``, the short ones ``-O0`` or ``-O1``, and built the benches in parallel. The second measured Verilator ``-O3``, ``--x-assign fast``, C++ ``-O3`` and ``--threads 2`` on 2,000,000 cycles of ``top_smoke`` run side by side (2 % or less, and three times slower with threads), and tried clock gates on seven units, which gained 3 % on 3,000,000 cycles because Verilator still evaluates each gated clock on every edge of ``clk_i``. The test runner now starts the longest builds and tests first and runs a bench's tests as soon as it is built. What remains is shorter top-level tests, for example a shorter detector learning period, or a faster top-level simulation.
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

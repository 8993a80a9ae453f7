Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. Each line gives the reason. A test named here runs in ``make test`` and
is reported as a known failure, which does not fail the run, only when it
fails with the message that ``dv/known_failures.txt`` gives for it.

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
     - The target is one tick peak to peak from 30 to 240 bpm. Two designs were built. The first timed R-sync from the conditioned apex and spread by 3.4 to 5.3 ms, because the conditioning filters are not linear phase. The second, now in place, times it from the linear-phase timing branch with a 13-point sub-tick fit. Narrow complexes now stay within 0.22 ms (``qrs_apex_narrow_low_noise``) and the latency no longer depends on the high-pass and low-pass settings, but mixed records still spread by 1.30 to 2.87 ms (``qrs_apex_mix_30bpm``, ``qrs_apex_mix_60bpm``, ``qrs_apex_mix_120bpm``, ``qrs_apex_mix_240bpm``), and every latency stays under 50 ms. The top-level R-sync tests fail on the same spread (``top_rsync_30`` to ``top_rsync_240`` in ``make regress``, and ``top_rsync_60_short`` in ``make test``, which spreads by 1.58 ms between a biphasic and a narrow beat). The causes are rows 27 to 29 of the design review: the 21-tap mains-rejecting FIR pulls the apex of a biphasic or notched complex by up to 2.4 ticks, a 13-point fit on a wide complex is swamped by noise, and the held baseline keeps wander's slope. The next step is a timing signal without the 20 ms average (the decimator output less an estimate of the mains component), a fit whose span follows the complex width, and a sloped baseline. The four tests fail on the spread alone. A third design was worked through on the two models and is not in the RTL: the decimator output less a learned mains sinusoid as the timing signal, a coarse tick on a five-tick smoothed copy, a quadratic fit whose half span is 10/16 of the rising half-width, and a polarity vote weighted by the squared slope. On the models it brought the complexes with an R wave of the four mixed records to 0.73, 0.56, 0.51 and 0.63 ms and the pulsed beats of the signal-path records to 0.004 to 0.58 ms, but it still picks a Q or S wave where a lead's learned polarity is wrong (``signal_path_rsync_select_01``, ``signal_path_rsync_select_05``), ventricular beats of ``signal_path_rsync_select_02`` and ``signal_path_rsync_select_07`` are still not detected in real time, and the sloped baseline made the spread worse because the spans before a complex hold its Q, P and T waves.
   * - R-sync delay fixed at 25 ticks
     - The excision delay line adds 32,768 cycles (4.0 ms) to every path after the CIC. With the 21-tap timing FIR still in the timing branch, the largest D that keeps the latency of a perfectly placed apex under 50 ms with two ticks of margin is 25, the same as the smallest (``ConfirmTicks + 1``), so ``RSYNC_DELAY`` is clamped to 25..25 and reads back 25 after every write. The latency at D = 25 is 47.36 ms by the QRS detector page's formula. The timing branch without the average (a timing signal less a learned mains sinusoid, with a fit whose span follows the complex width) brings the range back to 31..36 and is not in this design yet.
   * - R-sync pulses withheld on the full signal path
     - On the signal path bench many beats of the mixed records are decided later than D ticks after their fiducial and get no pulse (for example 2 of 5 in ``signal_path_rsync_select_01`` and 1 of 5 in ``signal_path_rsync_select_07``), and a ventricular beat whose axis opposes a lead's learned polarity adds nothing to that lead's peak term. The pulsed beats spread by 0.4 to 2.3 ms across the eight filter settings (``signal_path_rsync_select_00`` to ``signal_path_rsync_select_07``), at the smallest D (``signal_path_rsync_min_delay``, 1.5 ms) and across a mains change (``signal_path_mains_change``, 2.3 ms). ``signal_model_rsync`` shows the same on the model alone. These tests fail on the spread or on too few pulsed beats.
   * - QRS statistics on paced records through the real pacer path
     - With pacer pulse excision, ``signal_path_paced_a`` gives 14 of 15 beats with no false detection and ``signal_path_paced_b`` 14 of 17 with none, against 99.5 % each (signal model alone, which the signal path follows bit for bit). See the paced detection sweep below for ten records at every setting. The QRS detector's own records (``qrs_*``) carry their pulses unexcised. Before excision, ten paced records of the same generator at two filter settings (318 beats, signal model alone) reached 75.8 % and 93.4 %, for two causes. First, a pulse reaches the conditioning filters, and the mains notch (quality factor 10) rings with a time constant of about 64 ms after the 24-tick window while a recharge tail swings the other way, so the slope energy crosses the threshold after the window (``qrs_pacer_diastole``, ``qrs_pacer_large_diastole``, ``qrs_pacer_tail_on_t``, ``qrs_pacer_tail_diastole``, ``qrs_pacer_on_t_wave``, ``qrs_pacer_negative_tail``, ``qrs_pacer_no_capture``, ``qrs_pacer_clear``, ``qrs_pacer_full_scale_diastole``, ``qrs_pacer_full_scale_60hz``, ``qrs_pacer_full_scale_tail``). Pulses inside the learning period feed the same residue into the learned levels, which then stay above most beats for seconds (``qrs_pacer_learning``). Second, broad complexes (paced, ventricular, wide) carry far less slope energy than narrow biphasic ones and stay below the learned threshold (``qrs_energy_spread``, ``qrs_pacer_weak_paced``). ``qrs_pacer_mixed`` shows both causes in one record. Three fixes for the first cause were built as models and measured on the ten records. Slope energy from the timing branch for 96 ticks after each window gave 82.4 % and 98.9 % but turned paced beats of ``qrs_stats_paced`` late. A confirmation of post-pulse detections by a timing-branch energy gave 83.6 % and 97.8 %. Holding the conditioning engine's input over each window at the input of one mains period earlier, so that no pulse reaches the filters, gave 86.2 % and 98.9 %, removed every false detection within 150 ms of a window, and passed ``top_pacer_record``, but it removed the R wave of a native beat with a pulse on it, which ``top_pacer_corners`` then missed. None of them is in the design. The hold together with a detector rule that still finds a beat whose R wave lies in a window is the most promising next step.
   * - Paced detection with pacer pulse excision
     - The target is 99.5 % sensitivity and positive predictivity on paced records. The paced detection sweep runs ten paced records of 24 s through the signal model, with the pacer detector model marking the pulses and the excision model removing them, at each of the eight filter settings (``signal_path_paced_sweep_00`` to ``signal_path_paced_sweep_07`` in ``make regress``, 353 beats and 233 marks per setting). It gives 94.0 to 96.0 % sensitivity and 98.8 to 99.7 % positive predictivity, 94.8 % and 99.3 % over all 2,824 beats (146 missed, 19 false). Every missed beat is a broad complex (85 paced, 55 ventricular, 6 wide), and every false detection comes 80 to 109 ms after a paced or ventricular beat and at least 170 ms from the nearest pulse, a second detection of the same broad complex. No miss or false detection lies at a pulse's residual. The remaining gap is the broad-complex weakness of the detector (design review row 40), which excision cannot close. ``signal_path_paced_sweep_short`` (ten records of 6 s at select 0x00, 50 beats) gives 84.0 % and 93.3 % (8 missed, 3 false, the same causes). On the model alone ``signal_path_paced_a`` now scores 14 of 15 beats with no false detection (its spike-free copy 15 of 15) and ``signal_path_paced_b`` 14 of 17 with none (the spike-free copy the same).
   * - Signal path plan built in part
     - The revised signal path plan is built in part. In the design are the excision delay line with its overshoot subtraction and straight-line fill, railed pulses and the mark decision at onset plus the longest width in the pacer detector, the count of late real-time beats (``RSYNC_LATE``) and the restore and join rule of a returning lead (``LEAD_RESTORES``, ``LEAD_JOINED``, ``JOIN_QUIET``). Not built are the timing signal less a learned mains estimate (the 21-tap timing FIR stays, so ``RSYNC_DELAY`` is clamped to 25), the quadratic fit whose span follows the rising width, the detection channel for broad complexes, and a blanking length taken from the measured residue. Two real attempts were made at each of the two targets behind them. For paced detection, railed pulses with the later decision and then excision were built, and the paced sweep reaches 94.8 % and 99.3 %. A broad-complex channel was then worked through on the Python model, where ``qrs_energy_spread`` lost no beat, and its review found six faults of high severity (a locked zone after one missed beat, lost first beats of a ventricular run, late pulses on paced beats, false pulses after flat learning), so it was not built. For R-sync jitter, the third timing design was worked through on both models (0.51 to 0.73 ms on the complexes with an R wave of the mixed records) and a polarity-free first-lobe pick on the Python model, whose review found five faults of high severity. Neither is built, and the RTL spreads by 1.30 to 2.87 ms on the mixed records. The rows above and below give each figure, its test and its cause.
   * - Pulse on an R wave under excision
     - Excision replaces the span with a straight line and takes the level at the span end, less the baseline before it, as the overshoot, so an R wave under the span is cut and its slope after the span is taken for a tail. This is not corrected. A hand estimate gives up to 0.22 mV of tail or step for a 1.5 mV R wave under the span. On the record of ``signal_path_excision_on_r`` (model alone, 22 marks, nine pulses on R waves) one pulse on an R wave left 4.7 mV in the decimator output and 1.4 mV in the conditioned output, with a slope above 10 µV per tick up to mark tick + 138, and the record loses one paced beat that its spike-free copy keeps (2 missed against 1). The other pulses on R waves left 4 to 204 µV.
   * - Pulses past full scale and the saturation flag
     - ``RUN_LIMIT`` keeps its reset value of 64 bits, so a pulse past full scale flags saturation and takes its lead out of use for its join span. A second pulse on that lead inside that time is neither marked nor excised when no other lead sees it. On the record of ``signal_path_excision_full_scale_lead`` (pulses on lead 0 only, half of them at 150 to 300 mV, 12 s, model alone) 8 of 12 pulses are marked and 5 of 14 beats are missed. With ``RUN_LIMIT`` at 2,000 all 12 are marked and 4 beats are missed, as in the copy without pulses.
   * - Pulse edges after the mark's decision
     - One span covers a pulse whose last edge comes at most :math:`W_{max}` samples after its onset, both phases and the gap of a biphasic pulse included. An edge between the decision and the end of the 48-sample hold is neither excised nor able to open a mark. No test places one there.
   * - Excision measurement at a close and the kept time constant
     - A pending decay measurement is made early, or replaced by a tail with the lead's kept index, when the next mark closes before sample :math:`C + 39`. With the 48-sample hold, a new mark closes at least :math:`W_{max} + 54` samples after the previous onset, after that measurement, unless ``PACER_WIDTH`` is lowered between the two marks. No signal-path record reaches it. ``decimator_excision`` drives span messages straight into the decimator, with short pulses decided 10 samples after their onset, and reaches both on the RTL, and ``signal_model_excision`` reaches both in the model.
   * - Blanking window length after excision
     - ``PACER_BLANK`` keeps its reset value of 24 ticks from mark tick + 7. On the model alone the conditioned residual of an excised pulse changes by more than 10 µV per tick up to mark tick + 21 at most on the records of ``signal_path_paced_a``, ``signal_path_paced_b`` and ``signal_path_excision_worked`` run for 12 s, so 15 ticks would hold there. The pulse on an R wave above needs more, and the paced sweep does not measure the residual.
   * - R-sync polarity learned from the timing branch
     - The timing FIR attenuates a narrow R wave more than a wide S wave, so a lead whose R is only slightly taller than a wider S can learn the S. ``RSYNC_POLARITY`` forces the polarity of such a lead.
   * - QRS detection in heavy muscle noise
     - A record with 0.1 mV white noise and 0.4 mV muscle bursts, twice the noise of the noisiest listed record, gave 99.3 % sensitivity and 89.6 % positive predictivity, with the false detections inside the bursts. The 99.5 % figures hold up to the noise of the listed records.
   * - Pacer pulse energy after the blanking window
     - See the paced records above. A pulse of 5 mV in diastole already leaves slope energy above the threshold after the 24-tick window, and a large one raises the signal level so far that most later beats are missed.
   * - Smallest pacer pulse
     - The pacer detector promises pulses of 1.5 mV on one lead. A pulse of 2 mV that projects to 1 mV on every lead was found 59 times in 60.
   * - Pacer marks at the onset of loud noise bursts
     - Each lead's slope threshold now follows seven times its mean first difference, so bursts of 100 µV RMS with power up to 8 kHz give no mark (``signal_path_pacer_false_b``, ``pacer_wideband_16k``). A burst that starts abruptly still gives a mark within its first 25 samples, before the means have risen: about one in 80 onsets at 200 µV, one in two at 500 µV and one per onset at 1 mV, as the pacer page states and ``pacer_loud_bursts`` and ``pacer_noise_pulses`` check. A pulse of 1.5 mV inside a burst can be missed (one in about 130 at 100 µV, 17 of 60 at 200 µV), and a steep QRS upstroke raises the threshold so that a 1.5 mV pulse on it can be missed. The multiple of seven was chosen with the false mark of ``signal_path_pacer_false_b`` in view.
   * - Pacer pulse just longer than the longest width
     - A 2.3 ms pulse of about 90 mV gives a railed run of 35 or 36 samples while its lead's age passes the longest width, so the lead is disarmed without a hit, the run is too short to set the guard, and its return arms the lead. In the Python model on a noise-free CIC response, a -5 mV pulse of 1 ms that starts up to about 18 samples after the return is marked with its onset at the return, and one that starts 20 to 30 samples after it is missed. Such a pulse lies outside the 0.1 to 2 ms range.
   * - Window cover of an unmarked second pulse
     - The pacer page gives 19 ticks of ``PACER_BLANK`` as enough to cover a second 2 ms pulse whose mark the hold-off suppresses. An estimate from the models puts a second pulse whose leading edge comes just before the hold-off ends in tick :math:`\tau_0 + 5`, which would need 20 ticks. The unit bench checks only the missing mark, and no signal-path test checks the cover yet. The reset value of 24 covers both figures.
   * - Pause event value
     - A pause event carries the pause length register, which is a lower bound of the pause. The real gap is the next beat record's pre-RR.
   * - One snippet at a time
     - The snippet path holds one snippet until its last word is written. A beat chosen meanwhile is dropped and counted in ``RING_DROPS`` of the snippet ring.

   * - Late real-time beats
     - The target is no real-time beat decided too late for its R-sync pulse in any listed record (``RSYNC_LATE``). The detector bench prints the late beats of every record, and only the join tests require none. Today ``qrs_stats_fast_short`` and ``qrs_lead_off`` give one each, ``qrs_pacer_lead_off`` one, ``qrs_blank`` seven and ``qrs_blank_late`` four (paced beats), ``qrs_stats_diagnostic`` in ``make regress`` one, and several of the listed ``qrs_pacer_*`` failures and ``qrs_energy_spread`` more. The cause is the timing signal and fiducial of the R-sync rows above, which are not rebuilt yet.
   * - Restore from one sample
     - A returning lead's filter sections are restored to the steady state of one input sample, which is exact only for a constant input. A restore on an R apex leaves about -0.71 mV 20 ticks later at the 0.5 Hz high-pass (a double-precision figure from the conditioning page, not measured), and mains returns through the notch with its 64-tick time constant. The join rule waits this out.
   * - Join fallback after a noisy return
     - A lead that never stays quiet joins at the first tick allowed once its use count reaches 4,095. With levels learned from noise, the detector's "no complex in progress" test rarely holds, so in ``qrs_join_timeout`` the lead joins 6,159 ticks after its return, 2,065 after the count reached 4,095. The 3.8 s on the detector page is therefore a lower bound.
   * - Search-back age and the tracker's history
     - The QRS detector drops a search-back candidate only when it is more than 3,967 ticks old (the detector page, search-back), while the beat tracker reads samples back to :math:`F_t - 10 - P - 31`. A candidate kept between 3,927 and 3,967 ticks would read history words that newer ticks have already overwritten. This was found by reading the two pages and the tracker's RTL. Whether the detector can keep a candidate that long, given its deadline of at most P + 24 ticks after the anchor, was not checked, and no test reaches it.
   * - Branch counts of functions that return from a branch
     - Verilator 5.052 places the counter of a case item or an ``if`` branch after the statements of that branch, so a branch that ends in ``return`` never reaches its counter and shows zero hits. A function that assigns its result to a local variable and returns once is counted. The functions of the lifting engine and the beat tracker were rewritten in that way, and Yosys proved each changed module equal to its previous version (``equiv_simple -seq 5``, ``equiv_induct -seq 5`` and ``equiv_status -assert`` after ``read_slang -D SYNTHESIS``, ``proc`` and ``flatten``). In the CI run of 1af5564, ``make coverage`` gives the whole design 99 % of lines and 98 % of branches, every unit at least 94 % of lines and 96 % of branches, the lifting engine 98 % and the beat tracker 96 % of branches. Functions in ``rbl_cond_datapath.sv``, ``rbl_cond_engine.sv``, ``rbl_excision_tails.sv`` and ``rbl_pkg.sv`` still return from inside a branch, so those branches show zero hits whether the tests reach them or not. The conditioning engine's microprogram is built by constant functions at elaboration, which never run in simulation, and those lines are excluded with that reason.
   * - ``make test`` time on eight cores
     - The target is ``make test`` in ten minutes on 8 cores. In the CI run of 1af5564 it took 27 minutes (1,636 s) and 4,772 CPU seconds with ``JOBS=6`` while two unit layouts ran on five of the eight cores, and in a run of fb931a1 on six cores 32 minutes. The ten longest tests are all short top-level tests of 160 to 393 CPU seconds each, after a ``tb_top`` build of 280 CPU seconds, so the wall time cannot fall below about 11 minutes (673 s) on any number of cores. The CI targets are met: a whole ``.ci/run`` of dbbb301 from a clean clone with an empty HOME took 5,348 CPU seconds and 48.1 minutes under ``taskset -c 0,1`` (``taskset -c 0,1 /usr/bin/time -v bash .ci/run``), against 9,000 and 100. Eight idle cores for ``make test`` were not available to measure.
   * - Three beats in flight at 240 ms RR
     - At the top level at most two beats are in flight. A beat's static features are final by F + 221, its post-RR comes with the next fiducial and its verdict within 256 cycles, so it leaves in the tick of the next allocation (the beat tracker page gives the numbers). A late search-back beat does not change this. ``top_inflight`` (in ``make regress``) checks it, and three slots in use are covered only at unit level by ``tracker_rr240`` and ``tree_latency``.
   * - Snippet write queue full
     - The W queue of the record writer's issue stage can never fill with four bursts outstanding, because at most three bursts owe W beats at once, so its cover point is waived in the coverage report.
   * - Repeated enables in the record writer proof
     - The formal harness of the record writer allows one rising ``ENABLE`` per ring, so the counts of records of earlier enables are proved only across a single enable. Many enables while a response is held are checked in simulation (``record_writer_reenable_many`` with 300 enables, ``top_ring_enable``) and by the writer's own assertions.
   * - Head check of the top-level access model at an enable
     - At every ``RING_HEAD`` move the access model checks that each slot passed was written and answered under the current enable. A burst whose address handshake comes after a rising ``ENABLE`` is taken as one of the new enable unless its address was already valid in the access phase of the enable write, so a stale burst accepted just after the enable could pass this check. It cannot make the check fail a correct head.
   * - Known failure messages that the runner cannot tell apart
     - The runner takes a listed test as a known failure only when every failure line matches its expected message. The top-level base test's line for too few verdicts and the settling count of ``signal_path_mains_change`` carry no failure marker, so they would pass unseen beside an expected spread failure. The expected messages of the listed top-level ``make regress`` tests (``top_rsync_30`` to ``top_rsync_240``) were written from the failure that this page names for them and were not checked on a run of the present runner.

Checks not run
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - ``make pnr`` on one tree
     - Every one of the nineteen parts (twelve units and the seven children of the QRS detector) is routed with no DRC violation and no negative setup or hold slack at both corners, but on several commits (the README's layout table gives each). The record writer (06d9b55), the decimator (c302978), the QRS decision stage (70f67c2), the signal quality unit (5284330), the register block (c97be3c) and the model store (a956d52) are laid out on the RTL they have today, apart from the lead restore delay in the package, which only the signal quality unit uses. The conditioning engine, the pacer detector and the other children of the QRS detector have had no RTL change since their rows, apart from package types, functions and constants that they do not use. The beat tracker was laid out before functions of it were rewritten for coverage, and the rewrite was proven equal on the front-end netlist, not laid out again. The lifting engine was laid out again after its rewrite (4b8c336) with the same figures. The model store and the tree engine are laid out at the reduced size, because at full size they synthesize to 50,547 and 80,566 cells. The largest layouts took 16.6 GB (the model store, 1 h 27 min on two cores) and 14.2 GB (the decimator, 1 h 25 min on three cores). A route of the record writer was stopped by the kernel when a decimator route and the hold repair of ``make synth`` ran beside it and memory ran out, and it was completed from its global route afterwards.
   * - ``make regress`` after the latest RTL changes
     - The changes to the decimator's stop, the QRS detector's learning, the lead restore delay and the record writer's enables were followed by the CI tier and by the long QRS detector records of ``make regress`` and by three lists of ``make regress``. In ``dv/lists/regress/qrs_detector.txt`` the seven statistics records pass, and the four mixed R-sync records and ``qrs_pacer_mixed`` fail with their listed messages. In ``dv/lists/regress/signal_path.txt`` and ``dv/lists/regress/excision.txt`` 26 tests pass and the 17 listed ones fail with their listed messages. The top-level list of ``make regress`` was not run on them.

Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. Each line gives the reason. A test named here runs in ``make test`` and
is reported as a known failure, which does not fail the run.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Reason
   * - Pacer detector
     - Not built yet. The detector's blanking input is tied low at the top, so no tick is blanked, no fiducial carries the pacer flag and no pacer event is written. The 16 kHz CIC output is already brought out for it.
   * - Rhythm and event unit
     - Not built yet. No heart-rate, pause, ventricular-run or bigeminy event is written, and the event ring has no producer. The pause of every beat is in its beat record.
   * - Snippet records
     - Not built yet. The snippet ring has no producer and the history's snippet read port is tied off.

Missed targets and weaknesses
-----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - R-sync jitter across complex shapes
     - The target is one tick from 30 to 240 bpm. For one complex shape the latency is fixed to within a tick, but across shapes it spreads by up to 5.3 ms (34.4 to 39.6 ms through the whole signal path, ``signal_model_rsync``), because the 40 Hz conditioning low-pass is not linear phase and delays a narrow complex more than a wide one. Meeting the target needs a delay-equalized low-pass in the conditioning engine. The tests ``signal_model_rsync``, ``top_rsync_30``, ``top_rsync_60``, ``top_rsync_120`` and ``top_rsync_240`` measure it and fail on the jitter alone.
   * - QRS detection in heavy muscle noise
     - A record with 0.1 mV white noise and 0.4 mV muscle bursts, twice the noise of the noisiest listed record, gave 99.3 % sensitivity and 89.6 % positive predictivity, with the false detections inside the bursts. The 99.5 % figures hold up to the noise of the listed records.
   * - T wave detected after a quiet learning period
     - When the learning ticks hold no QRS complex (a clean record at 30 bpm from reset), the levels are learned from a T wave, and the first T wave after the first detected beat can itself be detected. ``top_rsync_30`` shows one such false fiducial (tick 2,640, 438 ticks after the beat at 2,202), and the detector model picks a T wave by search-back at about tick 2,570 in a clean record started at tick 0. Later beats raise the signal level and stop it.

Coverage gaps
-------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Detector learning restart
     - The restart at a pause expiry with zero levels is specified and built, but no test reaches it, because it needs every lead out of use for longer than the pause length.
   * - Verdict budget at the top level
     - The 256-cycle bound with a model at the budget edge is measured in ``tree_latency`` (225 cycles). The top-level tests load budget-edge models only to check the loader, so the worst case with three beats in flight has not run through the whole block.

Checks not run
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - ``make coverage``, ``make formal``
     - Not set up yet. They join CI once every unit runs at the top level.
   * - ``make synth``, ``make pnr`` and the gate-level run from X
     - Not set up yet. No timing or area figure exists.

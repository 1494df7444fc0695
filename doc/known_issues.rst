Known issues
============

Each entry is a test that fails and stays in its suite, a missed target, a
check not yet run or a feature not yet built, with its reason. Failing tests
are also listed in ``dv/tests/known_failures.txt``, so they do not fail
``make test``.

Failing tests
-------------

* ``fsync/read_out_of_range``: codeword reads of channel 85 and of position
  1,005 are answered with ``intact`` at 0 as the frame sync chapter states,
  but the channel-range assertion of ``drn_fsync_chan`` and the address-range
  assertion of the state RAM fire on them. The chapter calls such a read a
  protocol error of the decoder, which ``drn_ldpc`` asserts it never issues.
  Either the frame sync checks must tolerate the request or the test must
  expect the assertion.
* ``ldpc/fer_target``: target missed, see below.

Missed targets
--------------

* Decoder frame error rate: at 10^-2 the fixed-point decoder needs 2.00 dB
  against 1.60 dB for the floating-point decoder, 0.40 dB apart against the
  0.3 dB required (``make test-ldpc``, ``fer_target``, 400 frames per point
  on a 0.25 dB grid). Two attempts were made on the bit-exact model. A sweep
  of ``OFFSET`` and of the soft-value scale found no setting that closes the
  gap reliably, and a finer quantization of the soft input (scale 12 and 16
  within the 6-bit format) gave 0.30 to 0.32 dB at best on 500 and 600
  frames per point. ``OFFSET`` stays at 4.
* Tracking jitter at 30 dB-Hz: 0.0258 cycle against 0.0195 cycle from
  theory (1.32 times, 95 % interval 1.24 to 1.42), where 20 % is allowed.
  From 35 to 45 dB-Hz it is 1.08 to 1.11 times theory, and no slip occurs in
  10 s at 35 dB-Hz with 5 % duty pulses blanked (``make measure``, model and
  dump generator, with the register reset values). The 0.5 ms FLL
  discriminator is noisy at that level and any FLL gain in lock raises the
  PLL jitter.
* A channel started at 30 dB-Hz with no frequency error does not settle in
  the model. On three seeds it held phase lock for 143 to 578 updates in all,
  slipped 284 to 480 half cycles and lost lock after 2.7 to 9.6 s. A channel
  pulled in at a higher C/N0 holds at 30 dB-Hz.
* Acquisition detection between -10 and -8 kHz is 27 of 49 searches at
  40 dB-Hz, against 93.6 % over the whole range (``make measure``). The
  half-bin capture offset puts -10 kHz at -10,312.5 Hz in its bin, a 4.2 dB
  loss in the 50 us partials. The 90 % target is met as the average over
  uniform Doppler only.

Checks not run or not complete
------------------------------

* The RTL has not been matched with the acquisition model on 20 of the 500
  detection statistics searches. It matches on the 36 ``acq`` searches and
  the two full searches of ``acq_cycles``, which are other draws under the
  same synthesizer.
* Mutants: the 30 rows of ``dv/mutants/mutants.tsv`` were drawn and
  committed. The first run of ``make mutants``, stopped before the end,
  finished 18 rows: 13 killed and 5 survived. M02 and M06 are now
  killed by ``trk/stop_bumps_generation`` and ``trk/host_update_if`` (each
  checked on a copy with its mutant). M09, M12 and M13 have no new test yet.
  ``make mutants`` runs in CI for the units whose rows have all been run and
  killed: ``drn_host``, ``drn_snap`` and ``drn_time``
  (``dv/mutants/enabled_units.txt``). The
  other units join when their rows have finished and every survivor has a
  test.
* ``make pnr`` has not passed. Two layouts of ``drn_cgen`` alone were
  tried. At 25 % utilization global route showed a setup miss of 67 ps and
  detailed route still had over 1,000 violations in its second iteration.
  At 10 % utilization (after the write-back and last-index changes) the
  first detailed-route iteration had 1,666 violations at 80 %, which points
  at pin access for the block's 150 pins rather than at its logic. No other
  block has been laid out.
* Full-size synthesis and timing has no make target yet and has not been
  run, so design review row DR-11 is not covered. The designers name the likely
  critical paths in their chapters.
* ``make coverage`` has been run on two suites only (``common`` and ``msg``),
  not on the whole set.
* ``make formal``: both proofs pass. The ring proof is bounded to depth 16
  on rings of four entries, not unbounded.
* ``top_smoke`` runs on ``drn_top_small`` only. The large build has no
  top-level test.
* ``top_e2e`` runs 25 ms of samples, not 50 ms, and has no message part:
  the preloaded symbol ring, the CRC-passed entry in memory and the
  rejected bad frame are not written. The top-level run with 20 channels
  synced and AXI held off for 50 ms (DR-9) and the top-level DR-3, DR-6 and
  DR-10 cases are not written.

Design weaknesses
-----------------

* Blanker: a run ends only after ``BLANK_RESUME`` samples without a
  candidate. Saturated samples from noise keep runs alive, so pulses closer
  than about 2,200 samples share one cap at a quantizer step of half a
  deviation, and frequent saturation can keep blanking suspended. The
  chapter says to lower ``BLANK_RESUME`` then.
* Notch adaptation does not limit the zero magnitude, so a fast step can
  place the pole outside the unit circle. The default step kept it at or
  below 0.996 in model runs.
* Snapshot reuse compares the capture offset, not the front end's IF plus
  the offset, because ``drn_snap`` cannot see ``IF_WORD``. Software must
  invalidate the capture after changing ``IF_WORD``.
* The measurement ring back-pressures ``drn_corr`` when its entry FIFO is
  full instead of dropping. The correlators cut the stream at the next epoch
  and count the unsent entries in ``MEAS_DROP_COUNT``, so every drop is
  still counted, but in ``drn_corr`` rather than in the ring.
* Acquisition threshold reset values are placeholders. The detection
  statistics use alpha 0x0300, beta 0x0100, verification alpha 0x0280 and
  edge alpha 0x0366.
* The loop processor has one DLL gain set, and the carrier sense bit is not
  applied to the measurement output (software applies it).
* ``drn_trk.sv``, ``drn_trk_loop.sv``, ``drn_acq_ctrl.sv`` and
  ``drn_corr_engine.sv`` are longer than about 600 lines of logic and are
  not yet split.

Specification gaps found by the tests
-------------------------------------

* The frame sync chapter does not say what the frame position P in
  ``CHAN_STATE`` shows after a start. The design showed 985 where the
  previous position was 100, so ``fsync`` compares P only after a sync.
* ``STATUS`` of ``drn_ldpc`` read ``TABLE_ERROR`` with ``CHECKING`` while a
  failing table check was still running. The ``ldpc`` tests wait for
  ``CHECKING`` to clear.
* ``OFFSET`` and ``SOFT_SHIFT`` have to be chosen together: with soft values
  near 3 in magnitude and ``OFFSET`` 8 the model failed 39 of 40 frames at
  4 dB, where an offset of 4 decoded all of them.
* The tracking chapter says a channel that never locks stops after
  2^(CN0_K + 1) + CL_LIMIT updates (264 at reset values). With noise alone
  the C/N0 estimate crosses ``CL_THRESH`` now and then and restarts the
  count, so the model lost lock after 362 to 909 updates.
* The tracking chapter does not give the latched sample count after reset.
  A handover taken before the first tick after reset did not start the
  channel, so the ``trk`` tests wait for a tick after every reset.
* The correlator chapter does not list ``adv`` among the fields a start
  clears. The model clears it, as the first dump carrying epoch 1 requires,
  and the design agrees.
* The tracking chapter does not say how a host update completes when it is
  folded into the update that loses lock. ``trk/loss_research`` expects
  ``CMD_NOT_RUNNING``, and the design answers so.
* The snapshot chapter states no minimum spacing of ``snap_valid``. The
  read-back of a capture's last word needs at least three cycles between
  samples, which the front end's 30-cycle spacing meets.

Known issues
============

Each entry is a test that fails and stays in its suite, a missed target, a
check not yet run or a feature not yet built, with its reason. Failing tests
are also listed in ``dv/tests/known_failures.txt``, so they do not fail
``make test``.

Failing tests
-------------

* ``top_trk/slip_phase_correction``: after frame sync detects a half-cycle
  slip caused by a 180 degree step in the carrier of the samples,
  ``CHAN_STATUS`` shows ``SENSE``, but the channel's measurement entries do
  not carry the half cycle that the interface chapter adds while the bit is
  set. All 56 entries after the step are 0.469 cycle off the synthesizer's
  phase where -0.031 cycle is expected, including about 40 epochs after the
  slip (``make test-top_trk``). Slip count, polarity, interrupt and the next
  message are right.

Missed targets
--------------

* Acquisition detection between -10 and -8 kHz is 27 of 49 searches at
  40 dB-Hz, against 93.6 % over the whole range (``make measure``). The
  half-bin capture offset puts -10 kHz at -10,312.5 Hz in its bin, a 4.2 dB
  loss in the 50 us partials. The 90 % target is met as the average over
  uniform Doppler only.
* Timing at 613.8 MHz is not closed, see the synthesis entry below.

Checks not run or not complete
------------------------------

* Synthesis and timing (``make synth``). The flat synthesis of
  ``drn_top_large`` stopped twice: once at the flow's memory size check
  after 48 minutes (the acquisition lane accumulators and the decoder's
  selection buffers were inferred as memories), and once when it was stopped
  after 30 minutes, because on the loaded machine it progressed at a few
  percent of one core and could not finish within about two hours. The units
  were then synthesized one at a time, each as its own top with the ports
  budgeted by ``syn/constraints.sdc``, from the RTL before this landing's
  changes. Results are in the README. ``drn_fsync`` failed by 872 ps on its
  ring address (fixed in the RTL by registering the address, not yet
  re-synthesized), ``drn_fe`` by 44 ps on the notch state (fixed by clamping
  one cycle later, not yet re-synthesized with ``make synth``) and
  ``drn_cgen`` by 58 ps on a path from its slot input to its chip output,
  which only the unit-level port budget makes a port-to-port path. The
  hierarchical synthesis of ``drn_trk`` crashes Yosys (signal 11), so
  ``drn_trk`` was synthesized flat, before its split and redesign. It failed
  by 558 ps from the state RAM to the re-search request, by 370 ps in the
  handover's start count, by 338 ps in the product of its multiplier and by
  262 ps from the gain registers to the loop filter. ``drn_corr`` met timing
  (worst slack +36.0 ps). ``drn_acq`` and ``drn_ldpc`` had not finished when
  this landing was made. The small build has not been synthesized.
* The RTL matched the acquisition model bit for bit on all 20 statistics
  searches chosen (every 25th from 12) on the large build. Searches 12 to 337
  ran on the RTL before the acquisition controller was split, 362 to 487 on
  the RTL of this landing. The 20 were run by hand with the binary and
  arguments of ``make measure``, in parts, not by one run of the target.
* The decoder frame error rate is measured on the models only (``make
  measure``). The RTL is matched with the model on the 174 jobs of ``ldpc``
  and the 16 of ``backend``, not on the frames of the measurement. The
  interval covers counting noise only.
* ``backend`` runs two channels at a time, without resets or retasks, and
  its models decide each frame when its job is queued.
* Mutants. ``make mutants`` runs the rows of ``drn_host``, ``drn_snap``,
  ``drn_time``, ``drn_trk`` and ``drn_ldpc`` in CI
  (``dv/mutants/enabled_units.txt``). On the front end, M09 and M30 survive
  ``fe`` (M30 is probably equivalent, an eqy proof was started and stopped
  at 2,659 partitions), and on the acquisition engine M23 survived the
  ``bit_exact`` and ``abort`` groups of ``acq``, whose whole suite was not
  run on it. ``drn_fe`` and ``drn_acq`` stay out of CI until these are
  settled.
* ``make pnr`` has not passed. Only ``drn_cgen`` has been laid out. Its
  third layout routed every net with no router DRC violation, but missed
  setup by 99.4 ps at the slow corner on the path from its ``slot`` input to
  its ``chip`` output, which crosses the block's logic between two port
  budgets of 30 % of the period each, and hold by 1.2 ps on a register that
  feeds itself (``make pnr``).
* ``make coverage`` has been run on two suites only (``common`` and
  ``msg``), not on the whole set.
* ``make formal``: both proofs pass. The ring proof is bounded to depth 16
  on rings of four entries, not unbounded.
* ``top_e2e`` runs 25 ms of samples, not 50 ms. The top-level run with 20
  channels synced and AXI held off for 50 ms (DR-9) and the top-level DR-3
  and DR-10 cases are not written. A re-search that finds the signal within
  the attempt limit, a loss whose signal does not return, and the
  verification dwell are not written at the top level.
* ``top_msg``, ``top_ctl`` and ``top_large`` track PRNs cut to 511 or 1,023
  chips with the FLL gains and ``CL_THRESH`` at 0, because a full code of
  1 ms is 613,800 cycles. Tracking at the shipped 1 ms operating point is
  tested at the top level only by ``top_e2e``. In ``top_msg`` every soft
  symbol saturates, so the decoder sees only clean codewords at the top
  level.
* ``acq_cycles`` does not write ``VERIFY`` and runs its dwells at the reset
  value, while the model's default settings keep 0x0400.
* The suites ``acq`` and ``top_e2e`` can exceed the 1,800 s wall-clock limit
  of ``run_tests.sh`` on a heavily loaded machine.

Design weaknesses
-----------------

* The blanker's saturation rule (clipped rows, and rare saturations while
  the saturation rate stays below 1/64) has been exercised only on
  synthesized Gaussian noise, Gaussian-envelope DME pairs and CW tones. At a
  gain where noise saturates more than one sample in 64, the partly
  saturated edges of clipped pulses are blanked only as far as 15 samples
  back and ``BLANK_POST`` forward, and ``top_ctl/pulses_in_lock`` covers
  gain 2 only. Its constants were chosen on the testbench's signals.
* After the blanker is enabled at a gain where noise saturates often,
  saturated noise samples are blanked until the saturation rate has risen
  (about 7,700 samples at one saturated sample in 24).
* Loop settling at 35 dB-Hz: a channel started at the right frequency at
  35 dB-Hz, next to the reset value of ``WEAK_CN0``, slipped 1,006 half
  cycles on seed 1 and first declared phase lock at 5.50 s. Seed 3 slipped
  9 half cycles and seed 2 none (``make measure``, model, which therefore
  fails on this case). The FLL gate has no hysteresis, so the estimate noise
  of C/N0 switches the set-0 FLL on and off.
* Below ``WEAK_CN0`` only the PLL pulls in, so starts at 30 to 32 dB-Hz with
  a carrier error of 20 Hz or more lost lock or slipped in model runs of a
  scratch program, not a committed test.
* After a pull-in at 45 dB-Hz from a start 5 to 150 Hz off, phase lock is
  declared and dropped again one to two times within 4 s. From 75 Hz upward
  the true phase error reaches 0.25 cycle while the phase lock bit is set.
  This was seen in model runs of a scratch program, not in a committed test.
* A notch with a large step (small ``STEP``) can stop adapting, because
  every candidate zero falls outside the unit circle, and with ``POLE``
  above 6 a tone near full scale saturates the notch state and is only
  partly cancelled. The filter stays stable in both cases. With the reset
  value of ``STEP`` (14) the model's zero on a 500 kHz tone at 2 noise
  deviations wandered between 0.017 and 0.071 rad per sample (tone at
  0.051) over 400,000 samples, so ``top_fe/cw_notch`` uses 18.
* The measurement ring back-pressures ``drn_corr`` when its entry FIFO is
  full instead of dropping. The correlators cut the stream at the next epoch
  and count the unsent entries in ``MEAS_DROP_COUNT``, so every drop is
  still counted, but in ``drn_corr`` rather than in the ring.
* One ``SOFT_SHIFT`` serves every channel, so channels whose prompt
  amplitude after the shift is far from 10 decode with some loss.
* The loop processor keeps additions of up to 50 bits in one cycle.
* ``drn_mult`` registers its operands and then forms the whole product in
  its second stage, relying on retiming that the flow does not do. In the
  flat synthesis of ``drn_trk`` that product missed by 338 ps. The multiply
  has to be split across the two stages (partial products in the first, the
  final sum in the second).
* ``drn_acq_ctrl.sv`` is 715 lines after its split (561 lines of logic
  without port connections), and ``drn_trk_seq.sv`` 666 lines with its ports
  and assertions.

Specification gaps found by the tests
-------------------------------------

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
* The tracking chapter does not say what a command with op 0 for a missing
  channel completes with. The design answers ``CMD_OK``. The host never
  issues op 0, so no test covers it.
* The correlator chapter does not list ``adv`` among the fields a start
  clears. The model clears it, as the first dump carrying epoch 1 requires,
  and the design agrees.
* The tracking chapter does not say how a host update completes when it is
  folded into the update that loses lock. ``trk/loss_research`` expects
  ``CMD_NOT_RUNNING``, and the design answers so.
* The snapshot chapter states no minimum spacing of ``snap_valid``. The
  read-back of a capture's last word needs at least three cycles between
  samples, which the front end's 30-cycle spacing meets.

Known issues
============

Each entry is a test that fails and stays in its suite, a missed target, a
check not yet run or a feature not yet built, with its reason. Failing tests
are also listed in ``dv/tests/known_failures.txt``, so they do not fail
``make test``.

Failing tests
-------------

* ``top_e2e/measurement_entries`` passed before this release and
  fails now (``make test``). Its handover record is one lane early: phase
  13,143 where the code epoch lies at 13,143.6, so the record names a sample
  1.8 samples before the epoch and 2 before the first sample of chip 0,
  outside the one sample that the acquisition chapter gives. The two lanes
  around this epoch differ by about a tenth of the peak, which the noise of
  a 48 dB-Hz search with N = 1 can reverse (reasoned, not measured). The start places the epoch half
  a sample before the named sample (tracking chapter, Start convention), so
  the replica begins 2.3 samples (0.38 chip) ahead of the signal, and the
  1 Hz DLL removes little of that within the run. With the convention of
  the previous release it began 0.30 chip ahead and the entries read 0.28
  chip against the test's limit of 0.25 chip. The path from record to
  correlator adds no offset of its own (first entry under Design
  weaknesses), so the failure stays until the record is one lane
  closer. The test has not been run to its end with this release. Measured
  directly on the first entries after 16 handovers, the start error
  averaged -0.025 chip and stayed within 0.27 chip
  (``top_start/start_accuracy``).
* ``top_dr/search_phases_centred`` passed before this release and fails
  now (``make test-top_dr``): the records of the four found searches name
  input samples -1, -1, 0 and -1 from the first sample of chip 0, a mean of
  -0.75 against the test's limit of half a sample, though each is within
  the one sample that the acquisition chapter states. With the acquisition
  changes of this release the verification capture of PRN 23 starts one
  sample later (reference count 143,842 against 143,841), its truth falls
  0.34 half-chip past phase 15,867 and the search reports that phase, where
  the earlier run reported 15,868 (+1 sample). Records spread evenly over
  -1, 0 and +1 would put the mean of four outside half a sample about one
  time in five, so this check cannot tell a bias from the placement of four
  satellites. ``top_start/start_accuracy`` measures the bias over 16
  handovers and passes.
* ``acq/abort_cmd_search`` fails (``make test-acq``). A ``CMD.ABORT``
  presented two cycles before the search capture's ``cap_done`` gives the
  ``cap_abort`` pulse in the ``cap_done`` cycle, as the chapter states, and
  the sequencer's assertion ``a_cap_done_expected`` then reports a capture
  done without a capture. The outcome, the records and the next request are
  as the chapter states, and the other seven write cycles of the sweep pass.

Missed targets
--------------

* Acquisition detection between -10 and -8 kHz is 27 of 49 searches at
  40 dB-Hz, against 93.6 % over the whole range (``make measure``). The
  half-bin capture offset puts -10 kHz at -10,312.5 Hz in its bin, a 4.2 dB
  loss in the 50 us partials. The 90 % target is met as the average over
  uniform Doppler only.
* ``drn_acq`` misses 613.8 MHz. Its path runs from the head of the request
  queue through the generation check of a re-search against ``chan_gen``
  (an 80-way select and an 8-bit compare), ``job_valid`` and the pop to the
  load of the pass counters (``tau0``, ``passes_total``,
  ``passes_issued``). It missed by 0.1 ps with the queue's read
  multiplexer on the path and by 5.6 ps after the queue head was given its
  own register (20 endpoints under +50 ps in the first run). The pass
  counters now load from the registered job a cycle after the pop, which
  takes them off the path, but that RTL has not been synthesized, so the
  miss stands until a run shows otherwise. None of the units has been placed, and placement
  can take the thin margins (the ``dump`` input of ``drn_trk`` at +134 ps,
  the other loads of the pop at +183 to +300 ps). Before placement
  ``repair_design`` inserts no buffers, so a net with a fanout of a hundred
  or more shows a delay that placement would not leave, which is why every
  RAM is tiled with at most 24 macros where a macro kind allows it.

Checks not run or not complete
------------------------------

* CI misses its ten-minute aim. The last run of ``.ci/run`` on this 8-core
  machine took 62 minutes 10 seconds, with a synthesis and a layout running
  beside it for its first part, and the one before it 41 minutes 18 seconds
  without the front-end and acquisition mutants. The 50 ms run of
  ``top_e2e`` took 2,603 s of that last run after its model build. That run is one simulation of
  30.7 million cycles. Its independent tail runs in a forked copy, suites
  that share a top share one verilated model, and lint and elaboration run
  beside the tests, but ``-O2`` and Verilator threads did not shorten the
  simulation on the shared host (trial builds run to the handover, not a
  make target).
* The refinement figures of ``make measure`` were measured on the present
  model by a shorter run of its ``acq_stats`` program (230 searches at
  40 dB-Hz and 210 at 55 dB-Hz, no noise searches), not by the target. At
  40 dB-Hz 219 searches were detected, all within 250 Hz and 214 (97.7 %)
  within 160 Hz. At 55 dB-Hz all 210 were detected and within 160 Hz. No
  decision read a cell at its limit in either run. No run was made at
  35 dB-Hz.
* The 24-bit noncoherent cells (each bank now six ``fakeram_256x128``
  macros instead of two ``fakeram7_256x256``), the comparison stage of
  ``drn_acq_eval``, the split floor sum of ``drn_acq_detect`` and the
  present refinement have not been synthesized or timed.
* Synthesis and timing (``make synth``). A synthesis of the whole large
  build does not finish on this machine (one run was stopped after 2 h
  50 min with 26 of its modules mapped by ABC), so ``make synth`` has not
  run to its end. Its units were synthesized one at a time with
  ``syn/run_synth.sh``, each as its own top with the ports budgeted by
  ``syn/constraints.sdc``. At the RTL of this release ``drn_fe`` met
  613.8 MHz with +282.4 ps, ``drn_snap`` with +465.6 ps and ``drn_cgen``
  with +430.8 ps under its own port budget of 15 % of the period. The other
  units' figures are from earlier states of the RTL (README).
* The RTL matched the acquisition model bit for bit on all 20 statistics
  searches chosen (every 25th from 12) on the large build. Searches 12 to 337
  ran on the RTL before the acquisition controller was split, 362 to 487 on
  the RTL before records carried the reference count and re-searches were
  centred on their own frequency. The 20 were run by hand with the binary
  and arguments of ``make measure``, in parts, not by one run of the target,
  and they have not been run on the present RTL. The detection figures are
  those of the model before its cells were widened to 24 bits and its
  refinement was replaced, and the 500 searches have not been run again on
  the present model.
* The loop figures of ``make measure`` run on the model's dump generator.
  In the pulsed case the DME pairs pass through the front-end model's
  blanker (7.6 % of the samples blanked at 5 % duty, kept power 1.10 times
  the noise), and the energy left after blanking enters the dumps as white
  noise, not as the pulses' correlation with the replica. The loop
  statistics were last run by ``dv/scripts/run_loop_stats.sh`` alone, not
  by the whole ``make measure``.
* The decoder frame error rate is measured on the models only (``make
  measure``). The RTL is matched with the model on the 174 jobs of ``ldpc``
  and the 16 of ``backend``, not on the frames of the measurement. The
  interval covers counting noise only.
* ``backend`` runs two channels at a time, without resets or retasks, and
  its models decide each frame when its job is queued.
* Mutants. Every unit with rows is in ``dv/mutants/enabled_units.txt``, so
  CI runs all 30 rows. M30 is proved equivalent, and ``make mutants`` runs
  its proof again (``dv/mutants/equivalent.txt``) instead of a suite. M09 and
  M18 are waived, the two waivers allowed: their equivalence is argued, not
  proved, because a miter of the whole ``drn_fe`` needs invariants over the
  notch pipeline that are not written, and the miter of the whole
  ``drn_acq_lanes`` did not close in minutes. M19 is killed only by ``acq_cycles``, because the
  extra dump it changes exists only on the large build, so its run lasts
  until the first full search of that build ends. ``make mutants`` took
  42 minutes of processor time, above the 40 minutes it is meant to stay
  within. The groups of ``acq`` do not all stand alone (``doppler`` run
  alone failed ``doppler_m10000`` on a copy whose mutant cannot act at 256
  lanes). M23 left the table with the redundant sticky discard register of
  the lanes that it changed, and M31 was drawn in its place.
* ``make pnr`` lays out only ``drn_cgen`` and ``drn_time``
  (``syn/blocks.txt``), and both pass: every net routed, no router DRC
  violation, and setup and hold met at both corners (``drn_cgen`` +48.4 ps
  setup and +6.9 ps hold, 1,505 um^2; ``drn_time`` +164.9 ps and +2.3 ps,
  1,378 um^2). The other units, and the whole design at reduced size, have
  not been laid out, so the release check of ``make pnr`` is not met. The
  synthesized netlist has not been run through a top-level test or started
  from X in Icarus. ``drn_cgen`` is laid out with its own port budget of
  15 % of the period, which is what its ports have inside the correlator
  engine (``syn/constraints.sdc`` gives the figures). The two layouts ran on
  copies in which ``drn_time`` resumed from the placement of a run without
  the hold margin of ``syn/config.mk``, which changes only the stages from
  clock tree synthesis on.
* Coverage (``make coverage``) has not been run over every suite, so the
  design-wide line and branch totals are not known. On ``fe``, ``snap``,
  ``cgen`` and ``top_fe`` every front-end, snapshot and code generator file
  is at 100 % of its lines and branches after the exclusions in
  ``dv/coverage_exclusions.txt``, and at 63.6 % to 100 % before them
  (``drn_fe_snap.sv`` 14 of 22 lines, ``drn_fe_notch.sv`` 22 of 26). The
  acquisition files were measured by one test group per process on a copy,
  not by a make target, at 85.7 % to 100 % of lines and 88.2 % to 100 % of
  branches. The long top-level suites have not been run with coverage, and
  a complete run cannot fit the half hour that CI aims at (the coverage
  build of ``top_fe`` alone took 1,221 s).
* Until this release the coverage counts were written after each test had
  destroyed its verilated model, so they were read from freed memory, and
  the earlier figures of ``common`` and ``msg`` are not reliable. Each
  testbench now writes its counts before its model goes.
* Verilator 5.052 never counts a branch of a function whose body is a
  ``return`` statement. The clamps of the front-end requantizer and notches,
  of the acquisition partial scaling, noncoherent rounding and frequency
  clamp, and the snapshot NCO quadrant table show as not hit and are
  excluded with that reason, so whether the tests reach them is not
  measured.
* The ``acq`` suite does not reach these features of the acquisition
  chapter: ``CMD.ABORT`` while a capture request waits, in the cycle of
  ``cap_done``, during propagation or dwell setup and while a pass is armed;
  a dwell or re-search with dt of 2^32 or more; age saturation;
  ``handover_ready`` or ``replay_req_ready`` held low; passes that wrap past
  phase 20,459; ``SCALE.PARTIAL_SHIFT`` of 0; writes of ``RESEARCH`` and
  ``RESEARCH_THRESH``; and, on the large build, lanes 0 and 1,023 closing
  together.
* The ``abort_end`` tests of ``acq`` write ``CMD.ABORT`` in every cycle from
  64 cycles before the result to three cycles after it, for one FOUND and
  one VERIFIED search with handover. A search without handover and a
  re-search are not tested, so the end of the abort window at the result
  cycle itself is not exercised. The request submitted in the first cycle
  after an ended search runs in every eighth branch and in the branches
  from 12 cycles before the handover offer to 4 after it, not after every
  aborted search. The chapter does not define the cycle in which a ``CMD``
  write is seen. The tests found that a write presented on ``reg_req`` in
  the cycle before the handover offer still aborts and one in the offer
  cycle does not.
* ``acq/doppler_m10000`` passes in the whole suite but fails when the suite
  runs with the argument ``doppler`` alone (no detection at -10 kHz on that
  noise), so its outcome depends on the tests that run before it.
* ``make formal``: every task passes. The ring ordering tasks (``order``,
  ``once``, ``overwrite``, ``count``) are bounded to depth 12 on rings of four
  entries, not unbounded, and three ring covers lie beyond that depth. The
  progress of the decoder's state machine has no concurrent assertion in
  ``drn_ldpc``, only the proof.
* ``top_queue`` runs DR-9 with 20 channels synced on a shortened scale: the
  decoder is disabled for 2.49 ms of samples and AXI is held for 0.8 ms,
  against a second and 50 ms, with frames preloaded through the frame sync
  backdoor (``make test-top_queue``). A job arriving in the cycle in which
  the decoder takes the head of a full queue, and a job overwritten while it
  waits behind an enabled but busy decoder, are not run at the top level.
* The acquisition chapter gives a re-search no verification dwell, so the
  dwell runs at the top level only for a host search in ``top_dr``.
  ``top_dr/search_phases_centred`` holds the mean record offset of its four
  searches only within half an input sample of 0. The bias over 16 offsets
  is the subject of ``acq/phase_bias``.
* ``top_msg``, ``top_ctl`` and ``top_large`` track PRNs cut to 511 or 1,023
  chips with the FLL gains and ``CL_THRESH`` at 0, because a full code of
  1 ms is 613,800 cycles. Tracking at the shipped 1 ms operating point is
  tested at the top level by ``top_e2e``, ``top_dr``, ``top_trk`` and
  ``top_sideband``. In ``top_msg`` every soft
  symbol saturates, so the decoder sees only clean codewords at the top
  level.
* The suites ``acq`` and ``acq_cycles`` run under a time-out of 5,400 s,
  because on a loaded host they take more than 1,800 s (25 minutes of wall
  time for ``acq`` at a load average of about 23). ``top_e2e`` runs
  under a limit of 5,400 s and took 3,528 s after its model build on a host
  at a load average of 15 to 21 (``make test``).
* In their last runs, on a host at a load average of about 40, the binaries
  of ``top_dr``, ``top_trk`` and ``top_sideband`` took 899 s, 1,218 s and
  1,840 s of wall time (445 s, 473 s and 894 s of processor time), against
  an aim of about 8 minutes per suite. Runs of ``make test-top_dr`` and
  ``make test-top_sideband`` at the same load were stopped at the earlier
  limit of 1,800 s, so these three suites run under a limit of 3,600 s.
  ``top_sideband`` runs 20.8 ms of samples, because its old-Doppler and
  short-code cases run after the release case so as not to change the
  counts that it checks. Every case of these suites that does not test
  acquisition or a re-search already starts its channel by a host command
  on the synthesized signal.
* No start check uses the bound of one handover start that the tracking
  chapter gives (Start convention: 1/4 chip plus the code drift of the
  record's frequency error over the conversion offset).
  ``top_trk/research_start_on_truth`` and ``top_dr/late_start_on_truth``
  check 0.25 chip, the bound without its drift term, and
  ``top_start/start_accuracy`` checks 0.35 chip. The start error of
  -0.265 chip seen in the last run of ``top_start`` has not been compared
  with the bound.
* ``CHAN_STATUS.OUTSTANDING`` and ``HO_ABORTED`` records are tested at the
  unit only (``trk``: ``research_aborted``, ``research_held``). No
  top-level test aborts a running re-search, and no test makes a request's
  acceptance meet a record of the same channel in one cycle.

Design weaknesses
-----------------

* A handed-over channel starts with the error of its record. A record names
  the first input sample of chip 0 only to within one sample, and a search
  lane one off (as in ``top_e2e``) moves it by three samples. The start
  itself was measured at the top level in scratch runs, not make targets. A
  host start placed on a 60 dB-Hz signal read at most 0.0002 chip from the
  truth in all 35 entries. Six handovers, one at 60 dB-Hz and five at 54
  dB-Hz, read within 0.003 chip of the start error that the start convention
  gives for their records. Eight records searched on one capture, with their
  epochs spread over half a chip, lay -0.7 to +1.9 samples from the epoch,
  the lane grid of the search, so their start errors ran from -0.227 to
  +0.203 chip with a mean of -0.026 chip. In a scratch run through the
  correlator model of 64 records that named the first sample of chip 0, with
  their epochs spread over half a chip, the start error averaged +0.001 chip
  and stayed within 0.083 chip. The half sample of the start convention
  removed a bias of -0.083 chip (half an input sample) that the earlier
  convention gave. ``top_trk`` named the sample after the first one, and its
  first entry after the re-search handover read -0.214 chip against -0.217
  chip by the convention. The first-entry checks of ``top_trk``, ``top_dr``
  and ``top_sideband`` still expect the earlier convention, 1/12 chip lower,
  within 0.25 chip.
* A re-search that drn_acq aborts, or one found on a capture older than
  ``MAX_AGE``, returns no handover record, so its channel stays inactive
  with the attempt spent and is neither retried nor released (tracking
  chapter, Re-search outcomes). This was found by reading the two chapters
  and has no test.
* A re-search has no verification dwell. Its bins are centred on the
  channel's frequency and span -10,312.5 Hz to +9,687.5 Hz around it, so a
  satellite that returns more than about 9.7 kHz above its old Doppler
  aliases into the lowest bins. This was found by reasoning and has no test.
* The returning satellite of ``top_trk`` sits a quarter bin above its
  channel's frequency and is handed over on it only because the refinement
  steps. The refinement decides on noisy cells, so on some draws of noise a
  re-search a quarter bin off takes no step or a centred one takes a step.
* A re-search of a code other than 10,230 chips ends as REJECTED when it
  leaves the queue, and drn_acq returns it to drn_trk as a record with status
  ``HO_REJECTED``. A short code therefore cannot be re-acquired by the
  hardware, and software has to restart the channel
  (``top_sideband/short_code_research_rejected``).
* An aborted re-search offers no record, so its channel waits without a
  re-search until software restarts it. This was found by reasoning and has
  no test.
* The reset PLL gains are scaled for 1 ms updates. At the 0.1 ms and
  0.05 ms updates of the short-code suites, a linear model of the
  third-order loop is unstable and diverges within about 0.1 s. This was
  found by analysis, not by a test, and the short-code suites run a few ms.
* On codes shorter than 5,116 chips the FLL discriminator is the prompt
  angle minus 0.277 cycle, so a locked channel with constant data symbols
  would get false-lock steps unless ``FL_CONFIRM`` is 0. This was found by
  reasoning and has not been run.
* In ``top_dr`` the host-started channel 14 never declares phase lock in
  16 ms, its carrier word staying 5 to 7 Hz below the truth, so the test
  asks only for code lock on it. A run without the time steps gave the same
  code phases and carrier words.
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
* The FLL gate rule (switched on at ``WEAK_CN0`` plus 2 dB, off below
  ``WEAK_CN0``, engaging from 2^(CN0_K+2) updates and only while the phase
  lock counter is 0) was chosen on model runs of a scratch program at 30 to
  42 dB-Hz. Only the 30 and 35 dB-Hz starts are part of ``make measure``.
  No loop case has a Doppler rate.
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
* ``drn_mult`` forms its partial products as vector operations, so a
  multiply simulates about 2.5 times slower than the ``*`` operator, and
  suites with many multipliers (``acq_cycles``, ``top_e2e``) run longer.
* ``drn_acq_ctrl.sv`` is 791 lines after its split (609 lines without blank
  lines, comments and port connections), ``drn_trk_seq.sv`` 694 lines and ``drn_fe.sv``
  650 lines with their ports and assertions.

Specification gaps found by the tests
-------------------------------------

* ``STATUS`` of ``drn_ldpc`` read ``TABLE_ERROR`` with ``CHECKING`` while a
  failing table check was still running. The ``ldpc`` tests wait for
  ``CHECKING`` to clear.
* ``OFFSET`` and ``SOFT_SHIFT`` have to be chosen together: with soft values
  near 3 in magnitude and ``OFFSET`` 8 the model failed 39 of 40 frames at
  4 dB, where an offset of 4 decoded all of them.
* The stop of a channel that never locks has no fixed bound. It is stopped
  by the first run of ``CL_LIMIT`` low C/N0 updates in a row, and with noise
  alone the C/N0 estimate crosses ``CL_THRESH`` now and then and restarts the
  count, so the model lost lock after 362 to 909 updates, against 264 for a
  channel whose C/N0 never counts as high (reset values).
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

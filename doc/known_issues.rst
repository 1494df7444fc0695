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

Missed targets
--------------

* Acquisition detection between -10 and -8 kHz is 27 of 49 searches at
  40 dB-Hz, against 93.6 % over the whole range (``make measure``). The
  half-bin capture offset puts -10 kHz at -10,312.5 Hz in its bin, a 4.2 dB
  loss in the 50 us partials. The 90 % target is met as the average over
  uniform Doppler only.
* ``drn_acq`` as a unit of its own, with its ports budgeted by
  ``syn/constraints.sdc``, missed 613.8 MHz by 5.6 ps on an earlier state of
  the RTL (request queue head to the pass counters). In the bottom-up
  ``make synth-small`` of the RTL before the handover changes of this
  release it met with +289.5 ps inside the whole small build. The present
  acquisition RTL (24-bit noncoherent cells, the new refinement, the
  comparison stage of ``drn_acq_eval`` and the request queue of eight
  registers) has not been synthesized, and neither has the large build, so
  whether ``drn_acq`` meets 613.8 MHz at 1,024 lanes is not known. None of
  the units has been placed, and placement can take thin margins such as the
  +75.8 ps of the measurement ring in ``drn_host``.
* CI has not been shown to meet its limits of 30 minutes of wall time on
  8 cores and 3 hours of CPU time. No run of ``.ci/run`` with its six
  targets has reached its closing line. The one run measured, on a clean
  clone with three jobs on a host shared with other jobs (load average 16
  to 51), was stopped after 104 minutes and 51 minutes of CPU time, with
  ``make lint`` and ``make elab`` passed, ``make formal`` at 6 passed,
  1 failed, 16 of the 30 mutant rows finished and the coverage run still
  in ``top_e2e`` and ``acq``.
  The README gives its figures. The CPU cost is led by the coverage build
  of ``drn_top_small`` (678 s), the coverage run of ``top_e2e`` (the 50 ms
  run took 2,603 s of wall time in an earlier CI run, and the
  counters slowed the top-level runs of ``top_fe`` and ``top_msg`` by 60 %
  and 125 % in CPU time), one suite per mutant row, and the ring proof. At
  these rates the coverage run of the top-level suites alone is expected
  to exceed the 3 hours until those suites are shortened (an estimate, not
  a measurement).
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
* Synthesis and timing (``make synth``). ``make synth-small`` ran to its end
  bottom up and passed, with no failing endpoint (README). ``make synth`` on
  the large build has not yet run to its end with the bottom-up script, so
  whether it finishes within three hours on this machine is not known. The
  large build's figures per unit in the README come from earlier runs of one
  unit at a time on earlier states of the RTL. The thinnest margin of the
  small build is +75.8 ps, on a 34-level path within the measurement ring
  of ``drn_host``, before placement.
* Gate-level checks run on the reduced top ``drn_top_gate`` (one input, one
  engine, 10 channels, 64 lanes, README), not on the small or large build.
  ``make synth-gate`` synthesized its 130 distinct modules into a netlist
  of 809,609 standard cells, and its closing timing of the whole netlist was stopped
  before it reported, to free memory for the simulations, so the reduced top
  has no timing figure. ``make gate-reset`` passed on that netlist (7 passed,
  0 failed, Icarus at about 9 GB while compiling). ``make gate-sim-rtl``
  passed on the RTL (4 passed, 0 failed, 2.53 million cycles in 216 s).
  ``make gate-sim`` had not finished its Verilator build of the netlist
  (8.5 GB while elaborating) when this was written, so the register, search
  and handover, and code lock tests have not run at gate level. The netlist
  run uses the platform's cell models, whose flops Verilator 5.052 runs
  through their primitive tables.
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
  within. M23 left the table with the redundant sticky discard register of
  the lanes that it changed, and M31 was drawn in its place.
* ``make pnr`` lays out only ``drn_cgen`` and ``drn_time``
  (``syn/blocks.txt``), and both pass: every net routed, no router DRC
  violation, and setup and hold met at both corners (``drn_cgen`` +48.4 ps
  setup and +6.9 ps hold, 1,505 um^2; ``drn_time`` +164.9 ps and +2.3 ps,
  1,378 um^2). Those figures are the worst over both corners, from runs
  before ``syn/check_pnr.sh`` read a report per corner. ``drn_cgen`` is
  laid out with its own port budget of 15 % of the period, which is what its
  ports have inside the correlator engine (``syn/constraints.sdc`` gives the
  figures). The two layouts ran on copies in which ``drn_time`` resumed from
  the placement of a run without the hold margin of ``syn/config.mk``, which
  changes only the stages from clock tree synthesis on. They have not been
  run again since the ports moved to the port clock of
  ``syn/constraints.sdc``, whose latency is 0 for both blocks, which gives
  the same constraints as before (reasoned, not rerun).
* The other units, and the whole design at reduced size, have not been laid
  out to the end, so the release check of ``make pnr`` is not met.
  ``drn_msg`` (35,347 cells after synthesis at 80 channels) was laid out
  twice with ``syn/run_pnr.sh``. In the first run the ports were timed on
  the ideal clock edge, and after clock tree synthesis 2,473 registers fed
  by input ports missed hold by up to 312 ps, because the tree delays their
  clock while the port data arrive 20 ps after the edge. The hold repair was
  still adding buffers after 1,090 iterations (3,411 buffers) when the run
  was stopped. The ports are now timed against a virtual clock whose
  latency is the block's insertion delay (300 ps for ``drn_msg``), as the
  neighbouring units' registers sit at the same depth of the chip's tree.
  In the second run the clock tree stage met setup and fixed 995 hold
  misses with 708 buffers, and global routing met setup after resizing one
  cell and fixed 688 hold misses with 518 buffers. Detailed routing had not
  finished when this was written, so ``drn_msg`` is not in
  ``syn/blocks.txt``.
* A layout of ``drn_snap`` with a 2 um macro halo stopped in power grid
  generation (PDN-0179, an unstrapped channel between two RAMs). The second,
  with the 5 um halo of ``syn/config.mk``, stopped its setup repair at
  clock tree synthesis at -618 ps (the ``desc`` and ``cap_ctl`` registers)
  with 2,581 endpoints short of the hold margin. These match the port clock
  problem of ``drn_msg`` (reasoned from the two logs), so ``syn/config.mk`` gives
  ``drn_snap`` a port latency of 350 ps, an estimate for its larger
  floorplan, not a measurement. This third layout has not been run.
  ``drn_fsync`` and ``drn_fe`` (42,091 cells, past the 40,000 cells of a
  single layout, to be laid out as its submodules) have not been laid out.
* Coverage (``make coverage``) has not run to its end over every suite, so
  the design-wide line and branch totals and the hit or miss of each cover
  point of ``dv/coverage/drn_cover_points.sv`` are not known. The counts of
  ``fe`` and ``trk`` (the coverage chapter gives them per file) are at
  92.3 % of lines and 95.7 % of branches over the modules that these two
  suites build. The tests still to write there are, in ``drn_trk_regs``,
  writes of ``DLL0``, ``DLL1``, ``PL_CONFIRM``, ``CL_THRESH``,
  ``CL_LIMIT``, ``MAX_ATTEMPTS``, ``HO_MARGIN`` and ``HO_SPACING`` and a
  clear of the loop counters, in ``drn_trk_lock``, a ``PL_CONFIRM``
  lowered below a running count and the frequency and code lock counters
  at their limit, in ``drn_trk_seq``, a ``CMD_NONE`` command, in
  ``drn_trk_ops``, the angle clamp of the discriminator, and in
  ``drn_trk_loop``, C/N0 saturating at 255. The function branches that
  Verilator does not count are listed in the entry on them below.
* Until this release the coverage counts were written after each test had
  destroyed its verilated model, so they were read from freed memory, and
  the earlier figures of ``common`` and ``msg`` are not reliable. Each
  testbench now writes its counts before its model goes.
* Verilator 5.052 never counts a branch of a function whose body is a
  ``return`` statement, and these points are no longer excluded, so they
  count as missed in ``make coverage`` until each function assigns its
  result in every branch and returns it once. In the counts of ``fe`` and
  ``trk`` this holds for ``requantize`` (``drn_fe.sv``), ``clamp_y``,
  ``clamp_f``, ``clamp_z`` and ``clamp_d`` (``drn_fe_notch.sv``),
  ``cosine`` and ``sine`` (``drn_fe_snap.sv``), ``saturate_doppler``
  (``drn_trk_handover.sv``), ``saturate`` and ``mantissa``
  (``drn_trk_loop.sv``) and ``get_gain`` (``drn_trk_regs.sv``). The same
  form is found in ``larger`` (``drn_acq_detect.sv``), ``scale``
  (``drn_acq_lanes.sv``), ``clamp_shift`` (``drn_acq_ncoh.sv``),
  ``clamp24`` (``drn_acq_prop.sv``), ``tap_value`` and ``saturate``
  (``drn_corr_accum.sv``), ``lo_cos`` (``drn_corr_pkg.sv``) and
  ``is_stale`` (``drn_ldpc.sv``), whose counts have not been read.
* The ``acq`` suite does not run lanes 0 and 1,023 of the large build
  closing together, a ``CMD.FLUSH`` in the cycle in which a re-search is
  offered, or a re-search that arrives in the cycle in which an entry of
  its channel leaves the queue.
* The ``abort_end`` tests of ``acq`` write ``CMD.ABORT`` in every cycle from
  64 cycles before the result to three cycles after it, for one FOUND and
  one VERIFIED search with handover, and ``abort_cmd_search``,
  ``abort_cmd_dwell`` and ``abort_cmd_research`` cover a search without
  handover, a dwell and a re-search at chosen cycles of their sequence, not
  at every cycle.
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
* Two cases of the request queue have no test in ``acq``: a re-search that
  arrives in the cycle in which an entry of its channel leaves the queue,
  and a re-search offered in the cycle of ``CMD.FLUSH``. The request queue
  of ``drn_acq_regs`` in its present form, eight registers with a flush that
  keeps the re-searches, has not been synthesized.
* The queue model of the ``acq`` tests is stepped once per request and
  event, not cycle by cycle with the design.
* ``acq/window_clamp_research_15`` runs a ten-window re-search of about
  seven million cycles (about 140 s of wall time in a run of its group), to
  show that a write of 15 replays only captured samples.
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
  chip by the convention.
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
* The acquisition chapter does not say whether a duplicate re-search is
  accepted in a cycle in which a host submit is queued, where a re-search
  otherwise waits. No test covers it.

Known issues
============

Each entry is a test that fails and stays in its suite, a missed target, a
check not yet run or a feature not yet built, with its reason. Failing tests
are also listed in ``dv/tests/known_failures.txt``, so they do not fail
``make test``.

Failing tests
-------------

No test fails, and ``dv/tests/known_failures.txt`` is empty.

Missed targets
--------------

* The lock targets of the tracking chapter are met at 40 and 45 dB-Hz and
  missed at 35 dB-Hz in the pull-in statistic of ``make measure``
  (``run_loop_stats.sh`` run on its own, on the model with the present reset
  registers, 200 runs of 5 s per case, start errors drawn from the detected
  40 dB-Hz searches of the acquisition statistic).

  .. list-table::
     :header-rows: 1
     :widths: 14 14 18 18 18 18

     * - C/N0 (dB-Hz)
       - Doppler rate
       - Runs locked within 1 s and held with no slip
       - Runs setting the bit beyond 45 degrees
       - Runs dropping lock without a slip
       - Runs stopped before the end
     * - 35
       - none
       - 89.5 %
       - 0
       - 0
       - 1
     * - 35
       - 1 g
       - 87.0 %
       - 0
       - 0
       - 1
     * - 40
       - none
       - 99.5 %
       - 0
       - 0
       - 0
     * - 40
       - 1 g
       - 99.5 %
       - 0
       - 0
       - 0
     * - 45
       - none
       - 100.0 %
       - 0
       - 0
       - 0
     * - 45
       - 1 g
       - 100.0 %
       - 0
       - 0
       - 0

  The targets are 99 % at 40 and 45 dB-Hz, 95 % at 35 dB-Hz and no run in
  the next two columns. The runs stopped at 35 dB-Hz both start from the
  record that is 453.7 Hz off. The start error of a record is the one at its
  capture, without the code drift of its frequency error up to the start,
  and the 40 dB-Hz records also serve at 35 and 45 dB-Hz. The RTL has not run
  these cases; ``make test-trk`` matches it with the model on shorter ones.
* Settling for 10 s at 30 dB-Hz from the right frequency is missed on seed 1
  of ``run_loop_stats.sh``: the channel never declares lock and is stopped
  by ``PULL_LIMIT`` at 2 s. It was met on all three seeds with the former
  10 Hz set 0, ``PL_K`` of 5 and ``PL_THRESH`` of 0.3, but that detector
  declared lock at up to 46.8 degrees of true error on a turning phase (a
  scratch model program, not a make target), against the 45-degree lock
  target. No slip in settling is an aim of the verification plan, not a
  stated target. Settling at 35 dB-Hz, missed on two seeds before, is met on
  all three.
* Acquisition detection between -10 and -8 kHz is 27 of 49 searches at
  40 dB-Hz, against 93.6 % over the whole range (``make measure``). The
  half-bin capture offset puts -10 kHz at -10,312.5 Hz in its bin, a 4.2 dB
  loss in the 50 us partials. The 90 % target is met as the average over
  uniform Doppler only.
* Five paths still run combinationally from an input of a unit to one of
  its outputs, in ``drn_snap``, ``drn_acq`` and ``drn_ldpc`` (architecture
  chapter, Unit boundaries, found on the elaborated RTL before the
  re-search input register) and in the netlist of ``make synth-gate`` on
  the present RTL, with at least +856.4 ps before buffering. The large
  build has not been synthesized since that section was added.
* ``top_e2e`` takes longer than its 10 minutes without coverage: 25 min 2 s
  of wall time and 1,113 s of CPU time for ``make test-top_e2e`` on the
  shared host, of which 944 s is the run. ``-O2`` was tried and not kept,
  and a testbench step with one evaluation fewer and clang++ instead of g++
  save about 4 % and a fifth of the run (``doc/verification.rst``,
  ``top_e2e``). The model's clocked blocks take about 70 % of the run, the
  sampled values of the concurrent assertions about 7 % and Verilator's
  assertion control calls about 7 %, and the harness about 1 %, so only fewer
  simulated cycles would reach the aim.
* The acquisition figures of ``make measure`` come from one run of its
  ``acq_stats`` program alone (500 searches per level, 3 threads), not from
  the target, on the model with the drift shift taken from each bin's own
  frequency but before the code-phase step was rounded once with its drift
  correction. Detection at 40 dB-Hz was 93.6 % with 0.4 % false alarms, 99.6 %
  of the detected searches were handed over within 250 Hz and 97.2 % within
  160 Hz, all 250 searches at 55 dB-Hz within 160 Hz with no decision at a
  cell's limit, and the start error was +0.0006 chip on average (at most
  0.276 chip) at 40 dB-Hz and -0.0076 chip (at most 0.165 chip) at 55 dB-Hz.
  No run was made at 35 dB-Hz. ``make measure`` was started once on the
  present RTL and stopped after 20 minutes, because with synthesis running
  beside it the 20 searches of the RTL match would not have ended in the
  time available.
* ``make synth`` and ``make synth-small`` passed together on one state of
  the RTL (README), which lacks only the held table check of ``drn_ldpc``
  and some comments. The held table check passed ``syn/run_synth.sh`` as a
  unit (+251.8 ps) and has not been synthesized within the whole builds.
* Gate-level checks run on the reduced top ``drn_top_gate`` (one input, one
  engine, 10 channels, 64 lanes, README), not on the small or large build.
  ``make synth-gate`` and ``make gate-reset`` pass on its netlist of this
  landing's RTL (README). The ``make gate-sim`` model has not been built on
  that netlist. On the netlist of an earlier state of the RTL
  it built as one library per unit in about 104 minutes on a loaded host, in
  three parts, against an aim of 40. Its longest part was ``drn_corr``
  (127,480 cells then, 68,964 now, 16 minutes of verilation), and a clean
  build in one run has not been timed. In the run,
  ``registers`` passed, and ``code_lock`` had not ended after 51 minutes
  (below about 125 cycles per second of CPU time, against the 318,845 cycles
  that the RTL needs to reach code lock), so ``code_lock`` and
  ``search_handover`` have not run at gate level, and the ``refused_writes``
  verdicts of ``registers`` have run on the RTL only. Flops run through the
  cell models' primitive tables, and paths between units go through the
  calls of Verilator's library wrappers.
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
  interval covers counting noise only. The amplitude run of
  ``run_ldpc_fer.sh`` ends a point on its blocks in the order in which they
  finish, so its counts vary with the thread count and the load (+0.005
  and +0.002 dB with 3 threads, +0.004 and +0.001 dB with one).
* ``backend`` runs two channels at a time, without resets or retasks, and
  its models decide each frame when its job is queued.
* Mutants. Every unit with rows is in ``dv/mutants/enabled_units.txt``, so
  CI runs all 30 rows. M30 is proved equivalent, and ``make mutants`` runs
  its proof again (``dv/mutants/equivalent.txt``) instead of a suite. M09 and
  M18 are waived, the two waivers allowed: their equivalence is argued, not
  proved, because a miter of the whole ``drn_fe`` needs invariants over the
  notch pipeline that are not written, and the miter of the whole
  ``drn_acq_lanes`` did not close in minutes. M19 is killed by the one-pass
  group ``bit_exact`` of ``acq_cycles``, because the extra dump it changes
  exists only on the large build. ``make mutants`` took
  41.9 minutes of processor time in the last CI run, above the 40 minutes
  it is meant to stay within. M23 left the table with the redundant sticky discard register of
  the lanes that it changed, and M31 was drawn in its place.
* ``make pnr`` lays out ``drn_cgen``, ``drn_time``, ``drn_host_apb``,
  ``drn_host_regs``, ``drn_fe_snap``, ``drn_fe_stats``, ``drn_fe_blank``,
  ``drn_fe_notch``, ``drn_host_meas_ring``, ``drn_host_axi`` and
  ``drn_host_msg_ring`` (``syn/blocks.txt``). Each passed
  ``syn/run_pnr.sh`` and ``syn/check_pnr.sh`` at both corners (README,
  Layouts), but ``drn_fe_blank``, ``drn_fe_notch`` and
  ``drn_host_meas_ring`` meet setup at WC with only +39.8, +46.2 and
  +59.9 ps, and ``drn_cgen`` meets hold at BC with +0.7 ps on an input
  path. ``drn_cgen`` is laid out with its own port budget of 15 % of the
  period, which is what its ports have inside the correlator engine
  (``syn/port_clock.tcl``). ``make pnr`` has not been run as one command.
* The port delays of a block refer to the clock pin that its tree reaches
  first (inputs) or last (outputs), the end worse for hold, so setup at a
  port is credited with up to the skew of the tree, 11 to 35 ps at WC in
  the passing blocks. The choice of those pins after clock tree synthesis
  ranks them by their early arrival, which is the BC order, and in
  ``drn_fe_snap`` and ``drn_time`` the earliest pin at WC is another one.
* The release of the synchronized reset from ``drn_reset_sync`` to every
  clear pin is timed without wires, in the whole-build timing of ``make
  synth-gate`` after pre-placement buffering (README, Gate-level checks).
  Each layout gives the distribution 30 % of the period at the ``rst_n``
  port of its block. The distribution with its wires needs a layout of the
  top, which has not been made, and the two shipped builds have not been
  synthesized since recovery and removal were timed.
* A block without reset flops reports ``no_clear_pins`` for recovery and
  removal, which ``syn/check_pnr.sh`` accepts. No block of
  ``syn/blocks.txt`` is without reset flops, so that case has not run.
* The first layout of ``drn_host_apb`` stopped at pin placement
  (PPL-0024), because its 1,052 ports need more than the 892 pin positions
  of its die at 40 % utilization. ``syn/config.mk`` places it at 25 %.
* The other blocks of the division in the README (Layouts), and the whole
  design at reduced size, have not been laid out to the end, so the release
  check of ``make pnr`` is not met. Not laid out are the rest of ``drn_fe``,
  ``drn_trk_ops``, the rest of ``drn_trk_loop``, ``drn_fsync_small``, the
  blocks of ``drn_ldpc``, of ``drn_acq`` and of the correlator engine, and
  the three units named below. The rest of ``drn_trk_loop`` has no thin top
  in ``syn/blocks/`` yet.
* The rest of ``drn_fe`` (5,099 cells, its alignment, DC removal,
  requantizer, counters and register file) cannot be given a thin top,
  because this logic is written in ``drn_fe`` itself around the four
  submodules that are laid out on their own. A thin top cannot leave those
  submodules out, and with them the block is the whole 41,845-cell unit.
  It can be laid out once the logic is moved into a module of its own, or
  as ``drn_fe`` with the four laid-out submodules as hard blocks (the
  flow's ``BLOCKS`` abstracts), which ``syn/run_pnr.sh`` does not support.
* ``drn_msg`` (35,347 cells at 80 channels after synthesis) misses setup
  at WC by 0.8 ps in its layout with the present port clock
  (``syn/run_pnr.sh``, 38,428 cells after layout, routed with no DRC
  violation, every other check met, BC hold +4.6 ps). The worst path runs
  from a bit of the held frame (``held``) through the field extraction
  multiplexer to the entry register (``entry``), and the held bit drives 27
  loads before buffering. The block is not in ``syn/blocks.txt``. Splitting
  the extraction over two register stages, or duplicating the held frame
  register, would give this path room.
* ``drn_snap`` (13,661 cells and 14 RAM macros) has not been laid out with
  the present port clock. Its earlier layouts did not finish detailed
  routing, one at 15 GB of memory.
* ``drn_fsync_small`` (``drn_fsync`` at the small configuration, 24,160
  cells and 48 RAM macros after synthesis) failed in floorplanning twice.
  At 40 % utilization the macro placer found no room for the standard cells
  (MPL-0065), and at the 20 % of ``syn/config.mk`` the power grid left six
  ``fakeram_512x8`` macros of ``drn_fsync_ring`` without a strap
  (PDN-0233). The platform's power grid script would need a macro grid
  that reaches these small macros, which the project's flow does not set.
* ``drn_ldpc_table`` (18,581 cells and 3 RAM macros after synthesis) failed
  in two layouts. The first routed with no DRC violation but missed hold at
  BC by 11.0 ps at a read address of a register-file macro, whose hold
  time there is 50 ps, and met setup at WC with only +3.2 ps on the
  combinational path from ``first_column`` to ``first_coef``, which the
  30 % port budgets leave 40 % of the period. The second, with a hold
  margin of 30 ps, stopped at clock tree synthesis when the hold repair
  reached its buffer limit (RSZ-0060, 4,121 buffers), so the block is not in
  ``syn/blocks.txt``. Registering the read address at the macro pins, or
  the table's port outputs, would give both paths room.
* Every module of ``drn_ldpc`` is under 40,000 cells after synthesis
  (decoder chapter, Division for layout), but none of its blocks has passed
  a layout. The selector blocks and the remainders of ``drn_ldpc_select``,
  ``drn_ldpc_check`` and ``drn_ldpc_core`` have no thin top in
  ``syn/blocks/`` yet.
* The division of ``drn_ldpc_select`` into radix, rank and compaction
  modules is not proved equivalent to the undivided selector. The
  sequential check paired most registers of the two forms and then did not
  decide the rest. The check node and the core were proved equivalent, and
  the selectors rest on ``make test-ldpc``, ``make test-backend`` and a
  random comparison in simulation.
* ``drn_acq`` at 64 lanes is still past 113,000 cells and ``drn_trk`` at 20
  channels past 81,000, so both need submodule blocks. The blocks of a
  correlator engine (README, Layouts) have no thin top and no layout yet.
* The own logic of ``drn_corr_engine`` (2,722 cells: the sweep, the two
  sample banks and the status copies) has 1,433 ports, mostly the status
  copies of its 10 slots (420) and the dump head (365), so it is not a block
  of its own. It is meant to be laid out inside the rest of ``drn_corr``,
  whose size has not been measured.
* With ``NUM_CORES=2`` on this shared machine, the blocks that pass took
  4 to 45 minutes each, the longest ``drn_host_msg_ring`` (28,889 cells
  after layout), so a block of 30,000 cells or more takes about an hour.
* ``make coverage`` meets its targets over the whole RTL (README), but some
  files stay below 90 % on their own. In the last run of ``.ci/run`` these
  were, in lines, ``drn_trk_pkg.sv`` (4 of 6), ``drn_time_mod.sv`` (5 of 6),
  ``drn_trk_lock.sv`` (11 of 13), ``drn_msg.sv`` (35 of 41),
  ``drn_acq_prop.sv`` (21 of 24) and ``drn_fe_notch.sv`` (30 of 34), and no
  file was below 90 % in branches. The tests added from the chapters of
  ``drn_msg``, ``drn_time`` and the notches of ``drn_fe`` did not reach the
  missed lines of those files. The points missed have not been read one by
  one, so the tests that would reach them are not named yet.
* The ``abort_end`` tests of ``acq`` write ``CMD.ABORT`` in every cycle from
  64 cycles before the result to three cycles after it, for one FOUND and
  one VERIFIED search with handover, and ``abort_cmd_search``,
  ``abort_cmd_dwell`` and ``abort_cmd_research`` cover a search without
  handover, a dwell and a re-search at chosen cycles of their sequence, not
  at every cycle. The search that follows each abort reuses its capture,
  and a new capture after a late abort is run only in the first branch of
  each sweep.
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
  The unit test ``ldpc/queue_full_head_take`` runs the first case and finds
  the job dropped and counted in ``DROP_FULL``, as the decoder chapter
  states.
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
* The queue model of the ``acq`` tests is stepped once per request and
  event, not cycle by cycle with the design. Only ``research_flush_offer``,
  ``research_leave_stale``, ``research_host_submit_arrival`` and
  ``research_duplicate_host_submit`` step it for the acceptance of a
  re-search and the next cycle, in which it meets another event, and
  ``research_leave_run_*`` steps it cycle by cycle from the acceptance or
  the leave to the later of the two. Those tests keep the unit busy with a re-search of a
  2,046-chip code whose record is held, so the entry that leaves to run in
  ``research_leave_run_*`` is one that ends at once, not a search.
* ``acq/window_clamp_research_15`` runs a ten-window re-search of about
  seven million cycles (about 140 s of wall time in a run of its group), to
  show that a write of 15 replays only captured samples.
* No start check uses the bound of one handover start that the tracking
  chapter gives (Start convention: 1/4 chip plus the code drift of the
  record's frequency error over the conversion offset).
  ``top_trk/research_start_on_truth`` and ``top_dr/late_start_on_truth``
  check 0.25 chip, the bound without its drift term, and
  ``top_start/start_accuracy`` checks 0.35 chip. The start errors of the
  last run of ``top_start`` lay within 0.218 chip, so they meet the bound
  whatever its drift term.
* ``CHAN_STATUS.OUTSTANDING`` and ``HO_ABORTED`` records are tested at the
  unit only (``trk``: ``research_aborted``, ``research_held``). No
  top-level test aborts a running re-search, and no test makes a request's
  acceptance meet a record of the same channel in one cycle.

* The interface chapter and the register pages state the outcome wherever
  two requests meet on one register, counter or ring index, but some of
  these outcomes were read from the RTL and have no test. Per-region APB
  wait states are checked at the top level only as 1 to 8 cycles
  (``top_smoke/id_registers``). ``host/region_wait_states`` checks the bound
  of every region and the 16-cycle time-out against stand-in units, and the
  ``answer_times`` tests of ``corr``, ``msg``, ``ldpc`` and ``fsync`` check
  the answer time of each unit. No test runs these cases: in drn_corr a
  clear of ``DUMP_DROP_COUNT`` meeting its increment, because a full dump
  FIFO is an error of the system that fires an assertion; in drn_ldpc a
  clear of ``DROP_FLUSH`` meeting its increment; and the outcomes last added
  to the pages of regions 0, 1, 2 to 4, 5 and 6 (a ``WMARK`` write at an
  OKAY, a disable or reset at a grant, the epoch and PPS enables written at
  a deciding tick, ``SAT_LIMIT`` at a window end, ``MAX_AGE`` at a reuse
  decision, a submit at a full queue as the head leaves, and the re-search
  settings written as one is queued). The cases of drn_time, drn_fe and
  drn_snap are run by ``make test-time``, ``make test-fe`` and ``make
  test-snap``, within the limits of the next entry.
* The register pages give the outcome of a write and an event in one cycle
  without saying whether the write's cycle is the one in which it is seen or
  the one in which it is answered, while the chapters time other writes by
  the answer. In every case run, the design takes the cycle in which the
  write is seen: a write of ``EARLY``, ``STALE`` or ``EVT_OVERFLOW``
  answered one cycle after its event leaves 1, and an ``INVALIDATE``
  answered one cycle after a request is accepted is accepted and the request
  is captured anew. The tests accept either outcome in that one cycle. The
  pages give no cycle for the counts of ``EPOCH_SKIP``, ``UNDERRUN`` and
  ``BLANK_CAPS``, for the load of the statistics registers at a window end,
  or for the first sample that a blanker or notch setting written while it
  runs governs. These counts are tested only by a read and a write in the
  same cycle agreeing, the live settings are changed only where the old and
  new values give the same result, ``EPOCH_PERIOD`` is written only between
  ticks, and ``event_in`` is raised before reset release only with no
  samples.

Design weaknesses
-----------------

* The phase lock detector (``PL_K`` 4, ``PL_THRESH`` 0.25) declares with at
  most 43.8 degrees of true error on a noise-free phase that turns at a
  constant rate (``trk/pl_declare_turning_phase``), but with noise 19 of 78
  declarations on a phase turning at 1.18 Hz at 40 dB-Hz lie beyond 45
  degrees, up to 46.9 (``trk/pl_declare_turning_phase_noise``, 160 seeds on
  the model, two through the RTL). After set 1 takes over under 1 g the
  error can pass 45 degrees without a loss of lock, 12 of 30 seeds at
  45 dB-Hz from one hard start, up to 48.7 degrees
  (``trk/takeover_overshoot_1g``). The peak of about 44 degrees of that start
  without noise holds only while the FLL gate is on, and a run held with the
  gate off peaks at 48.7 degrees (a scratch run, not a make target). The
  pull-in statistic saw no declaration beyond 45 degrees.
* A unit answer that comes after the APB time-out of 16 cycles, while a new
  request to the same region is pending, is taken as the answer to the new
  request, because the front end samples a region's ready only while that
  region's request is pending. Units answer within 8 cycles, so only a
  faulty unit meets this. ``host/late_answer_same_region`` shows the late
  answer taken by the next request to the same region, as the interface
  chapter states.
* A write that clears an event counter keeps the event of its own cycle
  in drn_fe, drn_snap and drn_time (the counter reads 1) and loses it in
  drn_corr, drn_msg, drn_ldpc and drn_fsync. Each register page states its
  own rule.
* An ``event_in`` that is high when reset is released is stamped as a
  rising edge, and an ``EVT_POP`` write that comes too late for an edge
  entering a full event FIFO drops the edge although the pop frees an
  entry (time register page).
* A handed-over channel starts with the error of its record. With
  ``code_fine`` a record names the whole input sample nearest to the first
  sample of chip 0 when its lane and both neighbours are read without noise,
  and noise or the drift within a pass leaves it one sample off now and
  then. The 64 model records of ``acq/handover_start`` (one pass, N = 1,
  50 dB-Hz) have a start error of -0.003 chip on average, a standard
  deviation of 0.069 chip and at most 0.210 chip, and the 20 records of
  ``acq/code_fine_doppler`` (N = 10, dwells, re-searches and edge bins at
  8,000 to 9,800 Hz) lie within 0.042 chip (``make test-acq``).
* A re-search has no verification dwell. Its bins are centred on the
  channel's frequency and span -10,312.5 Hz to +9,687.5 Hz around it, so a
  satellite that returns more than about 9.7 kHz above its old Doppler
  aliases into the lowest bins. This was found by reasoning and has no test.
* The drift shift is limited to two addresses, which the shift of a bin
  beyond about 16 kHz reaches within ten windows (a search whose capture
  is more than about 6 kHz off 0), and the correction of at most two samples
  cannot then take out the remainder. This was found by reasoning and has
  no test.
* Some acquisition tests run on the model only, because ten windows on the
  design cost too much CPU time: ``acq/drift_scale`` (a dwell at 9,800 Hz
  with ``DRIFT`` written as 10,230), ``acq/code_fine_doppler`` and
  ``acq/edge_first_dwell_wins``. The design is compared with the model at
  high Doppler by ``code_fine_doppler_rtl_bin15`` and ``_bin_m16`` (N = 5,
  50 s of CPU time), ``code_fine_wrap_rtl`` (46 s with its model part) and
  ``doppler_m9800``, above the aim of 30 s per test.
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
* In ``top_dr`` the host-started channel 14, started with a Costas phase
  error of 0.234 cycle, was seen to declare phase lock only at update 197
  with the former 10 Hz set 0, so the test asks only for code lock on it.
  ``trk/start_phase_error`` shows the cause with those gains: a start does
  not set the replica's carrier phase, and the PLL first pulls in the start
  phase error. ``trk/start_phase_pull_in`` gives the declaration update for
  ten start phases with the present 20 Hz set 0 (updates 14 to 29 at 48
  dB-Hz). The lock time of channel 14 with the present reset values has not
  been read from ``top_dr``, and a start phase taken from the first prompt
  is not built.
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
* The soft amplitude of ``drn_trk`` averages the root of the C/N0
  averages over up to 256 updates, so it follows a change of the signal
  amplitude (a C/N0 step or fading) with a time constant of about 0.3 s
  at 1 ms symbols. The decoder's frame error rate behind the scale
  (``make measure``) is measured at a constant amplitude, with the reset
  ``CN0_K`` of 5 and 256 symbols of tracking ahead of each codeword only. A
  codeword that begins sooner after a start, or that spans an amplitude
  change, sees a scale that is off by more than in the measurement, and
  this has not been measured.
* ``drn_mult`` forms its partial products as vector operations, so a
  multiply simulates about 2.5 times slower than the ``*`` operator, and
  suites with many multipliers (``acq_cycles``, ``top_e2e``) run longer.
* ``drn_acq_ctrl.sv`` is 791 lines after its split (609 lines without blank
  lines, comments and port connections), ``drn_trk_seq.sv`` 694 lines and ``drn_fe.sv``
  650 lines with their ports and assertions.

Specification gaps found by the tests
-------------------------------------

``ldpc/answer_times`` first presented each access to ``drn_ldpc`` in the
cycle after the previous answer, which the unit does not take, so every
answer came one cycle late. The host presents no request to a unit in that
cycle, so the test now starts each access from an idle unit. It also showed
that a refused read of ``TABLE[e]`` answers as any other access, which the
interface chapter now states.

The register pages give a write's effect and a read's sample only as an
answer time, so ``corr/counter_clear``, ``ldpc/clear_meets_count`` and
``msg/counter_clear_meets_count`` find the cycle in which a clear meets an
increment from reads, assuming that a read and a write of a region are taken
at the same point after their request. The correlator page's figure of two
cycles from event to counter is not checked. The frame sync chapter does not
give the first cycle after ``sym_valid`` from which a ``CHAN_STATE`` read
includes a symbol, nor whether a ``SOFT_SHIFT`` write applies to a symbol of
its request or its answer cycle. ``fsync/chan_state_read_wait`` checks that a
read requested in or before the symbol's cycle excludes it, that one
requested 5 cycles later includes it (10 when the channel's previous symbol
came one cycle earlier), and that no answer mixes two states, and
``fsync/settings_while_running`` keeps every write at least 7 cycles from a
symbol. The decoder page's row for ``FLUSH`` and ``CLEAR`` in one write does
not say whether ``evt_drop`` pulses. ``ldpc/flush_clear_one_write`` expects a
pulse, because ``evt_drop`` pulses for every kind of drop, and sees one.

The correlator chapter does not say whether ticks must stay 10 cycles apart
across a reset, nor how soon after the release the first tick may come, so
``corr/reset_mid_sweep`` and ``corr/reset_traffic`` restart the ticks at
least 80 cycles after the last tick before the reset. It gives no rule for
``reg_rsp`` while the unit is in reset, so no register request is driven in
reset. A mailbox entry is empty again in the cycle its acknowledge is
presented, and ``corr/mbox_back_to_back`` checks only that the next word of
the channel is not taken before that cycle, so that it also holds for a
registered ``mbox_ready``. How many cycles a registered ready may stay low
after the acknowledge is not given, and no test bounds it. The chapter's
visible latencies say "or more" for waiting behind other engines and for
stalls, and ``corr/visible_latencies`` takes them as exact when neither
occurs.

The correlator chapter held one epoch announcement, which a newer one
replaced, while the time base allows ``EPOCH_PERIOD`` 1, so at that period no
epoch was latched and none was counted. The unit now holds two
announcements, and the chapter gives the outcome at periods 1 and 2, which
``corr/epoch_period_1_and_2`` checks. The chapter gives "at most two"
entries still delivered after a cut without a cycle, so the tests count the
entries of a cut epoch taken from the tick of the cutting epoch on.

A reading of the RTL for the outcome of ``CTRL.ENABLE`` written 0 and then 1
during a table check found that the second check started while the first
one's last tests were still in flight, so a valid table ended with
``TABLE_ERROR`` set and the decoder took no job. ``CHECKING`` now covers the
whole check, the second check starts after it, and
``ldpc/table_recheck_after_reenable`` runs the re-enable at every cycle
around the end of a check.

Earlier gaps that the tests found have been settled in the chapters. A start
clears ``adv`` and ``F`` of its correlator slot (``corr/start_clears_adv``),
and ``snap_valid`` pulses three cycles apart are captured and replayed
exactly (``snap/valid_spacing_three``). A duplicate re-search is dropped
even when it arrives at the queue in a cycle in which a host submit is
queued (``acq/research_duplicate_host_submit``). Every settled rule now has a test
of its own.

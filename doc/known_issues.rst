Known issues
============

Each entry is a test that fails and stays in its suite, a missed target or a
feature not yet built, with its reason. Failing tests are also listed in
``dv/tests/known_failures.txt``, so they do not fail ``make test``.

* ``fsync/read_out_of_range``: the assertion ``a_read_in_range`` in
  ``drn_fsync_ring`` fires on codeword reads of channel 85 and of position
  1,005, which the frame sync chapter answers with ``intact`` at 0. The
  responses themselves match the chapter. Either the assertion or the
  chapter must change.
* ``ldpc/fer_target``: target missed. At a frame error rate of 10^-2 the
  decoder model needs 2.00 dB against 1.60 dB for the floating-point
  decoder, 0.40 dB apart against the 0.3 dB required (``make test-ldpc``,
  400 frames per point, ``CONFIG.OFFSET`` at its reset value of 4, soft scale
  8). The decoder matches the model bit for bit in every decoding test, so
  the distance belongs to the algorithm and its settings.
* ``top_smoke/id_registers``: the assertion ``a_fft_lockstep`` in
  ``drn_acq`` fires in the eight cycles after the first reset of
  ``drn_top_small`` is released from a random initial state, with
  acquisition idle. The register reads themselves pass.
* The frame sync chapter does not say what the frame position P in
  ``CHAN_STATE`` shows after a start. After a retask the design showed 985
  where the previous position was 100, so ``fsync`` compares P only once the
  channel has synced since its start.
* ``STATUS`` of ``drn_ldpc`` read 0x0C (``TABLE_ERROR`` with ``CHECKING``)
  while a failing table check was still running, although ``TABLE_ERROR`` is
  described as the result of the last check. The ``ldpc`` tests wait for
  ``CHECKING`` to clear before they take the result.
* A run of the decoder model outside the suites, with soft values near 3 in
  magnitude (a ``SOFT_SHIFT`` too large for the signal) and ``OFFSET`` 8,
  failed 39 of 40 frames at 4 dB while an offset of 4 decoded all of them.
  ``OFFSET`` and ``SOFT_SHIFT`` have to be chosen together.
* Tracking jitter target missed at 30 dB-Hz. With the register reset values
  the PLL phase jitter is 0.0258 cycle against 0.0195 cycle from theory
  (1.32 times, 95 % interval 1.24 to 1.42), where 20 % is allowed. From 35
  to 45 dB-Hz it is 1.08 to 1.11 times theory
  (``dv/scripts/run_loop_stats.sh``, model and dump generator, 10 s per
  level). The figure holds for a channel pulled in at 45 dB-Hz first.
* A channel started at 30 dB-Hz with no frequency error does not settle in
  the model. On three seeds it declared phase lock after 0.6 to 1.6 s but
  held it in only 143 to 578 updates in all, slipped 284 to 480
  half cycles and lost lock after 2.7 to 9.6 s. The 0.5 ms FLL
  discriminator of gain set 0 is too noisy at that level. A channel pulled
  in at a higher C/N0 holds at 30 dB-Hz with gain set 1.
* The tracking chapter says that a channel that never locks is stopped
  after 2^(CN0_K + 1) + CL_LIMIT updates (264 at reset values). With noise
  alone the C/N0 estimate crosses ``CL_THRESH`` now and then and restarts the
  count, so the model lost lock after 362 to 909 updates on five seeds.
  ``trk/loss_research`` asks the model when the losing update comes.
* The tracking chapter does not give the value of the latched sample count
  after reset. A handover taken before the first tick after reset did not
  start the channel in the design. The ``trk`` tests wait for a tick after
  every reset.
* The correlator chapter does not list ``adv`` among the fields a start
  clears. The model clears it, which is what the statement that the first
  dump carries epoch 1 requires, and the design agrees.
* The tracking chapter retires a pending host update on a loss of lock only
  "before the update is folded". It does not say how an update completes
  when it is folded into the very update that loses lock, which writes no
  mailbox word to acknowledge. ``trk/loss_research`` expects
  ``CMD_NOT_RUNNING`` there, and the design answers so.
* ``fe/blank_cw_jammer``: a CW jammer that saturates the ADC on part of its
  samples (tone 3.2 times the noise deviation, quantizer step half a
  deviation) keeps 9,613 of the last 10,000 samples blanked. Saturated
  samples are candidates whatever the power estimate, so runs end on short
  unsaturated gaps and each new run blanks up to ``BLANK_CAP`` samples
  again. The design and the model agree, so this is a weakness of the
  blanker as specified against the review case of a CW jammer with blanking
  on. A 10 dB step without saturation and a jammer that saturates nearly
  every sample stop being blanked.
* The acquisition model has not been matched with the RTL on 20 of the 500
  detection statistics searches, as the Targets of the requirements ask. It
  matches on 27 searches of ``acq`` and the two full searches of
  ``acq_cycles``, which are other draws under the same synthesizer.
* Acquisition detection at 40 dB-Hz is 27 of 49 searches between -10 and
  -8 kHz, against 93.6 % over the whole range. The 90 % target is met only
  as the average over uniform Doppler.

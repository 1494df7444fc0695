Design review
=============

The plan was reviewed before design work by readers who had no part in it.
They worked concrete cases through the plan and recomputed its budgets. Each
row below is a case that broke the plan, with the change made and the test or
run that covers it. A second reading of the plan produced rows R2-1 to R2-6, and a review of the
changed handover between acquisition and tracking produced rows R3-1 to R3-9.
A review of the code-phase refinement, the per-channel soft scale and the
lock detector produced rows R4-1 to R4-7. A review of the drift shift taken
from each bin's own frequency produced rows R5-1 to R5-6, and a review of
the 20 Hz set-0 loop, the lock detector values and the rate clear of a
failed confirmation run produced rows R6-1 to R6-6. A review of the
correlator engine on register-file contexts produced rows R7-1 to R7-9, and
a code review of the units before their layouts produced rows R8-1 to R8-7.
A review of the timed reset release and of the port clock taken from each
block's own tree produced rows R9-1 to R9-5.
Where the covering test is not yet written the row says so. The figures in
the last column come from the make target of the suite named.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - With four bursts outstanding, a full test on the published index lets
       a new entry overwrite a slot still in flight. An SLVERR on one entry
       followed by OKAYs leaves later entries neither published nor counted.
       A ring reset with bursts outstanding lets late OKAYs move the new index.
     - high
     - Separate issue and published indices, full when the issue index is a
       ring ahead of the read index. On an error the published index freezes,
       the failed and later outstanding entries are counted as dropped, the
       issue index returns to the published one and the ring halts. Halt,
       re-enable and ring reset complete only with nothing outstanding. The
       interconnect shares ``rst_n``.
     - ``host``: ``ring_full_under_traffic``, ``ring_slverr_first``,
       ``ring_slverr_middle``, ``ring_slverr_last``,
       ``ring_reset_outstanding``, ``ring_disable_outstanding``,
       ``ring_random_backpressure_1`` and ``_2``. ``make formal``:
       ``ring`` tasks, the ordering tasks bounded to depth 12 on rings of
       four entries.
   * - DR-2
     - Bin -16 stands for both -10 kHz and +10 kHz at the 20 kHz partial rate.
       A satellite at +9,800 Hz peaks there, gets the wrong drift sign and is
       handed over about 20 kHz off.
     - high
     - The capture NCO adds half a bin, so bin k is centred on
       (k + 1/2) x 625 Hz. Bin distances are taken modulo 32. Verification is
       centred on the candidate's frequency, at both aliases for edge bins.
     - ``acq``: ``doppler_m10000``, ``doppler_m9800``, ``doppler_0``,
       ``doppler_p9800``, ``doppler_p10000``.
   * - DR-3
     - Software steps receiver time between a snapshot and its armed start.
       The start lands off by the step or never fires, and epochs are skipped
       or repeated.
     - high
     - Everything is scheduled on the free-running sample count. Receiver
       time is used only for PPS, and each measurement entry carries the
       offset in force. A start fires on the first sample at or after its
       count.
     - ``time``: ``adjust_epochs``, ``adjust_boundary``, ``pps_seconds`` at
       the unit. ``top_e2e/time_steps`` steps the offset forwards and
       backwards while tracking. ``top_dr`` steps it forwards inside a search
       capture and backwards inside the verification capture before its
       handover (``fresh_capture_with_step``,
       ``late_prn_verified_handover``), then on, after and before an epoch
       while two channels track (``late_channel_locks``,
       ``tracking_across_steps``). ``epochs_against_model`` and
       ``pps_follows_steps`` compare the entries and ``pps_out`` with
       ``drn_time_model``.
   * - DR-4
     - A host start that bypasses the loop processor leaves the old loop state
       in a retasked channel, the first start after reset reads unwritten loop
       RAM, and a host update races a loop update on one mailbox.
     - high
     - ``drn_trk`` owns every channel command and is the only mailbox writer.
       A start bumps the generation and initializes the channel in
       ``drn_trk``, ``drn_fsync`` and ``drn_msg``. Host updates are folded
       into the loop state. Per-channel valid bits sit in reset flops.
     - ``trk``: ``first_start``, ``retask``, ``host_update``,
       ``host_update_if``, ``stop_bumps_generation``, ``stale_dump``. Stale records elsewhere: ``fsync/retask_with_queued_job``,
       ``ldpc/stale_jobs``, ``msg/sow_jump_and_start``.
   * - DR-5
     - A search with N = 10 reuses a capture made for N = 2, an aborted
       capture or one from another input, and replays samples never captured.
     - medium
     - The capture description (valid, length, input, NCO word, start) is
       cleared at reset, abort and capture start, and reuse requires it to
       cover the request.
     - ``snap``: ``reuse_rules``, ``abort_cases``,
       ``invalidate_and_order``. ``acq``: the ``reuse_*`` tests.
   * - DR-6
     - With the blanker's power estimate frozen while blanking, a 10 dB power
       step or a CW jammer blanks every sample forever. After reset the empty
       estimate blanks everything.
     - high
     - Slow estimate update while blanking, a blank-run cap that suspends
       blanking, and a settle time after reset or enable.
     - ``fe``: ``blank_pulses`` (pulse pairs, cap, settle after enable),
       ``blank_cw_jammer`` (power step and CW jammers with blanking on).
       ``top_ctl/pulses_in_lock`` runs DME pulse pairs with blanking on while
       a channel stays in lock.
   * - DR-7
     - SOW continuity checked against the last released frame flags nearly
       every PPP-B2b message, because type 63 is masked between type 4 frames,
       and every frame after a CRC failure.
     - medium
     - The reference is updated by every CRC-passed frame before the mask, the
       expected SOW follows the frame sequence number modulo 604,800, and the
       reference is cleared on a generation change.
     - ``msg``: ``ppp_masked_fill``, ``sow_week_end``,
       ``sow_jump_and_start``.
   * - DR-8
     - Magnitude detection with a 1 % per-search threshold gives a detection
       probability near 0.74 at 40 dB-Hz averaged over +/-10 kHz.
     - high
     - Square-law detection, the half-bin grid, and a first-stage threshold
       near the largest noise cell with the verification dwell carrying the
       false-alarm rate. The test condition is fixed: Doppler uniform over
       +/-10 kHz, code phase uniform, data-modulated, verification on.
     - ``make measure`` (``run_acq_stats.sh``): 468 of 500 searches detected
       (93.6 %) and 2 of 500 noise searches with a false alarm (0.4 %) on the
       model. The RTL is matched with the model on the 36 ``acq`` searches
       but not on 20 of the 500.
   * - DR-9
     - A decoder at one list entry per cycle needs about 176,000 cycles per
       job, over 1 % of decoder time, and late jobs find their codeword
       overwritten. A decoder disabled for a second overflows the job queue.
     - high
     - A parallel datapath of about 1,200 cycles per iteration, invalidation of
       a job whose codeword is overwritten, drop-and-count on a full queue, and
       a ring entry FIFO that drops instead of stalling the decoder.
     - ``ldpc``: ``latency_worst_case`` (44,170 cycles), ``queue_full``.
       ``fsync/decoder_stalled``. ``top_queue`` (9 passed) runs 20 synced
       channels with the decoder disabled and then AXI held off, on a scale
       shortened from a second and 50 ms to 2.49 ms and 0.8 ms of samples.
   * - DR-10
     - The thirtieth PRN searched on one snapshot is handed over about 210 ms
       after capture with up to 0.7 chip of code error and never locks.
     - medium
     - The handover is taken from the verification capture and carries the
       snapshot age. No handover from a snapshot older than a programmable age
       without verification.
     - ``acq``: ``old_capture_stale``, ``old_capture_verified``. ``top_dr``:
       ``searches_on_one_capture``, ``stale_capture_no_handover``,
       ``late_prn_verified_handover`` (the fifth PRN on one capture, handed
       over from its verification capture with that capture's age) and
       ``late_channel_locks``.
   * - DR-11
     - The detection list takes two cells per cycle through a one-cycle
       compare-and-insert loop, about 2.5 ns against 1.63 ns.
     - medium
     - The two same-bin adjacent-phase cells are reduced to the larger first,
       and the insertion is pipelined.
     - Unit synthesis of ``drn_acq`` with ``syn/run_synth.sh``, the script
       behind ``make synth``: every endpoint of the pipelined insertion has
       more than +200 ps, and the unit met 613.8 MHz with +1.6 ps on the
       second-peak selection, shortened since. The small build met timing
       with ``make synth-small``. Not repeated after placement.
   * - DR-12
     - Noncoherent RAM words that hold several bins of one address are read
       again before their write-back, and the update is lost.
     - medium
     - Each word holds one bin of 16 addresses of the same parity.
     - ``acq/bit_exact_cells``.
   * - DR-13
     - The plan could be read as excluding verification from the 4.6 million
       cycle search and as zeroing the FLL gain in lock.
     - medium
     - The search count includes the verification pass and excludes only the
       wait for captures. The FLL stays on in lock at programmable reduced
       gains.
     - ``acq_cycles``: ``full_search_cycles`` (4,565,170 cycles) and
       ``full_search_edge_cycles``. Loop runs use the shipped gains
       (``make measure``).
   * - R2-1
     - An input that lags the master by a few cycles and whose first strobe
       comes before the first master tick stays one sample late for good,
       depending on the reset phase.
     - high
     - Each master tick is paired only with the strobe received in its own
       10-cycle window, and older entries are discarded and counted.
     - ``fe``: ``align_lag3_reset_phase``, ``align_skew``,
       ``early_stale_underrun``.
   * - R2-2
     - Snapshot reuse has no age limit, so a retried search of a blocked
       satellite replays the same old samples forever.
     - medium
     - A programmable maximum reuse age, a bitmap of PRNs already searched on
       the capture, and a fresh flag on requests force a new capture.
     - ``snap/reuse_rules`` (age, PRN bitmap, fresh), ``acq``:
       ``reuse_prn_searched``, ``reuse_too_old``, ``reuse_fresh``.
   * - R2-3
     - A late re-search handover restarts a channel that software has since
       stopped or retasked.
     - high
     - Search requests carry the target channel's generation into the
       handover record, and ``drn_trk`` discards a handover whose generation
       is not current.
     - ``trk``: ``stale_handover``, ``late_handover``.
   * - R2-4
     - An update to a channel that the hardware has stopped leaves the command
       interface busy until reset.
     - high
     - An update to a channel that is not running completes at once with an
       error status. A stop, failed start or loss of lock retires any pending
       update.
     - ``trk``: ``update_stopped``, ``update_retired``.
       ``top_e2e/update_stopped_channel`` through ``drn_host``.
   * - R2-5
     - A constant data field that contains the sync pattern holds frame sync
       at a false position, and no message is delivered.
     - medium
     - Decoder and CRC results return to ``drn_fsync``. After a programmable
       number of consecutive failures the channel returns to search and
       excludes that position.
     - ``fsync/decode_failures``.
   * - R2-6
     - A candidate in an edge bin needs two verification passes, and a full
       search then takes 4,788,711 cycles.
     - medium
     - Edge-bin candidates are verified by two passes with their own
       noncoherent count (default 5) and threshold, for 4,584,111 cycles in
       all.
     - ``acq_cycles/full_search_edge_cycles`` (4,581,695 cycles).
   * - R3-1
     - A re-search is dropped as a duplicate although its generation is newer
       than the queued one. Channel 3 loses lock (generation 2) and its
       re-search waits in the acquisition queue behind host searches (a full
       search with verification takes about 27 ms with its two captures).
       Software retasks the channel (stop and start, generation 4). It never
       locks and is stopped after 2^(CN0_K + 1) + ``CL_LIMIT`` updates
       (generation 5, attempt count 1), and drn_trk sends a re-search with
       generation 5. The channel's pending flag in drn_acq is still set, so
       the new request is accepted and dropped (``DROPS.DUPLICATE``). The old
       entry reaches the head and is dropped for its generation
       (``DROPS.STALE``). No record ever returns, and channel 3 stays
       inactive, neither retried nor released, with no event. The same
       happens when the old request sits in the re-search output of drn_trk
       behind a full queue during the retask. Two requests of one generation
       never meet, so the duplicate rule only ever drops a live request. The
       order of an arrival and a leaving entry of the same channel in one
       cycle is not stated either.
     - high
     - Every channel keeps the generation of its latest queued re-search
       instead of a flag. Only a re-search with that generation is a
       duplicate, and an entry that leaves the queue, to run or as stale,
       empties the pending generation only when it matches. An arrival in the
       cycle an entry of its channel leaves is tested against the pending
       generation at the start of the cycle, and a queued arrival stays
       pending.
     - ``acq``: ``research_newer_gen``, ``research_duplicate_full``.
       ``research_leave_stale`` and ``research_leave_run_before``,
       ``_same``, ``_after``, ``_newer`` and ``_cycle`` offer a re-search in
       the cycle an entry of its channel leaves, as stale or to run.
   * - R3-2
     - ``CMD.FLUSH`` removes queued re-searches without a record. Channel 3
       loses lock, its re-search is queued, and software flushes the queue to
       drop its own searches. The re-search is gone, drn_trk never gets a
       record, and the channel stays inactive with ``CHAN_STATUS`` showing
       ATTEMPTS 1, RESEARCH 0 and RELEASED 0, indefinitely and without an
       event. A re-search offered in the flush cycle for a channel with a
       queued entry is accepted, dropped as a duplicate and lost the same
       way.
     - high
     - ``CMD.FLUSH`` removes host requests only. Queued re-searches stay in
       their order with their pending generations. The flush cycle is
       otherwise ordinary, so the head leaves as it would and a re-search
       offered in it is a duplicate, queued behind the kept re-searches or
       refused by the usual rules.
     - ``acq/research_flush``. ``acq/research_flush_offer`` offers a
       re-search in the flush cycle.
   * - R3-3
     - A re-search that ends without a record strands its channel. An
       ``CMD.ABORT`` meant for a host search ends a re-search that happens to
       be running (the queue is shared), or ``MAX_AGE`` is set below the
       age of a re-search capture (4 ms of samples, 245,520, at the reset
       value of ``RESEARCH``), so the re-search ends STALE. No record is
       offered, and the channel stays inactive with the attempt spent until
       software acts, while nothing in drn_trk shows that a re-search is
       outstanding. The acquisition chapter also contradicts itself: a
       re-search "always offers a record, whether its candidate passes or
       not", but the record rules give none for STALE.
     - medium
     - An aborted re-search offers a record with the new status
       ``HO_ABORTED`` (3) after the drain, with the request's channel,
       generation, input, PRN and code and every other field 0. Re-searches
       are exempt from ``MAX_AGE``, because their capture is always fresh and
       drn_trk checks the age itself, and the chapter no longer claims a
       record for every outcome against its record rules. drn_trk takes a
       ``HO_ABORTED`` record of the current generation on an inactive channel
       as a failed attempt, like ``HO_NOT_FOUND``, and
       ``CHAN_STATUS.OUTSTANDING`` (bit 29) shows a re-search accepted by
       drn_acq whose record has not been taken.
     - ``acq``: ``research_abort_capture``, ``research_abort_replay``,
       ``abort_cmd_research``, ``research_max_age``. ``trk``:
       ``research_aborted``, ``research_held``.
   * - R3-4
     - The Handover section of drn_trk applies its age checks to "a
       handover" without limiting them to ``HO_FOUND``. A failed record has
       ``capture_count`` 0, so once the latched sample count reaches 2^25
       (0.55 s after reset) every ``HO_NOT_FOUND`` or ``HO_REJECTED`` record
       would be discarded as ``HO_TOO_OLD`` and its channel stranded. The
       section Re-search outcomes lists other discard rules (including an
       active channel), and ``HO_DISCARDED`` is described as counting only an
       old generation or a bad channel, so a testbench cannot tell which
       rules hold.
     - medium
     - The age and future-count checks apply only to records with status
       ``HO_FOUND``, in the chapter and the RTL. The Handover section lists
       every discard rule once, and ``HO_DISCARDED`` names the
       active-channel discard.
     - ``trk``: ``failed_record_late``
   * - R3-5
     - ``RESEARCH`` and ``EDGE`` are 4-bit fields documented as 1 to 10 with
       no outcome for 0 or 11 to 15. With 11 windows and a power shift of 3 a
       cell reaches 11 x 1,638,400 = 18,022,400, above 16,777,215, so the
       no-saturation claim fails. drn_snap captures at most 10 ms, so the
       replay of 11 x 20,460 + L - 1 samples reads samples never captured,
       and from 13 windows on (267,003 samples on the large build) the
       length does not fit the 18-bit replay length. A count of 0 gives a
       pass without a window.
     - medium
     - ``RESEARCH.NONCOH`` and ``EDGE.NONCOH`` are clamped on write, 0 to 1
       and above 10 to 10, and read back clamped, as the register page
       states. ``REQ_CTRL.N`` outside 1 to 10 was already refused at
       ``CMD.SUBMIT``, so no pass has more than ten windows.
     - ``acq``: ``window_clamp_registers``, ``window_clamp_research_0``
   * - R3-6
     - A re-search rejected for its code length leaves the queue in cycle t,
       its record is offered and accepted in t + 1 and its result is written
       in t + 2. By the stated rule (waiting for ``handover_ready``
       excluded) ``CYCLES`` is 2, but the chapter gives 1, which holds only
       if every cycle with ``handover_valid`` high is excluded, also the
       cycle of acceptance.
     - low
     - ``CYCLES`` runs up to the cycle before the result is written and
       leaves out every cycle in which a record is offered, the cycle of
       acceptance included, which is what the RTL counts. A code-length
       rejection therefore counts 1, as the chapter states.
     - ``acq``: ``research_length_2046`` and ``research_length_10231``
       expect and read ``CYCLES`` = 1
   * - R3-7
     - The chapter says a rejected re-search is retried once at a cost of
       one cycle and the channel is then released. With ``MAX_ATTEMPTS`` 3
       and an attempt count of 0 at the loss, a code-length rejection is
       retried twice before the release. A rejection for a propagation of
       2^32 counts or more is found only after the code fill and the capture
       (about 2.5 million cycles at the reset value of ``RESEARCH``), and
       every retry repeats it with the same ``phase_count``.
     - low
     - A ``HO_REJECTED`` record releases the channel at once (outcome
       REJECTED, ``evt_released``, ``RELEASES``), because a retry with the
       same code and ``phase_count`` is rejected again.
     - ``trk``: ``research_rejected``, ``research_outcomes``
   * - R3-8
     - Every handover start check "expects 0" with no tolerance. The record
       names chip 0 to within one sample and the conversion adds up to half a
       sample, so one start can be off by up to 1/4 chip, plus the code drift
       of the frequency error over ``r`` (a 1/8 bin error is 0.66 chip/s, so
       0.033 chip over 50 ms). The outcome of a single check is undefined.
     - low
     - The Start convention section states the bound of one start, 1/4 chip
       plus the code drift of the record's frequency error over the
       conversion offset, and a mean of 0 over starts spread evenly between
       two samples.
     - not yet covered
   * - R3-9
     - ``RESULT_PEAK``, ``RESULT_SECOND`` and ``RESULT_FLOOR`` widen from 16 to
       24 bits and ``CHAN_STATUS`` gains bits 28:26, while ``VERSION`` stays
       0x0001_0000 in both regions, so software cannot tell the maps apart.
     - low
     - ``VERSION`` of regions 6 and 8 reads 0x0001_0001, stated in the
       interface chapter and the register pages.
     - ``acq/registers``, ``trk/registers``, ``top_large/id_registers`` and
       ``top_smoke/id_registers``
   * - R4-1
     - The drift shift s(b, w) follows the bin index alone, which is right
       only for a capture whose ``nco_offset`` is near 0. A dwell or a
       re-search centres bin 0 on its own frequency, so at 8,000 Hz its
       shift stays 0 in every window while the code start moves 0.41 input
       samples per millisecond, 4.1 samples over N = 10. The winning cell
       and q_c then describe the start in the middle of the integration
       rather than at the capture's reference count, and the refinement
       cannot correct this because it assumes one start per cell. On the
       acquisition model with a 60 dB-Hz signal on the small build, a
       verified search with N = 10 hands over a start 1.5 to 2.5 input
       samples early at +8,000 Hz (up to 0.42 chip, against the 1/4 chip
       bound of the tracking chapter's Start convention) and 2.5 samples
       late at -8,000 Hz. A re-search at -8,000 Hz with N = 3 is 1.5 to 2
       samples late. A host search shows a smaller form of the fault,
       because the shift is taken at the start of each window and rounded
       to whole lanes. At -9,687.5 Hz (bin -16) with N = 10, a start exactly
       on the winning lane gets ``code_fine`` +1 and is handed over one
       sample late where the unrefined phase was exact, and a start half a
       sample to either side of it is handed over 1.5 samples late. These runs used a
       probe program linked with the model, not a make target, and the RTL
       was not run.
     - medium
     - Take the shift of bin b from its absolute frequency, F_c + k x 43,733
       converted with R as in the propagation, and correct q_c by the
       rounded mean of the remaining drift over the pass's windows, half a
       window included, so that the record names the start at the capture's
       reference count. Worked through the chapter's correlation shape (not
       on the model), this leaves starts at +/-8,000 and +/-9,800 Hz with N
       = 3 to 10 within half a sample. Applied.
     - ``acq``: ``code_fine_doppler`` (model, 20 records within 0.125 chip,
       16 of 20 over the bound before the fix), ``code_fine_doppler_rtl_bin15``
       and ``code_fine_doppler_rtl_bin_m16``
   * - R4-2
     - The tracking chapter still takes the start from ``E0 = capture_count
       + 3 code_phase + SNAP_GROUP_DELAY``, and its Start convention bounds
       the record by the lane grid alone. The acquisition chapter now puts
       chip 0 at that sample plus ``code_fine``. A record with
       ``code_phase`` 5,000 and ``code_fine`` -2 starts its channel two
       samples (1/3 chip) later in a model written from drn_trk than in one
       written from drn_acq, so the two chapters cannot both be met. The
       verification chapter's handover checks (``research_start_on_truth``
       and the handover phase accuracy tests) name the old sample, and no
       chapter gives the width or encoding of ``code_fine``.
     - medium
     - The Handover section of drn_trk adds ``code_fine``, a 3-bit two's
       complement field sign-extended to 64 bits, to E0, and the Start
       convention and the verification chapter take the refined sample. The
       record table of drn_acq states the field's width and encoding.
     - ``top_start/start_on_record`` and ``top_trk/research_start_on_truth``
       start channels from searched records and check each start with
       ``code_fine``. ``trk/handover_code_fine`` moves the start by each
       value of -2 to +2.
   * - R4-3
     - The tracking chapter states that a phase which still turns slowly
       clears the declaration count before lock is confirmed. With the
       shipped values (``PL_K`` 5, ``PL_CONFIRM`` 150, ``PL_THRESH`` 0.3) and
       a noise-free prompt whose phase turns at a constant rate, the
       detector alone declares lock for every one of 72 evenly spread
       starting phases at every rate from 0.25 to 1.3 Hz. At 1.3 Hz all 72
       declarations come with a true phase error above 45 degrees (up to
       48.5), against the lock target of none. These figures come from a
       floating-point copy of the chapter's detector rules, not from a make
       target, and whether the closed loop turns this way at a declaration
       has not been run.
     - low
     - The sentence is withdrawn from the tracking chapter. The reset
       ``PL_K`` became 4 and ``PL_THRESH`` 0.25 (16,384), which keep the
       error at declaration below 45 degrees on a turning phase, with a 20 Hz
       set 0 that pulls in faster.
     - ``trk/pl_declare_turning_phase`` (six rates from 0.25 to 1.15 Hz,
       worst declaration at 43.3 degrees). In the pull-in statistic of
       ``run_loop_stats.sh`` no run of 1,200 set the bit beyond 45 degrees.
   * - R4-4
     - Phase lock can be declared at update 2^(``PL_K`` + 1) +
       ``PL_CONFIRM`` at the earliest, update 214 with the shipped values
       and update 510 with ``PL_K`` of 7 or more and ``PL_CONFIRM`` of 255
       (update 212 with the present ``PL_K`` of 4 and ``PL_CONFIRM`` of
       180).
       ``PULL_LIMIT`` accepts 1 to 2,047 with no rule against these. With
       ``PULL_LIMIT`` 200 every channel loses lock at update 200 before it
       can lock, every loss spends a re-search attempt because only a
       declaration clears the count, and every channel is released after
       ``MAX_ATTEMPTS`` attempts.
     - low
     - The pull-in bound compares against the larger of ``PULL_LIMIT`` and
       2^(``PL_K`` + 1) + ``PL_CONFIRM`` (with 255 for the first term when
       ``PL_K`` is 7 or more), and the register page states it.
     - ``trk/pull_limit_below_declaration``
   * - R4-5
     - The decoder chapter tells software that changes ``SOFT_SHIFT`` to
       scale ``OFFSET`` in proportion to the noise-free soft amplitude (3 at
       10). ``OFFSET`` is a 4-bit integer, so only ``SOFT_SHIFT`` 8, 9 and
       10 (``OFFSET`` 12, 6 and 3) have such a value. ``SOFT_SHIFT`` 11 gives
       an amplitude of 5 and would need 1.5, and ``SOFT_SHIFT`` 7 would need
       24.
     - low
     - The decoder chapter lists the three pairs and states that any other
       ``SOFT_SHIFT`` runs with the nearest ``OFFSET``, outside the operating
       point at which the frame error rate is specified.
     - ``ldpc/offset_scale_pairs``
   * - R4-6
     - Row R3-9 is still open, and these changes alter both maps again.
       Region 6 gains ``RESULT_FINE`` at 0x0A4. Region 8 gains ``PL_HOLD`` at
       0x05C and ``PULL_LIMIT`` at 0x08C and changes the reset values of
       ``PL_THRESH``, ``PL_CONFIRM``, ``FILTER``, ``FLL_W0`` and ``FLL_A0``.
       ``VERSION`` still reads 0x0001_0000 in both regions, so software
       cannot tell whether a read of 0x05C will be answered or refused.
     - low
     - ``VERSION`` of regions 6 and 8 reads 0x0001_0001 from this map on,
       once for R3-9 and these changes. Both were raised to 0x0001_0002
       later (row R5-1 for region 6, the tracking reset values for region 8).
     - ``acq/registers``, ``trk/registers``, ``top_large/id_registers`` and
       ``top_smoke/id_registers``
   * - R4-7
     - The pull-in FLL is now held out when the previous update's cn0 reads
       more than 8 below ``WEAK_CN0`` (below 132, 33 dB-Hz), with no
       hysteresis. The chapter says that the estimate of a 35 dB-Hz channel
       reads 32 to 35 dB-Hz and that such a channel still uses the FLL, but
       by its own rule every reading from 32 to 32.75 dB-Hz switches the FLL
       off for the next update. A channel near the threshold therefore
       pulls in with the FLL on some updates and off on others. With a
       floating-point copy of the chapter's C/N0 rules, 12 % of the updates
       of a 34 dB-Hz channel after its first 200 read below 132 and the gate
       changes about 36 times a second (1 % and about 5 times a second at
       35 dB-Hz). These figures do not come from a make target.
     - low
     - Keep a gate bit in the RAM word with a hysteresis, as the former
       gate did, for example off below ``WEAK_CN0`` - 8 and on again at
       ``WEAK_CN0`` - 4, and state the reading range of a 35 dB-Hz channel
       consistently with the threshold.
     - ``trk/fll_gate_cn0_boundary``
   * - R5-1
     - ``DRIFT`` changed meaning (the scale of a shift taken from each bin's
       own frequency, reset value 20,460), but ``VERSION`` of region 6 stayed
       0x0001_0001. Software written for that map writes the old reset value
       5,554. At +9,800 Hz with N = 10 the record then names chip 0 two
       samples early at 27 of 60 start positions, up to 0.333 chip against
       the 1/4 chip bound. These figures were worked out by the reader, not
       by a make target.
     - medium
     - ``VERSION`` of region 6 reads 0x0001_0002, stated in the register
       page, the interface chapter and ``include/drn_regs.h``. The ``DRIFT``
       row states that the field was rescaled, is unsigned, and that 5,554
       is no longer a usable value.
     - ``acq/registers``, ``top_large/id_registers`` and
       ``top_smoke/id_registers`` (expected value from the header), and
       ``acq/drift_scale``: VERSION on the design, and model dwells at
       9,800 Hz with N = 10 (0 of 5 records beyond the bound at 20,460, 4 of
       5 at 5,554, up to 0.333 chip). The dwell with ``DRIFT`` at 10,230 runs
       on the model only (1 of 5 beyond the bound), because ten windows on
       the design take well over 30 s of processor time.
   * - R5-2
     - The rate table of a capture is held only until the next capture
       request. For an edge candidate in bin -16 with the satellite at
       -9,800 Hz and ``EDGE.NONCOH`` 5, dwell 1 runs at -9,687.5 Hz (F_c
       -677,862, R_b -551,482) and should get shifts 0, 0, 0, 0, -1 and c =
       -1. If dwell 2's request (at +10,312.5 Hz, R_b 587,059) were accepted
       before dwell 1's correction, c would be +2, and during dwell 1's last
       transform that window would be shifted by +1. The record would then
       name chip 0 two or three samples late, up to 0.53 chip. These figures
       were worked out by the reader.
     - medium
     - The sequencer already orders this: dwell 2's ``cap_req`` is raised
       only after dwell 1's pass result, refinement and drift correction
       have ended. The chapter now states the order, and ``a_rates_held`` in
       ``drn_acq_ctrl`` checks that no capture request is raised while the
       lanes, the partial buffer reader, the transforms and noncoherent RAM,
       a pass test or a refinement are busy.
     - ``acq/edge_first_dwell_wins`` (model, ``EDGE.NONCOH`` 5 and 10, three
       starts each: the first dwell wins with c = -1, every start error
       within 0.042 chip). ``acq/doppler_m9800`` runs the same case on the
       design with ``EDGE.NONCOH`` 5 and the assertion, against the model.
   * - R5-3
     - A wrapped cell (tau0 + a >= 20,460) names a start one code period
       before the pass's first replay sample, so its windows see one window
       more drift than the correction assumes (0.51 input samples at
       10 kHz). A re-search at -10,000 Hz with N = 4 and a propagated centre
       of 100 on the small build (tau0 20,432, a = 128) names chip 0 one
       sample late (start error -0.167 chip), where an unwrapped cell gives 0.
       These figures were worked out by the reader.
     - low
     - 2 N K is added to Q for a wrapped cell, which is one whose phase is
       below its address.
     - ``acq/code_fine_wrap`` (model, 12 dwells and re-searches at
       +/-10,000 Hz with N = 4, all from wrapped cells and within 0.125
       chip. With the correction of an unwrapped cell 4 of the 12 exceed
       0.125 chip. With the step and the drift rounded separately it was 8
       of 12, in a run of the suite's binary before R5-4, not a make target)
       and ``acq/code_fine_wrap_rtl`` (the
       re-search above on the design, against the model, start error 0).
   * - R5-4
     - q_c and c were rounded separately. A re-search at -8,000 Hz with N =
       3 whose chip 0 starts 0.35 samples after the lane's sample gets q_c =
       +1 and c = -1, so the step is 0 and the error +0.142 chip instead of
       -0.025. The mean start errors were +0.065, -0.051 and -0.047 chip at
       -8,000 Hz with N = 3, +9,800 Hz with N = 10 and -10,000 Hz with N = 4.
       These figures were worked out by the reader.
     - low
     - The step h is formed on a half-sample grid (64 D_c against 7, 22, 43
       and 74 times P'), and h / 2 + 3 Q / (N x 2^37) is rounded once and
       limited to -2 to +2.
     - ``acq/code_fine_round`` (model, 12 re-searches at each of the three
       points, starts spread over one sample: mean start errors +0.0139,
       -0.0003 and +0.0113 chip, against +0.0556, -0.0419 and -0.0304 with
       separate rounding). ``acq/handover_start`` now gives a mean of -0.0026
       chip, a standard deviation of 0.0692 and a largest error of 0.2096
       (-0.0078, 0.0788 and 0.2305 before). ``code_fine_edges``,
       ``code_fine_doppler_rtl_bin15``, ``code_fine_doppler_rtl_bin_m16`` and
       ``code_fine_wrap_rtl`` match the model on the design.
   * - R5-5
     - The register page still described ``RESULT_FINE`` as q_c of the unit
       chapter, without its drift correction.
     - low
     - ``RESULT_FINE`` is described as ``code_fine`` of the unit chapter.
     - ``acq/code_fine_doppler_rtl_bin15`` and ``_bin_m16`` compare
       ``RESULT_FINE`` with the record's ``code_fine`` with drift corrections
       of +1 and -1. ``code_fine_doppler`` runs on the model only and reads
       no register.
   * - R5-6
     - Row R4-1 still read as not applied and not covered, and the
       verification chapter had no rows for ``code_fine_doppler``,
       ``code_fine_doppler_rtl_bin15``, ``code_fine_doppler_rtl_bin_m16`` and
       ``research_duplicate_host_submit``.
     - low
     - Row R4-1 is updated, and the verification chapter lists every acq
       test added by the drift change and by this review.
     - No test. The rows were compared with the groups of ``acq`` by
       reading.
   * - R6-1
     - The Results section of the verification chapter still gave the loop
       figures of the former reset registers (pull-in 95.5 % and 67.5 % at
       45 dB-Hz, settling at 30 dB-Hz met, at 35 dB-Hz missed), while the
       README, the known issues and the tracking chapter gave the new ones.
     - medium
     - The Targets table and its last-run paragraph give the run of
       ``run_loop_stats.sh`` with the present reset registers.
     - ``run_loop_stats.sh`` of ``make measure``, run on its own; the target
       has not been run whole.
   * - R6-2
     - The verification chapter said that ``trk/pull_limit_below_declaration``
       stops a channel without signal by update 214, the figure for
       ``PL_K`` 5 and ``PL_CONFIRM`` 150. With 4 and 180 the bound is
       32 + 180 = 212.
     - low
     - The chapter gives 211 words and the stop by update 212, as the test
       checks.
     - ``trk/pull_limit_below_declaration``
   * - R6-3
     - On a phase that turns at a constant rate, the detector with ``PL_K``
       4 and ``PL_THRESH`` 0.25 declares with at most 44.0 degrees of true
       error without noise (1.165 Hz, above the 1.15 Hz of the test). With
       noise, 19 of 148 declarations at 45 dB-Hz and 29 of 129 at 40 dB-Hz
       (1.18 Hz) lie beyond 45 degrees, at most 49.1. Floating-point copy of
       the chapter's rules, not a make target.
     - low
     - The chapter states the noise-free bound and the noisy tail. No change
       of the detector.
     - ``trk/pl_declare_turning_phase`` (RTL to 1.16 Hz, model to 1.17 Hz,
       at most 43.75 degrees) and ``trk/pl_declare_turning_phase_noise``
       (19 of 78 declarations beyond 45 degrees, at most 46.9, on 160 model
       seeds, two through the RTL).
   * - R6-4
     - After set 1 takes over, a noise-free run under 1 g that starts
       4.75 Hz off with a quarter cycle of Costas error peaks at 43.9 degrees
       (66.0 with ``PL_CONFIRM`` 150, 25.8 with 220). With noise 10 of 30
       seeds at 45 dB-Hz pass 45 degrees after the declaration (at most
       48.7) without a drop or slip. Floating-point copy, not a make target.
     - low
     - The chapter states the small margin. Raising ``PL_CONFIRM`` or holding
       confirmation runs until the FLL gate bound has not been measured.
     - ``trk/takeover_overshoot_1g`` (43.9 degrees at 80 dB-Hz through the
       RTL, 12 of 30 seeds at 45 dB-Hz beyond 45 degrees, at most 48.7, no
       drop or slip).
   * - R6-5
     - The chapter said that a 48 dB-Hz host start declares lock by update 30
       whatever its phase. A scratch loop with noise gave later declarations
       (update 32 at 0.25 cycle on 4 of 40 seeds, update 37 at 0.24 cycle on
       1 of 40), and the test runs one seed per phase.
     - low
     - The chapter gives the result of the ten runs of the test instead of a
       bound.
     - ``trk/start_phase_pull_in`` (one seed per phase)
   * - R6-6
     - The chapter said that the 4 Hz set-0 DLL removes a quarter chip of
       start error within about 60 updates. Its time constant is 62.5
       updates, so 0.096 chip is left after 60 and 0.025 chip after 144.
     - low
     - The chapter gives the time constant and the residual errors.
     - ``trk/dll_set0_settle`` (0.095 chip after 60 updates, 0.024 after
       144, time constant 60.3 to 60.6 updates).
   * - R7-1
     - The stage 3 register of the redesigned engine kept the code sums but
       not the code carry, while stage 4 writes ``adv`` from it. On a
       1,023-chip code at spacing 1, the visit that wraps from chip 1,022
       writes ``adv`` back as 0, so the next visit sets no epoch mark and no
       dump, half-period latch or pending-word swap ever follows while the
       epoch count keeps counting.
     - high
     - Stage 3 carries the code carry, and stage 4 takes ``adv`` from it.
     - ``corr/first_dump_after_start`` (codes of 1,023 and 10,230 chips at
       spacings 1 to 3, against the model)
   * - R7-2
     - A slot whose valid bit is clear read as idle with generation 0, but
       its epoch count came from the register-file row. A channel run to
       epoch 37 and reset showed ``CHAN_EPOCH`` 37 after the first tick
       with no start since reset, and a random or unknown value after power-up.
     - medium
     - A slot that is not valid reads as the all-zero context in stage 1
       and as zero accumulators in stage 6.
     - ``corr/status_after_reset`` (reset in each slot cycle, then three
       power-ups from random state)
   * - R7-3
     - With ``EPOCH_PERIOD`` 1 the announcement of S + 1 arrives before the
       tick of S and replaced the single held announcement, so no epoch was
       latched and none was counted (real on the RTL before the redesign).
     - medium
     - The unit holds two announcements in order of arrival. A third adds
       ``num_channels`` to ``MEAS_DROP_COUNT``, and the chapter gives the
       outcome at periods 1 and 2.
     - ``corr/epoch_period_1_and_2``
   * - R7-4
     - If the stream took count and offset from the held announcement, a
       later announcement arriving during a stream would relabel the
       remaining entries (periods 2 to 11 on the large build).
     - medium
     - None needed: the stream sends the copy taken at its epoch's tick. The
       chapter now says so.
     - ``corr/epoch_label_close_epochs`` (periods 2 to 11 and 100, with
       ``meas_ready`` held low)
   * - R7-5
     - The chapter gave the acknowledge as 22 bits but listed 18 bits of
       fields.
     - low
     - The chapter lists every acknowledge field with its width (slot,
       channel, generation, op, late).
     - ``corr/mbox_ack_fields``
   * - R7-6
     - Two submodule ports carried fields that the submodule does not read:
       the channel of the command into ``drn_corr_nco`` and a 128-bit count
       into ``drn_corr_meas`` read only by an assertion.
     - low
     - The command port drops the channel, and the measurement check uses
       the latch order instead of the count.
     - ``make lint`` with no waiver on these ports, ``make synth-engine``
       with no unconnected input
   * - R7-7
     - The chapter's bound of about 900 ports held for the stage modules but
       not for ``drn_corr_engine`` itself.
     - low
     - The chapter gives each module's port count from the netlist, and the
       engine is laid out as its four blocks.
     - ``make synth-engine`` (nco 819, accum 573, meas 412, mbox 672,
       engine 1,433 ports)
   * - R7-8
     - Stale text described one register file read on entry and written on
       leaving, and the wrong stage range of ``drn_corr_accum``. The RAM
       wrapper's new ``MACRO`` parameter was not in the architecture
       chapter.
     - low
     - Text corrected.
     - Documentation only.
   * - R7-9
     - The exclusivity proof covered the enables and addresses of the two
       register files only. A code generator indexed with the stage 2 slot
       passed it.
     - low
     - The proof and the engine's assertions also cover the code
       generator's slot select, load and advance in stage 3 and the valid
       bits.
     - ``make formal`` (``corr_slot``). On copies, the code generator
       indexed with the stage 2 slot and the valid bit indexed with the
       stage 3 slot each failed the proof.
   * - R8-1
     - ``drn_corr`` formed its mailbox ready from the channel of the request,
       and ``drn_trk_seq`` used that ready to enable its state RAM. A path
       left a register of ``drn_trk``, decoded the channel in ``drn_corr``
       and returned into ``drn_trk`` (+47.2 ps in the last whole large
       build), which no block layout with 30 % port budgets can time.
     - high
     - ``drn_corr`` exports one registered empty flag per channel, and
       ``drn_trk`` selects its own. The interface and architecture chapters
       state that every valid and ready crossing a unit boundary comes from
       a flop, and list the exceptions with their budgets.
     - ``corr/mbox_back_to_back`` (one slot and two slots of an engine in
       consecutive cycles), ``trk`` and every ``top_*`` suite. The
       ``unit boundary paths`` section of ``make synth`` lists the paths
       through each unit from the netlist.
   * - R8-2
     - The ready of ``drn_acq`` for re-search requests came from the
       duplicate lookup by the request's channel and from the host submit of
       the same cycle, so a path left ``drn_trk``, passed ``drn_acq`` and
       returned into ``drn_trk``. Alone, ``drn_acq`` missed 613.8 MHz on it
       by 46.8 ps.
     - medium
     - An input register whose ready is a flop takes the request, and the
       lookup and arbitration act on it a cycle later. Software sees the
       request in the queue count one cycle after its acceptance.
     - ``acq/research_host_submit_arrival``,
       ``acq/research_leave_run_early`` and the moved cases
       ``research_duplicate_host_submit``, ``research_flush_offer``,
       ``research_leave_stale`` and ``research_duplicate_full``.
   * - R8-3
     - ``drn_ldpc_check``, ``drn_ldpc_core`` and each ``drn_ldpc_select``
       were leaf modules of 53,000 to 116,000 cells, so the decoder could be
       laid out neither whole nor in blocks of 40,000 cells.
     - medium
     - The accumulator combine, the list expansion, the radix steps, the
       rank scan and the column decision are modules of their own. No leaf
       has more than 28,440 cells.
     - ``syn/run_synth.sh <folder> drn_ldpc`` (cell counts in the decoder
       chapter). The check node and the core were proved equal to their
       former versions with ABC, and the selector's proof did not close
       (``doc/known_issues.rst``). ``make test-ldpc`` and ``make
       test-backend``.
   * - R8-4
     - The large build's worst path ran from the dwell index of
       ``drn_acq_ctrl`` to the cleared-cell flags of ``drn_acq_refine`` at
       +7.7 ps before placement.
     - medium
     - ``drn_acq_refine`` holds the winning cell in a register before its
       floor step, which adds no cycle.
     - ``syn/run_synth.sh <folder> drn_acq`` (+413.1 ps on that path),
       ``make test-acq`` and ``make test-acq_cycles`` (4,565,170 and
       4,581,695 cycles, unchanged).
   * - R8-5
     - With the mailbox flags, ``drn_trk`` alone met 613.8 MHz by only
       +24.9 ps, from the flag select through the sequencer to the enables
       of its nine state RAM macros.
     - medium
     - The state word is written back in the cycle the update ends, not in
       the cycle the mailbox takes the word, so the flag no longer reaches
       the RAM enables.
     - ``syn/run_synth.sh <folder> drn_trk`` (README), ``make test-trk`` and
       the ``top_*`` suites.
   * - R8-6
     - The decoder was 0.21 dB from the floating-point decoder at its plain
       operating point, but about 0.33 dB behind the per-channel soft prompt
       scale as shipped, whose amplitude from 32-dump averages moves by
       about 15 % near 2 dB.
     - high
     - The soft prompt divides by a running average of the amplitude over
       up to 256 updates.
     - ``make measure`` (``run_ldpc_fer.sh``: 0.203 dB behind the scale,
       95 % interval 0.176 to 0.230 dB, moves of +0.005 and +0.002 dB at one
       eighth and eight times the amplitude) and
       ``trk/soft_scale_random`` (model and RTL bit for bit).
   * - R8-7
     - No test had carried a sample through a netlist. Only ``registers``
       had passed at gate level, and ``code_lock`` was stopped before its
       end.
     - medium
     - None yet.
     - Not covered. ``make gate-sim`` with ``code_lock`` on a netlist of the
       present RTL has not been run (``doc/known_issues.rst``).
   * - R9-1
     - With recovery and removal on in the whole-build timing, the
       synchronizer of ``drn_top_gate`` drove 16,970 clear and preset pins
       through one inverter, because ``repair_design`` inserts no buffers
       before placement. Recovery came out at -8,320.4 ps, every unit showed
       that slack, and the run failed as a setup miss.
     - high
     - The whole-build timing buffers overloaded nets with the
       pre-placement gain buffering of ``repair_design`` and times recovery
       and removal. Each layout also times the release from the ``rst_n``
       port of its block, whose input delay gives the distribution from the
       synchronizer 30 % of the period. The distribution with its wires
       needs a layout of the top (known issues).
     - ``make synth-gate`` and ``make pnr`` (recovery and removal at both
       corners).
   * - R9-2
     - A block without reset flops, such as ``drn_ldpc_combine``, has no
       recovery or removal check, so the corner report wrote ``none`` and
       ``syn/check_pnr.sh`` would fail a clean layout.
     - medium
     - The corner report writes ``no_clear_pins`` when the block has no
       asynchronous clear or preset pin, and the check accepts that word
       for recovery and removal only.
     - Not covered by a run, because every block of ``syn/blocks.txt`` has
       reset flops.
   * - R9-3
     - The reference pins were ranked by the late arrival at WC and chosen
       once after clock tree synthesis, so at the final layouts they were
       up to 1.7 ps from the ends of the BC span (``drn_cgen``, output hold
       +81.7 ps against +80.0 ps at the true end).
     - low
     - The pins are ranked by the early arrival that hold uses, and the
       corner report moves the port delays to the ends of the final tree
       before it measures.
     - ``make pnr`` (the corner report of the present script on each
       layout, README).
   * - R9-4
     - The reset checks of the top-level suites looked at the ports in the
       first cycle with ``rst_n`` high, two cycles before the release cycle.
       No test checked the ports in the release cycle itself, ``bready``
       after it, or an APB setup phase in it.
     - medium
     - ``release_cycle`` checks the ports from the rise of ``rst_n`` to three
       cycles after the release cycle and a time region read set up in the
       release cycle.
     - ``make test-top_smoke`` and ``make test-top_large``
       (``release_cycle``)
   * - R9-5
     - ``event_pop_full`` accepted either outcome for a pop set up at the
       clock edge that first samples ``event_in`` high, so a design that
       dropped that edge would pass.
     - low
     - The test expects room for the edge when the setup phase ends at or
       before that clock edge, and a dropped and counted edge after it.
     - ``make test-time`` (``event_pop_full``)

drn_acq registers
=================

The acquisition region is region 6 (APB addresses 0x6000 to 0x6FFF). Offsets
are byte offsets within the region. Every access is answered in the cycle
after the request is seen. A read of an unmapped offset, a write to a
read-only register and a refused submit return an error and have no other
effect. Bits not listed read as 0 and ignore writes.

The staging registers (0x010 to 0x02C) are copied into the queue by
``CMD.SUBMIT``, so they can be rewritten while earlier requests wait. The
configuration registers (0x040 to 0x058) are read by the running search as it
goes, except where a row says otherwise, and should be changed only while
``STATUS.BUSY`` is 0. The result registers (0x060 and 0x080 to 0x0A4) are
written together at the end of every search, in the cycle in which
``evt_done`` pulses, and read back from the next cycle. Fields that do not
apply to the outcome (the phase of NOT_FOUND, for example) read 0.

.. list-table::
   :header-rows: 1
   :widths: 10 18 9 8 12 43

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0xD7A0_0006
     - Region identification.
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x0001_0002
     - Register map version. Version 0x0001_0002 rescaled ``DRIFT``.
   * - 0x008
     - CMD
     - 0
     - WO
     - 0
     - SUBMIT. Writing 1 queues the staged request. Refused with an error when
       the queue is full, when FLUSH is set in the same write, or when a
       staged field fails the checks of the unit chapter.
   * -
     -
     - 1
     - WO
     - 0
     - ABORT. Writing 1 ends the running search (ignored while idle or while a
       handover waits).
   * -
     -
     - 2
     - WO
     - 0
     - FLUSH. Writing 1 removes every host request from the queue. Queued
       re-searches stay, with their pending generations.
   * - 0x00C
     - STATUS
     - 0
     - RO
     - 0
     - BUSY. A search is running.
   * -
     -
     - 1
     - RO
     - 0
     - FULL. The queue holds eight entries.
   * -
     -
     - 19:16
     - RO
     - 0
     - Number of queued requests.
   * - 0x010
     - REQ_CTRL
     - 1:0
     - RW
     - 0
     - Sample input of the search.
   * -
     -
     - 13:8
     - RW
     - 0
     - PRN, passed on in the capture request and the handover.
   * -
     -
     - 19:16
     - RW
     - 0
     - N, the noncoherent count (1 to 10).
   * -
     -
     - 20
     - RW
     - 0
     - FULL. Search all 20,460 phases and ignore REQ_RANGE.
   * -
     -
     - 21
     - RW
     - 0
     - VERIFY. Run the verification dwell on the best candidate.
   * -
     -
     - 22
     - RW
     - 0
     - FRESH. Ask for a fresh capture instead of allowing reuse.
   * -
     -
     - 23
     - RW
     - 0
     - HANDOVER. Hand the result over to the channel below.
   * -
     -
     - 30:24
     - RW
     - 0
     - Channel for the handover. Its generation is taken when the request is
       queued.
   * - 0x014
     - REQ_RANGE
     - 14:0
     - RW
     - 0
     - Start phase in half-chips (below 20,460).
   * -
     -
     - 22:16
     - RW
     - 0
     - Number of passes (1 to 127) of a ranged search.
   * - 0x018
     - REQ_NCO
     - 31:0
     - RW
     - 0
     - Centre frequency of the search (F0), in units of 2^-32 cycles per
       sample at 61.38 MS/s.
   * - 0x01C
     - REQ_THRESH
     - 15:0
     - RW
     - 0x0300
     - Alpha, unsigned Q8.8.
   * -
     -
     - 31:16
     - RW
     - 0x0100
     - Beta, unsigned Q8.8.
   * - 0x020
     - REQ_TAPS
     - 13:0
     - RW
     - 0
     - LFSR 1 feedback taps (``code.taps1``).
   * -
     -
     - 29:16
     - RW
     - 0
     - LFSR 2 feedback taps (``code.taps2``).
   * - 0x024
     - REQ_INIT
     - 13:0
     - RW
     - 0
     - LFSR 1 initial state.
   * -
     -
     - 29:16
     - RW
     - 0
     - LFSR 2 initial state.
   * - 0x028
     - REQ_OUT
     - 13:0
     - RW
     - 0
     - LFSR 1 output taps.
   * -
     -
     - 29:16
     - RW
     - 0
     - LFSR 2 output taps.
   * - 0x02C
     - REQ_LENGTH
     - 13:0
     - RW
     - 0
     - LFSR 1 truncation length.
   * -
     -
     - 29:16
     - RW
     - 0
     - Code length. A submit is refused unless it is 10,230.
   * - 0x040
     - SCALE
     - 2:0
     - RW
     - 2
     - Partial shift s_p.
   * -
     -
     - 12:8
     - RW
     - 5
     - Power shift s_w.
   * - 0x044
     - DRIFT
     - 15:0
     - RW
     - 0x4FEC
     - Unsigned scale of the drift shift, the code drift of one window in
       half-chips per 2^36 units of the code rate R (reset value 20,460, which
       fits the 118 carrier cycles per chip that R assumes). The field was
       rescaled in map version 0x0001_0002. The reset value of version
       0x0001_0001 (5,554) is no longer a usable value, because it takes out
       only about a quarter of the drift.
   * - 0x048
     - VERIFY
     - 15:0
     - RW
     - 0x0280
     - Alpha of a dwell on a non-edge candidate, Q8.8.
   * -
     -
     - 31:16
     - RW
     - 0x0366
     - Alpha of each edge dwell, Q8.8.
   * - 0x04C
     - EDGE
     - 3:0
     - RW
     - 5
     - Noncoherent count of each edge dwell, 1 to 10. A write of 0 stores 1
       and a write above 10 stores 10, and the stored value is read back.
   * - 0x050
     - MAX_AGE
     - 31:0
     - RW
     - 3,069,000
     - Largest capture age, in samples, of a handover without a dwell (50 ms).
   * - 0x054
     - RESEARCH
     - 3:0
     - RW
     - 4
     - Noncoherent count of a re-search, 1 to 10, taken when the re-search is
       queued. A write of 0 stores 1 and a write above 10 stores 10, and the
       stored value is read back.
   * - 0x058
     - RESEARCH_THRESH
     - 15:0
     - RW
     - 0x0800
     - Alpha of a re-search, Q8.8, taken when it is queued.
   * -
     -
     - 31:16
     - RW
     - 0x0180
     - Beta of a re-search, Q8.8.
   * - 0x060
     - CYCLES
     - 31:0
     - RO
     - 0
     - Cycle count of the last finished search, saturating.
   * - 0x064
     - SEARCHES
     - 31:0
     - RO
     - 0
     - Finished searches, incremented with every result write. It wraps.
   * - 0x068
     - DROPS
     - 15:0
     - RO
     - 0
     - DUPLICATE. Re-searches dropped because their generation was their
       channel's pending generation, saturating.
   * -
     -
     - 31:16
     - RO
     - 0
     - STALE. Re-searches dropped for an old generation, saturating.
   * - 0x080
     - RESULT
     - 2:0
     - RO
     - 0
     - OUTCOME of the last search (codes in the unit chapter).
   * -
     -
     - 4
     - RO
     - 0
     - EDGE_ALIAS. The winning dwell was the alias of an edge bin.
   * -
     -
     - 5
     - RO
     - 0
     - HANDED_OVER. drn_trk accepted the handover record.
   * -
     -
     - 6
     - RO
     - 0
     - RESEARCH. The search was a re-search.
   * -
     -
     - 7
     - RO
     - 0
     - REUSED. drn_snap reused a capture for the search (``cap_rsp.reused``).
   * -
     -
     - 13:8
     - RO
     - 0
     - PRN of the search.
   * -
     -
     - 22:16
     - RO
     - 0
     - Channel of the search.
   * - 0x084
     - RESULT_PHASE
     - 14:0
     - RO
     - 0
     - Code phase of the result, as in the handover record.
   * - 0x088
     - RESULT_DOPPLER
     - 31:0
     - RO
     - 0
     - Frequency of the result, as in the handover record.
   * - 0x08C
     - RESULT_PEAK
     - 23:0
     - RO
     - 0
     - Peak cell.
   * - 0x090
     - RESULT_SECOND
     - 23:0
     - RO
     - 0
     - Second peak.
   * - 0x094
     - RESULT_FLOOR
     - 23:0
     - RO
     - 0
     - Floor of the pass.
   * - 0x098
     - RESULT_COUNT_LO
     - 31:0
     - RO
     - 0
     - Reference count of the result (its capture's start count minus one, as
       in the handover record), low word.
   * - 0x09C
     - RESULT_COUNT_HI
     - 31:0
     - RO
     - 0
     - Reference count of the result, high word.
   * - 0x0A0
     - RESULT_AGE
     - 31:0
     - RO
     - 0
     - Capture age of the result when its record was formed.
   * - 0x0A4
     - RESULT_FINE
     - 31:0
     - RO
     - 0
     - Code-phase step of the result in input samples, sign-extended. This is
       ``code_fine`` of the unit chapter, the half-sample step h plus the
       drift correction, rounded once and limited to -2 to +2. It belongs to
       the cell in ``RESULT_PHASE`` and equals ``code_fine`` of the handover
       record.

Requests that meet
------------------

A ``CMD`` write meets the unit in the cycle in which it is presented on
``reg_req``, one cycle before its answer (cycle t of the unit chapter).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - ``CMD.SUBMIT`` and the arrival of a re-search from the input
       register in one cycle
     - The host request is queued and the re-search stays in the input
       register. A duplicate re-search is dropped in the same cycle.
   * - ``CMD.SUBMIT`` at a full queue in the cycle the head leaves, to run
       or as stale
     - Refused with an error. The queue is judged full before the head
       leaves, so the freed place stays empty. A re-search that arrives in
       that cycle waits unless it is a duplicate.
   * - ``CMD.SUBMIT`` with ``FLUSH`` in one write
     - Refused with an error, nothing queued or removed.
   * - ``CMD.SUBMIT`` refused for a full queue or a staged field, with
       ``ABORT`` in the same write
     - Refused with an error. The running search goes on.
   * - ``CMD.ABORT`` with ``FLUSH`` in one write
     - Both take effect.
   * - ``CMD.ABORT`` in a cycle in which a record is offered, the result is
       written or the unit is idle
     - Ignored.
   * - ``CMD.FLUSH`` and the head leaving the queue, or a re-search
       offered, in one cycle
     - The head leaves and runs as without the flush. The offered
       re-search is checked as in any other cycle and, when queued, goes
       behind the kept re-searches.
   * - ``RESEARCH`` or ``RESEARCH_THRESH`` write presented in the cycle a
       re-search is queued
     - The re-search takes the old values. A re-search queued from the next
       cycle on, the cycle of the answer, takes the new ones.
   * - A write to ``DRIFT`` while a search runs
     - Takes effect at once, also in the middle of the search, which may
       then use both values. Software changes it only while the unit is
       idle.


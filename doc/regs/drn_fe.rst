drn_fe registers
================

Front end n (0 to 2) owns region 2 + n (APB addresses 0x2000, 0x3000 and
0x4000 onwards). Offsets are byte offsets within the region, and address
bits 1:0 are ignored. Every access is answered in the cycle after the
request is seen. A read of an unmapped offset or a write to a read-only
register returns an error and has no effect. Bits not listed read as 0 and
ignore writes. On the small build only region 2 exists.

.. list-table::
   :header-rows: 1
   :widths: 9 15 9 7 14 46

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
     - 0xD7A0_0002 + n
     - Region identifier.
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x0001_0000
     - Register map version.
   * - 0x008
     - CTRL
     - 0
     - RW
     - 1
     - DC_EN. 0 clears the DC estimates and holds them at 0.
   * -
     -
     - 7:4
     - RW
     - 10
     - DC_SHIFT, the DC estimate's shift k.
   * -
     -
     - 10:8
     - RW
     - 0
     - REQ_SHIFT, the correlator output gain shift s.
   * - 0x00C
     - IF_WORD
     - 31:0
     - RW
     - 0
     - Snapshot NCO word of this input, 2^-32 cycles per sample. A
       write ends reuse of this input's snapshot.
   * - 0x010
     - STAT_LEN
     - 19:0
     - RW
     - 61,380
     - Statistics window in samples (0 acts as 1). A write restarts the
       window.
   * - 0x014
     - SAT_LIMIT
     - 19:0
     - RW
     - 0xF_FFFF
     - ``evt_sat`` pulses when a window's saturation count is greater.
   * - 0x018
     - NCO_OFFSET
     - 31:0
     - RO
     - 0
     - Capture offset latched at this input's last capture start.
   * - 0x020
     - EARLY
     - 31:0
     - RW
     - 0
     - Strobes dropped for coming less than 10 cycles after the previous
       accepted one. A write clears.
   * - 0x024
     - STALE
     - 31:0
     - RW
     - 0
     - Accepted strobes outside every master window. A write clears.
   * - 0x028
     - UNDERRUN
     - 31:0
     - RW
     - 0
     - Ticks without a strobe in the window (zero sample used). A write
       clears.
   * - 0x030
     - DC_I
     - 31:0
     - RO
     - 0
     - I estimate, 12 fraction bits, sign-extended.
   * - 0x034
     - DC_Q
     - 31:0
     - RO
     - 0
     - Q estimate, 12 fraction bits, sign-extended.
   * - 0x038
     - SNAP_MAG
     - 30:0
     - RO
     - 0
     - Snapshot magnitude estimate M, 8 fraction bits.
   * - 0x03C
     - SNAP_THRESH
     - 21:0
     - RO
     - 0
     - Snapshot quantizer threshold T.
   * - 0x040
     - STAT_SEQ
     - 15:0
     - RO
     - 0
     - Number of completed statistics windows, wraps.
   * - 0x044
     - STAT_MAG
     - 23:0
     - RO
     - 0
     - Magnitude sum of the last window.
   * - 0x048
     - STAT_POW
     - 26:0
     - RO
     - 0
     - Power sum of the last window.
   * - 0x04C
     - STAT_SAT
     - 19:0
     - RO
     - 0
     - Saturated samples in the last window.
   * - 0x050
     - STAT_BLANK
     - 19:0
     - RO
     - 0
     - Blanked samples in the last window.
   * - 0x060
     - CLEAN_CTRL
     - 0
     - RW
     - 0
     - CLEAN_EN. 1 routes the correlator and snapshot paths through the
       blanker and notches (17 samples later).
   * -
     -
     - 1
     - RW
     - 0
     - BLANK_EN. 0 clears the blanker state, 1 starts its settle count.
   * -
     -
     - 3:2
     - RW
     - 0
     - NOTCH_EN, one bit per notch. 0 bypasses the notch and clears its
       state.
   * - 0x064
     - BLANK_THRESH
     - 7:0
     - RW
     - 192
     - Threshold as a multiple of the power estimate, 4 fraction bits.
   * - 0x068
     - BLANK_SHIFT
     - 4:0
     - RW
     - 10
     - EST, the estimate's shift for ordinary samples.
   * -
     -
     - 12:8
     - RW
     - 16
     - SLOW, the estimate's shift for pulse samples over the threshold.
   * - 0x06C
     - BLANK_WINDOW
     - 3:0
     - RW
     - 2
     - PRE, samples blanked before a pulse sample.
   * -
     -
     - 15:8
     - RW
     - 8
     - POST, samples blanked after a pulse sample.
   * - 0x070
     - BLANK_CAP
     - 15:0
     - RW
     - 1,024
     - Pulse samples in one run before blanking is suspended.
   * - 0x074
     - BLANK_SETTLE
     - 15:0
     - RW
     - 4,096
     - Samples after reset or enable before blanking is armed.
   * - 0x078
     - BLANK_EST
     - 29:0
     - RO
     - 0
     - Power estimate E, 20 fraction bits relative to the squared code.
   * - 0x07C
     - BLANK_CAPS
     - 31:0
     - RW
     - 0
     - Runs that reached the cap. A write clears.
   * - 0x080
     - NOTCH_CFG
     - 3:0
     - RW
     - 4
     - POLE, the pole radius shift K (rho = 1 - 2^-K), shared by both
       notches.
   * -
     -
     - 12:8
     - RW
     - 14
     - STEP, the adaptation shift M, shared by both notches.
   * - 0x088
     - NOTCH0_ZI
     - 31:0
     - RO
     - 0
     - Notch 0 zero w, I part, 16 fraction bits, sign-extended.
   * - 0x08C
     - NOTCH0_ZQ
     - 31:0
     - RO
     - 0
     - Notch 0 zero w, Q part.
   * - 0x090
     - NOTCH1_ZI
     - 31:0
     - RO
     - 0
     - Notch 1 zero w, I part.
   * - 0x094
     - NOTCH1_ZQ
     - 31:0
     - RO
     - 0
     - Notch 1 zero w, Q part.
   * - 0x098
     - BLANK_RESUME
     - 15:0
     - RW
     - 64
     - Longest gap of non-candidates inside one run. A run, and a
       suspension by the cap, end after this many + 1 quiet samples.
   * - 0x09C
     - BLANK_CLIP
     - 7:0
     - RW
     - 12
     - Saturated samples in a row that make a sample clipped, so a
       blank candidate. 0 leaves saturation out of the decision.
   * - 0x100 + 4b
     - HIST_I[b]
     - 19:0
     - RO
     - 0
     - Samples of the last window with I code b (0 to 15, code mod 16).
   * - 0x140 + 4b
     - HIST_Q[b]
     - 19:0
     - RO
     - 0
     - Samples of the last window with Q code b.

EARLY, STALE, UNDERRUN and BLANK_CAPS are 32-bit counters that wrap. The
statistics registers (STAT_SEQ to STAT_BLANK, HIST_I and HIST_Q) are all
loaded in one cycle at the end of a window.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Write of EARLY, STALE, UNDERRUN or BLANK_CAPS and an event of that
       counter in one cycle
     - The counter reads 1.
   * - Reads of the statistics registers across the end of a window
     - Each read returns the window complete at its own time. Software
       reads STAT_SEQ before and after the others to detect a change.
   * - STAT_LEN write during a window
     - The running window is discarded without a result and a new window
       starts. Samples whose tick comes after the cycle in which the write
       is answered count in it. A window that ends in the cycle the
       restart takes effect is still published.
   * - SAT_LIMIT write and the end of a window in one cycle
     - A window ends one cycle before the statistics registers change and
       ``evt_sat`` pulses, and it is compared with the SAT_LIMIT in force
       in that cycle. That is the written value when the write is answered
       in that cycle or earlier.
   * - CTRL write while samples flow
     - Applies from the first sample whose tick comes three or more cycles
       after the write is answered. A write answered one or two cycles
       before a tick may apply in part to that sample.
   * - CLEAN_CTRL write while samples flow
     - Taken with the first sample whose tick comes three or more cycles
       after the write is answered, and applied to the sample after it.
   * - NOTCHk_ZI and NOTCHk_ZQ read in two transfers
     - The two parts can come from different samples.
   * - Blanker or notch setting written while the blanker or notch runs
     - Takes effect within one sample period.
   * - IF_WORD write while a snapshot of this input is stored, requested or
       being captured
     - The stored capture is no longer reused, and a capture in progress
       is not kept for reuse (see ``drn_snap``).

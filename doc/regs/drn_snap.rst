drn_snap registers
==================

The snapshot owns region 5 (APB addresses 0x5000 to 0x5FFF). Offsets are
byte offsets within the region, and address bits 1:0 are ignored. Every
access is answered in the cycle after the request is seen. A read of an
unmapped offset, a write to a read-only register and a refused write return
an error and have no effect. Bits not listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 9 15 7 7 14 48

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
     - 0xD7A0_0005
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
     - WO
     - n/a
     - INVALIDATE. Writing 1 clears the description and the PRN map.
       Refused while a capture or reuse decision is in progress. Reads
       return an error.
   * - 0x00C
     - MAX_AGE
     - 31:0
     - RW
     - 30,690,000
     - Oldest reusable capture in samples (500 ms).
   * - 0x010
     - STATUS
     - 0
     - RO
     - 0
     - Description valid.
   * -
     -
     - 1
     - RO
     - 0
     - Capture busy (decision, wait for the tick or recording).
   * -
     -
     - 2
     - RO
     - 0
     - Replay busy.
   * -
     -
     - 5:4
     - RO
     - 0
     - Description input.
   * -
     -
     - 11:8
     - RO
     - 0
     - Description N.
   * - 0x014
     - START_LO
     - 31:0
     - RO
     - 0
     - Description start count, bits 31:0.
   * - 0x018
     - START_HI
     - 31:0
     - RO
     - 0
     - Description start count, bits 63:32.
   * - 0x01C
     - NCO
     - 31:0
     - RO
     - 0
     - Description NCO offset.
   * - 0x020
     - LENGTH
     - 17:0
     - RO
     - 0
     - Description length in snapshot samples.
   * - 0x024
     - AGE
     - 31:0
     - RO
     - 0
     - Ticks since the start count, saturating.
   * - 0x028
     - PRN_LO
     - 31:0
     - RO
     - 0
     - PRNs 0 to 31 served from the capture.
   * - 0x02C
     - PRN_HI
     - 31:0
     - RO
     - 0
     - PRNs 32 to 63 served from the capture.
   * - 0x030
     - CAPTURES
     - 31:0
     - RW
     - 0
     - Completed captures. A write clears.
   * - 0x034
     - REUSES
     - 31:0
     - RW
     - 0
     - Requests served by reuse. A write clears.
   * - 0x038
     - ABORTS
     - 31:0
     - RW
     - 0
     - Cycles with ``cap_abort`` high. A write clears.

CAPTURES, REUSES and ABORTS are 32-bit counters that wrap.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Write of CAPTURES, REUSES or ABORTS and an event of that counter in
       one cycle
     - The counter reads 1.
   * - Description registers (STATUS bits 11:4, START, NCO, LENGTH, PRN)
       read while a capture runs
     - They read 0 from the capture's decision and the new description
       from its first sample. STATUS bit 0 shows whether they are valid.
   * - CTRL.INVALIDATE in the cycle a capture request is accepted
     - The description is cleared first, so the request is served by a new
       capture.
   * - MAX_AGE write and the reuse decision of a request in one cycle
     - The age is compared in the cycle after the request is accepted,
       with the MAX_AGE in force in that cycle. That is the written value
       when the write is answered in that cycle or earlier.
   * - CTRL.INVALIDATE during a capture or a reuse decision
     - Refused with an error.
   * - CTRL.INVALIDATE during a replay
     - Accepted. The replay continues from the stored samples.
   * - IF_WORD write of input n (``drn_fe`` region 2 + n) while the
       description is of input n
     - The description and the PRN map are cleared.
   * - IF_WORD write of input n in the cycle a request for input n is
       accepted or in the two cycles after
     - The request is served by a new capture.
   * - IF_WORD write of input n during a capture of input n
     - The capture completes with ``reused`` = 0, but its description
       stays invalid and the map is cleared, so the next request captures
       again.
   * - IF_WORD write of another input
     - No effect on the snapshot.

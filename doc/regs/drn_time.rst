drn_time registers
==================

The time base owns region 1 (APB addresses 0x1000 to 0x1FFF). Offsets are
byte offsets within the region, and address bits 1:0 are ignored. Every
access is answered in the cycle after the request is seen. A read of an
unmapped offset, a write to a read-only register and a refused write return
an error and have no effect. Bits not listed read as 0 and ignore writes.
64-bit values are split into a low word (LO) and a high word (HI).

.. list-table::
   :header-rows: 1
   :widths: 9 17 7 7 13 47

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
     - 0xD7A0_0001
     - Region identifier.
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x0001_0000
     - Register map version.
   * - 0x008
     - COUNT_LO
     - 31:0
     - RO
     - 0
     - ``tick.count`` bits 31:0. A read latches bits 63:32 for COUNT_HI.
   * - 0x00C
     - COUNT_HI
     - 31:0
     - RO
     - 0
     - ``tick.count`` bits 63:32 as latched by the last COUNT_LO read.
   * - 0x010
     - OFFSET_LO
     - 31:0
     - RO
     - 0
     - Offset in force, bits 31:0. A read latches bits 63:32 for
       OFFSET_HI.
   * - 0x014
     - OFFSET_HI
     - 31:0
     - RO
     - 0
     - Offset bits 63:32 as latched by the last OFFSET_LO read.
   * - 0x018
     - ADJ_AT_LO
     - 31:0
     - RW
     - 0
     - First sample of the new offset, bits 31:0. Refused while BUSY or
       ARMED.
   * - 0x01C
     - ADJ_AT_HI
     - 31:0
     - RW
     - 0
     - Bits 63:32, as above.
   * - 0x020
     - ADJ_OFFSET_LO
     - 31:0
     - RW
     - 0
     - New offset (signed), bits 31:0. Refused while BUSY or ARMED.
   * - 0x024
     - ADJ_OFFSET_HI
     - 31:0
     - RW
     - 0
     - Bits 63:32, as above.
   * - 0x028
     - ADJ_CTRL
     - 0
     - RW
     - 0
     - ARMED when read. Writing 1 with bit 1 = 0 is ARM, refused while
       BUSY or ARMED.
   * -
     -
     - 1
     - RW
     - 0
     - BUSY when read. Writing 1 is CANCEL, always accepted.
   * - 0x030
     - EPOCH_CTRL
     - 0
     - RW
     - 0
     - EN, epoch announcements on.
   * - 0x034
     - EPOCH_PERIOD
     - 31:0
     - RW
     - 6,138,000
     - Epoch spacing P in samples (100 ms). A write of 0 is refused.
   * - 0x038
     - EPOCH_NEXT_LO
     - 31:0
     - RW
     - 0
     - Next epoch's sample count, bits 31:0. Refused while EN is set.
   * - 0x03C
     - EPOCH_NEXT_HI
     - 31:0
     - RW
     - 0
     - Bits 63:32, as above.
   * - 0x040
     - EPOCH_SKIP
     - 31:0
     - RW
     - 0
     - Epochs skipped because they were late. A write clears.
   * - 0x050
     - PPS_CTRL
     - 0
     - RW
     - 0
     - EN, PPS output on.
   * - 0x054
     - PPS_DELAY
     - 23:0
     - RW
     - 0
     - Fine delay D in cycles. ``pps_out`` rises D + 18 cycles after the
       ``in_valid`` of input 0 that carries a sample at a whole second of
       receiver time.
   * - 0x058
     - PPS_WIDTH
     - 29:0
     - RW
     - 61,380,000
     - Pulse width in cycles (100 ms). A width of 0 gives no pulse, and
       the PPS interrupt is still raised.
   * - 0x060
     - EVT_STATUS
     - 2:0
     - RO
     - 0
     - Stamps in the event FIFO (0 to 4).
   * - 0x064
     - EVT_COUNT_LO
     - 31:0
     - RO
     - 0
     - Oldest stamp's sample count, bits 31:0 (0 when empty). The oldest
       stamp stays in place until EVT_POP, so software reads EVT_STATUS
       first and then the stamp registers.
   * - 0x068
     - EVT_COUNT_HI
     - 31:0
     - RO
     - 0
     - Bits 63:32, as above.
   * - 0x06C
     - EVT_PHASE
     - 3:0
     - RO
     - 0
     - Oldest stamp's cycle within its sample period (0 when empty).
   * - 0x070
     - EVT_POP
     - 31:0
     - WO
     - n/a
     - Any write removes the oldest stamp. Refused when empty. Reads
       return an error.
   * - 0x074
     - EVT_OVERFLOW
     - 31:0
     - RW
     - 0
     - Edges dropped on a full FIFO. A write clears.

EPOCH_SKIP and EVT_OVERFLOW are 32-bit counters that wrap.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Write of EPOCH_SKIP or EVT_OVERFLOW and an event of that counter in
       one cycle
     - The counter reads 1.
   * - ADJ_CTRL.CANCEL answered from the tick of the adjustment's sample to
       two cycles after it
     - The adjustment is dropped and the offset in force is kept, also for
       the PPS test of that sample. It is committed two cycles after the tick.
   * - ADJ_CTRL written with bits 1:0 = 3
     - Treated as CANCEL only.
   * - ARM, ADJ_AT or ADJ_OFFSET write while BUSY or ARMED
     - Refused with an error.
   * - Epoch announced while an adjustment is armed
     - The epoch record carries ADJ_OFFSET when ADJ_AT is at or before the
       epoch's sample count, and the offset in force otherwise.
   * - Adjustment armed after the announcement of an epoch that it covers
     - The announced record keeps the offset it was given.
   * - EPOCH_CTRL write and a tick that announces or skips an epoch
     - The tick is decided in the cycle after it by the EN in force in
       that cycle, which is the written value when the write is answered
       in that cycle or earlier. With EN = 0 the epoch is neither announced
       nor skipped and EPOCH_NEXT does not step.
   * - EPOCH_PERIOD write while EN is set
     - The new period is used from the next step of EPOCH_NEXT.
   * - EPOCH_NEXT write while EN is set
     - Refused with an error.
   * - EPOCH_NEXT read while EN is set
     - EPOCH_NEXT steps in two halves, low word first and high word one
       cycle later, and its two words are not latched together. It is read
       coherently only while EN is 0.
   * - PPS_CTRL write and the tick of a whole second
     - The second is taken in the cycle after its tick by the EN in force
       in that cycle, which is the written value when the write is answered
       in that cycle or earlier. With EN = 1 that second gives its pulse and
       its PPS interrupt, and with EN = 0 it gives neither.
   * - PPS_CTRL.EN written 0 while a pulse waits for its delay or is high
     - The pulse completes.
   * - PPS_DELAY or PPS_WIDTH written while a pulse is under way
     - PPS_DELAY is taken at the whole second and PPS_WIDTH when the pulse
       rises, so a width written during the delay applies to that pulse.
   * - Whole second found while the delay of the previous one runs
     - The delay restarts.
   * - Pulse rise while ``pps_out`` is high
     - The width restarts and the output stays high.
   * - EVT_POP write with the FIFO full and a rising edge of ``event_in``
     - A write whose setup phase ends at or before the first clock edge that
       samples ``event_in`` high makes room for the edge. A later write
       removes the oldest stamp after the edge has been dropped and counted
       in EVT_OVERFLOW.
   * - ``event_in`` high when reset is released
     - Seen as a rising edge and stamped with count 0 and phase 15 when no
       tick has come yet.

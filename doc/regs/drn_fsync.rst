drn_fsync registers (region 9)
------------------------------

Base address 0x9000. Counters are 32 bits, wrap, and are cleared by a write
of any value. An event is added to its counter in the cycle after it
happens.

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 10 14 34

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description and side effects
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0xD7A0_0009
     - Region identification.
   * - 0x004
     - ``VERSION``
     - 31:0
     - RO
     - 0x0001_0000
     - Register map version.
   * - 0x008
     - ``SOFT_SHIFT``
     - 4:0
     - RW
     - 10
     - Right shift s from the scaled prompt to the soft symbol, one value
       for every channel. The reset value puts a noise-free prompt at 10. A
       write of a value above 23 is refused with an error and changes
       nothing. Bits 31:5 read 0 and must be written 0.
   * - 0x00C
     - ``LIMITS``
     - 3:0
     - RW
     - 3
     - ``MISS_LIMIT``, the consecutive missed syncs that return a synced
       channel to searching. 0 acts as 1.
   * -
     -
     - 11:8
     - RW
     - 3
     - ``FAIL_LIMIT``, the consecutive failed frame results that return a
       synced channel to searching and exclude its position. 0 acts as 1.
       Other bits read 0 and are ignored on write.
   * - 0x010
     - ``SYNC_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Frame sync confirmations.
   * - 0x014
     - ``SLIP_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Half-cycle slips detected.
   * - 0x018
     - ``MISS_LOSS_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Returns to searching after ``MISS_LIMIT`` missed syncs.
   * - 0x01C
     - ``FAIL_LOSS_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Returns to searching after ``FAIL_LIMIT`` failed frames.
   * - 0x020
     - ``INVALID_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Codeword read responses with ``last`` set and ``intact`` at 0.
   * - 0x024
     - ``JOB_DROP_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Jobs dropped because the job FIFO was full.
   * - 0x028
     - ``STALE_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Symbols dropped for a stale generation or a channel not started.
   * - 0x100 + 4c
     - ``CHAN_STATE[c]``
     - 0
     - RO
     - 0
     - Started since reset.
   * -
     -
     - 1
     - RO
     - 0
     - Synced.
   * -
     -
     - 2
     - RO
     - 0
     - Polarity (1 inverted).
   * -
     -
     - 3
     - RO
     - 0
     - A position is excluded after failed frames.
   * -
     -
     - 6:4
     - RO
     - 0
     - Open candidates (0 to 4).
   * -
     -
     - 11:8
     - RO
     - 0
     - Missed count.
   * -
     -
     - 15:12
     - RO
     - 0
     - Failed count.
   * -
     -
     - 25:16
     - RO
     - 0
     - Frame position P (ring index of the first sync symbol).

``CHAN_STATE[c]`` exists for c below the channel count of the build (80 or
20). It is read through the channel-state pipeline and answered within 7
cycles. All fields read 0 for a channel that has not been started. Writes to
read-only registers and accesses to other offsets answer with an error.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Clearing write of a counter and an increment of it in one cycle
     - The counter reads 0 and that increment is lost. An increment in the
       next cycle counts.
   * - SOFT_SHIFT written while symbols arrive
     - Symbols taken after the write use the new shift.
   * - LIMITS written while channels run
     - Syncs and frame results processed after the write are counted
       against the new limits.
   * - Read of CHAN_STATE[c] while channel c has work in progress
     - The read waits for the updates of channel c already in the state
       pipeline and returns the stored state. Symbols still in the input
       FIFO are not yet included.

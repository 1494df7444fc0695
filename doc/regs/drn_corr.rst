drn_corr registers
==================

The correlator region is region 7 (APB addresses 0x7000 to 0x7FFF). Offsets
are byte offsets within the region. Every access is answered three cycles
after the request is seen. A read of an unmapped offset, a write to a
read-only register and any access to a channel register at or above the
build's channel count returns an error and has no effect. Bits not listed
read as 0.

Channel c has a status register at 0x100 + 8c and an epoch register at
0x104 + 8c (c = 0 to 79 on the large build, 0 to 19 on the small build).
Both are copies that the slot writes back at the end of every visit, so they
are at most one sample period old.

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
     - 0xD7A0_0007
     - Region identification.
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x0001_0000
     - Register map version.
   * - 0x008
     - CONFIG
     - 7:0
     - RO
     - build
     - Number of channels (80 or 20).
   * -
     -
     - 11:8
     - RO
     - build
     - Number of engines (8 or 2).
   * -
     -
     - 13:12
     - RO
     - build
     - Number of sample inputs (3 or 1).
   * - 0x010
     - DISCARD_COUNT
     - 31:0
     - RW
     - 0
     - Mailbox entries discarded, which are updates of an idle slot or of
       another generation, op ``MBOX_NONE``, and entries for a channel
       beyond the build. A write of any value clears it. Wraps at 2^32.
   * - 0x014
     - LATE_COUNT
     - 31:0
     - RW
     - 0
     - Starts refused as late. A write clears it.
   * - 0x018
     - DUMP_DROP_COUNT
     - 31:0
     - RW
     - 0
     - Dumps lost to a full dump FIFO. A write clears it.
   * - 0x01C
     - MEAS_DROP_COUNT
     - 31:0
     - RW
     - 0
     - Measurement entries not sent because the next epoch arrived. A write
       clears it.
   * - 0x100 + 8c
     - CHAN_STATUS[c]
     - 1:0
     - RO
     - 0
     - Slot state: 0 idle, 1 armed, 2 running.
   * -
     -
     - 15:8
     - RO
     - 0
     - Generation of the slot.
   * -
     -
     - 16
     - RO
     - 0
     - Mailbox busy (an entry is waiting or not yet acknowledged).
   * - 0x104 + 8c
     - CHAN_EPOCH[c]
     - 31:0
     - RO
     - 0
     - Code periods completed since the start (the epoch count E).

The counters are 32 bits and wrap. An event is added to its counter two
cycles after it happens, and one cycle may add several events (one per
engine).

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Clearing write of a counter and an increment of it in one cycle
     - The write wins, so the counter reads 0 and the events of that
       increment are lost.
   * - Read of CHAN_STATUS or CHAN_EPOCH while the slot is visited
     - The read returns the copy written back at the end of the last
       completed visit.

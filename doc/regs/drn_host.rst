drn_host registers
==================

Register map
------------

The APB space is 64 KB. Address bits 15:12 select a 4 KB region, one per unit
(``drn_region_e``). Every region has an ID register at offset 0x000 reading
0xD7A0_00nn, nn being the region number, and a VERSION register at offset
0x004 reading 0x0001_0002 in regions 6 and 8 and 0x0001_0000 in the others.
Accesses to regions 12 to 15 and writes whose ``pstrb`` is not 0xF complete
with PSLVERR and have no effect. All registers are 32 bits wide and word
aligned. Address bits 1:0 are ignored.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 30 18

   * - Base
     - Region
     - Number
     - Unit
     - ID (offset 0x000)
   * - 0x0000
     - HOST
     - 0
     - ``drn_host``
     - 0xD7A0_0000
   * - 0x1000
     - TIME
     - 1
     - ``drn_time``
     - 0xD7A0_0001
   * - 0x2000
     - FE0
     - 2
     - ``drn_fe``, input 0
     - 0xD7A0_0002
   * - 0x3000
     - FE1
     - 3
     - ``drn_fe``, input 1
     - 0xD7A0_0003
   * - 0x4000
     - FE2
     - 4
     - ``drn_fe``, input 2
     - 0xD7A0_0004
   * - 0x5000
     - SNAP
     - 5
     - ``drn_snap``
     - 0xD7A0_0005
   * - 0x6000
     - ACQ
     - 6
     - ``drn_acq``
     - 0xD7A0_0006
   * - 0x7000
     - CORR
     - 7
     - ``drn_corr``
     - 0xD7A0_0007
   * - 0x8000
     - TRK
     - 8
     - ``drn_trk``
     - 0xD7A0_0008
   * - 0x9000
     - FSYNC
     - 9
     - ``drn_fsync``
     - 0xD7A0_0009
   * - 0xA000
     - LDPC
     - 10
     - ``drn_ldpc``
     - 0xD7A0_000A
   * - 0xB000
     - MSG
     - 11
     - ``drn_msg``
     - 0xD7A0_000B

In the small build the regions of inputs 1 and 2 (0x3000 and 0x4000) have no
front end and answer every access with PSLVERR.

Host region
-----------

The host region is region 0 (0x0000 to 0x0FFF). Every access is answered one
cycle after the request is seen (two APB wait states). A read of an unmapped
offset, a write to a read-only register and a refused write return PSLVERR
and have no effect. Bits not listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 9 15 9 7 12 48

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
     - 0xD7A0_0000
     - Region identifier.
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x0001_0000
     - Register map version.
   * - 0x008
     - HW_CONFIG
     - 7:0
     - RO
     - build
     - Number of channels (80 large, 20 small).
   * -
     -
     - 15:8
     - RO
     - build
     - Number of inputs (3 large, 1 small).
   * -
     -
     - 31:16
     - RO
     - build
     - Number of correlator engines (8 large, 2 small).
   * - 0x00C
     - BUS_TIMEOUTS
     - 31:0
     - RO
     - 0
     - Register accesses to other regions that were not answered within 16
       cycles. Wraps.
   * - 0x010
     - IRQ_RAW
     - 17:0
     - RW1C
     - 0
     - Raw interrupt status, one bit per ``drn_irq_e`` value. Writing 1 clears
       a bit. A set in the same cycle wins.
   * - 0x014
     - IRQ_ENABLE
     - 17:0
     - RW
     - 0
     - Interrupt enables.
   * - 0x018
     - IRQ_STATUS
     - 17:0
     - RO
     - 0
     - IRQ_RAW AND IRQ_ENABLE.
   * - 0x020
     - CMD
     - 1:0
     - RW
     - 0
     - Operation (``drn_cmd_op_e``), 1 start, 2 stop or 3 update. A write
       sends the command with a copy of the staging registers. It is
       refused (PSLVERR, no effect) while CMD_STATUS.BUSY is set or with
       operation 0. Reads return the last command sent.
   * -
     -
     - 14:8
     - RW
     - 0
     - Channel number. It is not checked here, and a channel at or above
       the channel count completes with ``CMD_BAD_CHANNEL``.
   * - 0x024
     - CMD_STATUS
     - 0
     - RO
     - 0
     - BUSY. A command has been sent and its completion has not arrived.
   * -
     -
     - 1
     - RO
     - 0
     - DONE. The last command sent has completed. Cleared when a command is
       sent.
   * -
     -
     - 6:4
     - RO
     - 0
     - Status of the last completed host command (``drn_cmd_status_e``, see
       the table below).
   * -
     -
     - 14:8
     - RO
     - 0
     - Channel of the last completed host command.
   * - 0x030
     - STG_SELECT
     - 1:0
     - RW
     - 0
     - Staged ``input_sel``, the sample input of the channel.
   * -
     -
     - 13:8
     - RW
     - 0
     - Staged ``prn``, carried into the message entries of the channel.
   * -
     -
     - 17:16
     - RW
     - 0
     - Staged ``spacing``, the early-late tap spacing in samples (1 to 3, 0
       acts as 1).
   * - 0x034
     - STG_TAPS
     - 13:0
     - RW
     - 0
     - Staged ``code.taps1``. The code fields of STG_TAPS to STG_LENGTH
       are those of ``drn_code_t`` (drn_cgen chapter).
   * -
     -
     - 29:16
     - RW
     - 0
     - Staged ``code.taps2``.
   * - 0x038
     - STG_INIT
     - 13:0
     - RW
     - 0
     - Staged ``code.init1``.
   * -
     -
     - 29:16
     - RW
     - 0
     - Staged ``code.init2``.
   * - 0x03C
     - STG_OUT
     - 13:0
     - RW
     - 0
     - Staged ``code.out1``.
   * -
     -
     - 29:16
     - RW
     - 0
     - Staged ``code.out2``.
   * - 0x040
     - STG_LENGTH
     - 13:0
     - RW
     - 0
     - Staged ``code.trunc1``.
   * -
     -
     - 29:16
     - RW
     - 0
     - Staged ``code.length``.
   * - 0x044
     - STG_CARRIER
     - 31:0
     - RW
     - 0
     - Staged ``carrier_word``, the carrier NCO word in 2^-32 cycles per
       sample. An update uses this field only.
   * - 0x048
     - STG_CODE
     - 31:0
     - RW
     - 0
     - Staged ``code_word``, the code NCO word in 2^-32 chips per sample.
   * - 0x04C
     - STG_FRACTION
     - 31:0
     - RW
     - 0
     - Staged ``code_fraction``, the code phase at the first sample in
       2^-32 chip.
   * - 0x050
     - STG_START_LO
     - 31:0
     - RW
     - 0
     - Staged ``start_count``, the sample count of the first sample of a
       start, bits 31:0.
   * - 0x054
     - STG_START_HI
     - 31:0
     - RW
     - 0
     - Staged ``start_count``, bits 63:32.

The command status field takes these values.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Value
     - Name
     - Meaning
   * - 0
     - ``CMD_OK``
     - The command took effect.
   * - 1
     - ``CMD_NOT_RUNNING``
     - Update of a channel that is not active, or a pending update retired
       by a loss of lock or a failed handover start.
   * - 2
     - ``CMD_START_LATE``
     - The start sample was at or before the sample in process when the
       correlator slot took the start. The channel is left inactive.
   * - 3
     - ``CMD_STALE``
     - A pending update retired because a handover restarted the channel.
   * - 4
     - ``CMD_BAD_CHANNEL``
     - Channel number at or above the channel count.

Ring blocks
-----------

The message ring block is at 0x100 and the measurement ring block at 0x200.
Both have the layout below (offsets relative to the block). Entry n of a
ring is written at BASE + (n mod 2^SIZE) x entry size, with entry sizes of
128 bytes (message) and 64 bytes (measurement). Offsets from +0x44 to +0xFC
are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 9 15 9 7 12 48

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - +0x00
     - CTRL
     - 0
     - RW
     - 0
     - ENABLE. Every write of CTRL loads this bit, so RESET and RESUME are
       written together with ENABLE = 1 to keep the ring enabled.
   * -
     -
     - 1
     - W1S
     - 0
     - RESET. Writing 1 requests a ring reset. Reads 1 while the reset is
       pending.
   * -
     -
     - 2
     - W1
     - 0
     - RESUME. Writing 1 clears STATUS.HALTED. Reads 0.
   * - +0x04
     - STATUS
     - 0
     - RO
     - 0
     - RUNNING. Entries are being issued.
   * -
     -
     - 1
     - RO
     - 0
     - HALTED. An error response stopped the ring.
   * -
     -
     - 2
     - RO
     - 1
     - IDLE. No burst of this ring is outstanding.
   * -
     -
     - 3
     - RO
     - 0
     - RESET_PENDING.
   * -
     -
     - 4
     - RO
     - 0
     - DRAINING. Responses are being retired after an error.
   * -
     -
     - 5
     - RO
     - 0
     - FULL. Set while (I - R) mod 2^16 is at least 2^SIZE.
   * -
     -
     - 10:8
     - RO
     - 0
     - Number of outstanding bursts (0 to 4).
   * -
     -
     - 14:12
     - RO
     - 0
     - Number of entries in the entry FIFO (0 to 4).
   * - +0x08
     - BASE_LO
     - 31:0
     - RW
     - 0
     - Ring base address, bits 31:0. Bits below the entry size (6:0 message,
       5:0 measurement) read 0. Writes refused while ENABLE is set.
   * - +0x0C
     - BASE_HI
     - AW-33:0
     - RW
     - 0
     - Ring base address, bits AW-1:32 (AW = ``axi_addr_width``, 40 in both
       builds). Writes refused while ENABLE is set.
   * - +0x10
     - SIZE
     - 3:0
     - RW
     - 0
     - Log2 of the number of entries (0 to 15). Writes refused while ENABLE is
       set.
   * - +0x14
     - WMARK
     - 15:0
     - RW
     - 0
     - Watermark. The advance interrupt is raised when an OKAY advances W
       and (W - R) mod 2^16, taken after the advance, is at least WMARK. A
       WMARK of 0 or 1 raises it on every advance.
   * - +0x18
     - ISSUE
     - 15:0
     - RO
     - 0
     - Issue index I.
   * - +0x1C
     - WRITE
     - 15:0
     - RO
     - 0
     - Published write index W.
   * - +0x20
     - READ
     - 15:0
     - RW
     - 0
     - Read index R, written by software. An R ahead of I makes the ring
       read as full.
   * - +0x24
     - OFFERED
     - 31:0
     - RO
     - 0
     - Entries accepted at the input.
   * - +0x28
     - PUBLISHED
     - 31:0
     - RO
     - 0
     - Entries published (W advances).
   * - +0x2C
     - DROPPED
     - 31:0
     - RO
     - 0
     - All dropped entries.
   * - +0x30
     - DROP_FULL
     - 31:0
     - RO
     - 0
     - Entries dropped on a full ring.
   * - +0x34
     - DROP_OFF
     - 31:0
     - RO
     - 0
     - Entries dropped while the ring was not running (disabled, halted,
       draining, resetting).
   * - +0x38
     - DROP_FIFO
     - 31:0
     - RO
     - 0
     - Entries dropped on a full entry FIFO (message ring only, 0 on the
       measurement ring).
   * - +0x3C
     - DROP_BUS
     - 31:0
     - RO
     - 0
     - Entries dropped by an error response, the failed one and every later
       outstanding one.
   * - +0x40
     - DROP_OVERRUN
     - 31:0
     - RO
     - 0
     - Entries of an old epoch dropped when a new epoch arrived (measurement
       ring only, 0 on the message ring).

Software writes ``READ`` with the free-running index of the next entry it will
read, so after reading entries R to W - 1 it writes W. The ring reset sets I,
W and R to 0 when it completes. The entry counters wrap at 2^32 and are
cleared only by ``rst_n``.

Requests that meet
------------------

A write of ``CMD`` or ``IRQ_RAW`` meets an event in the cycle after its setup
phase. A write of a ring register meets the ring writer one cycle later, two
cycles after the setup phase.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - IRQ_RAW write of 1 and a set of the same bit in one cycle
     - The bit stays set.
   * - CMD write while BUSY, also in the cycle the completion arrives
     - The write is refused. A completion in the same cycle still clears
       BUSY and sets DONE.
   * - Staging register written while a command is busy
     - The command keeps the copy taken by its CMD write.
   * - READ write and the full check of an entry in one cycle
     - The check uses the old R. The new R is used from the next cycle.
   * - READ write and an OKAY in one cycle
     - The watermark compare uses the old R.
   * - WMARK write and an OKAY in one cycle
     - The watermark compare uses the new WMARK.
   * - CTRL.ENABLE written 0 with bursts outstanding
     - The ring stops at once and later entries are dropped as DROP_OFF.
       The outstanding bursts complete, and their OKAYs advance W.
   * - CTRL.ENABLE written 0 and a grant of the same ring in one cycle
     - No burst of the ring is granted in that cycle, and an entry at the
       head is dropped as DROP_OFF. An entry granted one cycle earlier is
       written.
   * - CTRL.ENABLE written 1 with bursts outstanding
     - The ring runs once nothing is outstanding. Until then entries are
       dropped as DROP_OFF.
   * - CTRL.RESET with bursts outstanding
     - RESET_PENDING is set and entries are dropped as DROP_OFF. Responses
       still advance W and PUBLISHED. The reset completes in the first cycle
       with nothing outstanding.
   * - CTRL.RESET with ENABLE = 1 and a grant of the same ring in one cycle
     - The granted entry is written. RESET_PENDING is set from the next
       cycle, the OKAY of the entry advances W and PUBLISHED, and the reset
       completes after that response.
   * - Reset completion and a READ write in one cycle
     - R becomes 0.
   * - Error response with later bursts outstanding
     - HALTED is set, I returns to W and the ring drains. The failed entry
       and every later response of the ring count in DROP_BUS, and W stays
       at the failed entry.
   * - Error response and a grant of the same ring in one cycle
     - I returns to W. The granted burst is counted in DROP_BUS when its
       response arrives.
   * - CTRL.RESUME and an error response in one cycle
     - HALTED stays set.
   * - CTRL.RESUME while the ring drains
     - HALTED clears. The ring runs once nothing is outstanding.
   * - Message entry while the message FIFO is full
     - The entry is dropped as DROP_FIFO.
   * - Measurement record of a new epoch while entries of the old epoch wait
     - The old entries are dropped as DROP_OVERRUN when they reach the head.
       An old entry granted in the same cycle is written.
   * - BASE_LO, BASE_HI or SIZE write while ENABLE is set
     - The write is refused.

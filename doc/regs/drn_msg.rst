drn_msg registers (region 11)
-----------------------------

Base address 0xB000. Counters are 32 bits, wrap, and are cleared by a write
of any value. Every access is answered in the cycle after the request.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 12 14 32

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
     - 0xD7A0_000B
     - Region identification.
   * - 0x004
     - ``VERSION``
     - 31:0
     - RO
     - 0x0001_0000
     - Register map version.
   * - 0x008
     - ``TYPE_MASK_LO``
     - 31:0
     - RW
     - 0xFFFF_FFFF
     - Bit t enables message type t (0 to 31). A frame of a disabled type is
       dropped after the SOW reference is updated.
   * - 0x00C
     - ``TYPE_MASK_HI``
     - 31:0
     - RW
     - 0xFFFF_FFFF
     - Bit t enables message type 32 + t (32 to 63). Clear bit 31 to drop
       type 63 fill messages.
   * - 0x010
     - ``RELEASE_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Entries released to drn_host.
   * - 0x014
     - ``DROP_STALE_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Frames of a stale generation or a channel not started.
   * - 0x018
     - ``DROP_NOCONV_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Frames the decoder did not converge on.
   * - 0x01C
     - ``DROP_CRC_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Converged frames that failed the CRC.
   * - 0x020
     - ``DROP_SOW_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - CRC-passed frames with SOW of 604,800 or more.
   * - 0x024
     - ``DROP_MASKED_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Checked frames of a disabled type.
   * - 0x028
     - ``SOW_JUMP_COUNT``
     - 31:0
     - RO, write clears
     - 0
     - Checked frames, released or masked, whose SOW differs from the
       expected value.

Writes to read-only registers other than the counters and accesses to other
offsets answer with an error.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Clearing write of a counter and a frame decision that increments it
       in one cycle
     - The counter reads 0 and that increment is lost.
   * - TYPE_MASK write and a frame decision in one cycle
     - The decision uses the old mask. Decisions from the cycle in which the
       write is answered use the new mask.
   * - Channel start and a frame decision of that channel in one cycle
     - The decision uses the generation from before the start, and the SOW
       reference of the channel is left invalid.
   * - Channel started again while its frame is being checked
     - The frame is decided with the new generation and dropped as stale.

drn_msg: message checking
=========================

drn_msg takes each decoded frame from drn_ldpc, checks its CRC-24Q, extracts
the message type and the seconds of week (SOW), and releases the frame to
drn_host as a message ring entry only when the CRC has passed and the frame is
wanted. Every frame, released or not, is answered with a result to drn_fsync.
Frames are handled one at a time. Per-channel state (generation, started bit,
PRN and SOW reference valid bit) is kept in reset flops, and the SOW
reference values are kept in a small RAM.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``init_valid``, ``init``
     - in
     - Channel start with the new generation and PRN. Accepted in every
       cycle.
   * - ``frame_valid``, ``frame_ready``, ``frame``
     - in, out
     - Decoded frame (``drn_frame_t``), valid-ready.
   * - ``entry_valid``, ``entry_ready``, ``entry``
     - out, in
     - Message ring entry (``drn_msg_entry_t``), valid-ready.
   * - ``result_valid``, ``result``
     - out
     - One-cycle result per frame: channel, generation, ``pass``.
   * - ``evt_drop``
     - out
     - One-cycle interrupt event for a frame dropped for no convergence, a
       CRC failure or an SOW out of range.
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 11.

Bit order
---------

Message bit i (0 to 485) is ``frame.bits[485 - i]``, so bit 0, the first
decoded bit, is the most significant bit of the vector. The type is message
bits 0 to 5 (``frame.bits[485:480]``, first bit in the MSB) and the SOW is
message bits 6 to 25 (``frame.bits[479:460]``).

CRC
---

CRC-24Q uses the generator 0x1864CFB (``CRC24Q_POLY`` holds its low 24 bits),
an initial value of zero, no reflection and no final inversion. It covers
message bits 0 to 461, first bit first, and message bits 462 to 485 carry the
parity with the highest-order parity bit first. The check divides all 486 bits
and passes when the remainder is zero, which is the same as the parity
matching the CRC of the first 462 bits. The division runs over nine 54-bit
chunks, one per cycle.

Decision
--------

Each frame gets exactly one outcome, taken in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Order
     - Condition
     - Outcome
   * - 1
     - Channel not started, or ``frame.gen`` differs from the channel's
       generation
     - Dropped, ``DROP_STALE_COUNT``.
   * - 2
     - ``frame.converged`` is 0
     - Dropped, ``DROP_NOCONV_COUNT``, ``evt_drop``.
   * - 3
     - CRC fails
     - Dropped, ``DROP_CRC_COUNT``, ``evt_drop``.
   * - 4
     - SOW is 604,800 or more
     - Dropped, ``DROP_SOW_COUNT``, ``evt_drop``.
   * - 5
     - Type disabled in ``TYPE_MASK``
     - Dropped, ``DROP_MASKED_COUNT``.
   * - 6
     - Otherwise
     - Released as an entry, ``RELEASE_COUNT``.

The result sent to drn_fsync carries the frame's channel and generation and
``pass`` = ``frame.converged`` AND CRC passed, for every frame, including
stale ones (drn_fsync ignores those).

SOW continuity
--------------

A frame passes the continuity stage when its outcome is 5 or 6 (current
generation, converged, CRC passed, SOW in range). Such a frame, masked or
not, is compared with the channel's reference and then becomes the new
reference (its SOW and its ``seq``). With a valid reference (R_sow, R_seq),
the expected SOW is

    E = (R_sow + ((seq - R_seq) mod 2^16)) mod 604,800

and a frame whose SOW differs from E is a discontinuity. A released entry
carries it in flag bit ``MSG_FLAG_SOW_JUMP``, and ``SOW_JUMP_COUNT`` counts
every discontinuity, released or masked. Without a valid reference the flag
is 0. The end-of-week step from 604,799 to 0 is therefore continuous. A
frame that fails any earlier check leaves the reference untouched, so frames
after a CRC failure are still compared against the last good frame. A start
of the channel (``init``) invalidates the reference.

Entry
-----

The entry is built as ``drn_msg_entry_t``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``marker``
     - ``MSG_MARKER`` (0xB2B0)
   * - ``channel``, ``gen``
     - Frame channel (zero-extended) and generation
   * - ``prn``
     - PRN from the channel's last ``init``, zero-extended
   * - ``msg_type``, ``sow``
     - Type and SOW, zero-extended
   * - ``status``
     - ``frame.status`` in bits 11:0, bits 15:12 zero
   * - ``iterations``
     - ``frame.iterations``, zero-extended
   * - ``flags``
     - Bit 0 SOW discontinuity, bit 1 ``frame.polarity``, others zero
   * - ``seq``, ``rx_count``
     - From the frame
   * - ``reserved``
     - Zero
   * - ``payload``
     - ``{frame.bits, 26'b0}``, so message bit i is payload bit 511 - i

An assertion divides every released payload by the CRC polynomial again and
fails on a nonzero remainder.

Timing
------

A frame is accepted in a cycle with ``frame_ready`` high. ``frame_ready``
then stays low for 10 cycles: nine CRC cycles and the decision cycle. The
decision waits while a previous entry is still waiting for ``entry_ready``,
so ``frame_ready`` stays low longer only while drn_host holds
``entry_ready`` low. drn_host drops entries itself when its FIFO is full and
normally keeps ``entry_ready`` high. The next frame can be accepted in the
cycle after the decision. ``result_valid`` and ``evt_drop`` pulse, and
``entry_valid`` rises, in the cycle after the decision, which is 11 cycles
after the accepting cycle.

Ordering
--------

A start and a decision for the same channel in the same cycle are both
applied. The decision uses the generation from before the start, and the
reference is left invalid. A frame whose channel is started again while the
frame is being checked is decided with the new generation and dropped as
stale. A mask write takes effect for decisions from the cycle in which the
write is answered. The order of the per-channel state and the frames of other
channels is free.

Reset and soft controls
-----------------------

``rst_n`` clears every started bit, every reference valid bit, the
counters, the mask (to all types enabled) and the frame in progress. A frame
in progress is lost without a result. ``frame_ready`` is low during reset and
in the first cycle after it is released, and ``entry_valid`` and
``result_valid`` are low. There is no other soft control. A start clears the
channel's reference.

Not built
---------

Nothing of the above is left out.

Interface
=========

This chapter specifies what is seen at the ports and in the registers of
``drn_top``. Unit chapters give the behaviour behind each register region.

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n`` (asynchronous assert)
and ``event_in`` (asynchronous, synchronized inside). Widths marked n are per
sample input (3 on the large build, 1 on the small build).

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 613.8 MHz.
   * - ``rst_n``
     - in
     - 1
     - Reset, active low. Asserts asynchronously, released through a
       two-flop synchronizer.
   * - ``in_valid[n]``
     - in
     - 1 per input
     - Sample strobe, at most one per 10 cycles per input. A strobe less than
       10 cycles after the previous accepted strobe of the same input is
       dropped and counted.
   * - ``in_i[n]``, ``in_q[n]``
     - in
     - 4 per input
     - Two's complement sample, valid with ``in_valid``.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 16
     - Byte address. Bits 15:12 select the region, bits 11:0 the register.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data.
   * - ``pstrb``
     - in
     - 4
     - Write strobes. A write with ``pstrb`` other than ``4'hF`` is refused.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 completion and error.
   * - ``awid`` .. ``awprot``, ``awvalid``, ``awready``
     - out, in
     - AXI4
     - Write address channel. ``awaddr`` is 40 bits. ``awid`` is constant,
       ``awburst`` is INCR, ``awsize`` is 8 bytes.
   * - ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``
     - out, in
     - 64 data
     - Write data channel. ``wstrb`` is all ones.
   * - ``bid``, ``bresp``, ``bvalid``, ``bready``
     - in, out
     - AXI4
     - Write response channel.
   * - ``event_in``
     - in
     - 1
     - Asynchronous event, time-stamped on its rising edge.
   * - ``pps_out``
     - out
     - 1
     - Pulse per second aligned to receiver time.
   * - ``irq``
     - out
     - 1
     - Interrupt, a level.

Reset behaviour at the ports
----------------------------

While the logic is in reset, and in the cycle the synchronized reset is
released, ``pready`` is low, ``awvalid`` and ``wvalid`` are low, ``bready`` is
low, ``pps_out`` and ``irq`` are low, and sample strobes are ignored. An APB
transfer that is in progress when ``rst_n`` asserts is abandoned without
completion. The first APB transfer can start in the first cycle after the
release, and its setup phase is then accepted normally.

Register space
--------------

The 64 KB APB space is split into 4 KB regions, one per unit. Every region
starts with an identification register and a version register.

.. list-table::
   :header-rows: 1

   * - Base
     - Region
     - Unit
   * - 0x0000
     - 0
     - ``drn_host``
   * - 0x1000
     - 1
     - ``drn_time``
   * - 0x2000, 0x3000, 0x4000
     - 2, 3, 4
     - ``drn_fe`` for inputs 0, 1 and 2
   * - 0x5000
     - 5
     - ``drn_snap``
   * - 0x6000
     - 6
     - ``drn_acq``
   * - 0x7000
     - 7
     - ``drn_corr``
   * - 0x8000
     - 8
     - ``drn_trk``
   * - 0x9000
     - 9
     - ``drn_fsync``
   * - 0xA000
     - 10
     - ``drn_ldpc``
   * - 0xB000
     - 11
     - ``drn_msg``

Offset 0x000 of region nn reads ``0xD7A0_00nn``, and offset 0x004 reads the
version of the region's map, ``0x0001_0001`` for ``drn_acq`` and ``drn_trk``
and ``0x0001_0000`` for every other region. A region whose unit is absent (front ends 1 and 2 on
the small build), regions 12 to 15 and unmapped offsets answer with
``pslverr``. Writes to read-only registers answer with ``pslverr`` and change
nothing.

Accesses are served one at a time in APB order. A unit register access takes
between one and eight wait states. When a register write and a hardware update
meet on one register in the same cycle, the unit chapter states the outcome.

Interrupts
----------

``drn_host`` keeps one raw status bit per source, set by a one-cycle event
from its unit, an enable bit, and a write-one-to-clear register. ``irq`` is the
registered OR of raw AND enable.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - Acquisition search done
   * - 1
     - Acquisition handover issued
   * - 2
     - Channel command done
   * - 3
     - Armed start failed
   * - 4
     - Loss of code lock
   * - 5
     - Channel released after the last re-search
   * - 6
     - Half-cycle slip
   * - 7
     - Frame sync confirmed
   * - 8
     - Decoder job dropped
   * - 9
     - Message dropped
   * - 10
     - Message ring write index advanced
   * - 11
     - Measurement ring write index advanced
   * - 12
     - Message ring halted
   * - 13
     - Measurement ring halted
   * - 14
     - Event captured
   * - 15
     - PPS
   * - 16
     - Blank run cap reached
   * - 17
     - Saturation count over limit

Message ring entry
------------------

A message entry is 128 bytes, written as one 16-beat INCR burst. Beat k is
bytes 8k to 8k + 7, little-endian.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 15:0
     - Marker ``0xB2B0``
   * - 0
     - 23:16
     - Channel
   * - 0
     - 31:24
     - Generation
   * - 0
     - 39:32
     - PRN
   * - 0
     - 47:40
     - Message type
   * - 0
     - 63:48
     - Status symbols (12 bits, first symbol in bit 59)
   * - 1
     - 31:0
     - Seconds of week
   * - 1
     - 39:32
     - LDPC iterations used
   * - 1
     - 47:40
     - Flags (bit 40 SOW discontinuity, bit 41 polarity inverted)
   * - 1
     - 63:48
     - Frame sequence number
   * - 2
     - 63:0
     - Receive sample count of the frame's first sync symbol
   * - 3 to 7
     - 63:0
     - Zero
   * - 8 to 15
     - 63:0
     - Decoded bits in a 512-bit field F, beat 8 holding F[63:0]. Message
       bit i (bit 0 is the first decoded bit) is F[511 - i], and F[25:0] is
       zero.

Measurement ring entry
----------------------

A measurement entry is 64 bytes, written as one 8-beat INCR burst, with the
same byte order as a message entry. One entry is written for every active
channel of an epoch, and all entries of an epoch carry the same sample count.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 15:0
     - Marker ``0xB2B1``
   * - 0
     - 23:16
     - Channel
   * - 0
     - 31:24
     - Generation
   * - 0
     - 39:32
     - C/N0
   * - 0
     - 41:40
     - Lock state (bit 40 code lock, bit 41 phase lock)
   * - 0
     - 61:48
     - Chip index of the code phase
   * - 1
     - 63:0
     - Sample count of the epoch
   * - 2
     - 63:0
     - Receiver time offset in force at the epoch
   * - 3
     - 31:0
     - Code epoch count
   * - 3
     - 63:32
     - Code phase fraction, 2^-32 chip
   * - 4
     - 63:0
     - Carrier phase in 2^-32 cycles, 64-bit two's complement (bits 63:32
       are the cycle count)
   * - 5
     - 31:0
     - Carrier word in force
   * - 6 to 7
     - 63:0
     - Zero

The carrier phase already contains the half-cycle correction of frame sync.
When the channel's carrier sense bit is set at the epoch sample, half a cycle
(2^31) has been added to beat 4, so software uses beat 4 as it stands. All
bits not listed are zero.

Register regions
----------------

.. include:: regs/drn_host.rst
.. include:: regs/drn_time.rst
.. include:: regs/drn_fe.rst
.. include:: regs/drn_snap.rst
.. include:: regs/drn_acq.rst
.. include:: regs/drn_corr.rst
.. include:: regs/drn_trk.rst
.. include:: regs/drn_fsync.rst
.. include:: regs/drn_ldpc.rst
.. include:: regs/drn_msg.rst

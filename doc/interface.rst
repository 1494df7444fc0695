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
       dropped and counted in ``EARLY``. Input 0 is the timing master, and
       inputs 1 and 2 must strobe 0 to 9 cycles after it. An input with no
       strobe in that window gives a zero sample for the tick (counted in
       ``UNDERRUN``), and a strobe outside every window is discarded
       (counted in ``STALE``).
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
     - Byte address. Bits 15:12 select the region, bits 11:2 the register.
       Bits 1:0 are ignored.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data. ``prdata`` is 0 outside the completing cycle of a read.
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
   * - ``awid``
     - out
     - 4
     - Always 0.
   * - ``awaddr``
     - out
     - 40
     - Entry address, aligned to the entry size (128 or 64 bytes), so no
       burst crosses a 4 KB boundary.
   * - ``awlen``
     - out
     - 8
     - 15 for a message entry, 7 for a measurement entry.
   * - ``awsize``, ``awburst``
     - out
     - 3, 2
     - 3 (8 bytes) and INCR.
   * - ``awlock``, ``awcache``, ``awprot``
     - out
     - 1, 4, 3
     - 0, 0b0010 (modifiable, not bufferable) and 0b010 (unprivileged,
       non-secure, data).
   * - ``awvalid``, ``awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``wdata``, ``wstrb``, ``wlast``
     - out
     - 64, 8, 1
     - Write data. ``wstrb`` is 0xFF. Beat k carries bytes 8k to 8k + 7 of
       the entry.
   * - ``wvalid``, ``wready``
     - out, in
     - 1
     - Write data handshake.
   * - ``bid``, ``bresp``
     - in
     - 4, 2
     - Write response. ``bid`` must be 0. ``bresp`` SLVERR or DECERR is an
       error, and EXOKAY must not be returned.
   * - ``bvalid``, ``bready``
     - in, out
     - 1
     - Write response handshake. ``bready`` is high in every cycle after
       the release cycle.
   * - ``event_in``
     - in
     - 1
     - Asynchronous event, time-stamped on its rising edge. It must stay
       high and low for at least two cycles each for every edge to be seen.
   * - ``pps_out``
     - out
     - 1
     - Pulse per second aligned to receiver time.
   * - ``irq``
     - out
     - 1
     - Interrupt, a level.

Handshakes between units
------------------------

The units of ``drn_top`` are placed as separate blocks, and every port of a
block is given 30 % of the period outside it. Every valid and every ready
that crosses a unit boundary must therefore be driven by a flop of the unit
that sends it, and no signal may run combinationally from an input of a unit
to one of its outputs, except for the paths that the architecture chapter
lists (section Unit boundaries). The ports of ``drn_top`` follow the same rule,
because they are the ports of ``drn_fe``, ``drn_time`` and ``drn_host``.

The mailbox writes of ``drn_trk`` to ``drn_corr`` have no ready.
``drn_corr`` exports one empty flag per channel (``mbox_empty``, a flop each),
and a word is written in the cycle in which ``mbox_valid`` and the flag of
the word's channel are high. Both units decide the write from the same flag
in the same cycle.

The re-search port of ``drn_acq`` ends in an input register of two entries.
``research_ready`` is high while that register has room, and ``drn_acq``
checks a request for duplicates and for room in its queue only in the cycle
after it accepted the request.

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
version of the region's map, ``0x0001_0002`` for ``drn_acq`` and ``drn_trk``
and ``0x0001_0000`` for every other region. A region whose unit is absent
(front ends 1 and 2 on the small build), regions 12 to 15 and unmapped
offsets answer with ``pslverr``. Writes to read-only registers answer with
``pslverr`` and change nothing. The page of each region lists the outcome
wherever a register access and a hardware update or another request meet on
one register or resource.

APB transfers
-------------

Transfers are served one at a time in APB order. The block takes the
address and data in the setup phase and completes the transfer with one
``pready`` pulse in the access phase. A unit that answers k cycles after it
sees the request completes the transfer with k + 1 wait states.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Transfer
     - Wait states
   * - Region 12 to 15, or a write with ``pstrb`` other than ``4'hF``
     - 0, with ``pslverr``
   * - Region of an absent front end
     - 1, with ``pslverr``
   * - Host region, ``drn_time``, ``drn_fe``, ``drn_snap``, ``drn_acq``,
       ``drn_trk``, ``drn_msg``
     - 2
   * - ``drn_ldpc``
     - 2, or 3 for a read of ``TABLE[e]`` that is not refused
   * - ``drn_fsync``
     - 2, or up to 8 for a read of ``CHAN_STATE[c]``
   * - ``drn_corr``
     - 4
   * - A unit that has not answered after 16 cycles
     - 16, with ``pslverr``, and ``BUS_TIMEOUTS`` increments

A late answer to a timed-out request is ignored unless a new request to the
same unit is pending, which takes it as its own answer. A refused access answers
with ``pslverr`` and changes nothing.

AXI bursts
----------

Every ring entry is written as one burst. Bursts of the two rings are
granted in round-robin order per burst, the message ring first after reset,
and at most four bursts are outstanding over both rings. ``awvalid`` and the
first ``wvalid`` rise in the same cycle, the two channels then run
independently, and write data may be accepted before its address. Every
valid holds its signals stable until accepted. Because one ID is used,
responses are taken in issue order, each for the oldest outstanding burst.

Reset behaviour at the ports
----------------------------

The synchronized reset is released at the second rising edge of ``clk`` at
which ``rst_n`` is high, and the cycle that this edge starts is the release
cycle. While the logic is in reset, and in the release cycle, ``pready`` is
low, ``awvalid`` and ``wvalid`` are low, ``bready`` is low, ``pps_out`` and
``irq`` are low, and sample strobes are ignored. An APB transfer that is in
progress when ``rst_n`` asserts is abandoned without completion. The first APB
transfer can start in the release cycle, and its setup phase is then accepted
normally. A transfer whose setup phase falls in reset is taken in its access
phase. A burst that has started when ``rst_n`` asserts is abandoned, so the
AXI interconnect and memory must be reset together with the block.

Interrupts
----------

``drn_host`` keeps one raw status bit per source in ``IRQ_RAW``, an enable
bit per source in ``IRQ_ENABLE``, and ``IRQ_STATUS`` (raw AND enable). A raw
bit is set in the cycle after its event and cleared by writing 1 to it.
``irq`` is the registered OR of ``IRQ_STATUS``, one cycle behind it.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Bit
     - Event
   * - 0
     - Acquisition search done.
   * - 1
     - Acquisition handover issued.
   * - 2
     - Host channel command done (``CMD_STATUS.DONE`` set).
   * - 3
     - Channel start completed with ``CMD_START_LATE``, from a host command
       or from a handover.
   * - 4
     - Loss of code lock.
   * - 5
     - Channel released after the last re-search.
   * - 6
     - Half-cycle slip.
   * - 7
     - Frame sync confirmed.
   * - 8
     - Decoder job dropped (queue full, stale, invalid codeword or flush).
   * - 9
     - Frame dropped by ``drn_msg`` for no convergence, a CRC failure or a
       SOW out of range.
   * - 10
     - Message ring write index advanced with (W - R) mod 2^16 at least
       ``WMARK``.
   * - 11
     - Measurement ring write index advanced, same rule.
   * - 12
     - Message ring halted by an error response.
   * - 13
     - Measurement ring halted by an error response.
   * - 14
     - Event stamp entered the event FIFO.
   * - 15
     - PPS, in the first cycle of the pulse, also when ``PPS_WIDTH`` is 0.
   * - 16
     - Blank run cap reached on any input.
   * - 17
     - Saturation count over ``SAT_LIMIT`` on any input.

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

Requests that meet
------------------

The outcomes below concern the ports. Register outcomes are listed on the
page of each region.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - ``rst_n`` asserts during an APB transfer
     - The transfer is abandoned without ``pready``.
   * - ``rst_n`` asserts during an AXI burst
     - The burst is abandoned, its remaining beats are never sent and its
       response is not awaited.
   * - A unit answers after its request timed out
     - The answer is ignored, because the transfer has already completed
       with ``pslverr``. A new request to the same unit that is pending
       takes it as its own answer.
   * - Both rings have an entry to issue
     - Bursts alternate per burst, the message ring first after reset.
   * - ``bvalid`` with no burst outstanding
     - Not allowed. The response is taken and ignored.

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

drn_host
========

``drn_host`` connects the block to software and memory. It contains four
parts:

* an APB4 slave that serves its own register region and forwards every other
  region to the owning unit (``drn_host_apb``),
* the host register file with the shadowed channel command and the interrupt
  registers (``drn_host_regs``),
* a ring writer that stores message entries and measurement entries in two
  rings in memory through a 64-bit AXI4 write master (``drn_host_ring_writer``,
  made of two ``drn_host_ring`` instances and one ``drn_host_axi``),
* the measurement entry packer and epoch tracker (in ``drn_host`` itself).

Everything runs on ``clk`` and is reset by ``rst_n``. The register map is in
the ``drn_host`` registers chapter.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``psel`` .. ``pslverr``
     - in, out
     - APB4 slave, 16-bit address, 32-bit data. ``pprot`` is ignored.
   * - ``aw*``, ``w*``, ``b*``
     - out, in
     - AXI4 write master, 64-bit data, ``Cfg.axi_addr_width`` address bits,
       ``AXI_ID_W`` id bits. No read channels.
   * - ``irq``
     - out
     - Interrupt level.
   * - ``reg_req``, ``reg_rsp``
     - out, in
     - Register bus to the other units, one request and response per region.
       ``reg_req[0]`` is tied to zero and ``reg_rsp[0]`` is ignored.
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - out, in, out
     - Channel command to ``drn_trk`` (``drn_chan_cmd_t``), held until
       accepted.
   * - ``cmd_done_valid``, ``cmd_done``
     - in
     - Command completion from ``drn_trk`` (``drn_cmd_done_t``).
   * - ``msg_valid``, ``msg_ready``, ``msg``
     - in, out, in
     - Message ring entries from ``drn_msg`` (``drn_msg_entry_t``).
   * - ``meas_valid``, ``meas_ready``, ``meas``
     - in, out, in
     - Measurement records from ``drn_corr`` (``drn_meas_t``).
   * - ``irq_src``
     - in
     - One-cycle event pulses of the other units, one bit per ``drn_irq_e``
       value.

Register access
---------------

The APB front end takes a transfer in the first cycle in which ``psel`` is
high while it is idle. That is normally the setup phase. Address bits 15:12
select the region (``drn_region_e``). The transfer is refused at once when the
region number is 12 or more, or when it is a write whose ``pstrb`` is not
0xF. A refused transfer completes in the following cycle with ``pslverr``
high, ``prdata`` zero and no effect anywhere.

Every other transfer is forwarded as ``reg_req`` from the cycle after it was
taken, with address bits 11:2 of ``paddr`` (bits 1:0 forced to zero),
``pwrite`` and ``pwdata``. The request is held stable until the unit raises
``reg_rsp.ready``. In the cycle after that, ``pready`` is high for one cycle
with ``prdata`` set to ``reg_rsp.rdata`` for reads (zero for writes) and
``pslverr`` set to ``reg_rsp.error``. The host region is answered by the host
register file one cycle after its request appears, so a host register access
has two wait states and an access to a unit that answers k cycles after its
request has k + 1 wait states.

Units must answer within 8 cycles. When a request has been held for 16 cycles
without an answer, the front end withdraws it and completes the transfer with
``pslverr`` high after 16 wait states, and ``BUS_TIMEOUTS`` increments. A late
answer to a withdrawn request is ignored when no request to the same region
is pending, because the front end only samples the ready of a region while
its request is pending. A late answer that meets a new request to the same
region is taken as its answer.

Channel commands
----------------

Software writes the staging registers (``STG_*``) and then the command word
``CMD`` with an operation (``drn_cmd_op_e``) and a channel number. The write
copies the staging registers and the command word into ``cmd`` in the same
step, raises ``cmd_valid`` one cycle after the host register file sees the
access, and sets ``busy``. ``cmd_valid`` drops in the cycle after
``cmd_ready`` is seen high. The staging registers can be rewritten as soon as
the ``CMD`` write has completed, because ``cmd`` holds its own copy.

``busy`` clears in the cycle after a ``cmd_done_valid`` pulse with
``cmd_done.host`` set. That pulse also stores ``cmd_done.status`` and
``cmd_done.channel`` in ``CMD_STATUS`` and sets its ``DONE`` bit. A ``CMD``
write while ``busy`` is set, or with the operation ``CMD_NONE``, is refused
with PSLVERR and changes nothing. A ``CMD`` write in the same cycle as the
completion of the previous command still sees ``busy`` and is refused. The
channel number is passed on unchecked, and ``drn_trk`` answers an invalid one
with ``CMD_BAD_CHANNEL``.

Completions with ``cmd_done.host`` clear (handover starts) leave ``busy`` and
``CMD_STATUS`` alone.

Interrupts
----------

``IRQ_RAW`` holds one bit per ``drn_irq_e`` value. A bit is set in the cycle
after its event pulse and cleared by writing 1 to it. When a set and a clear
of the same bit fall in the same cycle, the bit stays set. ``irq`` is a
register holding the OR of ``IRQ_RAW`` AND ``IRQ_ENABLE``, one cycle behind
them. The host raises six of the sources itself, ORed with the corresponding
``irq_src`` bits:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Source
     - Event
   * - ``IRQ_CMD_DONE``
     - ``cmd_done_valid`` with ``cmd_done.host`` set.
   * - ``IRQ_START_FAIL``
     - ``cmd_done_valid`` with status ``CMD_START_LATE``, from a host command
       or a handover.
   * - ``IRQ_MSG_RING``, ``IRQ_MEAS_RING``
     - Write index advance of the ring that passes its watermark (see below).
   * - ``IRQ_MSG_HALT``, ``IRQ_MEAS_HALT``
     - Error response that halts the ring.

Ring writer
-----------

Each ring lives in memory at ``BASE`` and holds ``2^SIZE`` entries
(``SIZE`` from 0 to 15). Message entries are 128 bytes (16 beats) and
measurement entries are 64 bytes (8 beats). The bits of ``BASE`` below the
entry size read as zero, so every entry is aligned to its size and no burst
crosses a 4 KB boundary. The ring itself may cross such boundaries.

Three 16-bit free-running indices describe each ring:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Index
     - Register
     - Meaning
   * - I
     - ``ISSUE``
     - Next entry to be issued on the bus. Entries from W to I - 1 are in
       flight.
   * - W
     - ``WRITE``
     - Published write index. Entries below W are in memory.
   * - R
     - ``READ``
     - Written by software, the index of the next entry it will read.

Entry n is stored at ``BASE + (n mod 2^SIZE) x entry size``. Software reads
entries R to W - 1 and then writes the new R. The ring is full when
(I - R) mod 2^16 is at least ``2^SIZE``. An R that is ahead of I therefore
makes the ring look full, so a wrong R loses entries instead of overwriting
unread ones.

Entry FIFOs
~~~~~~~~~~~

Each ring has a four-entry FIFO in front of the bus. ``msg_ready`` is high in
every cycle after the release cycle. A message entry that finds its FIFO full
is dropped and counted in ``DROP_FIFO``, so ``drn_msg`` is never held by the
bus.

``meas_ready`` is high when the measurement FIFO has room (and not in reset or
the release cycle), for active and inactive records alike. The measurement
stream is held rather than dropped because ``drn_corr`` keeps each epoch in
its own measurement buffer, which avoids a second epoch-sized buffer in the
host. ``DROP_FIFO`` of the measurement ring stays zero. Records with
``active`` clear are consumed without an entry and are not counted.

Issue
~~~~~

In every cycle the entry at the head of a FIFO is checked in this order:

#. The record's ``count`` differs from the current epoch (measurement ring
   only). The entry is dropped and counted in ``DROP_OVERRUN``.
#. The ring is not running. The entry is dropped and counted in
   ``DROP_OFF``.
#. The ring is full. The entry is dropped and counted in ``DROP_FULL``.
#. Otherwise the entry requests the bus. It is issued when the AXI master
   grants it.

A ring is running when ``ENABLE`` is set, ``HALTED`` is clear, no ring reset
is pending, and it was either already running or had nothing outstanding. A
disable, an error and a reset request therefore stop a ring at once, while a
start (enable, resume or the end of a reset) waits until every outstanding
burst of the ring has been answered. While a ring is stopped its FIFO drains
at one entry per cycle through rule 2.

The entry address is computed from I into a register, so a ring makes no bus
request in the cycle after I changes. Because one burst takes at least eight
data cycles, this never costs bandwidth in normal operation.

AXI master
~~~~~~~~~~

The master grants one burst at a time to the two rings in round-robin order,
starting with the message ring after reset. A grant needs the address channel
to be free (or its address accepted in this cycle), the data channel to be
free (or its last beat accepted in this cycle) and fewer than four bursts
outstanding over both rings. A granted entry leaves its FIFO and I increments.
While ``awready`` and ``wready`` stay high and fewer than four bursts are
outstanding, every entry is granted or dropped within 4 x (16 + 8 + 2) = 104
cycles of entering its FIFO, and a granted entry's address and first data beat
are valid in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Signal
     - Value
   * - ``awid``
     - 0 for every burst.
   * - ``awlen``
     - 15 (message) or 7 (measurement).
   * - ``awsize``, ``awburst``
     - 3 (8 bytes), INCR.
   * - ``awlock``, ``awcache``, ``awprot``
     - 0, 0b0010 (modifiable, not bufferable, so the response comes from the
       memory), 0b010 (unprivileged, non-secure, data).
   * - ``wstrb``
     - 0xFF.

``awvalid`` and the first ``wvalid`` rise in the cycle after the grant. Beat k
carries bits 64k + 63 to 64k of the entry, so beat 0 is the low 64 bits.
``wlast`` is set on the final beat. ``awvalid`` and ``wvalid`` stay high and
their signals stable until accepted. Address and data channels run
independently, and write data may be accepted before its address.

``bready`` is high in every cycle after the release cycle. All bursts use one ID, so responses return in issue order and each
one belongs to the oldest outstanding burst. ``bresp`` values SLVERR and
DECERR are errors and OKAY is success. ``bid`` is not decoded.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Response
     - Effect on its ring
   * - OKAY, ring not draining
     - W increments and ``PUBLISHED`` increments.
   * - Error, ring not draining
     - W stays at the failed entry, I is set to W, ``HALTED`` is set, the
       ring drains and ``DROP_BUS`` increments. ``IRQ_*_HALT`` is raised.
   * - Any response while draining
     - ``DROP_BUS`` increments. W does not move.

A ring drains from its first error response until its last outstanding burst
has been answered. Every entry that was in flight when the error arrived is
therefore counted once, as its own response is retired. If a burst of the
ring is granted in the same cycle as the error, I still returns to W and the
granted burst is counted when its response arrives.

The advance interrupt (``IRQ_MSG_RING`` or ``IRQ_MEAS_RING``) is raised in
the cycle after an OKAY that advances W when (W - R) mod 2^16, taken after
the advance, is at least ``WMARK``. A ``WMARK`` of 0 or 1 raises it on every
advance. Counted from the B handshake, the raw bit is set two cycles later
and ``irq`` rises three cycles later.

Measurement entries
~~~~~~~~~~~~~~~~~~~

The host tracks the current epoch as the ``count`` of the last accepted
measurement record, active or not. A record whose ``count`` differs from the
current epoch starts a new epoch. Every entry still in the measurement FIFO at
the end of that cycle belongs to the old epoch, and it is dropped as an
overrun when it reaches the head (rule 1 above). An entry granted in the same
cycle is written. Records that ``drn_corr`` itself never delivers are not
seen by the host and are not counted here.

A measurement entry holds one active record, laid out as ``drn_meas_entry_t``
(in ``drn_host_pkg``):

.. list-table::
   :header-rows: 1
   :widths: 10 14 20 56

   * - Beat
     - Bits
     - Field
     - Content
   * - 0
     - 15:0
     - marker
     - 0xB2B1
   * - 0
     - 23:16
     - channel
     - ``meas.channel``, zero-extended
   * - 0
     - 31:24
     - gen
     - ``meas.gen``
   * - 0
     - 39:32
     - cn0
     - ``meas.cn0``
   * - 0
     - 41:40
     - lock
     - ``meas.lock``
   * - 0
     - 61:48
     - chip
     - ``meas.chip``
   * - 1
     - 63:0
     - count
     - ``meas.count``, sample count of the epoch
   * - 2
     - 63:0
     - offset
     - ``meas.offset``, receiver time offset in force
   * - 3
     - 31:0
     - epoch
     - ``meas.epoch``, code epoch count
   * - 3
     - 63:32
     - code_fraction
     - ``meas.code_fraction``
   * - 4
     - 31:0
     - carrier_fraction
     - ``meas.carrier_fraction``
   * - 4
     - 63:32
     - carrier_cycles
     - ``meas.carrier_cycles``
   * - 5
     - 31:0
     - carrier_word
     - ``meas.carrier_word``

All other bits, including beats 6 and 7, are zero. A message entry is the
``drn_msg_entry_t`` record exactly as received, beat 0 being its low 64 bits.

Counters
~~~~~~~~

Each ring has 32-bit counters that wrap and are cleared only by ``rst_n``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Increments on
   * - ``OFFERED``
     - Every entry accepted at the input (message entries, and active
       measurement records).
   * - ``PUBLISHED``
     - Every W advance.
   * - ``DROPPED``
     - Every drop of any reason. It can advance by up to three in one cycle
       (one input drop, one head drop, one response).
   * - ``DROP_FULL``, ``DROP_OFF``, ``DROP_OVERRUN``
     - Head drops, rules 3, 2 and 1.
   * - ``DROP_FIFO``
     - Message entries that found the FIFO full.
   * - ``DROP_BUS``
     - Responses retired without advancing W.

The counters add the events of the previous cycle, so they trail W, I and
the FIFO by one cycle. This keeps the full test out of the counter adders.
In every cycle ``OFFERED = PUBLISHED + DROPPED + Q + O`` (modulo 2^32), where
Q and O are the FIFO occupancy (``STATUS.QUEUED``) and the outstanding burst
count (``STATUS.OUTSTANDING``) of the previous cycle, and ``DROPPED`` is the
sum of the five reason counters. When a ring has been idle with an empty FIFO
for two cycles, every offered entry has been either published or counted as
dropped.

Soft controls
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Control
     - Effect
   * - ``CTRL.ENABLE`` = 0
     - The ring stops at once. Outstanding bursts complete and their OKAYs
       still advance W. ``BASE`` and ``SIZE`` become writable.
   * - ``CTRL.ENABLE`` = 1
     - The ring runs once nothing is outstanding.
   * - ``CTRL.RESUME``
     - Clears ``HALTED``. The ring runs once it has drained and nothing is
       outstanding. An error response in the same cycle wins and keeps
       ``HALTED`` set.
   * - ``CTRL.RESET``
     - Sets a pending reset that completes in the first cycle with nothing
       outstanding. Completion sets I, W and R to 0 and clears ``HALTED``.
       Counters, the FIFO contents and the other registers are kept. Entries
       reaching the head while the reset is pending are dropped as
       ``DROP_OFF``. A ``READ`` write in the completion cycle is lost.
   * - ``CMD``
     - See channel commands. There is no abort of a busy command.

``STATUS.IDLE`` shows that the ring has nothing outstanding, so a halt, a
re-enable and a reset are complete when ``IDLE`` is set and ``RESET`` reads 0.

Reset
-----

``rst_n`` clears every control register, index, counter and FIFO pointer. FIFO
storage and the data shift register are not reset and are never read before
they are written. During reset ``pready``, ``awvalid``, ``wvalid``,
``bready``, ``msg_ready``, ``meas_ready`` and ``cmd_valid`` are low. In the
release cycle, the first cycle in which ``rst_n`` of the unit is high, the APB
front end can already take a transfer, also one whose setup phase fell in
reset (it is taken in its access phase). ``msg_ready``, ``meas_ready`` and
``bready`` rise one cycle later.

The AXI interconnect and memory must be reset together with ``rst_n``,
because a reset between an address and its last data beat leaves a burst
incomplete that the host will never finish.

Ordering where requests meet
----------------------------

A write meets an event in the cycle in which it takes effect. For ``CMD``
that is the cycle in which the host register file sees the access, one
cycle after the setup phase. The register file registers a write of a ring
register (``CTRL``, ``BASE``, ``SIZE``, ``WMARK``, ``READ``), so the ring
writer acts on it one cycle later, two cycles after the setup phase.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Outcome
   * - Both rings request the bus
     - Round robin per burst.
   * - ``READ`` write while an entry is checked for full
     - The new R is used from the next cycle.
   * - ``IRQ_RAW`` clear and set of one bit in one cycle
     - The bit stays set.
   * - ``CMD`` write and host completion in one cycle
     - The write is refused.
   * - ``CTRL.RESUME`` and an error response in one cycle
     - ``HALTED`` stays set.
   * - Ring reset completion and ``READ`` write in one cycle
     - R becomes 0.
   * - Measurement record of a new epoch and a grant of an old-epoch entry in
       one cycle
     - The granted entry is written, the rest of the old epoch is dropped.

Formal check
------------

``dv/formal/ring`` checks ring ordering on ``drn_host_ring_writer`` with small
entry types (two beats for the message ring, one for the measurement ring),
rings of four entries and a 12-bit address. The AXI responder may stall any
channel, answer OKAY or SLVERR and hold a response. Software is modelled as
enabling, disabling, resuming and resetting each ring at will and moving R to
W at will, and the measurement epoch changes at will. Every offered entry
carries a sequence number in its first beat. Each property group is a bounded
model check from reset (SymbiYosys, ``smtbmc boolector``), so it holds for
every input sequence up to its depth and says nothing beyond it. The groups
run as separate tasks because the solver handles them much faster apart.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Task
     - Property
   * - ``order``
     - W advances only on an OKAY, and the entry it publishes is the one in
       slot W mod size, with a higher sequence number than the previous entry
       published on that ring. An error response never advances W.
   * - ``once``
     - The sequence numbers of the bursts issued by one ring strictly
       increase, so no entry is written twice.
   * - ``overwrite``
     - No burst is addressed to a slot that holds a burst in flight or a
       published entry that software has not yet passed with R.
   * - ``count``
     - ``OFFERED`` equals the entries accepted at the input, ``PUBLISHED``
       equals the publishes seen at the responder, and accepted minus
       published minus dropped equals the FIFO occupancy plus outstanding
       bursts (with the one-cycle counter lag).
   * - ``bus``
     - AW and W hold until accepted, no burst crosses 4 KB, the fixed AW
       attributes and ``wstrb`` hold, ``bready`` is high from the second cycle
       after reset.
   * - ``progress``
     - An entry that has seen ``awready``, ``wready`` and a free response
       slot in every cycle since it was pushed is granted or dropped before
       its age reaches 4 x (B0 + B1 + 2) cycles, B0 and B1 being the burst
       lengths of the two rings, and a grant shows ``awvalid`` and ``wvalid``
       in the next cycle.
   * - ``cover``
     - Reaches four outstanding bursts, an error with three later bursts
       dropped, a publish after a resume and after a ring reset with bursts
       outstanding, a full-ring drop, an epoch overrun and two publishes on
       each ring.

The formal tools take only immediate assertions, so the harness states these
over helper registers. The RTL carries the same rules as concurrent
assertions for simulation: ``a_in_order``, ``a_rewound``, ``a_write_step``,
``a_issue_room``, ``a_every_entry_counted`` and ``a_drop_reasons`` in
``drn_host_ring``, and ``a_aw_stable``, ``a_w_stable``, ``a_no_4k_crossing``
and ``a_no_stray_b`` in ``drn_host_axi``.

Results of ``make formal``:

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Task
     - Method
     - Result
   * - ``order``, ``once``, ``overwrite``, ``count``
     - bounded, depth 12
     - pass
   * - ``bus``
     - k-induction, depth 6
     - proved
   * - ``progress``
     - k-induction, depth 10
     - proved
   * - ``cover``
     - cover, depth 20
     - all 7 covers reached, three of them first at step 13

The four ordering tasks hold for every input sequence of up to 12 cycles
from reset and say nothing beyond it, so the three covers first reached at
step 13 lie outside them. Their k-induction fails from unreachable states
until invariants tie the harness's own queues to the FIFOs of the design,
and those invariants are not written. At depth 16 each task took 4 to 13
minutes, too long for CI.

Not built
---------

Everything in this chapter is built. The ring size is limited to 2^15
entries by the 16-bit indices.

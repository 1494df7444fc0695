drn_time
========

``drn_time`` keeps the free-running 64-bit sample count that every unit
schedules and tags on, and the receiver time built from it. It announces
measurement epochs, drives the PPS output and time-stamps the event input.
The sample count counts the samples presented by drn_fe input 0 and nothing
can adjust it. Receiver time is the sample count plus a signed offset that
software changes at a chosen sample.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``sample_valid``
     - in
     - ``sample_valid`` of drn_fe input 0.
   * - ``tick``
     - out
     - ``drn_tick_t``. ``valid`` pulses one cycle after ``sample_valid``.
       ``count`` is the sample count of the sample being presented and holds
       until the next tick.
   * - ``epoch``
     - out
     - ``drn_epoch_t``. ``valid`` pulses once per epoch, ``count`` and
       ``offset`` hold until the next epoch.
   * - ``event_in``
     - in
     - Asynchronous event pin.
   * - ``pps_out``
     - out
     - PPS.
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 1.
   * - ``evt_event``, ``evt_pps``
     - out
     - One-cycle interrupt events.

Sample count and tick
---------------------

The first ``sample_valid`` after reset is sample 0, and every later one adds
1. ``tick.valid`` is high in the cycle after each ``sample_valid`` with
``tick.count`` set to that sample's count. Consumers latch samples in the
tick cycle.

Receiver time
-------------

The receiver time of sample c is R(c) = c + offset(c), where the offset is a
signed 64-bit value, 0 after reset. The offset in force is readable as
``OFFSET`` and is changed only by an adjustment:

#. Software writes ``ADJ_AT`` (the first sample of the new offset) and
   ``ADJ_OFFSET`` (the new offset, not a step).
#. Software writes ``ADJ_CTRL.ARM``. ``ADJ_CTRL.BUSY`` is set for 67 cycles
   while the unit reduces the new offset modulo 61,380,000 for the PPS,
   then ``ADJ_CTRL.ARMED`` is set.
#. The adjustment applies to the first sample c >= ``ADJ_AT`` whose tick
   comes in or after the last cycle in which ``BUSY`` reads 1. From that
   sample on, offset(c) = ``ADJ_OFFSET``, ``OFFSET`` shows the new value and
   ``ARMED`` clears.

The first cycle of ``BUSY`` is the cycle in which the arming write is
answered, and ``ARMED`` follows the last one without a gap. To apply exactly
at ``ADJ_AT``, the arming write must therefore be answered at least 80
cycles (8 samples) before the tick of ``ADJ_AT``. An adjustment whose
``ADJ_AT`` has already passed applies at the first tick in or after the
last cycle of ``BUSY``. ``ADJ_CTRL.CANCEL`` drops a pending or busy
adjustment. The adjustment is committed two cycles after the tick of its
sample, so a cancel answered up to that cycle still drops it, and that
sample then keeps the old offset for its PPS test as well. While ``BUSY`` or
``ARMED`` is set, writes to ``ADJ_AT``,
``ADJ_OFFSET`` and an ``ARM`` are refused with an error. The sample count,
the ticks, the epoch schedule and every tag in the block are unaffected by
an adjustment.

Measurement epochs
------------------

Epochs fall on sample counts. Software writes the first epoch's count to
``EPOCH_NEXT`` and the spacing to ``EPOCH_PERIOD`` (P >= 1) while epochs are
disabled, then sets ``EPOCH_CTRL.EN``. On every tick with count c, while
enabled, with S = ``EPOCH_NEXT``:

* when S = c + 2, the epoch is announced and S becomes S + P,
* when S < c + 2, the epoch is skipped, ``EPOCH_SKIP`` counts it and S
  becomes S + P,
* otherwise nothing happens.

At most one scheduled epoch is handled per tick, so a first epoch set far in
the past is skipped one period per sample until the schedule is ahead.

An announcement sets ``epoch.valid`` for one cycle, two cycles after the
tick of sample c, that is 18 cycles before the tick of sample S.
``epoch.count`` is S. ``epoch.offset`` is the offset in force at S as known
at the announcement, which is ``ADJ_OFFSET`` when an adjustment is armed with
``ADJ_AT`` <= S, otherwise ``OFFSET``. An adjustment armed after the
announcement of S for a sample at or before S does not change that record.
Because epochs follow the sample count, a time adjustment never skips or
repeats an epoch.

PPS
---

Sample c is at a whole second when R(c) is a multiple of 61,380,000. While
``PPS_CTRL.EN`` is set, ``pps_out`` rises ``PPS_DELAY`` + 3 cycles after the
tick cycle of such a sample and stays high for ``PPS_WIDTH`` cycles.
``evt_pps`` pulses in the first high cycle. With ``PPS_WIDTH`` = 0 the
output stays low and ``evt_pps`` still pulses. A new second found while the
delay of the previous one is still running restarts the delay, and a rise
while ``pps_out`` is high restarts the width. These cases only follow an
adjustment. An adjustment that applies at sample c is already in force for
the PPS test of sample c.

Event capture
-------------

``event_in`` passes through a two-flop synchronizer and is edge-detected. A
rising edge, seen as ``event_in`` low at one rising clock edge and high at
the next (edge E), is stamped with the cycle that ends at E: the count of
the latest tick at or before that cycle, and the phase, the number of
cycles since that tick cycle (0 in the tick cycle, saturating at 15). The
stamp therefore excludes the fixed synchronizer latency. Before the first
tick the stamp is count 0, phase 15. ``event_in`` must stay high and low for
at least two cycles each for every edge to be seen.

Stamps enter a four-entry FIFO. ``EVT_COUNT`` and ``EVT_PHASE`` show the
oldest stamp, ``EVT_STATUS`` the fill level, and a write to ``EVT_POP``
removes the oldest. An edge that finds the FIFO full is dropped and counted
in ``EVT_OVERFLOW``. ``evt_event`` pulses one cycle after each stamp enters
the FIFO.

Soft controls
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Control
     - Effect
   * - ``ADJ_CTRL.CANCEL``
     - Clears ``BUSY`` and ``ARMED``. The offset in force is kept, also when
       the cancel is answered up to two cycles after the tick of the
       adjustment's sample.
   * - ``EPOCH_CTRL.EN`` = 0
     - Stops announcements and skips. ``EPOCH_NEXT`` keeps its value.
   * - ``PPS_CTRL.EN`` = 0
     - No new PPS starts. A pulse already started completes.
   * - write of ``EVT_POP``
     - Removes the oldest stamp. Refused with an error when the FIFO is
       empty.
   * - write of a counter
     - Clears it (an event of the same cycle counts 1).

Reset
-----

Reset clears the sample count (the next sample is 0), the offset, any
adjustment, the epoch schedule (``EPOCH_NEXT`` = 0, disabled), the PPS state
and output, the event FIFO and the counters, and loads the register reset
values.

Errors and counters
-------------------

``EPOCH_SKIP`` and ``EVT_OVERFLOW`` are 32-bit counters that wrap. A read of
an unmapped offset or of ``EVT_POP``, a write to a read-only register and a
refused write return an error and have no effect. Every access is answered
in the cycle after it is seen.

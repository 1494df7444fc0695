Architecture
============

Dronne-GNSS is the baseband of a multi-frequency receiver for BeiDou B2b-class
signals. It runs on one clock (``clk``, 613.8 MHz, sixty times 10.23 MHz) that
is shared by the sample ports, the APB slave and the AXI4 master. Each sample
port delivers one complex sample every 10 cycles, so the time-multiplexed units
work in 10-cycle sample periods.

.. code-block:: text

   in[n] --> drn_fe --4-bit I/Q + blank--> drn_corr (engines x 10 slots) --dumps--> drn_trk
               |                             ^  mailboxes (drn_trk only)            |  |
               +--2-bit I/Q, 20.46 MS/s--> drn_snap --> drn_acq --handover----------+  | prompts
                                                          ^  re-search requests        v
                                                          +---------------------- drn_fsync
                                                                                      | jobs
             drn_host <--CRC-passed entries-- drn_msg <--decoded frames-- drn_ldpc <--+
               |  AXI4 rings, APB4 registers, interrupt
   drn_time: sample count, receiver time, measurement epochs, PPS, event capture

Signal
------

The signal is BPSK(10) at 10.23 Mcps. A code period has 10,230 chips and lasts
1 ms, and each data symbol spans one code period (1,000 sps). A frame lasts
1 s and has 1,000 symbols: the 16-symbol sync pattern ``1110 1011 1001 0000``,
12 status symbols, and 972 symbols of an LDPC(162,81) codeword over GF(64).
The 486 decoded bits hold a 6-bit message type, a 20-bit seconds-of-week count,
436 data bits and a CRC-24Q over the first 462 bits. Code taps, initial states
and the parity-check matrix are loaded by firmware.

Builds
------

One package, ``drn_pkg``, holds the configuration struct ``drn_cfg_t`` and every
record that passes between units. Two configurations are shipped.

.. list-table::
   :header-rows: 1

   * - Field
     - Large (``drn_top_large``)
     - Small (``drn_top_small``)
   * - Sample inputs
     - 3
     - 1
   * - Correlator engines (10 slots each)
     - 8
     - 2
   * - Channels
     - 80
     - 20
   * - Acquisition lanes
     - 1,024
     - 256
   * - Decoder
     - one
     - one

Time base
---------

Input 0 is the timing master. Its accepted valid strobe defines the sample
tick, and ``drn_time`` counts ticks in a free-running 64-bit sample count that
nothing can adjust. The other inputs are aligned to the master tick by pairing
each tick with the strobe received in the tick's own 10-cycle window. Every
unit schedules and tags events on the sample count. Receiver time is the sample
count plus a signed offset that software adjusts, and it is used only for PPS.
Measurement entries carry the offset in force.

Data flow
---------

Acquisition captures a snapshot of one input, searches a PRN over code phase
and Doppler with a PMF-FFT engine, verifies a candidate on a fresh capture and
hands it over to tracking. ``drn_trk`` owns every channel command: it converts
a handover or a host start into an armed start in the correlator slot, closes
the loops once per code period from the slot's dump, and forwards the prompt
to frame sync. ``drn_fsync`` finds the frame, stores soft symbols in a ring per
channel and queues a decoder job at the end of every frame. ``drn_ldpc``
decodes the codeword, ``drn_msg`` checks the CRC and the seconds of week, and
``drn_host`` writes the entry into the message ring in memory. Measurement
epochs from ``drn_time`` latch every slot on the same sample, and the host
writes one measurement entry per active channel.

Unit boundaries
---------------

Each unit of ``drn_top`` is laid out as a block of its own, and the block
constraints (``syn/constraints.sdc``) give every port 30 % of the 1,629 ps
period outside the block. A path that leaves one unit, passes through the
logic of a second and comes back, or goes on to a third, needs the budgets of
two ports within one period, and on the chip it runs between separately
placed blocks. Every valid and every ready that crosses a unit boundary must
therefore be driven by a flop of the unit that sends it, and no signal may
run combinationally from an input of a unit to an output of the same unit.
The paths in the table below are the exceptions.

The mailbox of ``drn_corr`` follows the rule with flags in place of a ready.
``drn_corr`` exports ``mbox_empty``, one flop per channel, and ``drn_trk``
selects the flag of the channel of its held word. Both units decide the write
from that flag in the same cycle, so the accepted writes are the same as with
a ready decoded from the word's channel, without the path from ``drn_trk``
through the channel decode of ``drn_corr`` back into the state RAM enable of
``drn_trk``.

The re-search port of ``drn_acq`` takes a request into an input register
whose ready is a flop. The duplicate lookup and the arbitration with a host
submit act on the registered request in the following cycle, so the path
from the request of ``drn_trk`` through that lookup back to ``drn_trk`` is
cut at the cost of one cycle per re-search.

``make synth`` ends its timing report with the section ``unit boundary
paths``, which lists from the netlist every timed path that enters a unit at
an input pin and leaves it at an output pin, with its slack before
buffering (``syn/boundary_report.tcl`` in OpenSTA). A report without the
section fails.

The table below was found on the elaborated RTL of ``drn_top_large`` and
``drn_top_small`` that introduced the mailbox flags, by following each unit
output back through the Yosys netlist of the unit to its inputs, stopping
at flops and registered RAM outputs. That reading is not part of the
project's scripts. The netlist section of ``make synth-gate`` on the
present RTL found the same five paths (135 timed bit paths, at least
+856.4 ps before buffering), and that of ``make synth-small`` on the RTL
before the re-search input register found these and the re-search ready
(156 bit paths). The large build has not been synthesized with the
section. Each path is one or two gates deep. Inside the unit it
must fit in the 40 % of the period that the two port budgets leave,
651.6 ps less the 40 ps clock uncertainty, and the units at its ends must
keep their 30 %.

.. list-table::
   :header-rows: 1
   :widths: 14 22 18 46

   * - Unit
     - Output
     - Inputs
     - Reason
   * - ``drn_snap``
     - ``cap_ctl.start``
     - ``tick.valid`` (``drn_time``)
     - The start pulse to the front ends falls on the tick of the first
       sample. A registered pulse would come one cycle after its tick.
   * - ``drn_snap``
     - ``cap_req_ready``
     - ``cap_abort`` (``drn_acq``)
     - A request in the cycle of ``cap_abort`` is refused in that cycle,
       as the ``drn_snap`` chapter specifies. The path starts and ends in
       ``drn_acq``.
   * - ``drn_snap``
     - ``replay_req_ready``
     - ``cap_abort``, ``cap_req_valid`` (``drn_acq``)
     - As above, and a capture request wins a tie with a replay request.
       The path starts and ends in ``drn_acq``.
   * - ``drn_acq``
     - ``evt_handover``
     - ``handover_ready`` (``drn_trk``)
     - The event pulses in the cycle in which ``drn_trk`` takes the
       handover, and goes to ``drn_host``.
   * - ``drn_ldpc``
     - ``cw_rd_valid``
     - ``reg_req`` (``drn_host``)
     - A flush written by the host cancels a codeword read to ``drn_fsync``
       in the cycle of the write.

Generations
-----------

Every channel has a generation, bumped by ``drn_trk`` on each start and stop.
Every record that belongs to a channel (dump, symbol, job, frame, handover,
re-search request) carries the generation it was made for, and a unit discards
a record whose generation is no longer current. Per-channel state in
``drn_trk``, ``drn_fsync`` and ``drn_msg`` has a valid bit in reset flops, so
nothing reads RAM content written before reset or for an older assignment.

Resets
------

``rst_n`` is the only hardware reset. It asserts asynchronously and is released
through a reset synchronizer at the second rising edge of ``clk`` at which the
pin is high. While the logic is in reset no port accepts a transfer: the APB
slave holds ``pready`` low and the AXI valids are low. The AXI interconnect
must be reset with ``rst_n``, because a reset between an address and its last
data beat leaves a burst incomplete. Soft controls (acquisition abort, channel
stop, decoder flush, ring reset) are described with their units, together with
what each one clears. Control state is reset. RAM content is not, and no logic
depends on it before it is written.

The synchronizer's second flop drives the asynchronous clear of every reset
flop, and its release is launched by a clock edge, so it is timed like data.
It must reach every clear pin within the cycle, less the recovery time, and
not before the removal time has passed. Each layout checks this from the
``rst_n`` port of its block, which is given 30 % of the period for the
distribution from the synchronizer to the block. Of the reset pins, only the
one that feeds the synchronizer is asynchronous.

Storage
-------

Arrays larger than 4,096 bits go through the RAM wrappers ``drn_ram_sp`` and
``drn_ram_1r1w``. In simulation the wrappers hold a behavioural array. With
``DRN_ASAP7`` defined they tile the array over the ASAP7 SRAM macros, choosing
the macro that wastes the fewest bits among those that need at most 24
macros for the array. The limit keeps the fanout of the address and write
data within one cycle before placement, and it costs bits only on the frame
sync ring, which takes 20 macros of 256 x 64 per bank instead of 60 of
512 x 8. The macros have no write mask, so every
write is a whole word, and the single-port macros need a stated port schedule
wherever two users share one RAM.

``drn_ram_1r1w`` also takes a parameter ``MACRO``, which maps a smaller array
to the 32 x 46 register-file macro. The correlator engines set it for their
slot contexts and measurement buffers, which are read every cycle and would
otherwise need a wide read multiplexer of flops.

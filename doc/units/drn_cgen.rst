drn_cgen code generator
=======================

``drn_cgen`` produces the ranging code for a number of slots from two linear
feedback shift registers of up to 14 stages. The correlator engines use it
with 10 slots and advance each slot by at most one chip per visit. The
acquisition engine uses it with one slot and one chip per cycle to fill its
code RAM.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and asynchronous active-low reset.
   * - ``slot``
     - in
     - Slot of this cycle, ``SLOTS`` slots in all.
   * - ``load``, ``code``
     - in
     - Load of the slot's parameters (``drn_code_t``).
   * - ``advance``
     - in
     - Advance of the slot by one chip.
   * - ``chip``, ``index``, ``last``
     - out
     - Chip, chip index and last-chip flag of the selected slot,
       combinational.

Code parameters
---------------

A load writes the slot's parameters (``drn_code_t``) and resets its state.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``taps1``, ``taps2``
     - Feedback taps. Bit k selects stage k. The highest set bit is the
       register length and the stage the feedback enters.
   * - ``init1``, ``init2``
     - Initial states, loaded at a load, at the end of the code and (LFSR 1
       only) after ``trunc1`` chips.
   * - ``out1``, ``out2``
     - Output taps. The chip is the XOR of the stages selected in LFSR 1 and
       in LFSR 2.
   * - ``trunc1``
     - Chips after which LFSR 1 reloads its initial state.
   * - ``length``
     - Code length in chips. Both registers reload after the chip at index
       ``length - 1``.

Operation
---------

Both registers are Fibonacci registers that shift towards bit 0. On a step
the new bit, the XOR of the stages selected by the taps, enters at the
highest tap position. The chip, the chip index and the last-chip flag are
combinational outputs for the slot selected in the cycle. A load or an
advance takes effect at the clock edge, and a read of the same slot in the
next cycle already sees the new state. With more than one slot the state
write-back of an advance is registered one cycle after the read, and the
next-cycle read of that slot takes the new state from the write-back stage.
An advance of a slot that was never loaded is ignored and asserted against.
The loaded flags are reset, the per-slot parameters and states are not.

Timing
------

The chip, chip index and last-chip outputs are combinational from ``slot``
through the slot multiplexer, the forwarding path and the output taps. A user
must therefore drive ``slot``, ``load``, ``advance`` and ``code`` from
registers through at most a gate, and capture the outputs in registers through
at most a compare, as the correlator engine does. ``syn/constraints.sdc``
times the unit alone with 15% of the clock period at each port for this
reason, half the budget of the other units.

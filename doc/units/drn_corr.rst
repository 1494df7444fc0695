Correlators (drn_corr)
======================

``drn_corr`` holds ``Cfg.num_engines`` correlator engines (8 on the large
build, 2 on the small build). Each engine serves 10 channel slots by time
multiplexing one datapath, so every slot processes every sample. Channel c
lives in engine c / 10, slot c mod 10. The numeric context of a slot
(oscillators, code history, words and state) and its accumulators are kept in
two slot register files of the engine, and the code generator state in one
``drn_cgen`` instance per engine with 10 slots. Each is read and written only
during the slot's own visit, in fixed stages (see Slot exclusivity). A copy of
each slot's state, generation and epoch count for the registers is kept in
engine flops.

``drn_trk`` is the only source of commands. It writes a one-entry mailbox per
slot, and the slot applies the command during its own visit. At each code
epoch the slot sends a dump record to ``drn_trk``, and at each measurement
epoch announced by ``drn_time`` every slot latches its code and carrier phase
for ``drn_host``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Signal
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Core clock and asynchronous active-low reset.
   * - ``tick``
     - in
     - Sample tick from ``drn_time``. ``tick.valid`` pulses once per sample
       period, and ``tick.count`` is the sample count of the samples
       presented.
   * - ``samples[n]``
     - in
     - Aligned front-end samples (4-bit I and Q, two's complement, and the
       blank flag), latched in the cycle ``tick.valid`` is high.
   * - ``epoch``
     - in
     - Measurement epoch announcement (sample count S and time offset),
       valid for one cycle.
   * - ``carrier_sense[c]``
     - in
     - Carrier sense bit of channel c from ``drn_trk``, the value in force.
   * - ``mbox_valid``, ``mbox``
     - in
     - Mailbox writes from ``drn_trk`` (see Mailbox).
   * - ``mbox_empty[c]``
     - out
     - Mailbox of channel c empty, one flop per channel.
   * - ``mbox_ack_valid``, ``mbox_ack``
     - out
     - One acknowledge per mailbox entry read by a slot, one-cycle pulse.
   * - ``dump_valid``, ``dump_ready``, ``dump``
     - out, in, out
     - Dump records to ``drn_trk``. The record is held until taken.
   * - ``meas_valid``, ``meas_ready``, ``meas``
     - out, in, out
     - Measurement entries to ``drn_host``. The entry is held until taken.
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 7.

Slot schedule
-------------

In the cycle ``tick.valid`` is high each engine latches the samples of every
input, the sample count, the noise chip and the epoch flag of the tick. Cycle
0 is the next cycle. Slot s enters the pipeline (stage 0) in cycle s and
leaves it after stage 9, in cycle s + 9. The pipeline has one slot in each
stage, and a slot's next visit starts in cycle s + 10 at the earliest. Ticks
must be at least 10 cycles apart. When the sample port pauses, the engines
stop after slot 9 and wait for the next tick.

Engine structure
----------------

``drn_corr_engine`` holds the sweep, the sweep banks, the mailboxes and the
status registers. The stages are placed in three modules, each of which holds
its own stage registers and the storage that only its stages use:

* ``drn_corr_nco`` (stages 0 to 4) holds the numeric context register file,
  the code generator and the mailbox outcome. It reads a slot's numeric
  context in stage 0 and writes it back in stage 4.
* ``drn_corr_accum`` (stages 2 to 7) holds the wipe-off multipliers, which
  take their operands in stage 2 and give the products in stage 4, the
  accumulator context register file and the dump FIFO. It reads a slot's
  accumulators in stage 5 and writes them back in stage 7.
* ``drn_corr_meas`` (stages 5 to 8) holds the measurement fields of a visit,
  the measurement buffer and the carrier sense correction.

Stage 4 is the hand-off. ``drn_corr_nco`` presents the visit there, and each
of the other modules and the status pipeline of the engine registers the
fields it uses and nothing else.

Context storage
~~~~~~~~~~~~~~~

Both context register files and the measurement buffer are
``drn_ram_1r1w`` arrays of 10 entries with ``MACRO`` set, which maps them to
the platform's 32 x 46 register-file macro (``fakeregfile_32x46``) whatever
their size. Rows 10 to 31 of each macro are unused.

.. list-table::
   :header-rows: 1

   * - Array
     - Word
     - Macros
     - Read
     - Write
   * - Numeric context
     - 367 bits (``drn_corr_nco_t``)
     - 8
     - stage 0
     - stage 4
   * - Accumulator context
     - 254 bits (``drn_corr_acc_t``)
     - 6
     - stage 5
     - stage 7
   * - Measurement buffer
     - 193 bits (``drn_corr_meas_t``)
     - 5
     - ``drn_corr`` stream
     - stage 8

Every visit writes both contexts, also when nothing changes, so the write of
a slot follows its read by a fixed number of cycles. A register file returns
the word one cycle after its read (218 ps after the clock at the slow
corner). A per-slot valid bit in reset flops beside the numeric context marks
slots written since reset. It is sampled in stage 0 and travels with the
visit. A slot whose bit is clear reads as the all-zero context (idle,
generation 0, E = 0 and every other field 0), forced in stage 1, and its
accumulators read as zero in stage 6, whatever the register files hold.

Three ways of holding the contexts were compared. ``make synth-engine``
synthesizes one engine alone (``syn/run_synth.sh`` on ``drn_corr_engine``).
On the previous structure, in which every stage carried the whole visit
record and both contexts sat in 10-entry flop arrays, it gave 119,696 cells
and 18,930 um^2 for the engine. The two flop arrays took 31,188 cells and
4,676 um^2 of that for 6,210 context bits, 0.75 um^2 a bit with the 10:1
read multiplexer.

.. list-table::
   :header-rows: 1

   * - Storage
     - Area of the contexts
     - Read path
   * - Flop arrays (previous)
     - 4,676 um^2, measured
     - 10:1 multiplexer on 621 bits
   * - Ring of 10 context registers
     - about 4,700 um^2, estimated
     - none
   * - Register-file macros (chosen)
     - 1,154 um^2 (14 macros), library area
     - 218 ps from the macro

A ring removes the read multiplexer, but it rotates only while a sweep runs,
and a write-back lands on a position that depends on whether the next sweep
has started. Every bit then needs a hold multiplexer and a write
multiplexer, which costs as much as the read multiplexer it replaces. The
ring was estimated from the flop figures above and was not built. The
macros need no flops and no multiplexer. Their halo of 5 um
(``MACRO_PLACE_HALO``) makes each take about 430 um^2 of floorplan, which is
still less than the flop arrays need at 40 % utilization.

Sweep banks
~~~~~~~~~~~

The engine keeps the latched sample values of two sweeps in two banks
(samples of every input, sample count, noise chip and epoch flag). A tick
writes the bank that is not current and makes it current. A visit takes the
number of the current bank in stage 0 and carries it, and each stage reads
its values from that bank. Because ticks are at least 10 cycles apart, a bank
is not rewritten before every visit that uses it has left stage 9.

Pipeline
~~~~~~~~

Slot s is in stage k in cycle s + k. Each stage register holds the fields in
the last column and is written every cycle. A valid bit per stage in reset
flops marks the stages that hold a visit.

.. list-table::
   :header-rows: 1
   :widths: 8 14 42 36

   * - Stage
     - Module
     - Reads and computes
     - Registers for the next stage
   * - 0
     - engine, ``drn_corr_nco``
     - Sweep slot and current bank. Mailbox entry of the slot (the entry
       becomes acknowledging). Read of the numeric context and the slot's
       valid bit.
     - Slot, bank, valid bit, command valid, command (296 bits).
   * - 1
     - ``drn_corr_nco``
     - Numeric context from the register file (all zero if not valid). Sample of
       the slot's input from the bank. The four compares of the start counts
       against the sample count, in 32-bit halves. Prompt and late taps and
       their valid bits, oscillator values, step 1 and the update.
     - Slot, bank, valid bit, command, compare results, taps, oscillator
       values, sample, update result, context after step 1 (367 bits).
   * - 2
     - ``drn_corr_nco``
     - Late start, arm, kill and go. Carrier and code sums with carries.
       Start and stop applied to the context. Acknowledge pushed. Multiplier
       operands (sample, oscillator values) passed to ``drn_corr_accum``.
     - Slot, bank, valid bit, arm, go, generator code (112 bits), taps,
       blank flag, sums and carries, context after stage 2.
   * - 3
     - ``drn_corr_nco``
     - Code generator of the slot (load on arm, advance on go and code
       carry). Early chip, chip index, wrap, epoch and half marks. Cycle count
       sum.
     - Slot, bank, valid bit, arm, go, taps, blank flag, marks, early chip,
       chip index, wrap, carrier and code sums, code carry, cycle count sum,
       context after stage 2.
   * - 4
     - ``drn_corr_nco``, ``drn_corr_accum``
     - Epoch sum, history and fill. Next context written to the register
       file and the slot's valid bit set. When go, the context takes the
       state running, theta, K, phi, E, H and F from the sums of stages 2 to
       4, and adv takes the code carry. Hand-off of the
       visit. Wipe-off from the products (``drn_corr_accum``).
     - In ``drn_corr_accum``: slot, bank, valid bit, arm, go, blank flag,
       wiped sample, early chip, prompt entry, late chip, tap valid bits,
       generation, epoch count. In ``drn_corr_meas``: slot, bank, go and the
       measured fields. In the engine: slot and next status.
   * - 5
     - ``drn_corr_accum``
     - Tap terms (noise chip from the bank). Read of the accumulator
       context.
     - Slot, bank, valid bit, arm, go, eight terms, prompt marks, blank
       flag, generation, epoch count.
   * - 6
     - ``drn_corr_accum``
     - Accumulators from the register file (zero if not valid or armed).
       Sums, half-period latch and blank count.
     - Slot, bank, go, dump flag, eight sums, halves, blank count, the
       accumulators as read, generation, epoch count.
   * - 7
     - ``drn_corr_accum``
     - Saturation. Accumulators written back (saturated sums when go, the
       accumulators as read otherwise). Dump pushed (sample count from the
       bank).
     - Nothing.
   * - 8
     - ``drn_corr_meas``
     - Carrier sense of the slot. Latch written to the buffer when the bank
       carries the epoch flag.
     - Nothing.
   * - 9
     - engine
     - Status of the slot written.
     - Nothing.

The measured fields of a visit are the generation, E, the chip index x, phi,
K, theta, the carrier word after step 1, C/N0 and lock, all from before the
sample's advance (192 bits). The next status is the state, generation and E
after the advance.

Submodule ports
~~~~~~~~~~~~~~~

Every submodule port carries only fields that the submodule reads. The
hand-off structures are ``drn_corr_accum_in_t`` and ``drn_corr_meas_in_t``.

.. list-table:: ``drn_corr_nco``
   :header-rows: 1
   :widths: 28 8 10 54

   * - Signal
     - Dir
     - Bits
     - Description
   * - ``visit``, ``visit_slot``, ``visit_bank``
     - in
     - 1, 4, 1
     - Stage 0 of a visit, its slot and its bank.
   * - ``cmd_valid``, ``cmd``
     - in
     - 1, 296
     - Mailbox entry read in stage 0, without its channel
       (``drn_corr_cmd_t``).
   * - ``samples``
     - in
     - 54
     - Samples of both banks.
   * - ``count``
     - in
     - 128
     - Sample counts of both banks.
   * - ``mult_i``, ``mult_q``, ``mult_cosine``, ``mult_sine``
     - out
     - 4 each
     - Multiplier operands of stage 2.
   * - ``ack_push``, ``ack_push_data``
     - out
     - 1, 22
     - Acknowledge of stage 2 (``drn_corr_ack_t``). The data holds the slot
       (4 bits), for the mailbox state, and the acknowledge itself, which is
       the channel (7), generation (8), op (2) and late flag (1).
   * - ``evt_late``, ``evt_discard``
     - out
     - 1, 1
     - Counter events.
   * - ``hand_valid``, ``hand_slot``, ``hand_bank``, ``hand_go``
     - out
     - 1, 4, 1, 1
     - Stage 4 of a visit.
   * - ``hand_accum``
     - out
     - 50
     - Fields for the accumulator stages.
   * - ``hand_meas``
     - out
     - 192
     - Measured fields.
   * - ``hand_status``
     - out
     - 42
     - Next status.

.. list-table:: ``drn_corr_accum``
   :header-rows: 1
   :widths: 28 8 10 54

   * - Signal
     - Dir
     - Bits
     - Description
   * - ``mult_i``, ``mult_q``, ``mult_cosine``, ``mult_sine``
     - in
     - 4 each
     - Multiplier operands of stage 2.
   * - ``hand_valid``, ``hand_slot``, ``hand_bank``, ``hand_go``, ``hand``
     - in
     - 1, 4, 1, 1, 50
     - Stage 4 of a visit.
   * - ``noise``, ``count``
     - in
     - 2, 128
     - Noise chips and sample counts of both banks.
   * - ``dump_valid``, ``dump_pop``, ``dump``
     - out, in, out
     - 1, 1, 365
     - Head of the dump FIFO.
   * - ``evt_dump_drop``
     - out
     - 1
     - Counter event.

.. list-table:: ``drn_corr_meas``
   :header-rows: 1
   :widths: 28 8 10 54

   * - Signal
     - Dir
     - Bits
     - Description
   * - ``hand_valid``, ``hand_slot``, ``hand_bank``, ``hand_go``, ``hand``
     - in
     - 1, 4, 1, 1, 192
     - Stage 4 of a visit.
   * - ``epoch_hit``
     - in
     - 2
     - Epoch flags of both banks.
   * - ``carrier_sense``
     - in
     - 10
     - Carrier sense of the engine's channels.
   * - ``read``, ``read_slot``, ``read_data``
     - in, in, out
     - 1, 4, 193
     - Buffer read by the stream, data one cycle later.
   * - ``done``
     - out
     - 1
     - Slot 9 latched, one cycle after its stage 8.

``drn_corr_mbox`` keeps its ports. With clock and reset, ``drn_corr_nco``
has 819 ports, ``drn_corr_accum`` 573 and ``drn_corr_meas`` 412.
``drn_corr_engine`` itself keeps the ports it had, 1,433 on the large build,
of which 420 are the status copies of its 10 slots and 365 the dump head.
The engine is therefore laid out as its submodule blocks rather than whole.

Area and timing
~~~~~~~~~~~~~~~

``make synth-engine`` gave the figures below for one engine of the large
build (three inputs), before and after this structure. Macro area is the
library area of ``fakeregfile_32x46`` (82.4 um^2 each). Both netlists meet
the 1,629 ps period at the slow corner with a worst slack of +661.4 ps, on
the path from the stage 3 valid bit through ``drn_cgen`` into the stage 4
register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - um^2 before
     - Cells after
     - um^2 after
     - Macros after
   * - engine's own logic
     - 14,304
     - 4,736.2
     - 2,722
     - 460.4
     - 0
   * - numeric context array
     - 18,426
     - 2,764.0
     - (in ``u_nco``)
     -
     -
   * - accumulator context array
     - 12,762
     - 1,911.8
     - (in ``u_accum``)
     -
     -
   * - ``u_nco``
     - 15,631
     - 1,875.7
     - 14,641
     - 3,069.3
     - 8
   * - ``u_accum``
     - 31,412
     - 3,727.9
     - 24,902
     - 3,964.7
     - 6
   * - ``u_meas``
     - 10,094
     - 1,502.0
     - 1,202
     - 738.6
     - 5
   * - ``u_mbox``
     - 17,067
     - 2,412.5
     - 17,067
     - 2,412.5
     - 0
   * - Engine
     - 119,696
     - 18,930.1
     - 60,534
     - 10,645.5
     - 19

The largest block is ``u_accum``. Of its cells, 19,845 (2,742.4 um^2) are
the dump FIFO, whose 10 records are still flops, and ``drn_cgen`` takes 9,310
cells (1,343.7 um^2) of ``u_nco``.

Slot exclusivity
~~~~~~~~~~~~~~~~

A slot's contexts are read and written only during its own visit, in fixed
stages. The numeric context of slot s is read in cycle s and written in
cycle s + 4, and its accumulators are read in cycle s + 5 and written in
cycle s + 7. The next visit of the slot starts in cycle s + 10 or later, so
every write lands before the next read of the same slot and no bypass
exists. A read and a write of the same word never fall in one cycle. The
address of every read and write is the slot number carried by the visit
itself, and the stage valid bits come from the sweep, so no other slot's
state can select a word.

Commands, dumps and latches in a visit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A mailbox entry is read in stage 0 of a visit of its slot and applied within
that visit. An update takes effect in stage 1. A start or stop takes effect
in stage 2, where the acknowledge is also pushed, and a start loads the code
generator in stage 3. The numeric context written in stage 4 holds the
outcome, so the next visit sees it. A start clears the accumulators by
reading them as zero in stage 6 of the same visit and writing them back in
stage 7. An armed slot compares its start count with the sample count in
stage 1 and runs from stage 2 of the visit of sample S. A dump is pushed in
stage 7 with the accumulators as read in stage 6. The measurement latch is
written in stage 8, with the carrier sense sampled in the same cycle, and
``done`` follows slot 9 by one cycle. All of these happen in the same cycles
as before this structure, so the visible latencies are unchanged.

Reset in mid-sweep
~~~~~~~~~~~~~~~~~~

Reset clears the sweep, the current bank number, the stage valid bits, the
valid bits of the numeric context, the status, the mailbox states, the code
generators' load flags and the FIFOs. Visits in flight are dropped at once,
and any context written before the reset is ignored, because every slot
reads as idle with zero accumulators on its first visit after reset and is
written back in that visit. The register files, the banks and the
measurement buffer keep their contents and are not read before they are
written again.

Slot context
------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Symbol
     - Bits
     - Content
   * - state
     - 2
     - Idle, armed or running.
   * - gen
     - 8
     - Generation of the assignment.
   * - input, d
     - 2, 2
     - Input number and tap spacing in samples (1 to 3).
   * - S
     - 64
     - Start sample count of an armed slot.
   * - theta, K
     - 32, 32
     - Carrier phase fraction and carrier cycle count.
   * - Wc, Wk
     - 32, 32
     - Carrier word and code word in force.
   * - pending, Pc, Pk
     - 1, 32, 32
     - Words of an update waiting for the next epoch.
   * - phi
     - 32
     - Code phase fraction (code NCO).
   * - E
     - 32
     - Epoch count, code periods completed since the start.
   * - cn0, lock
     - 8, 2
     - Values of the last start or applied update.
   * - H[0..5]
     - 6 x 3
     - Early-chip history, H[0] the previous sample.
   * - adv
     - 1
     - The previous sample advanced the code generator.
   * - F
     - 3
     - Samples processed since the start, saturating at 6.
   * - ie .. qnoise
     - 8 x 24
     - Early, prompt, late and noise accumulators, I and Q.
   * - ip_half, qp_half
     - 24, 24
     - Prompt accumulators latched at chip 5,115.
   * - B
     - 14
     - Blanked samples in the current integration.

The generator state of the slot (two LFSRs, the truncation counter and the
chip index) lives in ``drn_cgen``, which advances it at most one chip per
visit.

Sample processing
-----------------

The steps below are applied, in this order, to every sample that a running
slot processes. Sample n is the sample with ``tick.count`` n. All additions
are modulo 2^32 unless a width is given. The mailbox entry, if any, is applied
before step 1 (see Mailbox).

1. **Taps.** With spacing d (1 to 3), the prompt entry is P = H[d - 1] and
   the late entry is L = H[2d - 1] of the code history H. Each history entry
   holds a chip bit and two marks, ``epoch`` and ``half``. If ``P.epoch`` is
   set and pending is 1, Wc takes Pc, Wk takes Pk and pending is cleared.

2. **Carrier wipe-off.** The sample of the slot's input is (i, q). The
   carrier phase is the 32-bit fraction theta. With k = theta[31:28] the
   local oscillator values are c = COS[k] and s = SIN[k] from the table
   below, and the wiped sample is ``I = i c + q s`` and ``Q = q c - i s``
   (both exact, within -80 to 80). This multiplies the sample by the
   conjugate of the replica. A sample whose blank flag is set gives
   I = Q = 0.

3. **Code chip.** The early chip e and chip index x are the generator's
   outputs before this sample's advance. The marks of this sample are
   ``epoch = adv and x = 0`` and ``half = adv and x = 5,115``, where adv
   records whether the previous sample advanced the generator.

4. **Tap terms.** A chip bit b weights by +1 for 0 and -1 for 1. The early
   term is e applied to (I, Q). The prompt term uses ``P.chip`` and is 0
   while F < d. The late term uses ``L.chip`` and is 0 while F < 2d. The
   noise term uses the noise chip of sample n.

5. **Dump and accumulate.** If ``P.epoch`` is set, the slot emits a dump
   record with the accumulators as they stand (without this sample), then
   clears the eight accumulators, ``ip_half``, ``qp_half`` and B.
   Otherwise, if ``P.half`` is set, ``ip_half`` and ``qp_half`` take the
   current ``ip`` and ``qp`` (without this sample). Each of the eight
   accumulators then adds its term and saturates to 24 bits
   (-8,388,608 to 8,388,607). B adds 1 for a blanked sample and saturates
   at 16,383.

6. **Oscillators.** ``theta' = theta + Wc`` with carry c1. The cycle count
   K and theta form one 64-bit two's complement accumulator advanced by the
   sign-extended carrier word, ``K' = K + c1 - Wc[31]``. The code fraction
   advances as ``phi' = phi + Wk`` with carry c2. When c2 is 1 the generator
   advances one chip, and if it leaves the last chip of the code (index
   ``length - 1``) it returns to chip 0 and the epoch count E increments.
   adv becomes c2.

7. **History.** H shifts by one entry: ``H'[0] = (e, epoch mark, half
   mark)`` and ``H'[j] = H[j - 1]`` for j = 1 to 5. F adds 1 up to 6.

The dump is therefore aligned to the prompt tap. An integration runs from
the sample whose prompt entry carries the epoch mark up to the sample before
the next one, and ``ip_half``, ``qp_half`` cover the samples whose prompt chip
index is below 5,115. The early integration leads it by d samples and the
late integration lags it by d samples.

.. list-table:: Local oscillator (k = theta[31:28])
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - COS
     - 7
     - 6
     - 4
     - 1
     - -1
     - -4
     - -6
     - -7
     - -7
     - -6
     - -4
     - -1
     - 1
     - 4
     - 6
     - 7
   * - SIN
     - 1
     - 4
     - 6
     - 7
     - 7
     - 6
     - 4
     - 1
     - -1
     - -4
     - -6
     - -7
     - -7
     - -6
     - -4
     - -1

The values are 7 cos and 7 sin of (k + 1/2) x 22.5 degrees, rounded, so no
entry is zero. ``SIN[k] = COS[(k - 4) mod 16]``.

Every multiply goes through ``drn_mult``. The four products of step 2 are
4 x 4 bits signed.

Noise tap
~~~~~~~~~

The noise chip comes from a 23-bit maximal-length sequence
(x^23 + x^18 + 1) shared by all engines. The register is set to all ones by
reset and steps once per tick as ``s' = {s[21:0], s[22] xor s[17]}``. Sample
n uses bit 22 of the register after n steps, counting ticks from reset (the
first tick after reset carries count 0). The sequence repeats every
8,388,607 samples (about 137 ms) and has no relation to the 1 ms code period,
so it does not correlate with any signal. Because the chip is shared, the
noise accumulators of two slots on the same input and frequency are
correlated with each other.

Input selection
~~~~~~~~~~~~~~~

The slot reads the input named in its start command. An input number at or
above the build's input count reads input 0.

Dump record
-----------

A dump is written into the engine's dump FIFO in stage 7 of the sample that
carries the prompt epoch mark. The FIFO has 10 entries, one per slot. A round
robin over the engines moves the head of a non-empty FIFO into the output
register whenever the register is empty or being taken, and the record then
waits there with ``dump_valid`` high until ``dump_ready``. Within one engine,
dumps leave in the order they were written.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``channel``
     - Channel number, engine x 10 + slot.
   * - ``gen``
     - The slot's generation.
   * - ``ie``, ``qe``, ``ip``, ``qp``, ``il``, ``ql``
     - Early, prompt and late accumulators, I and Q.
   * - ``inoise``, ``qnoise``
     - Noise accumulators.
   * - ``ip_half``, ``qp_half``
     - Prompt accumulators at chip 5,115. The second half is
       ``ip - ip_half``. Both are 0 if the code is shorter than 5,116 chips.
   * - ``epoch``
     - Epoch count E when the dump sample is processed, which is the number
       of code periods the generator has completed since the start. The first
       dump after a start carries 1.
   * - ``epoch_count``
     - Sample count of the dump sample, the first sample of the next
       integration.
   * - ``blanked``
     - Number of blanked samples in the integration, saturating at 16,383.

Mailbox
-------

Each slot has one mailbox entry with three states: empty, full and
acknowledging. ``mbox_empty[c]`` is high while the entry of channel c is
empty, and it is low during reset and in the first cycle after it. The flags
are flops and are exported whole, so the writer selects the flag of its own
channel and no path runs from ``mbox`` through the unit to a handshake
output. An entry is written in a cycle in which ``mbox_valid`` and
``mbox_empty[mbox.channel]`` are high, and the writer must hold ``mbox_valid``
and ``mbox`` until that cycle. The flag falls in the next cycle, and only a
write makes it fall. A write fills the entry. An entry
written in cycle w is read by the
first visit of its slot whose stage 0 falls in cycle w + 1 or later, and the
entry becomes acknowledging. Two cycles later the acknowledge (channel,
generation of the entry, op, late) enters the engine's acknowledge queue, and
a round robin over the engines sends one acknowledge per cycle on
``mbox_ack_valid``. The entry is empty again in the cycle its acknowledge is
presented, so a channel has at most one mailbox entry outstanding. The
acknowledge follows the read by at least 4 cycles.

A mailbox entry whose channel is at or above the build's channel count has
no flag. It is accepted in any cycle with ``mbox_valid`` high from the second
cycle after reset, counted in ``DISCARD_COUNT`` and dropped without an
acknowledge.

The entry is applied before the sample of the visit in which it is read.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Op
     - Effect
   * - ``MBOX_START``
     - Ends any previous assignment of the slot without a dump. The start is
       late when S (``start_count``) is at or before the sample count n of
       the visit. A late start leaves the slot idle with the entry's
       generation and acknowledges with ``late`` = 1. Otherwise the slot
       becomes armed with the entry's generation, input, spacing (0 is taken
       as 1), carrier word, code word, C/N0 and lock, and with theta = 0,
       K = 0, phi = ``code_fraction``, E = 0, F = 0, adv = 0, empty
       history, no pending words and cleared accumulators. Because adv is
       0, chip 0 at sample S is not marked as an epoch, so the first dump
       of the assignment carries E = 1. The code generator is loaded with the
       entry's code and stands at chip 0. The armed slot does not process
       samples. When it visits sample S it processes that sample as its
       first and becomes running.
   * - ``MBOX_STOP``
     - The slot becomes idle with the entry's generation and does not
       process the sample. The partial integration is discarded.
   * - ``MBOX_UPDATE``
     - Applied only when the slot is armed or running and the entry's
       generation equals the slot's. C/N0 and lock take the entry's values at
       once. The carrier and code words are held as pending words and take
       effect in step 1 of the next sample whose prompt entry carries the
       epoch mark, which may be the sample of this visit. An update whose
       words are still pending replaces them. Input, code, spacing, start
       count and code fraction of the entry are ignored. An update that is
       not applied is counted in ``DISCARD_COUNT``.
   * - ``MBOX_NONE``
     - Counted in ``DISCARD_COUNT``.

Every entry read by a slot is acknowledged, including discarded ones. Only a
late start sets ``late``.

A start must name a sample S at least one sample after the sample the slot
processes when it reads the entry. Note that the start aligns the early chip.
At sample S the generator stands at chip 0 with the code fraction of the
entry, and the prompt replica reaches chip 0 d samples later.

Measurement epochs
------------------

A one-cycle ``epoch.valid`` announces a measurement at sample count S with
time offset ``epoch.offset``. The announcement must arrive before the tick of
sample S, and announcements must come in increasing order of S. Up to two
are held in order of arrival, and the tick whose count equals the older one
is the epoch sample. ``drn_time`` announces S two samples ahead, so two are
held when the epoch period is 1 sample. An announcement that arrives while
two are held is dropped, and the ``num_channels`` entries it would have given
are counted in ``MEAS_DROP_COUNT``.

When sample S is processed every slot latches, into its engine's measurement
buffer, the values with which it processes that sample: E, the chip index x
and code fraction phi from before the sample's advance, the carrier phase
from before the sample's advance, the carrier word in force after step 1,
C/N0 and lock after the mailbox, and its generation. A slot that does not
process sample S (idle, armed for a later sample, or stopped or started by a
mailbox entry in that visit) latches ``active`` = 0 and its generation, and
its other fields read 0. Every slot of every engine latches during the same
sample, in stage 8 of its visit.

The latched carrier phase carries the half-cycle correction of frame sync.
The slot samples ``carrier_sense`` of its channel in the same stage 8 cycle
in which it latches, and when the bit is set it adds half a cycle to the
64-bit phase formed by K and theta:

.. code-block:: text

   {K_m, theta_m} = {K, theta} + sense x 2^31   (modulo 2^64)

so ``theta_m = theta xor (sense << 31)`` and ``K_m = K + (sense and
theta[31])``. A slip that toggles the bit after that cycle affects the next
epoch only, so the correction of an entry always belongs to its own sample S.
The entry does not carry the bit, which ``drn_trk`` shows in ``CHAN_STATUS``.

When the last slot has latched, the epoch is streamed from the buffer. The
stream sends one ``drn_meas_t`` per channel of the build, in channel order,
with ``count`` = S and ``offset`` from the announcement, and sets ``last`` on
channel ``num_channels - 1``. Count and offset are copied from the
announcement at the tick of S and again into the stream's own register when
the stream starts, so later announcements do not change them. The entries
pass through a two-entry queue and leave at up to one per cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``channel``, ``gen``, ``active``, ``last``
     - As above.
   * - ``count``, ``offset``
     - Sample count S and time offset of the epoch.
   * - ``epoch``, ``chip``, ``code_fraction``
     - Code phase: E, x and phi.
   * - ``carrier_cycles``, ``carrier_fraction``
     - Carrier phase K_m and theta_m, with the half-cycle correction.
   * - ``carrier_word``
     - Carrier word in force.
   * - ``cn0``, ``lock``
     - From the last start or applied update.

When the tick of the next epoch sample arrives while the stream of the
previous epoch is still running, the stream stops. Entries already read from
the buffer (at most two) are still delivered. The entries not yet sent are
dropped and counted in ``MEAS_DROP_COUNT``, so the epoch ends without an
entry flagged ``last``. The new epoch then streams from channel 0 as usual.
The last slot of an epoch latches 19 cycles after the tick of S. If the tick
of the next epoch sample comes earlier than that, the epoch is not sent and
all its entries are counted as dropped. With ticks 10 cycles apart, an epoch
period of 1 sample therefore drops every epoch whole, and a period of 2
samples cuts every stream in the cycle it would send its first entry. At
both periods no entry is sent and every entry is counted.

Reset and soft controls
-----------------------

Reset idles every slot with generation 0, empties the mailboxes, the dump
FIFOs, the acknowledge queues and the measurement queue, clears the pending
epoch and the counters, and sets the noise register to all ones. The slot
register files, sweep banks, code generator state, mailbox contents and
measurement buffers are not reset, and nothing reads them before they are
written (see Reset in mid-sweep).
``mbox_empty`` is low during reset and in the first cycle after it, and
``dump_valid``, ``meas_valid`` and ``mbox_ack_valid`` are low during reset.

The unit has no soft control of its own. A ``MBOX_STOP`` idles one slot and
discards its integration. Dumps and acknowledges already queued are still
delivered, carrying their old generation. Counters are cleared by a register
write.

Errors and counters
-------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Start time at or before the sample of the read
     - Slot idle, ``late`` acknowledge, ``LATE_COUNT`` + 1.
   * - Update of an idle slot or with another generation, op ``MBOX_NONE``
     - Discarded, acknowledged, ``DISCARD_COUNT`` + 1.
   * - Mailbox entry for a channel beyond the build
     - Discarded without acknowledge, ``DISCARD_COUNT`` + 1.
   * - Dump while the engine's dump FIFO is full
     - Dump dropped, ``DUMP_DROP_COUNT`` + 1.
   * - Epoch stream cut by the next epoch
     - Unsent entries dropped, added to ``MEAS_DROP_COUNT``.
   * - Next epoch tick before the last slot has latched
     - Epoch not sent, ``num_channels`` added to ``MEAS_DROP_COUNT``.
   * - Announcement while two are held
     - Announcement dropped, ``num_channels`` added to ``MEAS_DROP_COUNT``.

The dump FIFO fills only when ``drn_trk`` leaves a dump untaken for a whole
code period, because each slot dumps at most once per period. That is an
error of the system and also fires an assertion.

Visible latencies
-----------------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``tick.valid``
     - stage 0 of slot s
     - s + 1
   * - ``tick.valid``
     - ``mbox_ack_valid`` for a mailbox read by slot s
     - s + 5 or more
   * - ``tick.valid`` of a dump sample
     - ``dump_valid`` for slot s
     - s + 10 or more
   * - ``tick.valid`` of epoch sample S
     - first ``meas_valid`` of the epoch, queue empty
     - 22
   * - ``reg_req.valid``
     - ``reg_rsp.ready``
     - 3

The counts are cycles from the cycle in which the first signal is high to the
cycle in which the second is. "Or more" covers waiting behind other engines
and a stalled output.

Assertions and formal proof
---------------------------

Every module ends with concurrent assertions, compiled when ``SYNTHESIS`` is
not defined. ``drn_corr_engine`` checks that ticks are at least 10 cycles
apart, that a visit enters stage 0 only for the slot of the current cycle,
that the hand-off of stage 4 and the status write of stage 9 carry only the
slot that entered 4 and 9 cycles earlier (all against a reference counted
from the tick), and that a
mailbox entry read by a visit names the visit's channel. ``drn_corr_nco``
checks that the numeric context and the slot's valid bit are written only
for the slot it read 4 cycles earlier and that the code generator is
selected, loaded and advanced only for the slot it read 3 cycles earlier,
and ``drn_corr_accum`` that the accumulators are read only for the slot
handed off one cycle earlier and written only for the slot handed off three
cycles earlier (each against delayed copies of the module's own input).
Together these give the schedule of the exclusivity proof below.
``drn_corr_mbox`` checks that a mailbox is written only when empty, that an
empty flag is never set on an occupied entry and that the acknowledge queue
never overflows, ``drn_corr_accum`` that the dump FIFO
never overflows, and ``drn_corr_meas`` that the 10 latches of an epoch are
the slots 0 to 9 in 10 consecutive cycles, which is one sweep and so one
sample count. ``drn_corr`` checks that the engines latch an epoch in the same
cycle, that an epoch is announced ahead of its sample and after the one
before, that held outputs stay stable, that the mailbox flags are low in
reset and that a flag falls exactly in the cycle after a write to its
channel.

The exclusivity of the per-slot state is also proved with SymbiYosys on one
engine with a single input (``dv/formal/corr_slot``). The harness keeps its
own slot counter, started by the tick, and its copies of the counter delayed
by 3, 4, 5 and 7 cycles. It asserts in one expression that the read and
write enables and addresses of both register files match that counter
(numeric read in stage 0 and write in stage 4, accumulator read in stage 5
and write in stage 7), that the code generator's slot select matches it in
stage 3 and is loaded or advanced only there, and that a valid bit of the
numeric context is set only for the slot of stage 4 and never cleared except
by reset. The proof runs in prove mode with the abc pdr engine, so it is
unbounded. Reset is applied in the first cycle and may be applied again at
any time. The harness assumes that ticks are at least 10 cycles apart and
that the mailbox, acknowledge, dump and measurement ports are driven as
``drn_corr`` drives them. Memory contents and all data inputs are left free.
The status copies are not part of the proof. Their write is checked by the
engine's assertion above in simulation only.

Limitations
-----------

* A dump that finds the dump FIFO full is counted and lost. The FIFO is not
  deeper because ``drn_trk`` takes a dump within a few thousand cycles.
* The measurement buffer is single. An epoch arriving during the stream of
  the previous one cuts it short as described above.
* The dump FIFO (10 records of 365 bits), the mailbox entries and the code
  generator state are still flop arrays read through 10:1 multiplexers, and
  together they are more than half of the engine's area (see Area and timing).

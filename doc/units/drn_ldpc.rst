drn_ldpc: LDPC decoder
======================

drn_ldpc is one extended min-sum (EMS) decoder for the LDPC(162,81) code over
GF(64), shared by every channel. drn_fsync queues a job for every complete
frame. The decoder takes jobs in order, reads the 162 codeword symbols back
from drn_fsync, stores their soft values, and runs flooding iterations until
the hard decisions satisfy every parity check or the iteration limit is
reached. The 81 message symbols are then handed to drn_msg as a
``drn_frame_t``, whether the decoder converged or not.

The parity-check table is loaded by software. Messages between variable and
check nodes are lists of 16 (symbol, metric) entries, where a metric is a
7-bit unsigned distance from the most likely symbol (0 is the most likely,
127 the least). Inside the check node the lists are combined as dense
64-entry vectors, so the only truncation is the selection of 16 entries when
a message is stored.

The unit is built from the modules below. Private types, constants and the
GF(64) functions are in ``drn_ldpc_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Module
     - Instances
     - Contents
   * - ``drn_ldpc``
     - unit top
     - Registers, job queue control and frame output
   * - ``drn_ldpc_queue``
     - ``u_queue``
     - Job queue
   * - ``drn_ldpc_table``
     - ``u_table``
     - Parity-check table and table check
   * - ``drn_ldpc_core``
     - ``u_core``
     - Codeword load, iteration control, message and soft-value stores,
       variable-node sums, syndrome and decisions
   * - ``drn_ldpc_select``
     - ``u_core.u_select_vn``, ``u_core.u_select_cn``
     - Selection of the 16 best entries: compaction, smallest metric and
       normalization
   * - ``drn_ldpc_radix``
     - ``g_radix[0]`` to ``g_radix[12]`` of each selector
     - One step of the radix search for the sixteenth smallest key, one key
       bit per step
   * - ``drn_ldpc_rank``
     - ``u_rank`` of each selector
     - Rank of the selected symbols, a prefix count in two stages
   * - ``drn_ldpc_check``
     - ``u_core.u_check``
     - Check-node datapath: row slots and entry shift registers
   * - ``drn_ldpc_combine``
     - ``u_combine_a``, ``u_combine_b`` and ``g_out[0]`` to ``g_out[3]`` of
       the check node
     - Combination K(U, D) of one accumulator, with its output register
   * - ``drn_ldpc_expand``
     - ``u_expand1``, ``u_expand3`` of the check node, ``u_expand_vn`` of the
       core, ``u_expand_first``, ``u_expand_own`` of the decision
     - Expansion E(L) of one list into a register
   * - ``drn_ldpc_decide``
     - ``u_core.u_decide``
     - Decision on the second edge of each column, from the a posteriori sum
       to the chosen symbol

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Core clock and asynchronous active-low reset.
   * - ``chan_gen``
     - in
     - Current generation of every channel, from drn_trk.
   * - ``job_valid``, ``job_ready``, ``job``
     - in, out, in
     - Decoder jobs (``drn_job_t``). ``job_ready`` is 0 during reset and in
       the first cycle after it, and 1 at all other times. A job that cannot
       be queued is dropped and counted.
   * - ``cw_rd_valid``, ``cw_rd``
     - out
     - Codeword read requests (``drn_cw_rd_req_t``), one per GF(64) symbol.
   * - ``cw_rsp_valid``, ``cw_rsp``
     - in
     - One response per request, in request order, at any fixed or varying
       latency.
   * - ``frame_valid``, ``frame_ready``, ``frame``
     - out, in, out
     - Decoded frames (``drn_frame_t``), valid-ready. ``frame`` is stable while
       ``frame_valid`` is high and ``frame_ready`` low.
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - Register region 10 (``REGION_LDPC``).
   * - ``evt_drop``
     - out
     - One-cycle pulse in the cycle after any job is dropped (one pulse when
       several drops fall in one cycle).

Jobs
----

The job queue holds ``Cfg.num_channels`` jobs (80 on the large build, 20 on
the small build) in arrival order. Every job accepted (``job_valid`` and
``job_ready``) is counted in ``JOBS``. A job that arrives while the queue holds
``Cfg.num_channels`` jobs is dropped and counted in ``DROP_FULL``. The queue
occupancy is that of the start of the cycle, so a job that arrives in the
cycle in which the decoder takes the head of a full queue is still dropped.

A job is taken from the queue when the decoder is idle, ``CTRL.ENABLE`` is 1
and the table is ready (``STATUS.TABLE_READY``). Its generation is compared
with ``chan_gen`` of its channel in the cycle after it leaves the queue. A job
whose generation differs, or whose channel is ``Cfg.num_channels`` or above,
is dropped and counted in ``DROP_STALE``, and the next job can be taken in the
following cycle. A job at the head of the queue is taken in the first cycle in
which the decoder is idle and enabled with its table ready, and unless it is
stale or flushed the decoder is reading its codeword two cycles after that
cycle.

For a current job the decoder issues 162 requests in 162 consecutive cycles,
for symbols 0 to 161. Every request carries the job's channel, ``seq`` and
``position``, and ``last`` is 1 on symbol 161. A job in which any of the 162
responses has ``intact`` at 0 is dropped after the last response and counted
in ``DROP_INVALID``. Otherwise the job is decoded. When decoding ends, the
generation is compared again. A stale job is dropped and counted in
``DROP_STALE``. A current one is presented on ``frame`` and counted in
``DECODED``, and also in ``CONVERGED`` when it converged. A frame waits in the
output register until ``frame_ready``. The decoder holds a finished job, and
takes no new job, while the previous frame is still waiting, and the second
generation check is made in the cycle in which the finished job moves into the
output register.

.. list-table:: Frame fields
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``channel``, ``gen``, ``seq``, ``polarity``, ``status``, ``rx_count``
     - Copied from the job.
   * - ``iterations``
     - Number of iterations run, 1 to 32.
   * - ``converged``
     - 1 when the syndrome of the last iteration was zero.
   * - ``bits``
     - Hard decisions of the 81 message symbols. Symbol m occupies
       ``bits[485 - 6m -: 6]`` with its most significant bit at
       ``bits[485 - 6m]``, so message bit 0 is ``bits[485]``.

Every job ends in exactly one of ``DECODED``, ``DROP_FULL``, ``DROP_STALE``,
``DROP_INVALID`` and ``DROP_FLUSH``. When no job is queued or in progress,
``JOBS`` equals the sum of those five counters (modulo 2^32, and provided
none of them was cleared separately).

Parity-check table
------------------

The table has 81 rows of four entries. Entry k (0 to 3) of row r has the
index e = 4r + k and is written at offset 0x400 + 4e. An entry holds a column
index (0 to 161) and a nonzero GF(64) coefficient. The code is systematic
with the 81 message symbols in columns 0 to 80. Row r checks
h(r,0) x(c(r,0)) + ... + h(r,3) x(c(r,3)) = 0 over GF(64), where x(c) is
codeword symbol c.

Entries can be written and read only while ``CTRL.ENABLE`` is 0, the decoder
is idle and no table check is running. Other accesses are answered with
``reg_rsp.error`` and change nothing. A write with a column of 162 or more, or
a coefficient of 0, is refused the same way.

Each write of ``CTRL.ENABLE`` from 0 to 1 starts a table check as soon as the
decoder is idle and no earlier check is running. The check reads entries 0
to 323 in index order, one per cycle, and its result shows in ``STATUS``
within 330 cycles of the write. The
table is accepted when every entry has been written since reset and every
column appears in exactly two entries (the two may be in the same row). For
each column, the entry with the lower index is its first edge and the other
its second edge. An accepted table sets ``STATUS.TABLE_READY``. A rejected
table sets ``STATUS.TABLE_ERROR``, and no job is started until the table is
fixed and ``CTRL.ENABLE`` is written 0 and then 1 again. Jobs still queue
while the table is not ready, and a full queue drops them.

The check starts in the first cycle in which the decoder is idle and
``STATUS.CHECKING`` reads 0, at the earliest two cycles after the write.
``CHECKING`` then reads 1 for 327 cycles, which are the 324 cycles in which the
entries are read and three more in which the last entry and the column counts
are tested and the outcome is recorded. Until it starts, ``TABLE_ERROR``
keeps the outcome of the previous check. The start clears ``TABLE_ERROR``,
and the check sets it as soon as it reads an entry that has not been written
or a third entry of one column, so ``TABLE_ERROR`` can read 1 while
``CHECKING`` is still 1. It is never cleared again before the next check, so
a check that has set it always ends rejected. A column with only one entry
is found after the last entry has been read. Both bits are final in the
first cycle in which ``CHECKING`` reads 0. From then exactly one of
``TABLE_READY`` and ``TABLE_ERROR`` is set, unless ``CTRL.ENABLE`` was written
0 during the check, which leaves ``TABLE_READY`` at 0. ``TABLE_READY`` never
rises while ``CHECKING`` reads 1. Software waits for one of the two bits
rather than for ``CHECKING`` to fall.

When ``CTRL.ENABLE`` is written 0 and then 1 while a check runs, that check
runs to its end and leaves ``TABLE_READY`` at 0. A second check starts in the
first cycle in which ``CHECKING`` reads 0, so ``CHECKING`` reads 0 for one
cycle between the two. The table cannot be written while either check runs,
and the second check reads it as it stands. The outcome of the second check
is the one reported, and ``TABLE_ERROR`` shows that of the first only until
the second starts.

Arithmetic
----------

GF(64) elements are 6-bit values in the polynomial basis of
x^6 + x + 1 (``GF_POLY``), bit i being the coefficient of x^i. Addition is
bitwise XOR. ``h^-1`` is the multiplicative inverse. Every metric is an
unsigned 7-bit integer. ``sat(a + b)`` is min(a + b, 127), and a sum of three
metrics is min(a + b + c, 127).

Soft values
~~~~~~~~~~~

``cw_rsp.llr[b]`` is the soft value of bit b of the symbol, so ``llr[5]``
belongs to the most significant bit, which is the first bit in time. Each
6-bit two's complement value v is processed as follows:

#. -32 is replaced by -31.
#. When the job's ``polarity`` is 1, v is negated.
#. The hard bit is 1 when v < 0 and 0 otherwise.
#. The magnitude is \|v\|, 0 to 31.

Intrinsic vector
~~~~~~~~~~~~~~~~

The intrinsic metric I(x) of symbol x is the sum of the magnitudes of the bits
in which x differs from the hard bits, saturated to 127. The symbol equal to
the hard bits therefore has metric 0. The 64 metrics are used as they are,
with no selection and no offset, so I is a dense vector. The decoder keeps
the hard bits and magnitudes of every symbol and computes I again wherever
it is used.

Selection of 16 entries
~~~~~~~~~~~~~~~~~~~~~~~

A selection takes 64 metrics m(0) to m(63), indexed by symbol, and keeps the
16 symbols with the smallest key (m(x), x), compared first by metric and then
by symbol. Ties at the sixteenth place are therefore broken in favour of the
smaller symbol. Let mmin be the smallest metric kept. Each kept entry stores
its symbol and m(x) - mmin, and the list stores max, the largest kept metric
minus mmin. The order of entries within a list has no effect on any result.

Expansion
~~~~~~~~~

A list L is expanded to a dense vector of 64 metrics. Symbol x gets its
metric from L when L contains x, and otherwise sat(max + OFFSET), where
OFFSET is ``CONFIG.OFFSET`` as latched at the start of the job. The expansion
of L is written E(L).

Iterations
~~~~~~~~~~

Iteration t runs from 1 to the limit. Each edge e (a table entry) has the
column c(e), the coefficient h(e), and a partner, the other edge of the same
column. C(t, e) is the list sent from the check node of edge e to its
variable in iteration t, and C(0, e) expands to 64 zeros.

For every edge e, the variable-to-check list is computed from the previous
iteration's list of the partner p:

#. V(x) = sat(I(x) + E(C(t-1, p))(x)) for x = 0 to 63, where I is the
   intrinsic vector of column c(e).
#. U(e) is the selection of 16 entries from V.
#. Every symbol of U(e) is multiplied by h(e). Metrics and max are kept.

For every row, with U0 to U3 being the lists U(e) of entries k = 0 to 3 after
the multiplication, the check node forms four dense vectors. For a list U and
a dense vector D, the combination is
``K(U, D)(s) = min over the 16 entries (y, m) of U of sat(m + D(s XOR y))``.

* A = K(U0, E(U1)) and B = K(U2, E(U3)).
* O0 = K(U1, B), O1 = K(U0, B), O2 = K(U3, A) and O3 = K(U2, A).

A and B are not truncated. For each k, C(t, e) is the selection of 16
entries from Ok, taken in the check domain (keys use the symbol before the
next step), after which every symbol is multiplied by h(e)^-1.

Decision and stopping
~~~~~~~~~~~~~~~~~~~~~

When C(t, e) is produced for the second edge e of column c, with first edge
f, the decision for c is made:

* P(x) = min(I(x) + E(C(t, f))(x) + E(C(t, e))(x), 127),
* the decision is the symbol x with the smallest P(x), the smallest such x
  on a tie.

After all 162 decisions of iteration t, the syndrome of each row is
h(r,0) d(c(r,0)) + ... + h(r,3) d(c(r,3)) over GF(64). When all 81 are zero
the job has converged and stops with t iterations. Otherwise it stops with
t iterations when t equals the limit, and runs iteration t + 1 otherwise.
The limit is ``CONFIG.ITER_LIMIT`` as latched at the start of the job.

Timing
------

An iteration takes exactly 1,375 cycles. Rows are processed in order, one
every 16 cycles, and each row spends four 16-cycle slots in the pipeline
before its messages are stored. Iteration t + 1 starts only after every list
of iteration t has been written, and the last decision of iteration t
lands in its final cycle, so the stop decision costs no extra cycle.

``LAST_CYCLES`` counts from the cycle of the first codeword request of a job
to the first cycle of ``frame_valid`` for that job. For N iterations and a
codeword response latency of L cycles, it is 166 + L + 1,375 N. With the
4-cycle latency of drn_fsync the worst case (N = 32) is 44,170 cycles, within
the specification's limit of 60,000 cycles. The test ldpc/latency_worst_case
(``make test-ldpc``) measures this figure in RTL on input that does not
converge. A stall on ``frame_ready`` adds to this. Before the first request,
two cycles are spent taking the job from the queue.

Soft controls
-------------

``CTRL.ENABLE`` gates the start of new jobs. Writing 0 lets the job in
progress finish and output its frame, clears ``STATUS.TABLE_READY``, and
leaves the queue as it is, so jobs keep queueing and are dropped when the
queue is full. Writing 1 after 0 runs the table check.

``COMMAND.FLUSH`` discards every queued job, the job arriving in the same
cycle and the job in progress, and counts each of them in ``DROP_FLUSH``. No
frame is produced for them. A frame that is already in the output register
is not affected. Codeword responses still outstanding are absorbed before
the next job starts. The flush does not change the table, the
configuration, the counters or ``CTRL.ENABLE``.

``COMMAND.CLEAR`` sets every counter, ``LAST_CYCLES`` and ``LAST_RESULT`` to
zero. Increments in the same cycle are lost.

Reset
-----

``rst_n`` clears the queue, the job in progress, the output register,
``CTRL.ENABLE``, the table status, the written flags of the table entries and
all counters, and sets ``CONFIG`` to its reset values. The table contents
are not reset, and a table check after reset fails until every entry has been
written again. While ``rst_n`` is low no request is issued and no frame or
register answer is given.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Job arrives while the queue is full and the head leaves in the same
       cycle
     - The job is dropped (``DROP_FULL``).
   * - Job arrives in the cycle of ``COMMAND.FLUSH``
     - The job is discarded and counted in ``DROP_FLUSH``.
   * - ``CTRL.ENABLE`` written 0 during a job
     - The job finishes and its frame is output.
   * - ``CTRL.ENABLE`` written 0 and 1 while a job is still running
     - The table check waits until the decoder is idle.
   * - ``CTRL.ENABLE`` written 0 and 1 while a table check runs
     - The check ends with ``TABLE_READY`` at 0, and a second check of the
       same table follows. Its outcome is the one reported.
   * - ``CONFIG`` written during a job
     - The job keeps the values latched at its start.
   * - Generation changes while a frame waits in the output register
     - The frame is still output. drn_msg drops it.
   * - Register read of a table entry and a running table check
     - The read is refused with an error.

Errors and counters
-------------------

Refused register accesses are answered with ``reg_rsp.error`` and have no
effect. ``evt_drop`` pulses for every kind of drop, and the counters of the
register region tell them apart. Counters are 32 bits and wrap.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 36 30 34

   * - Content
     - Organization
     - Wrapper
   * - Check-to-variable lists, two banks (iteration parity)
     - 324 x 215 bits each
     - ``drn_ram_1r1w``
   * - Soft values of the codeword (hard bits and magnitudes), two copies
     - 162 x 36 bits each
     - ``drn_ram_1r1w``
   * - Parity-check table (column, coefficient and its inverse)
     - 324 x 20 bits
     - ``drn_ram_1r1w``
   * - Job queue
     - ``Cfg.num_channels`` x 118 bits
     - ``drn_ram_1r1w``

That is 167 Kbit of RAM on the large build. The two soft-value copies are read
by the variable-node path and the decision path in the same cycle. The
first-edge rows and coefficients of the columns (162 x 13 bits), the edge
order flags (324 bits), the syndrome and the message decisions are flops.

Operating point
---------------

The decoder is tuned for soft values in which a noise-free bit of amplitude
1 is scaled to 10 (before rounding and clipping to 31), with ``OFFSET`` at
its reset value of 3. drn_trk scales the prompt of every channel from that
channel's averaged amplitude, and the reset ``SOFT_SHIFT`` of drn_fsync puts
the result at 10 (tracking chapter, Soft prompt), so ``OFFSET`` is left at 3
in operation.

The frame error rate target (within 0.3 dB of the floating-point
belief-propagation decoder at a frame error rate of 10^-2 on AWGN) applies
to the decoder as it is fed in operation. The soft symbols are those of one
channel whose prompts and noise taps carry the noise of the frame's Eb/N0,
scaled by drn_trk with the reset ``CN0_K`` of 5 and requantized by
drn_fsync with the reset ``SOFT_SHIFT`` of 10, after the channel has tracked
256 symbols ahead of the codeword. The floating-point decoder receives the
channel values of the same prompts. The 10^-2 point behind the scale must
move by no more than 0.1 dB when the noise-free prompt amplitude is one
eighth or eight times the nominal 10,240.

``OFFSET`` and the scale are chosen together, because the offset stands for
the metric of a symbol missing from a list, in the units of the soft values.
Software that changes ``SOFT_SHIFT`` scales ``OFFSET`` in proportion to the
noise-free soft amplitude (3 at 10). ``OFFSET`` is a 4-bit integer, so only
``SOFT_SHIFT`` 8, 9 and 10 have such an offset (12, 6 and 3). Any other shift
runs with the offset of the nearest of these three shifts, 12 below 8 and 3
above 10. Every combination decodes exactly as described under Arithmetic, but
the frame error rate is specified for the operating point alone.

Synthesis
---------

``drn_ldpc`` was synthesized as its own top with ``syn/run_synth.sh <folder>
drn_ldpc``, the script behind ``make synth``, from the RTL of this chapter
before its division (next section).
It has 320,561 cells, 52,089 um^2 and 33 macros, and it meets 613.8 MHz at
the slow corner with a worst setup slack of +251.8 ps, on one radix step of
the check-node selector. The worst path that ends in ``drn_ldpc`` itself,
+264.8 ps, runs from the register request port to a drop counter and exists
only because the unit's ports carry an input budget of 30 % of the period.
The table check (``drn_ldpc_table``) has a worst slack of +480.1 ps. Nets
were buffered by ``repair_design`` and only data pins were timed.

On the divided RTL the same command, run with ``NUM_CORES=3``, gave 323,009
cells, 52,436 um^2 and 33 macros. The worst setup slack is +264.3 ps, on the
same path from the register request port, and the worst inside
``drn_ldpc_core`` is +325.8 ps.

Division for layout
-------------------

The check node, the selectors and the core are divided along their
pipelines, so that no module of the decoder is past 40,000 cells after
synthesis. The cell counts below come from ``syn/run_synth.sh <folder>
drn_ldpc`` with ``NUM_CORES=3`` on the divided RTL, and each counts a module
without its submodules.

.. list-table::
   :header-rows: 1
   :widths: 40 14 12 34

   * - Module
     - Cells
     - Instances
     - Ports (bits)
   * - ``drn_ldpc``
     - 7,345
     - 1
     - 1,527
   * - ``drn_ldpc_queue``
     - 164
     - 1
     - 250
   * - ``drn_ldpc_table``
     - 18,489
     - 1
     - 103
   * - ``drn_ldpc_core``
     - 28,440
     - 1
     - 600
   * - ``drn_ldpc_decide``
     - 12,660
     - 1
     - 557
   * - ``drn_ldpc_expand``
     - 9,007
     - 5
     - 670
   * - ``drn_ldpc_check``
     - 9,968
     - 1
     - 2,886
   * - ``drn_ldpc_combine``
     - 14,516
     - 6
     - 913
   * - ``drn_ldpc_select``, variable side (``u_select_vn``)
     - 12,403
     - 1
     - 730
   * - ``drn_ldpc_select``, check side (``u_select_cn``)
     - 12,273
     - 1
     - 724
   * - ``drn_ldpc_rank``, variable side
     - 9,270
     - 1
     - 1,610
   * - ``drn_ldpc_rank``, check side
     - 9,382
     - 1
     - 1,604
   * - ``drn_ldpc_radix``, variable side
     - 2,201 to 3,094 each, 35,315 together
     - 13
     - 1,233
   * - ``drn_ldpc_radix``, check side
     - 2,191 to 2,800 each, 33,394 together
     - 13
     - 1,227

For layout the decoder divides into the following blocks, each under 40,000
cells with its submodules:

* each ``drn_ldpc_combine``, six blocks,
* ``drn_ldpc_decide`` with its two expansions (30,674 cells),
* each of the other three ``drn_ldpc_expand`` instances,
* ``drn_ldpc_table``,
* in each selector, ``drn_ldpc_rank``, the thirteen ``drn_ldpc_radix``
  steps (35,315 and 33,394 cells together) and the rest of ``drn_ldpc_select``,
* the rest of ``drn_ldpc_check``, the rest of ``drn_ldpc_core``, and
  ``drn_ldpc`` with ``drn_ldpc_queue``.

``drn_ldpc_combine``, ``drn_ldpc_decide``, ``drn_ldpc_expand`` and
``drn_ldpc_table`` have no parameters and can be laid out as they are. The
selector modules take their tag type from the core, and the remainders
need their submodules left out, so these blocks need thin tops in
``syn/blocks/``, which are not written yet. None of the blocks has been laid
out.

Equivalence of the division
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every divided module was compared with its undivided form by a sequential
equivalence check. Both forms were elaborated with Yosys and ``read_slang``
and flattened, asynchronous resets were made synchronous, every register
started at zero in both, and a miter of the two was handed to ABC ``dprove``,
which proves its output constant by register correspondence and induction.
The undivided forms and the scripts are not kept in the repository.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Module
     - Compared as
     - Result
   * - ``drn_ldpc_check``
     - whole, with its combinations and expansions
     - equivalent
   * - ``drn_ldpc_core``
     - with its decision and expansion modules flattened, and its four
       RAMs, both selectors and the check node cut at their ports: their
       outputs are the same free inputs in both forms, and their inputs are
       compared as outputs
     - equivalent
   * - ``drn_ldpc_select``
     - whole, with ``TAG_T`` of ``edge_t``
     - not closed

The selector proof is open. ABC ``dsec`` cut the miter from 21,768 to
10,760 registers by register correspondence and did not decide the rest in
about 15 minutes, ``&scorr`` and ``dprove`` did not finish either, and a
bounded check (``bmc3``) reached only 19 cycles, the latency of the selector,
in 20 minutes. Yosys ``equiv_simple`` and ``equiv_induct``, with the
registers paired by name, were stopped after 15 minutes with 6,892 of 7,865
pairs undecided. A few pairs of the third radix stage had failed the
induction step at depth two, which is not in itself a difference.

The selectors are therefore checked by ``make test-ldpc`` and ``make
test-backend``, which match the decoder with the bit-exact model, and by a
comparison of the two forms in Verilator, whose testbench is not kept:
20,000 cycles of random metrics, tags, valid and flush gave 13,567 lists
with no difference.

Not built
---------

All functions above are built. The frame error rate is measured on the
models, not on the RTL (verification chapter).

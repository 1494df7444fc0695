Verification
============

The block is verified with Verilator testbenches written in C++ and linked
with one C++ transaction-level reference model. The model and the tests are
written from this manual (the interface chapter, the unit chapters and the
register chapters), never from the RTL. Expected values come from the model
or from an independent implementation. Test codewords are encoded by the
galois Python package, and the code and parity-check tables are produced by
the generators in ``dv/gen``. Where the model and the RTL disagree, the
specification decides which one is fixed.

Every suite is built with assertions on (``--assert``) and starts from a
random initial state (``+verilator+rand+reset+2`` with a fixed seed). Stimulus
is random on fixed seeds, so a run is repeatable. An assertion that fires in
the design fails the test that was running. Each test prints one line,
``PASS name`` or ``FAIL name: reason``, and ``make test`` closes with the
line ``N passed, N failed``. Tests that fail because of a known RTL fault stay
in the suite, are listed in ``dv/tests/known_failures.txt`` and are described
in the known issues chapter.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Effect
   * - ``make test``
     - Builds and runs every suite in ``dv/tests``.
   * - ``make test-<suite>``
     - Builds and runs one suite (for example ``make test-host``).
   * - ``dv/scripts/run_ldpc_fer.sh [folder] [options]``
     - Measures the frame error rate of the decoder model against the
       floating-point decoder at the plain operating point and behind the
       soft prompt scale, and the decoder behind the scale at three
       amplitudes, part of ``make measure``. Options of
       ``dv/scripts/ldpc_fer.cpp`` (for example ``--offset``, ``--scale``,
       ``--errors``, ``--through``) follow the folder and apply to the
       first run.
   * - ``python3 dv/gen/gen_codes.py``
     - Writes ``dv/tests/cases/codes.txt``.
   * - ``python3 dv/gen/gen_ldpc.py``
     - Writes ``dv/tests/cases/ldpc_h.txt`` and
       ``dv/tests/cases/ldpc_codewords.txt``.

The generators need NumPy and galois. Their outputs are committed, and each
table names its generator in its first line, so a test run needs neither
package. Setting ``DRN_VERBOSE`` in the environment makes a test print every
mismatch it finds instead of the first three.

Testbench
---------

A suite is a folder ``dv/tests/<suite>`` with a ``suite.mk`` that names the
top module and the C++ test. The top is the unit itself, so the unit's ports
are driven directly. Harness headers in ``dv/tb`` are shared by all suites.
Suites whose ``suite.mk`` names the same top, testbench files and defines
share one verilated model, built once under ``<build>/test/models`` behind a
lock, and each suite links its own test against it. ``SUITE_TIMEOUT`` sets
the wall-clock limit of a suite's run in seconds (1,800 if unset).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Header
     - Content
   * - ``drn_bench.h``
     - Clocked bench: one call per cycle drives every agent's inputs, lets
       them sample the handshakes of that edge, then clocks the model. It
       keeps a cycle watchdog, counts assertion failures of the design per
       test, and asserts ``rst_n`` with a falling edge at time zero so that
       asynchronous resets act from the first cycle. It also forks the tail
       of a scenario into a copy of the simulation (``Branches``) and adds
       the copy's verdicts. A copy that crashes or loses its closing count
       fails.
   * - ``drn_pack.h``
     - Bit vectors and the field layouts of the ``drn_pkg`` records, with
       copies to and from the port types Verilator generates.
   * - ``drn_apb.h``
     - APB4 master: setup and access phases, ``pslverr``, wait-state count
       and a wait-state time-out.
   * - ``drn_regbus.h``
     - Master of a unit's register request (``drn_reg_req_t``), held until
       ``reg_rsp.ready``.
   * - ``drn_axi.h``
     - AXI4 write slave with a memory, random AW, W and B back-pressure,
       programmable response delay and per-burst error injection. It checks
       that AW and W hold stable until accepted, that every burst is INCR of
       8-byte beats with an expected length, aligned to its own size and
       inside one 4 KB page, that ``wlast`` marks exactly the last beat, that
       ``wstrb`` is all ones, the number of outstanding bursts, and that no
       valid or ``bready`` is high in reset. Only bursts answered OKAY are
       stored in the memory.
   * - ``drn_samples.h``
     - Sample driver for up to three input ports, one sample per 10 cycles
       on each port with a programmable skew of 0 to 9 cycles.
   * - ``drn_top_env.h``
     - Top-level environment for ``drn_top_small`` and ``drn_top_large``:
       APB master, AXI slave, one synthesizer per input, register helpers,
       the parity-check table load, ring setup, a host start placed on a
       satellite's code phase, and the interrupt path check (a raised source
       reaches ``irq`` only when enabled and falls after its
       write-one-to-clear).
   * - ``drn_reset_ports.h``
     - Checks of the top-level ports around the release of reset, shared by
       ``top_smoke`` and ``top_large``.

Reference model
---------------

The model in ``dv/model`` is plain C++17 and is compiled into every suite.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Content
   * - ``drn_gf64``
     - GF(64) arithmetic over x^6 + x + 1.
   * - ``drn_crc``
     - CRC-24Q (generator 0x1864CFB, zero initial value, no reflection).
   * - ``drn_frame``
     - Message builder with a valid CRC, field extraction, bit and symbol
       order (message bit 6k is the most significant bit of GF symbol k),
       the 1,000-symbol frame (sync, status, codeword) and the reader of the
       codeword table.
   * - ``drn_code``
     - Ranging code generator for ``drn_code_t`` parameters and the reader
       of the code table.
   * - ``drn_ldpc_code``
     - Parity-check table reader, syndrome check, an encoder of its own
       (Gauss-Jordan inverse of the parity part), an AWGN channel, and a
       floating-point belief-propagation decoder in the Walsh-Hadamard
       domain. The floating-point decoder is the reference for the frame
       error rate target.
   * - ``drn_fsync_model``
     - Frame sync per channel: soft symbol scaling, sync search with up to
       four candidates, confirmation, synced checks, slips, missed syncs,
       failed results and the excluded position, jobs with their
       ``rx_count`` rebuilt from 26 bits, the ring in 8-symbol words, and
       the ``intact`` rule of codeword reads.
   * - ``drn_msg_model``
     - Message decision in the order of the ``drn_msg`` chapter, SOW
       continuity against the last checked frame, the type mask and the
       ring entry.
   * - ``drn_ring_model``
     - One ring of the host ring writer, fed in issue order with the bursts
       seen on the bus and their responses: expected address of every burst,
       the full rule against the read index in force, issue order of the
       entries, the issue and write indices, published entries and bus drops.

Test inputs
-----------

The interface control document's code parameters and parity-check matrix are
not available, so the tests use tables that the project generates.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``dv/tests/cases/codes.txt``
     - Code parameters for PRNs 1 to 63 in the order of ``drn_code_t``.
       LFSR 1 has feedback x^13 + x^12 + x^2 + x + 1 and LFSR 2
       x^13 + x^12 + x^4 + x^2 + 1, both primitive. LFSR 1 starts at all
       ones and is truncated at 8,190 chips. The LFSR 2 initial states are
       distinct and were chosen from 600 balanced candidates, greedily, for
       the lowest worst-case correlation. Each line also holds the first 32
       chips and the number of ones, which the code model must reproduce.
   * - ``dv/tests/cases/ldpc_h.txt``
     - Parity-check matrix of 81 rows by 162 columns over GF(64), four
       entries per row and two per column, message symbols first. The parity
       part is a dual diagonal closed into a ring, invertible over GF(64).
       The Tanner graph has girth 10.
   * - ``dv/tests/cases/ldpc_codewords.txt``
     - 48 codewords encoded by galois: 24 from random symbols and 24 frames
       whose first 462 bits carry a valid CRC-24Q, with message types 4, 10,
       30, 34 and 63 and one SOW of 604,799.

Figures of the code table, measured by ``dv/gen/gen_codes.py`` over one
period of 10,230 chips (periodic correlation, all shifts):

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Largest imbalance, abs(ones - zeros)
     - 24
   * - Largest autocorrelation sidelobe
     - 434 (-27.4 dB)
   * - Largest cross-correlation between two PRNs
     - 450 (-27.1 dB)

The ``top_smoke/code_table`` test checks with the C++ code model that every
line reproduces its first chips and number of ones, that no initial state
repeats, that the imbalance stays within 24, and that both feedback
polynomials give the full period of 8,191.

Coverage
--------

``make coverage`` builds every suite with Verilator's line and user coverage
(``--coverage-line --coverage-user``), runs it and merges the counts of all
suites with ``verilator_coverage``. Line coverage counts statement blocks and
both sides of every branch. The coverage build also binds the cover
properties of ``dv/coverage/drn_cover_points.sv`` into the units, so the test
builds of ``make test`` are left as they are. The suites keep their
assertions, seeds and verdicts in this run, and its verdicts are the test
verdicts of CI (see Coverage run time below).

``dv/scripts/coverage_summary.py`` totals the points in ``rtl/``, line
points and branch points apart, per file and over the design. A point of a
module counts as hit when any instance of the module hit it. The summary
gives one verdict per check, and the checks count in the closing line with
the tests:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Passes when
   * - ``coverage/line``
     - At least 90 % of the line points of ``rtl/`` are hit.
   * - ``coverage/branch``
     - At least 90 % of the branch points of ``rtl/`` are hit.
   * - ``cover/<name>``
     - The cover property was hit at least once. A property whose unit was
       not built fails as not measured.
   * - ``coverage/<job>``
     - Fails when a suite, or one group of a suite run in groups
       (``acq.doppler``), wrote no counts.
   * - ``coverage/exclusions``
     - Fails when an exclusion has no reason.

A shortfall that is listed in ``dv/tests/known_failures.txt`` counts as a
known failure, as a failing test does. Annotated sources with the count of
every point are written to ``<build>/coverage/annotate``, and
``coverage_summary.py --uncovered`` lists every point that was never hit.
``make coverage SUITES="fe snap"`` measures a subset, whose totals hold only
the modules that the subset builds.

Exclusions are kept in ``dv/coverage_exclusions.txt``, one to a line: a
regular expression matched against ``path:line``, a tab and the reason.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Points
     - Reason
   * - ``drn_mult``, the length table of ``drn_snap``
     - Constant functions, evaluated only at elaboration.
   * - The ``default`` item of the ``drn_snap`` state case
     - No legal state reaches it.

Verilator 5.052 never counts a branch or case item of a function whose
body is a ``return`` statement, even when it is taken. Such points are not
excluded. The functions of ``rtl/`` that the simulation builds therefore assign
a local result in every branch and return it once, which Verilator counts.

The counts are held in the verilated model, so each testbench writes them
before its model is destroyed, one file per model beside
``DRN_COVERAGE_FILE``, and a forked copy writes its own file.

Cover points
~~~~~~~~~~~~

The cover properties name the conditions of the test plan below and of the
corner cases of the specification. Each holds one expression, sampled on the
unit's clock outside reset.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Property
     - Unit
     - Condition
   * - ``msg_released``, ``msg_crc_fail``, ``msg_masked_type``,
       ``msg_sow_out_of_range``, ``msg_sow_jump``, ``msg_stale``,
       ``msg_not_converged``
     - ``drn_msg``
     - A frame decided with each outcome of the decision order.
   * - ``msg_week_end``
     - ``drn_msg``
     - A released frame with SOW 0 that follows a checked frame of its
       channel, without a discontinuity.
   * - ``msg_start_at_decision``
     - ``drn_msg``
     - A start of the frame's channel in its decision cycle.
   * - ``msg_entry_waiting``
     - ``drn_msg``
     - An entry held by ``entry_ready`` low.
   * - ``ldpc_converged``, ``ldpc_not_converged``
     - ``drn_ldpc``
     - A frame leaves the decoder converged, or at the iteration limit.
   * - ``ldpc_queue_full``, ``ldpc_stale_at_start``,
       ``ldpc_stale_at_output``, ``ldpc_invalid_codeword``
     - ``drn_ldpc``
     - A job dropped as full, stale when fetched, stale in the output
       register, or with a codeword read not intact.
   * - ``ldpc_flush_busy``
     - ``drn_ldpc``
     - A flush with a job decoding and jobs queued.
   * - ``ldpc_frame_waiting``
     - ``drn_ldpc``
     - A frame held by ``frame_ready`` low.
   * - ``fsync_sync``, ``fsync_slip``, ``fsync_miss_loss``,
       ``fsync_fail_loss``, ``fsync_invalid_read``, ``fsync_job_drop``,
       ``fsync_stale_symbol``
     - ``drn_fsync``
     - Each counter event of the unit.
   * - ``fsync_back_to_back_reads``
     - ``drn_fsync``
     - Codeword reads in two consecutive cycles.
   * - ``ring_full_under_traffic``, ``ring_fifo_full``, ``ring_overrun``,
       ``ring_bus_error``
     - ``drn_host_ring``
     - An entry dropped as full, by the entry FIFO, as overrun, or by a bus
       error.
   * - ``ring_two_outstanding``, ``ring_all_outstanding``
     - ``drn_host_ring``
     - Two, and four, bursts outstanding.
   * - ``ring_reset_pending``, ``ring_disable_pending``
     - ``drn_host_ring``
     - A ring reset, or a disable, waiting for outstanding bursts.
   * - ``ring_halted``
     - ``drn_host_ring``
     - A ring halted after an error response.
   * - ``host_bus_timeout``
     - ``drn_host_apb``
     - A unit register access ended by the bus time-out.
   * - ``top_handover``, ``top_frame_sync``, ``top_lock_lost``,
       ``top_message_entry``, ``top_pps``
     - ``drn_top``
     - A handover, a frame sync, a loss of lock, a message entry accepted by
       the host and a PPS pulse in a top-level run.
   * - ``top_saturated_in_lock``
     - ``drn_top``
     - The front end's saturation event while a channel holds phase lock.

Results
~~~~~~~

The last ``make coverage`` over every suite, run by ``.ci/run`` on a clean
clone, hit 1,476 of 1,517 line points (97.3 %) and 1,777 of 1,810 branch
points (98.2 %) of ``rtl/`` and every one of the 42 cover points. The files
that stay below 90 % on their own are listed in the known issues chapter.

Coverage run time
~~~~~~~~~~~~~~~~~

CI runs ``make coverage`` alone and takes its suites' verdicts as the test
verdicts, because simulating every suite twice would cost the whole test run
again, while the counters add 14 % to 19 % to the run of a unit suite and
60 % to 125 % to that of a top-level suite. With and without the counters,
``top_fe`` and ``top_msg`` gave the same verdicts, 16 passed and 0 failed
between them. ``make test`` stays for development. The
figures below are CPU seconds (user plus system) from the per-suite lines of
``dv/scripts/run_tests.sh``, on an 8-core host shared with other jobs at a
load average of 21 to 51. Wall times on that host were five to ten times the
CPU times and are not comparable between runs.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Suite
     - ``make test``, build and run
     - ``make coverage``, build and run
     - Run slowdown
   * - ``fe``
     - 77.7 s and 39.0 s
     - 61.7 s and 44.5 s
     - 14 %
   * - ``trk``
     - 49.4 s and 30.7 s
     - 119.0 s and 36.6 s
     - 19 %
   * - ``top_fe``
     - 7.7 s and 42.0 s
     - 39.8 s and 67.2 s
     - 60 %
   * - ``top_msg``
     - 8.0 s and 85.8 s
     - 8.3 s and 193.3 s
     - 125 %
   * - ``drn_top_small`` model
     - 219.8 s
     - 678.3 s
     -

The build figures depend on what the compiler cache already held. A model
is built once per run for all the suites that share it and is linked by each
of them (the ``top_fe`` and ``top_msg`` build figures), and the coverage build of
``drn_top_small`` is the longest single build, because of the size of its
generated sources. Each suite's wall-clock limit is doubled in a
coverage run (``DRN_TIMEOUT_SCALE``), so that the counters do not turn a
passing suite into a time-out on a loaded host.

A suite whose ``suite.mk`` lists ``SUITE_GROUPS`` runs as one job per group,
each a process of the suite's one binary with the group's name as its last
argument, so that its length no longer sets the wall time of the run. Only
``acq`` does so, with the five Doppler searches and the three strong searches
as jobs of their own. Every group starts from its own reset, so the verdicts
are those of a single process. The opening checks that every group repeats
(``reset_quiet`` and ``registers``) are merged into one verdict, which fails
when any group failed it. Each job writes its own counts
(``<build>/coverage/acq.<group>.dat``), and the ``acq/groups`` check fails
when the testbench selects a group, or a case of one, that no job runs.

Test plan
---------

The tables below give every test of the suites ``top_smoke``, ``ldpc``,
``fsync``, ``msg``, ``backend`` and ``host``, what it checks and its cover
points. A cover point is a condition that the test itself checks was
reached, so a test that misses one fails instead of passing without effect.

top_smoke
~~~~~~~~~

The top is ``drn_top_small`` with the sample driver on its input and the AXI
slave on its master port.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``code_table``
     - Every line of the code table against the code model (first 32 chips,
       number of ones), distinct initial states, imbalance of at most 24,
       period of 8,191 for both feedback polynomials.
     - 63 PRNs
   * - ``id_registers``
     - ID (0xD7A0_00nn) and VERSION of every present region (its own value
       from the register pages),
       PSLVERR for regions 3, 4 and 12 to 15 and for offset 0xFFC of every
       region, one to eight wait states for a unit register.
     - all 16 regions
   * - ``read_only_and_strobes``
     - A write to ID and a write with ``pstrb`` 0x3 answer PSLVERR, and ID
       reads back unchanged.
     - host, time, frame sync, decoder and message regions
   * - ``refused_writes_<region>``, one test each for ``host``,
       ``rings``, ``time``, ``fe``, ``snap``, ``acq``, ``corr``, ``trk``,
       ``fsync``, ``ldpc`` and ``msg``
     - With samples stopped after a reset, every register that a register
       page marks RO is written with 0xFFFF_FFFF. The write must answer
       PSLVERR, and the register must then read the value it had before.
       Writes that a page refuses in a state reached from reset, or for the
       all-ones value, are checked in the same way: ring ``BASE_LO``,
       ``BASE_HI`` and ``SIZE`` while ``ENABLE`` is set, ``ADJ_AT`` and
       ``ADJ_OFFSET`` while an adjustment is armed, ``EPOCH_NEXT`` while
       epochs are on, ``EVT_POP`` on an empty FIFO and acquisition ``CMD``
       (SUBMIT with FLUSH), the last two read back through ``EVT_STATUS``
       and ``STATUS``, as well as ``SOFT_SHIFT``, decoder ``CONFIG`` and all
       324 ``TABLE`` entries. Ring base and size, ``ADJ_AT``,
       ``ADJ_OFFSET`` and ``EPOCH_NEXT`` are loaded with a non-zero value
       before the refusing state is entered, so that a write that clears
       them is seen as well, and are restored afterwards. Counters marked
       "RO, write clears" are left out, because the write is accepted.
     - 554 registers (host 6, rings 28, time 17, front end 49, snapshot 10,
       acquisition 17, correlator 43, tracking 22, frame sync 23, decoder
       337, message 2)
   * - ``reset_mid_traffic``
     - ``rst_n`` asserted in the access phase of an APB read while samples
       flow, held for 7 to 9 cycles. ``pready``, ``awvalid``, ``wvalid``,
       ``bready``, ``pps_out`` and ``irq`` stay low in the last six cycles of
       reset and in the cycle in which ``rst_n`` rises, two cycles before
       the release cycle. The regions answer again afterwards.
     - three resets of different length
   * - ``release_cycle``
     - With samples running, ``rst_n`` is raised after 6 cycles of reset.
       ``pready``, ``awvalid``, ``wvalid``, ``bready``, ``pps_out`` and
       ``irq`` are low in the cycle in which ``rst_n`` rises, in the next
       cycle and in the release cycle, and ``bready`` is high in each of the
       three cycles after the release cycle. After a second reset, a read of
       the time region's ``ID`` with its setup phase in the release cycle
       completes after two wait states with 0xD7A0_0001 and no PSLVERR.
     - 7 checks (six cycles and one read)
   * - ``first_cycle_access``
     - APB setup phase in the first cycle after ``rst_n`` rises: reads of
       four regions and a refused write complete normally.
     - read and write

ldpc
~~~~

The top is ``drn_ldpc`` (large build). The testbench plays ``drn_fsync``
(codeword responses after a fixed or random latency, ``intact`` per symbol),
``drn_msg`` (``frame_ready``, random in some tests) and ``drn_trk``
(``chan_gen``). Expected frames come from the bit-exact EMS model on the
same soft values. Noisy inputs are galois codewords with AWGN, scaled by 8
to soft values (saturated at 31), or by 10, the chapter's operating point, in
``float_decodable``.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``model_tables``
     - CRC-24Q of "123456789" is 0xCDE703, GF(64) inverses, the field
       polynomial, every galois codeword satisfies the table, the model
       encoder reproduces every galois codeword, the CRC flag of each line.
     - 48 codewords, 24 with a valid CRC
   * - ``table_load``
     - Reset values, a table check after reset fails until all 324 entries
       are written, table reads and writes refused while enabled, column 162
       and coefficient 0 refused, a column of weight three rejected,
       ``ITER_LIMIT`` 33 refused.
     - ``TABLE_READY`` and ``TABLE_ERROR``
   * - ``table_check_overlap``
     - Table writes refused while a check runs after ``ENABLE`` is cleared,
       a re-enable after the check with the completed table then reading
       ready, then a reset, a reload and decoding.
     - refused writes
   * - ``table_check_status``
     - ``STATUS`` read back to back from the enable. With entry 5 never
       written, ``TABLE_ERROR`` reads 1 while ``CHECKING`` is still 1,
       ``CHECKING`` is seen over 300 to 326 cycles, and when it falls only
       ``TABLE_ERROR`` is set. With the entry written, no sample of the
       check shows ``TABLE_ERROR`` and only ``TABLE_READY`` is set when it
       falls.
     - error during the check
   * - ``table_recheck_after_reenable``
     - A valid table, ``ENABLE`` written 0 and then 1 with 25 and 316 to 334
       cycles between the two writes of 1: the check that follows ends with
       ``TABLE_READY`` 1 and ``TABLE_ERROR`` 0, ``TABLE_READY`` never reads 1
       with ``CHECKING``, and a job decodes bit-exact against the model
       after every case.
     - re-enable at the end of a check
   * - ``decode_awgn``
     - 24 jobs at 1.0, 1.5, 2.0 and 3.0 dB, a third with inverted polarity:
       decoded bits, iterations and convergence bit-exact against the model,
       frame header copied from the job, latency equal to
       166 + 4 + 1,375 N cycles.
     - converged and non-converged frames
   * - ``decode_config``
     - Limits of 5, 32, 12 and 1 with offsets of 4, 1, 9 and 15, soft value
       -32 in every symbol of some frames, response latency varying from 2
       to 9 cycles, ``frame_ready`` high 30 % of the time, frame stable while
       waiting.
     - four settings
   * - ``decode_random``
     - Random soft values at the limit of 32, bit-exact against the model.
       A mismatch is narrowed to the first limit at which it shows.
     - four inputs
   * - ``latency_worst_case``
     - Non-converging input at 32 iterations: latency at most 60,000 cycles
       (the chapter gives 44,170), ``LAST_CYCLES`` and ``LAST_RESULT``.
     - 32 iterations, not converged
   * - ``queue_full``
     - Decoder disabled: 80 jobs queue (``QUEUE_COUNT``), six more are
       dropped (``DROP_FULL``, one ``evt_drop`` each) and no frame leaves.
       After re-enabling, the 80 jobs decode in order.
     - full queue
   * - ``queue_full_head_take``
     - One job offered per cycle against a full queue across both takes of
       the head (the enable and the end of the first job): the job arriving
       in the take cycle is dropped and counted, the next one is queued,
       against a model of the queue.
     - arrival meeting the take
   * - ``offset_scale_pairs``
     - Noisy codewords scaled by the frame sync's rounding, decoded bit-exact
       at ``SOFT_SHIFT``/``OFFSET`` 8/12, 9/6 and 10/3, and at shifts 7 and 11
       with the nearest listed offset.
     - every listed pair
   * - ``flush_clear_one_write``
     - ``FLUSH`` and ``CLEAR`` in one ``COMMAND`` write with a job running
       and three queued: every counter and ``LAST_*`` read 0, no frame is
       output, ``evt_drop`` pulses and the next job counts from 0.
     -
   * - ``clear_meets_count``
     - ``CLEAR`` meeting the count of a stale job, an invalid codeword, a
       decoded frame and a full queue.
     -
   * - ``answer_times``
     - Every access to an idle unit answered 1 cycle after its request and
       a read of ``TABLE[e]`` that is not refused after 2, refused accesses
       included.
     -
   * - ``stale_jobs``
     - Stale generation at start, channel 90, generation changed during
       decoding (no frame), generation changed while the frame waits in the
       output register (frame delivered), counters.
     - stale at start and at output
   * - ``invalid_codeword``
     - ``intact`` at 0 on symbol 0, 77 or 161 drops the job
       (``DROP_INVALID``), a clean job still decodes.
     - first, middle and last symbol
   * - ``flush``
     - ``COMMAND.FLUSH`` with a job decoding and five queued: six
       ``DROP_FLUSH``, no frame, decoder idle, next job decodes,
       ``COMMAND.CLEAR``.
     - job in progress and queued jobs
   * - ``reset_mid_traffic``
     - Reset while decoding: no request or frame in reset, a register read
       in the first cycle after it, reset values, table check fails until
       the table is reloaded, decoding afterwards.
     - reset during an iteration
   * - ``float_decodable``
     - 40 frames at 2.5 dB, drawn on a fixed seed and kept only when the
       floating-point decoder decodes them, half with inverted polarity.
       Every frame must decode to the codeword sent, bit-exact with the
       model, with the latency of the chapter.
     - 40 converged frames

The frame error rate target is not measured in this suite, because a few
hundred frames per point give only a handful of errors near 10^-2. It is
measured on the models by ``make measure`` (see Results below).

Every test that decodes also checks that every job offered ends in exactly
one of ``DECODED``, ``DROP_FULL``, ``DROP_STALE``, ``DROP_INVALID`` and
``DROP_FLUSH``, that the requests of a job come in 162 consecutive cycles
with ``last`` on symbol 161, and that ``CONVERGED`` matches the frames seen.

fsync
~~~~~

The top is ``drn_fsync`` (large build). The testbench sends symbols of up to
four channels interleaved, one symbol every 32 cycles per channel, with epoch
counts 61,380 samples apart, and plays the decoder, which takes jobs, reads each
codeword (one request every second cycle unless stated) and returns a result.
Frames carry galois codewords. Every job, codeword response (``intact`` and,
when intact, the six soft values), slip pulse, ``evt_sync`` and ``evt_slip``
is compared with the frame sync model, and every test ends by comparing the
counters and ``CHAN_STATE`` of the channels used.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``sync_basic``
     - Four channels with different lead-in lengths, one of them inverted from
       the start, four frames each, prompts that round to zero and the
       extremes -2^23 and 2^23 - 1.
     - confirmation at both polarities, 12 jobs
   * - ``sync_in_data``
     - The sync pattern and its inverse inside the codeword of the first
       frame open candidates that never confirm, and the true position wins.
     - false candidates
   * - ``slip_inverted_sync``
     - Sign inversion in mid-frame: the next sync is inverted, a slip is
       reported once, later jobs carry polarity 1 and corrected status.
     - slip
   * - ``missed_syncs``
     - A single corrupted sync is forgiven, two in a row (``MISS_LIMIT`` 2)
       return the channel to searching.
     - miss, loss of sync
   * - ``retask_with_queued_job``
     - A start while the channel's job waits in the decoder: reads of that
       job are not intact, five symbols of the old generation are stale, the
       new generation syncs again.
     - stale symbols, invalid read
   * - ``decoder_stalled``
     - No job accepted and nothing read for nine frames: four jobs are
       delivered later, the rest are dropped (``JOB_DROP_COUNT``), and reads
       of overwritten codewords are not intact.
     - job drops, overwritten codewords
   * - ``decode_failures``
     - A sync pattern repeated in every frame's data captures the channel,
       failed results (``FAIL_LIMIT`` 2) return it to searching and exclude
       the position.
     - excluded position
   * - ``read_full_rate``
     - Reads in every cycle while symbols flow, and reads of a wrong sequence
       number and of another channel (not intact).
     - back-to-back reads
   * - ``read_out_of_range``
     - Reads of channel 85, of position 1,005 and of symbol indices 250 to
       255, answered 4 cycles later with ``intact`` at 0 and counted in
       ``INVALID_COUNT``, and a result for channel 90, which is ignored. No
       assertion may fire.
     - out-of-range requests and result
   * - ``registers``
     - Reset values of ``SOFT_SHIFT`` (10) and ``LIMITS``, a shift of 24
       refused, ``CHAN_STATE[80]`` refused, ID not writable, unmapped offset.
     -
   * - ``reset_mid_traffic``
     - Reset after the first job: no job, response or slip in reset, a
       register read in the first cycle after it, counters cleared, symbols
       of a channel not started since reset are stale, a new start syncs.
     - reset with a synced channel
   * - ``counter_clear_offsets``
     - One stale symbol, then a read or a clearing write of ``STALE_COUNT``
       at each of 20 cycle offsets: only the clear in the cycle of the
       increment loses it.
     - clear meeting an increment
   * - ``settings_while_running``
     - ``SOFT_SHIFT`` changed 4, 3, 5 and ``LIMITS`` lowered to 1 while a
       miss or fail count stands at 1, bit-exact with the model.
     -
   * - ``chan_state_read_wait``
     - ``CHAN_STATE`` reads from 2 before to 10 after the symbol that opens a
       candidate: answered within 7 cycles, the state before or after the
       symbol and never a mix.
     -
   * - ``answer_times``
     - Every access answered in 1 cycle, a ``CHAN_STATE`` read within 7.
     -

``CHAN_STATE`` is compared in full, with P at 985 from a start until the
first sync, as the chapter's known limits give it.

msg
~~~

The top is ``drn_msg`` (large build). Frames are built with a valid CRC-24Q
and then corrupted where a test needs it. Results, ``evt_drop`` and released
entries are compared in order with the message model, results at exactly 11
cycles after acceptance unless ``entry_ready`` is random, entries field by
field, and every test ends by comparing the seven counters.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``crc_pass_fail``
     - 24 frames, a third with a flipped data bit and some with a flipped
       parity bit.
     - CRC pass and fail
   * - ``ppp_masked_fill``
     - PPP-B2b sequence 4, 63 x 5, 4 with type 63 masked: two entries, five
       masked drops, no SOW discontinuity.
     - masked type
   * - ``sow_week_end``
     - SOW 604,797 to 604,799, 0 and 1 without discontinuity, 604,800
       dropped, a CRC failure in between, ``seq`` wrapping through 65,535.
     - week end, SOW out of range
   * - ``sow_jump_and_start``
     - Discontinuities flagged in a released and in a masked frame, a start
       forgets the reference, stale generation, not converged, a channel
       never started.
     - SOW jump, stale, not converged
   * - ``start_during_check``
     - A start 5 cycles after acceptance makes the frame stale, a start in
       the decision cycle leaves it released, a start one cycle later too.
     - start and decision in one cycle
   * - ``decision_order``, ``mask_write_timing``
     - Frames with several faults at once counted under the first reason of
       the chapter's order, and a ``TYPE_MASK`` write one cycle before, in
       and after the decision cycle.
     - mask write meeting a decision
   * - ``start_meets_release``, ``counter_clear_meets_count``
     - A start meeting a release leaves the SOW reference invalid, and a
       clearing write meets each of the seven counters in its counting
       cycle.
     - clear meeting a count
   * - ``random_traffic``
     - 300 frames over 12 channels, random types, SOW steps, stale
       generations, CRC errors and non-converged frames, ``entry_ready`` high
       40 % of the time.
     - more than 100 entries
   * - ``registers``
     - ID, VERSION, mask reset value, refused write, unmapped offset, answer
       in the cycle after the request, counter cleared by a write.
     -
   * - ``reset_mid_traffic``
     - Reset with frames in flight: ``frame_ready``, ``entry_valid`` and
       ``result_valid`` low in reset, register read in the first cycle after
       it, counters and mask at reset values, frames of a channel not
       started since reset are stale.
     - reset during a check
   * - ``mask_hi_write_timing``
     - ``mask_write_timing`` on ``TYPE_MASK_HI`` (type 52), cycle for cycle.
     -
   * - ``answer_times``
     - Every access answered 1 cycle after its request.
     -

backend
~~~~~~~

The top is ``drn_tb_backend``, which connects ``drn_fsync``, ``drn_ldpc`` and
``drn_msg`` of the small build port to port: jobs, codeword reads and
frames between the units, and the results of ``drn_msg`` back to
``drn_fsync``. The testbench plays ``drn_trk`` (symbols, starts and
``chan_gen``) and ``drn_host`` (``entry_ready`` and the three register
regions). Each channel sends one symbol every 96 cycles, with clean sync and
status symbols and codeword symbols with Gaussian noise of 0.6 times the
amplitude (about 4.4 dB Eb/N0), at a soft value of 10 and ``SOFT_SHIFT`` 10.
The expected values come from the three models chained at each job: the
frame sync model reads the codeword, the decoder model decodes it, and the
message model decides the frame. Jobs, results and entries are compared in
order, and every test ends by comparing the counters of the three regions.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``frames_to_entries``
     - Two channels, one inverted, five frames each after different lead-in
       lengths. Two frames carry codewords whose CRC fails and one message
       type is masked. Every other frame becomes an entry equal to the
       model's, field by field and payload bit by bit.
     - confirming and steady jobs, CRC drop, masked drop
   * - ``entry_backpressure``
     - Three frames on each of two channels with ``entry_ready`` high 10 %
       of the time: six entries, no job dropped or invalidated.
     - frame waiting at the decoder output

host
~~~~

The top is ``drn_host`` (large build). Agents answer the register bus of
regions 1 to 11 after a programmable delay, play ``drn_trk`` on the command
interface, offer message and measurement entries, and serve the AXI master.
Each message entry carries a unique tag, and the ring model checks, burst by
burst in issue order, the address, the full rule against the read index in
force when the address was accepted, the issue order of the entries, and
the published and dropped entries. At the end of a ring test ``ISSUE``,
``WRITE``, ``OFFERED``, ``PUBLISHED`` and ``DROP_BUS`` must equal the model,
``DROPPED`` must equal the sum of the five reasons, and with the ring idle
``OFFERED`` must equal ``PUBLISHED`` plus ``DROPPED``.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``host_registers``
     - ID, VERSION, ``HW_CONFIG``, two wait states, unmapped offset, read-only
       write, regions 12 to 15 and ``pstrb`` 0x7 refused without wait state,
       ``IRQ_ENABLE`` width, staging registers.
     -
   * - ``register_forwarding``
     - Regions 1 to 11 answering after 1, 4 and 8 cycles: k + 1 wait states,
       address bits 11:2, write data, read data and error passed on. A unit
       that never answers ends in PSLVERR after 16 cycles and counts
       ``BUS_TIMEOUTS``, and the region works again afterwards.
     - time-out
   * - ``interrupts``
     - Raw bits from ``irq_src``, enable, ``IRQ_STATUS``, ``irq`` level,
       write-one-to-clear, a set held across the clearing write wins.
     - set and clear in one cycle
   * - ``channel_commands``
     - Staging registers copied into ``cmd``, busy, a second ``CMD`` refused,
       completion status and channel, ``IRQ_CMD_DONE``, ``CMD_NONE``
       refused, a handover completion with ``CMD_START_LATE`` raises
       ``IRQ_START_FAIL`` and leaves ``CMD_STATUS`` alone.
     -
   * - ``ring_basic``
     - 40 message entries through a ring of 16 with the read index following
       W.
     - 40 published
   * - ``ring_full_under_traffic``
     - Ring of four with R held at 0: four entries published, eight dropped
       as full, ``STATUS.FULL``. R moved to 4: the ring fills again.
     - full ring
   * - ``ring_random_backpressure_1``, ``_2``
     - Both rings, AWREADY 30 %, WREADY 40 %, BVALID 30 % with 0 to 40 cycles
       of delay, bursts of message entries and measurement epochs, software
       reading at random times.
     - two or more bursts outstanding
   * - ``ring_slverr_first``, ``_middle``, ``_last``
     - Four bursts outstanding and SLVERR on the first, second or fourth:
       W stops at the failed entry, the failed and later entries count in
       ``DROP_BUS``, I returns to W, ``HALTED``, ``IRQ_MSG_HALT``, entries
       while halted count as ``DROP_OFF``, after RESUME the ring writes from
       W again.
     - four outstanding
   * - ``ring_reset_outstanding``
     - ``CTRL.RESET`` with three bursts outstanding: reset pending until
       idle, late OKAYs still publish, entries meanwhile count as
       ``DROP_OFF``, indices zero afterwards, next entries at slot 0.
     - reset pending
   * - ``ring_disable_outstanding``
     - Disable with bursts outstanding: OKAYs still advance W, ``BASE_LO``
       writable when disabled, ``SIZE`` refused when enabled, the ring waits
       for idle before running again.
     - disable pending
   * - ``fifo_full_drops``
     - Address channel stalled while 20 entries arrive back to back: the
       entry FIFO overflows into ``DROP_FIFO``.
     - FIFO full
   * - ``meas_overrun``
     - A new epoch while old measurement entries wait: they are dropped as
       ``DROP_OVERRUN``, entries laid out as the chapter's table, beat 6 zero.
     - overrun
   * - ``watermark_interrupt``
     - ``WMARK`` 3 raises ``IRQ_MSG_RING`` only from the third unread entry,
       ``WMARK`` 0 on every advance.
     -
   * - ``round_robin``
     - Both rings waiting: bursts alternate, message ring first after reset.
     -
   * - ``reset_mid_traffic``
     - Reset with bursts in flight on both rings: outputs quiet in reset,
       first-cycle APB read, ``msg_ready`` and ``bready`` low in the first
       cycle and high in the next, every ring register at its reset value,
       the ring works again.
     - reset between address and last data beat
   * - ``cmd_at_completion``
     - ``CMD`` written from three cycles before to three after the completion
       of a host command: refused in the completion cycle, which still sets
       ``DONE``, accepted after it.
     - meeting cycle
   * - ``read_at_full_check``, ``read_at_okay``, ``read_at_ring_reset``
     - ``READ`` written from three cycles before to three after the full
       check of an entry, an OKAY that passes the watermark, and the end of
       a ring reset, placed on the cycle in which the ring writer acts.
     - meeting cycle
   * - ``grant_at_error``, ``resume_at_error``, ``resume_while_draining``
     - A grant or ``CTRL.RESUME`` around an error response, and RESUME
       while the ring drains: I, W, ``HALTED`` and the drop counters against
       the ring model.
     - meeting cycle
   * - ``epoch_at_grant``
     - A new epoch around the grant of an old-epoch entry: the granted entry
       is written, the rest are dropped as ``DROP_OVERRUN``.
     - meeting cycle
   * - ``stray_bvalid``
     - A response with no burst outstanding is taken and ignored, and the
       design's assertion on stray responses fires.
     -
   * - ``late_unit_answer``
     - A unit answers 13 to 19 cycles after its request: normal completion
       up to 15, time-out with 16 wait states and ``BUS_TIMEOUTS`` from 16,
       and the late answer reaches no later read of another region.
     - time-out
   * - ``region_wait_states``
     - Every region answered at its bound gives k + 1 wait states, delays of
       0 to 15 cycles pass without error, and a delay of 16 or no answer
       gives 16 wait states, ``pslverr``, ``prdata`` 0 and one more
       ``BUS_TIMEOUTS``.
     -
   * - ``late_answer_same_region``
     - A late answer that arrives while the next request to its region is
       pending is taken as that request's answer.
     -
   * - ``ctrl_loads_enable``
     - A write of ``CTRL`` with ``RESUME`` or ``RESET`` alone clears
       ``ENABLE``.
     -

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Tests
   * - DR-1
     - ``host``: ``ring_full_under_traffic``, ``ring_slverr_first``,
       ``ring_slverr_middle``, ``ring_slverr_last``,
       ``ring_reset_outstanding``, ``ring_disable_outstanding``,
       ``ring_random_backpressure_1`` and ``_2``. The formal proof of the ring
       is not part of these suites.
   * - DR-4 (in part)
     - Stale generations dropped: ``fsync/retask_with_queued_job``,
       ``ldpc/stale_jobs``, ``msg/sow_jump_and_start``. Retask of a locked
       channel and host updates are not covered here.
   * - DR-7
     - ``msg``: ``ppp_masked_fill``, ``sow_week_end``,
       ``sow_jump_and_start``.
   * - DR-9 (in part)
     - ``ldpc/latency_worst_case`` (latency at 32 iterations),
       ``ldpc/queue_full``, ``fsync/decoder_stalled``. The top-level run with
       20 channels synced and AXI held off for 50 ms is not written.
   * - R2-5
     - ``fsync/decode_failures``.

Front end, snapshot, time base and code generator
-------------------------------------------------

The suites ``fe``, ``snap``, ``time`` and ``cgen`` test one unit each, with the
unit or a small wrapper in the suite folder as the top. Expected outputs come
from the models below, which are written from the unit chapters, and every
output is compared in the cycle the chapter gives for it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Content
   * - ``drn_fe_model``
     - Strobe acceptance and pairing to the master windows, DC removal, the
       17-sample delay line, pulse blanker and both notches, requantization,
       window statistics, and the snapshot mixer, filter, decimator and
       quantizer with its magnitude estimate.
   * - ``drn_snap_model``
     - Capture description, PRN map, age, the reuse decision and the sample
       store, written a word at a time, so an abort loses the word being
       filled and lanes after a capture's last sample keep older samples.
   * - ``drn_time_model``
     - The time base cycle by cycle: ticks, adjustments with their busy time,
       epoch announcements and skips, PPS and event stamps.
   * - ``drn_cgen_model``
     - Per-slot generator state kept as arrays of stage bits, written apart
       from ``drn_code`` and compared with it.
   * - ``drn_signal``
     - Signal synthesizer for every suite: BPSK(10) satellites from the code
       table with Doppler, Doppler rate and jerk, code Doppler, 1 ms data
       symbols, thermal noise at a given C/N0, CW tones, DME-style pulse
       pairs (two Gaussian pulses 12 us apart, 3.5 us wide) and 4-bit
       quantization.

The code generator has no unit chapter. Its tests check the following rule.
Both registers are Fibonacci registers that shift towards bit 0, and the
feedback (the XOR of the bits selected by the taps) enters at the highest tap
position. The chip is XOR(lfsr1 & out1) ^ XOR(lfsr2 & out2). After the chip at
index length - 1 both registers reload their initial states and the index
returns to 0, and LFSR 1 also reloads after every trunc1 chips since its last
reload. ``chip``, ``index`` and ``last`` follow combinationally from the state
of the selected slot, and ``load`` and ``advance`` act at the clock edge.
With more than one slot, a slot is never given ``advance`` or ``load`` in two
consecutive cycles. The testbench presents a slot's own parameters whenever it
selects the slot, so the tests do not depend on whether the generator latches
them at ``load``.

fe
~~

The top wraps three front ends with input 0's strobe as the master, one
register bus steered by a select input, and ``cap_ctl`` driven by the
testbench. Each test runs segments of scheduled strobes and compares every
``strobe`` (one cycle after an accepted ``in_valid``), every
``sample_valid`` (14 cycles after input 0's strobe) and every ``snap_valid``
(13 cycles after the ``sample_valid`` of the sample that forms the output)
with the model.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``registers``
     - ID and VERSION of each instance, reset values, unlisted bits, refused
       writes to read-only registers, unmapped reads, one-cycle answers.
   * - ``align_skew``
     - Inputs 1 and 2 behind input 0 by every skew from 0 to 9 cycles. No
       underrun, stale or early count.
   * - ``align_lag3_reset_phase``
     - Input 1 lags by 3 cycles and input 2 by 9, with reset released at each
       of the ten phases of the sample period. Every sample is paired with
       the master strobe of its own window.
   * - ``align_ahead``
     - Inputs ahead of input 0 by 2 and 9 cycles line up one sample late.
   * - ``early_stale_underrun``
     - Early strobes, a silent master, a missing input and master periods up
       to 34 cycles, then ``EARLY``, ``STALE`` and ``UNDERRUN`` against the
       model and cleared by a write. Each case must occur.
   * - ``clean_irregular``
     - The same kinds of irregular strobes (master periods up to 39 cycles,
       a silent master, a missing input, early strobes) with the blanker and
       notches running on tones and pulses. Every output and the blanker and
       notch registers against the model.
   * - ``dc_requant``
     - Biased inputs over every ``REQ_SHIFT``, nine ``DC_SHIFT`` values and
       ``DC_EN`` off and on again, with ``DC_I`` and ``DC_Q`` read back.
   * - ``statistics``
     - Window sums, both histograms, ``STAT_SEQ`` and ``evt_sat`` for window
       lengths of 1,000, 777 and 0, then a ``STAT_LEN`` write in mid-window.
   * - ``register_write_timing``
     - ``CTRL``, ``IF_WORD`` and ``STAT_LEN`` written at chosen cycles
       against the ticks while samples flow, including an ``IF_WORD`` answered
       two cycles after a tick and a ``STAT_LEN`` answered in a tick cycle.
   * - ``snapshot_path``
     - A satellite with Doppler rate, a CW tone and a saturating pulse pair
       on each input at its own ``IF_WORD``, five capture starts with
       different offsets. Snapshot samples bit-exact, ``SNAP_MAG``,
       ``SNAP_THRESH``, ``NCO_OFFSET``, and with cleaning off
       ``sample.blank`` and ``evt_blank_cap`` at 0.
   * - ``reset_mid_traffic``
     - Reset while samples flow, register reads in the first cycle after the
       release, then a clean run from the first strobe.
   * - ``reset_clean_traffic``
     - Reset 3, 6 and 9 cycles after a master strobe while the blanker and
       both notches run on a tone and pulses. ``CLEAN_CTRL`` written in the
       first cycle after the release, the other settings at their reset
       values, no output pulse and ``sample`` and ``snap_sample`` at 0 for
       40 cycles, then every output and the state registers against a fresh
       model.
   * - ``outputs_held``
     - ``sample`` and ``snap_sample`` hold their values between valid
       pulses, across twelve capture starts on all inputs.
   * - ``clean_registers``
     - Reset values and field widths of the blanker and notch registers
       (``BLANK_CLIP`` included), refused writes to ``BLANK_EST`` and the
       zero registers.
   * - ``blank_pulses``
     - DME pulse pairs on every input with different thresholds, windows
       (``BLANK_PRE`` 15, ``BLANK_POST`` 20) and a cap of 64 that a jammer
       reaches, one notch on input 1. Samples and blank flags bit-exact,
       ``BLANK_EST``, ``BLANK_CAPS``, ``STAT_BLANK``, ``evt_blank_cap``.
       Input 2 uses ``BLANK_THRESH`` 96 and a jammer of 8 deviations (16
       codes, clipped), whose runs reach the cap.
   * - ``blank_cw_jammer``
     - A 10 dB step without saturation, a jammer that saturates part of its
       samples and one that saturates nearly all, 20,000 samples after the
       onset. Fewer than 100 of the last 10,000 samples may be blanked.
   * - ``blank_clip``
     - Rows of saturated codes in noise that saturates now and then, with
       ``BLANK_THRESH`` 255 so that the rows are not over the threshold.
       ``BLANK_CLIP`` 0 with rows of 1 to 300, 5 with rows of 1 to 30, and
       255 with rows of 254, 255, 256, 300 and 600, so the count must stop
       at 255. Samples and flags bit-exact (the reach of a clipped pulse
       back over its row included), ``BLANK_EST``, ``BLANK_CAPS``,
       ``STAT_BLANK``.
   * - ``notch_tones``
     - Tones at +1.2 MHz and -4 MHz through both notches, notch 1 alone, and
       a fast notch (``STEP`` 8, ``POLE`` 6) with the blanker on. Samples
       bit-exact and the zero registers.
   * - ``notch_full_scale``
     - Both notches at ``STEP`` 0 (the largest step) with ``POLE`` 2, 4 and
       8 on the three inputs, a tone at full scale (codes up to the clamp)
       for 20,000 samples in chunks of 2,000. Samples bit-exact, and after
       every chunk the pole radius rho \|w\| of both zeros at most rho
       and, from the second chunk on, no chunk with more than twice the
       input power at the output.
   * - ``notch_tone_step``
     - The same settings with a tone of twice the noise deviation that
       steps to a new frequency every 4,000 samples (+1.5, -2.3, +3.1,
       -2.3 and +4.7 MHz). Same checks.
   * - ``notch_tone_gone``
     - The same settings with a tone that is switched off after 10,000
       samples. Same checks, so the notch must leave no gain behind.
   * - ``notch_fast_step``
     - A steady tone of twice the deviation with ``STEP`` 10, 7 and 4 on
       the three inputs, where the zero converges onto the unit circle and
       candidates outside it are dropped. Same checks.
   * - ``blank_dme_poisson``
     - DME pairs with exponential gaps (mean rate 7,143 pairs per second on
       top of 24 us, 5 % duty) and random offsets within +/-1 MHz for
       200,000 samples. Input 0 at a quantizer step of one deviation with
       pulses 30 times the deviation, input 1 at 1.5 with pulses of 12,
       input 2 at 3 (noise saturates about one sample in ten) with pulses of
       30 and ``BLANK_THRESH`` 80. Samples and flags bit-exact,
       ``BLANK_EST``, ``BLANK_CAPS``, ``STAT_BLANK``, every pulse of every
       pair with a blanked sample within 1 us of its peak, and fewer than
       15 % of the samples blanked.
   * - ``blank_caps_write_same_cycle``
     - A jammer that reaches a cap of 64 on input 2, run once to find the
       first ``evt_blank_cap`` pulse and then again with a read or a write
       of ``BLANK_CAPS`` in each cycle from 3 before to 1 after it. The
       chapter does not tie the count to a cycle of the pulse, so a write
       must leave the model's total less what a read in the same cycle
       returned, and the count must change inside the window.
   * - ``notch_corners``
     - ``POLE`` 0 with ``STEP`` 31, ``POLE`` 15 with ``STEP`` 0 on a tone near
       full scale, and ``POLE`` 15 with ``STEP`` 31 behind the blanker, each
       bit-exact against the model.
   * - ``clean_switching``
     - ``CLEAN_CTRL`` written 14 times while samples with a tone and pulses
       flow, each write answered 3 to 7 cycles after a tick, so it applies
       from the next sample. ``CLEAN_EN`` is switched on and off with the
       blanker preset on two inputs, and ``BLANK_EN`` changes only in
       writes that leave ``CLEAN_EN`` at 0. Each write is taken with the
       next sample and governs the one after it. Every output bit-exact
       against the model.
   * - ``clean_switching_notches``
     - The same writes with the notch bits as well (``STEP`` 10): notches
       preset or switched on together with ``CLEAN_EN``. The model starts
       each notch from a cleared state on the sample 17 before the first
       cleaned output, as the chapter's 17-sample rule gives.
   * - ``clean_field_switching``
     - 40 ``CLEAN_CTRL`` writes answered 0 to 9 cycles after a tick, most
       with ``CLEAN_EN`` kept at 1 while ``BLANK_EN`` and the notch bits
       change, on a tone with clipped pulses. Every output, ``STAT_BLANK``
       and the state registers against the model.
   * - ``counter_write_alignment``
     - ``EARLY`` and ``STALE`` written from one cycle before to two after the
       cycle of their event, ``UNDERRUN`` paired with a read in the same
       cycle because its count cycle is not given.
   * - ``stat_read_window_end``
     - Statistics read back to back across 50 ends of windows of 8 samples:
       every value equals the old or the new window computed from the codes
       and changes at most once per pass.
   * - ``clean_setting_live``
     - ``BLANK_THRESH`` lowered between quiet samples and the notch ``STEP``
       changed inside a blank window of 60 samples, bit-exact against the
       model at write positions where the old and new values give the same
       result.
   * - ``signal_synth``
     - The synthesizer alone: C/N0 measured from 1 ms prompts within 1 dB
       of the set 45 dB-Hz, data signs, code Doppler, pulse spacing and the
       4-bit clamp.

snap
~~~~

The top is ``drn_snap`` (large build). The testbench drives ticks from a count
near 2^32 and plays three front ends that form an output every third sample,
12 cycles after its tick, each restarted by ``cap_ctl.start`` as the front end
chapter states. Replayed samples are compared with the values the emulated
front end sent, and each replay must start four or five cycles after its
acceptance and run without gaps.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``registers``
     - ID, VERSION, reset values, refused reads of ``CTRL`` and unmapped
       offsets, refused writes, ``MAX_AGE``.
   * - ``capture_replay``
     - A capture with N = 1 and ten replays from offsets inside one word,
       across words, at the end of the capture, of one sample and of length
       0. Description registers.
   * - ``reuse_rules``
     - Reuse three cycles after acceptance with the description's start
       count, and a new capture for a PRN already served, a larger N, another
       input, another NCO word, the fresh flag and an age above ``MAX_AGE``.
       An input number the build lacks is taken as input 0.
   * - ``abort_cases``
     - Abort while recording, in each of the first three cycles after
       acceptance and during a replay, a request in the abort cycle (refused)
       and in the next cycle (accepted), ``ABORTS``.
   * - ``invalidate_and_order``
     - ``INVALIDATE`` when idle, during a capture (refused) and during a
       replay. A replay request waits for a capture, and a capture request
       goes first when both are valid.
   * - ``reset_mid_capture``
     - Reset in mid-capture, both readies low in the first cycle after the
       release, description and counters cleared, a new capture and replay.
   * - ``full_capture``
     - N = 12 taken as 10 (226,083 samples) and replays across the end of
       the store.
   * - ``partial_word_kept``
     - A capture with N = 0 after one with N = 1, replayed across its end.
       The 21 lanes after its last sample keep the older capture's samples.
   * - ``if_write_rules``
     - ``if_write`` of another input leaves a capture reusable. ``if_write``
       of the capture's own input clears the description and the map, a
       write during a capture leaves it invalid with its map cleared after
       ``cap_done`` (with ``reused`` = 0), and a write in the cycle of
       acceptance or one or two cycles after it turns a reusable request
       into a new capture. ``CAPTURES`` and ``REUSES`` against the model,
       ``REUSES`` after each of the last three cases.
   * - ``if_write_capture_edges``
     - Writes of the capture's own ``IF_WORD`` at the edges of a capture in
       progress: while it waits for its first tick, in the tick of its
       first sample, with its last sample, one and two cycles after it and
       in the ``cap_done`` cycle. Each capture completes with ``reused`` = 0
       and leaves the description invalid and the map cleared, and the next
       two requests capture and reuse again.
   * - ``counter_write_same_cycle``
     - Writes of ``REUSES`` 1 to 3 cycles after acceptance of a reused
       request and of ``CAPTURES`` 0 to 2 cycles before ``cap_done``. The
       chapter does not give the cycle in which these events count, so a
       read in the same cycle of a like event shows whether it has counted
       yet, and the write must leave 1 exactly when the read did not. Both
       counters must count inside the window.
   * - ``valid_spacing_three``
     - A capture of N = 1 and then of N = 0 over it, with the selected
       input's strobes exactly three cycles apart and the other inputs'
       strobes in every cycle, replayed whole against the model.
   * - ``invalidate_at_accept``
     - ``INVALIDATE`` answered one cycle before and in the cycle a reusable
       request is accepted gives a new capture, two cycles after gives a
       refusal and a reuse, one cycle after gives either with the error and
       the outcome agreeing.

time
~~~~

The top is ``drn_time``. The model runs in step with the design and checks
``tick``, ``epoch``, ``pps_out`` and ``evt_pps`` in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``registers``
     - ID, VERSION, reset values, unlisted bits, refused writes (read-only
       registers, ``EPOCH_PERIOD`` of 0, ``EPOCH_NEXT`` while enabled,
       ``EVT_POP`` when empty), unmapped reads.
   * - ``sample_count``
     - Ticks and counts over 60,000 cycles of samples with random gaps,
       ``COUNT``.
   * - ``epoch_schedule``
     - Periods of 1, 7 and 50 samples: announcements two samples ahead, no
       gap and no repeat.
   * - ``epoch_skip``
     - A first epoch in the past, ``EPOCH_SKIP``, ``EPOCH_NEXT`` kept while
       disabled.
   * - ``adjust_rules``
     - ``BUSY`` then ``ARMED``, writes refused while either is set, exact
       application shown by PPS, a late ``ADJ_AT``, cancel while armed and
       while busy.
   * - ``adjust_boundary``
     - Arming answered 80, 66, 65 and 10 cycles before the tick of
       ``ADJ_AT``. The first two apply on ``ADJ_AT``, the others one sample
       later.
   * - ``adjust_epochs``
     - 24 forward and backward steps at, just before and just after an epoch,
       and one armed after the announcement. Epoch records carry the offset
       in force at S, with no epoch skipped or repeated.
   * - ``pps_seconds``
     - PPS at seven whole seconds reached by steps both ways with a fine
       delay of 17 cycles, then a delay of 1,234 cycles with a width of 0,
       and no pulse with ``PPS_CTRL.EN`` off.
   * - ``pps_restart``
     - Two whole seconds 10 samples apart: with a delay of 200 cycles the
       delay restarts and one pulse follows, with a width of 1,000 cycles the
       width restarts. ``evt_pps`` on the second rise is not checked.
   * - ``pps_offset_extremes``
     - PPS with a negative receiver time and offsets near both 64-bit limits.
   * - ``cancel_at_apply``
     - ``CANCEL`` answered from two cycles before to four cycles after the
       tick of ``ADJ_AT``: the adjustment is dropped up to two cycles after
       the tick, offset and PPS included, and applied after it.
   * - ``counter_write_same_cycle``
     - Writes of ``EPOCH_SKIP`` and ``EVT_OVERFLOW`` meeting the event they
       count leave 1 exactly when a read in the same cycle did not show it.
   * - ``adjust_restart_busy``
     - An adjustment armed again after a cancel or a reset during its
       modulo reduction applies with the new values.
   * - ``event_stamps``
     - An edge before the first tick, edges at every phase including
       saturation at 15, runs of seven edges against the four-entry FIFO,
       ``EVT_OVERFLOW``, one ``evt_event`` per stamp.
   * - ``reset_mid_traffic``
     - Reset with an adjustment armed, epochs, a PPS and stamps pending,
       register reads in the first cycle after the release, count restarting
       at 0.
   * - ``adjust_ctrl_three``
     - ``ADJ_CTRL`` written as 3 with nothing pending, while ``BUSY`` and
       while ``ARMED``: never refused, arms nothing and drops a pending
       adjustment.
   * - ``epoch_period_enabled``
     - ``EPOCH_PERIOD`` written three times between ticks while epochs are
       enabled: the new period is used from the next step, with the epoch
       count and ``EPOCH_NEXT`` as the chapter gives them.
   * - ``pps_disable_pulse``
     - ``PPS_CTRL.EN`` cleared during the delay and while the pulse is high:
       the pulse completes at its cycle and width, and no pulse starts while
       it is 0.
   * - ``pps_width_in_delay``
     - ``PPS_WIDTH`` and ``PPS_DELAY`` written during the delay and
       ``PPS_WIDTH`` while the pulse is high, each taking effect at the
       chapter's cycle.
   * - ``pps_delay_18``
     - Fine delays of 0, 1, 2, 9, 10, 37 and 1,000 cycles: the rise comes
       D + 18 cycles after the sample's strobe at the input of drn_fe, with
       the 14 cycles of drn_fe taken from its chapter.
   * - ``event_pop_full``
     - ``EVT_POP`` against a fifth edge that finds the FIFO full, with the
       pop's setup phase ending from three edges before to two edges after
       the first clock edge that samples ``event_in`` high. The unit sees a
       request one cycle after its setup phase, so the pop is answered two
       cycles after the edge at which its setup phase ends. A pop whose setup
       phase ends at or before that edge makes room and the edge enters,
       and a later one removes the oldest stamp while the edge is dropped
       and counted. Fill level, ``EVT_OVERFLOW``, ``evt_event`` and the
       oldest stamp are checked.
   * - ``event_high_at_reset``
     - ``event_in`` high when reset is released: one stamp with count 0 and
       phase 15, and no second stamp of the held level.
   * - ``overflow_write_at_edge``
     - ``EVT_OVERFLOW`` written from one cycle before to two after the cycle
       of a dropped edge.

cgen
~~~~

The top wraps a 10-slot generator and a one-slot generator.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``model_table``
     - The model against the first chips and number of ones of all 63 lines
       of the code table and against ``drn_code``.
   * - ``single_slot_prns``
     - PRNs 1, 2, 30 and 63 for two periods at one chip per cycle, one with
       random pauses.
   * - ``slots_interleaved``
     - Ten slots in turn, each with its own PRN and chip rate, reloads with
       other PRNs, 240,000 cycles.
   * - ``random_slot_order``
     - Random slot order, advances and loads, never selecting a slot in the
       cycle after its own advance or load.
   * - ``read_after_advance``
     - As above, but a slot may be selected without advance or load in the
       cycle after its own advance or load.
   * - ``truncation_length``
     - 14-stage registers, several output taps, trunc1 below, equal to and
       above the length, lengths of 2, 11, 777, 3,001, 5,000 and 16,383.
   * - ``reload_mid_code``
     - Loads in mid-code with other PRNs.
   * - ``reset_mid_code``
     - Reset while all slots run, then a load in the first cycle after the
       release.

Limits
~~~~~~

Blanker and notch settings are written only while the blanker and notches
are disabled, and ``CLEAN_EN`` is set before the first sample, as the chapter
asks for a bit-exact comparison. The chapter does not say which sample the
notch zero registers follow, and the design shows the zero one sample ahead
of the last presented sample, so either value passes. ``AGE`` of the snapshot is compared within one sample, and ``BUSY``
and ``ARMED`` are read at two points of an adjustment only. ``evt_sat`` and
``evt_event`` are counted, not timed. The chapter does not give the cycle in
which ``ARMED`` clears, so a new adjustment is armed a few cycles after the
previous one applied. Register writes are placed away from
the one or two cycles in which the chapters leave the outcome open, and the
code generator is never given ``load`` and ``advance`` together. The strobe
pairing model follows the same chapter as the design, so a rule misread in
both would pass. The snapshot testbench sends front-end outputs 30 cycles
apart only.

.. list-table:: Design review rows
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Tests
   * - DR-3 (in part)
     - ``time/adjust_epochs``, ``time/adjust_boundary``,
       ``time/pps_seconds`` at the unit. The top-level test across capture,
       handover and tracking is not written.
   * - DR-5
     - ``snap/reuse_rules``, ``snap/abort_cases``,
       ``snap/invalidate_and_order``, ``snap/if_write_rules``.
   * - DR-6 (in part)
     - ``fe/blank_pulses`` (DME pulses, cap), ``fe/blank_cw_jammer`` (power
       step and CW jammers with blanking on, settle time after reset),
       ``fe/blank_dme_poisson`` (DME pairs at 5 % duty with random spacing,
       which fails, see the known issues chapter). Blanking enabled in lock
       and 5 % duty in a top-level run are not written here.

Results
-------

The counts below are those of the suites ``host``, ``fsync``, ``msg``,
``ldpc``, ``backend``, ``top_smoke``, ``fe`` and ``snap`` in the last run of
``.ci/run`` (the coverage run, with assertions on). No test of these suites
is a known failure.

.. list-table::
   :header-rows: 1
   :widths: 30 20

   * - Suite
     - Passed
   * - ``host``
     - 31
   * - ``fsync``
     - 15
   * - ``msg``
     - 14
   * - ``ldpc``
     - 20
   * - ``backend``
     - 2
   * - ``top_smoke``
     - 17
   * - ``fe``
     - 33
   * - ``snap``
     - 13

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Requirement
     - Measured
     - Make target
   * - Decoder latency at 32 iterations
     - 60,000 cycles
     - 44,170 cycles
     - ``make test-ldpc``
   * - Frame error rate of the decoder at 10^-2 behind the soft prompt
       scale, distance to the floating-point model on the same prompts
     - 0.3 dB
     - 0.203 dB (1.778 against 1.575 dB), 95 % interval 0.176 to 0.230 dB
     - ``make measure`` (``dv/scripts/run_ldpc_fer.sh``, second run)
   * - Frame error rate of the decoder at 10^-2 at the plain operating
       point, distance to the floating-point model
     - 0.3 dB
     - 0.207 dB (1.783 against 1.576 dB), 95 % interval 0.172 to 0.244 dB
     - ``make measure`` (``dv/scripts/run_ldpc_fer.sh``, first run)
   * - Move of the decoder's 10^-2 point at one eighth and at eight times
       the nominal prompt amplitude, behind the soft prompt scale
     - 0.1 dB
     - +0.005 dB and +0.002 dB
     - ``make measure`` (``dv/scripts/run_ldpc_fer.sh``, third run)

The frame error rate is measured on the decoder model and the
floating-point belief-propagation decoder (both at 32 iterations), not on
the RTL. The ``ldpc`` suite shows the RTL bit-exact with the model on its own
jobs, and ``trk`` and ``fsync`` show the soft prompt and the soft symbol
bit-exact with theirs. Both decoders see the same noisy frames on a 0.1 dB
grid, and every point runs until each decoder that still needs it has 100
frame errors, so both points that bracket 10^-2 carry at least 100 errors.
The crossings are interpolated log-linearly. The interval comes from 4,000
redraws of the error counts of every point, paired between the two
decoders, and covers counting noise only, not the interpolation between
grid points.

The first run feeds the decoder at the chapter's operating point
(``OFFSET`` 3, a noise-free bit scaled to 10), with the noise scaled
straight to 10. The second run feeds it as in operation. For every frame a
channel is simulated at the prompt level, with 256 symbols of random data
and then the 972 codeword bits, each with Gaussian noise of the point's
Eb/N0 on the prompt, its quadrature and the two noise taps, at a noise-free
prompt amplitude of 10,240. The C/N0 averages of the tracking model
(``CN0_K`` 5) give the root, ``soft_amplitude`` and ``soft_prompt`` of the
model scale the prompt, and the frame sync model's rounding and saturation
with the reset ``SOFT_SHIFT`` of 10 give the soft symbol. The
floating-point decoder receives the channel values 2y / sigma^2 of the same
prompts.

.. list-table:: Decoder at the plain operating point, ``make measure``, first run
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Eb/N0 (dB)
     - Frames
     - Decoder errors
     - Floating-point errors
     - Decoder FER
   * - 1.5
     - 6,000
     - 357
     - 104
     - 5.95 x 10^-2
   * - 1.6
     - 12,000
     - 386
     - 101
     - 3.22 x 10^-2
   * - 1.7
     - 6,000
     - 106
     - not run
     - 1.77 x 10^-2
   * - 1.8
     - 11,250
     - 100
     - not run
     - 8.89 x 10^-3

.. list-table:: Decoder behind the soft prompt scale, ``make measure``, second run
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Eb/N0 (dB)
     - Frames
     - Decoder errors
     - Floating-point errors
     - Decoder FER
   * - 1.5
     - 5,750
     - 354
     - 105
     - 6.16 x 10^-2
   * - 1.6
     - 12,250
     - 379
     - 100
     - 3.09 x 10^-2
   * - 1.7
     - 5,000
     - 100
     - not run
     - 2.00 x 10^-2
   * - 1.8
     - 12,250
     - 101
     - not run
     - 8.24 x 10^-3

The floating-point decoder crosses 10^-2 between 1.5 and 1.6 dB in both
runs (1.73 and 8.42 x 10^-3 on the plain noise, 1.83 x 10^-2 and 8.16 x
10^-3 on the prompts). It is not run once a point with 100 errors lies below
10^-2. The same run on the scale of the previous design, which took the
root of the 32-dump averages directly, crossed at 1.901 dB against 1.575 dB,
a distance of 0.326 dB (95 % interval 0.286 to 0.352 dB), which missed the
target (``dv/scripts/ldpc_fer.cpp --through 10240`` on that model).

The previous scale moved within a codeword, because the root of the C/N0
averages varies by roughly 15 % near 2 dB Eb/N0 with a correlation time of
about 32 symbols, and a min-sum decoder loses when the symbols of one
codeword are weighted against each other by a varying factor. The
candidates were compared on the same 4,000 frames at 1.9 dB with 256
symbols of tracking ahead of each codeword, by a program outside the make
targets that uses the model's arithmetic. They gave these frame errors:

.. list-table:: Soft scale candidates at 1.9 dB, 4,000 frames
   :header-rows: 1
   :widths: 60 20

   * - Candidate
     - Frame errors
   * - Previous scale, root of the 32-dump averages
     - 39
   * - True amplitude, no estimate
     - 19
   * - Noise scaled straight to 10
     - 20
   * - Root held until update 64, then averaged over 64, 128 or 256 updates
     - 23, 23 and 24
   * - Root averaged with the growing shift, at most 128 or 256 updates
     - 22 and 23

An earlier comparison with 1,024 symbols ahead of each codeword gave 33
errors for the previous scale, 14 for the true amplitude, 17 for C/N0
averages of 2^8 dumps, 19 for the root averaged over 64 updates and 34
and 40 for a scale target of 8 and 12 in place of 10, so a different target
does not help. The averaged root with the growing shift was chosen. It
adds one 24-bit field to the loop-state word, a subtractor, a shifter of 0
to 8 places and an adder to ``drn_trk_loop``, whereas longer C/N0 averages
would need two more 48-bit fields and a second square root.

The third run puts the scale in front of the decoder model at a noise-free
prompt amplitude of 10,240 (the nominal, which the scale maps to 10), 1,280
and 81,920 on the same noise, and compares the 10^-2 points of the three
curves. Every point runs until each amplitude has 40 frame errors or 10,000
frames.

.. list-table:: Decoder behind the soft prompt scale, ``make measure``, third run
   :header-rows: 1
   :widths: 12 12 14 14 14 14 20

   * - Eb/N0 (dB)
     - Frames
     - Errors with the plain scale of 10
     - Errors at 10,240
     - Errors at 1,280
     - Errors at 81,920
     - Frames decided differently from 10,240
   * - 1.6
     - 1,600
     - 42
     - 44
     - 49
     - 43
     - 20
   * - 1.7
     - 2,400
     - 39
     - 46
     - 47
     - 41
     - 16
   * - 1.8
     - 3,400
     - 38
     - 40
     - 43
     - 41
     - 20
   * - 1.9
     - 9,050
     - 39
     - 42
     - 40
     - 41
     - 21

The nominal amplitude crosses 10^-2 at 1.817 dB, one eighth of it at
1.822 dB (+0.005 dB) and eight times it at 1.819 dB (+0.002 dB), within
the 0.1 dB asked. The three amplitudes fall on the same entry of
``SOFT_NORM``, because they are octaves apart, so they differ only in the
rounding of the prompt and of the amplitude. The column of the plain scale
decodes the same noise scaled straight to 10 and crosses at 1.812 dB, so
on these 40-error points the scale costs 0.006 dB (not a target). Before
the amplitude was averaged, this run (then from 1.8 dB, so on other noise)
crossed at 1.906, 1.900 and 1.905 dB, with about 2.5 times as many errors as
the plain scale.

The figures come from one run of ``dv/scripts/run_ldpc_fer.sh`` with
``DRN_FER_THREADS`` 3, not of the whole ``make measure``. It closed with
``4 passed, 0 failed`` in 1,123 s. The first two runs give the same counts
with any thread count, and the first reproduced its earlier runs exactly.
The third run ends a point on the blocks in the order in which they finish,
so its counts depend on the thread count and the load. With one thread it
gave +0.004 dB and +0.001 dB (1.825 and 1.822 dB against 1.820 dB).

Not covered
-----------

The following is not verified by the suites ``host``, ``fsync``, ``msg``,
``ldpc``, ``backend`` and ``top_smoke``:

* ``drn_top_large`` is not built by any suite, because its Verilator build
  takes about eight minutes.
* No top-level test carries a frame from samples to the message ring.
  ``backend`` carries frames from symbols to ring entries through the three
  units, on two channels at a time and without resets or retasks.
* The decoder is compared with the model on 174 jobs in ``ldpc``, 80 of them
  of one iteration, on seven random inputs at 32 iterations, and on 16 jobs
  in ``backend``. Wider random sweeps have not been run.
* The register bus time-out of ``drn_host`` is checked with one silent unit.
  A late answer after the time-out is not driven.
* Measurement entries are checked for layout and drops in ``host``, but the
  ``drn_corr`` side of the measurement stream is not part of these suites.

Correlators and tracking
------------------------

The suites ``corr`` and ``trk`` test ``drn_corr`` and ``drn_trk`` on their
own, each against a bit-exact model written from its unit and register
chapters. The tracking loops are closed through a correlation-dump generator
instead of samples, so a loop runs for seconds of signal in a few seconds of
simulation.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Content
   * - ``drn_corr_model``
     - Every slot of every engine, one sample at a time: mailbox ops, armed
       start, carrier and code NCOs, the oscillator table, code history and
       taps, the shared noise register, saturating accumulators, the half
       latch, dump records, acknowledges and the measurement latch with the
       carrier sense correction.
   * - ``drn_trk_model``
     - The loop processor: host update folding, the CORDIC in circular and
       linear vectoring, discriminators, the normalized Costas error with its
       integer square root, gain sets, the pull-in FLL gate with the PLL
       rate term held out while pulling in, FLL, PLL and DLL filters, C/N0 with ``log2q``, the phase lock run and hold
       thresholds, code lock, the pull-in bound, the false-lock step, the
       soft amplitude and the soft prompt scale, starts, stops, the handover
       conversion, loss of lock and the re-search request.
   * - ``drn_dump_gen``
     - Dumps of one channel for a given C/N0, Doppler, Doppler rate and jerk,
       computed from the signal and the replica NCO words. Mailbox words are
       fed back and take effect one integration later, as in the correlator.

The dump generator sums the signal over 32 blocks in each half of the
integration, with a triangular correlation for the early, prompt and late
taps. Noise is Gaussian with the variance of a 4-bit quantizer at a gain of
two noise standard deviations, weighted by the oscillator table (mean power
51 per component). The early and late noise is correlated with the prompt by
1 - d/6 for a spacing of d samples. Blanking removes a given fraction of
the samples from signal and noise alike, and a noise power factor adds the
energy of pulses left in the kept samples as white noise. A step of the
signal's frequency keeps its carrier phase and code continuous, and a
phase step turns the carrier alone. The 16-step oscillator is modelled as
a gain of 7.095.
Through the correlator model, a 45 dB-Hz satellite from the signal
synthesizer gave a mean prompt magnitude of 27,934 over 40 dumps against
27,958 from the generator, and a noise tap rms of 3,474 against 3,575
(``corr/signal_level``).

corr
~~~~

The top wraps ``drn_corr`` with three inputs, two engines and 20 channels, so
input selection is exercised on a build that simulates quickly. The wrapper
gives the testbench a ``mbox_ready`` formed as a writer forms it, the
``mbox_empty`` flag of the word's channel, or high from the second cycle
after reset for a channel beyond the build. The testbench
drives a tick every 10 cycles with counts from 0 after reset and random
4-bit samples with 2 % blanked. It models each tick once every slot has been
visited, applying a mailbox entry written in cycle w to the first visit of
its slot whose stage 0 falls in cycle w + 1 or later. Dump and measurement
outputs are stalled at random. Dumps and acknowledges are compared per
channel and in order, and measurement entries in stream order. The tests
from ``mbox_back_to_back`` on also check that the dumps of each engine leave
in the order of their sample and slot.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``dump_exact``
     - 20 slots, each with its own input (input 3 reads input 0), spacing
       (0 taken as 1), carrier word (one of 0x9000_0000), code word, start
       and code fraction. Four slots run the full 10,230-chip code and the
       others shortened codes. Updates every 7,000 to 10,000 samples, one in
       five with a wrong generation, and a stop and restart of one slot. Every
       dump over 200,000 samples, then ``CHAN_STATUS``, ``CHAN_EPOCH`` and
       ``CONFIG``.
   * - ``ack_order``
     - In the same run, every acknowledge (generation, op, late) in channel
       order and at least 4 cycles after the read of its entry.
   * - ``start_timing``
     - A start whose sample is already past, a start for sample 0, and two
       starts about 40 samples ahead on slots of both engines. Late acknowledges,
       ``LATE_COUNT`` and the dumps of the started slots.
   * - ``meas_latch``
     - Four epochs, one on the sample after a start is read. Every entry of
       every channel against the model, 20 entries per epoch on the same
       count.
   * - ``stale_discard``
     - Updates with another generation and to an idle slot, op
       ``MBOX_NONE``, an entry for channel 25, and an update after a stop.
       ``DISCARD_COUNT``, no acknowledge for channel 25, ``CHAN_STATUS``.
   * - ``meas_sense``
     - 19 running slots and an idle one, four epochs, with ``carrier_sense``
       set on odd channels for the first. For the second, the even channels
       toggle their bit in the cycle in which their slot latches (stage 8,
       9 + s cycles after the tick of slot s) and the odd ones a cycle
       later. Every entry against the model, which adds half a cycle to
       {K, theta} with the bit of that cycle. Cover points are corrections
       with and without a carry into K, 10 slips taken at the latch and 9
       left for the next epoch, and an idle slot with its bit set.
   * - ``meas_cut``
     - A second epoch 6 samples after the first with ``meas_ready`` low. At
       most two entries of the first epoch, ``MEAS_DROP_COUNT`` for the
       rest, and the second epoch complete with ``last``.
   * - ``reset_traffic``
     - Reset while ten slots run. Outputs low in reset, ``mbox_ready`` low
       in the first cycle after it, an ID read started in that cycle and
       ``CHAN_STATUS``, then two starts compared dump by dump.
   * - ``signal_level``
     - A 45 dB-Hz satellite from the signal synthesizer on input 0, aligned
       with the prompt. Four dumps bit-exact, and their prompt magnitude
       within 25 % of the dump generator's scale. The same signal through
       the model alone for 40 ms: prompt magnitude within 6 % and noise tap
       within 20 % of the generator's values.
   * - ``channel_range_reads``
     - Every word offset of the region read against the register page's map:
       reads past the last channel's registers answer with ``pslverr``, the
       last channel's ``CHAN_STATUS`` is answered, a write past the last
       channel is refused.
   * - ``start_clears_adv``
     - Starts on a fresh slot and on slots left running, stopped or idle
       after a late start, each with ``adv`` set and F at 6 beforehand: the
       first dump, a measurement two samples after the start and
       ``CHAN_STATUS`` from the chapter's rules and bit-exact against the
       model.
   * - ``counter_clear``
     - A clear of ``DISCARD_COUNT``, ``LATE_COUNT`` and ``MEAS_DROP_COUNT``
       meeting an increment, each access answered in 3 cycles.
   * - ``answer_times``
     - Every access answered 3 cycles after its request, refused ones
       included.
   * - ``mbox_back_to_back``
     - Chains of words to one slot (start, two updates, op ``MBOX_NONE``,
       another generation, then update, stop, restart and update), each
       offered in the cycle after the previous one was taken, words for
       channels beyond the build between them, and pairs of
       starts offered in consecutive cycles at every phase of the sweep, to
       two slots of one engine (the second slot after the first and before
       it) and to one slot of each engine. Every entry read and
       acknowledged once and in order, no entry taken before the
       acknowledge of the previous one, the counters, dumps and two epochs
       against the model, the late bit of each pair start from the cycle in
       which it was taken, and its first dump from its code. The checks use
       only the cycles in which words were taken, so they hold for a decoded
       or a registered ``mbox_ready``.
   * - ``visit_edges``
     - Per engine, stops to running slots written in the cycle before the
       read stage of their slot (the last cycle whose entry that visit
       reads) and one cycle earlier, in the read stage, in the write-back
       stage and one cycle after it. Starts for the sample before, at and after the sample of
       the visit that reads them, read in that visit and in the next. Stops
       and starts meeting a slot armed for the sample of the visit, read in
       the visit before, in it and after it. Each outcome (late bit,
       ``active`` and generation of the epoch entry, the first-sample phase
       of a slot that starts on the epoch sample and the first dump) is
       derived from the chapter's rules and the sample of the read, and
       everything is compared with the model.
   * - ``visit_edges_paused``
     - ``visit_edges`` with a tick every 13 cycles, so the engines wait
       three cycles after slot 9 and some entries are written while they
       wait.
   * - ``mbox_at_dump``
     - All slots of an engine share code, start and spacing, so they dump
       on one sample D (spacing 1 on one engine, 3 on the other, 10 samples
       later). Updates read in the visits of D - 1, D and D + 1, in the
       middle of the read window and on its last and first cycle, stops read
       at D and D + 1, a start read at D and an op ``MBOX_NONE``. The dump
       at D is present unless a stop or start was read at D, the second dump
       falls where the new code word (read by D) or the old one (read at
       D + 1) puts it, and the epoch at D + 2 shows the carrier word and
       C/N0 in force. Everything is also compared with the model.
   * - ``latch_every_slot``
     - Three epochs announced 1, 9 and 200 cycles before the tick of their
       sample S. Every entry of both engines carries S, and each running
       slot's code phase (E, chip, fraction), carrier phase (K, theta),
       carrier word, C/N0 and lock equal the values computed from its start
       for sample S. Slots armed for S (read 30 samples and one sample
       before, and on the last cycle of the window) latch their first-sample
       values, and slots armed for S + 1, stopped or started in the visit of
       S or one sample earlier and late starts read at S latch ``active``
       = 0 with the new generation. Stops and starts read at S + 1 leave the
       old values.
   * - ``reset_mid_sweep``
     - Ten runs, with ``rst_n`` asserted in the cycle in which slot k is in
       stage 0 (k = 0 to 9) of a sweep in which every slot dumps and an
       epoch is latched, with dumps held by ``dump_ready`` low, one entry
       read the cycle before and one waiting. A mailbox word is offered
       through the reset and a register read starts in the first cycle after
       it. No word taken and no valid or ``mbox_ready`` high in reset, the
       word taken after the first cycle, the read answered in 3 cycles, every
       ``CHAN_STATUS`` and ``CHAN_EPOCH`` at 0. After ticks restart from
       count 0, only the two new assignments dump, and dumps, acknowledges,
       an epoch and the counters (raised before the reset) match a model
       reset with the design.
   * - ``visible_latencies``
     - One entry in flight at a time and outputs never stalled. A start and
       a stop on every slot of both engines acknowledged s + 5 cycles after
       the tick of the read, the first dump of each slot s + 10 cycles after
       the tick of its sample, and the first entry of three epochs (one
       announced a cycle before its tick) 22 cycles after the tick.
   * - ``first_dump_after_start``
     - Starts with the code word 715,827,883 on codes of 1,023 and 10,230
       chips at spacings 1, 2 and 3, half of them with an update read while
       the slot is armed. The first dump falls on the sample the code gives
       with epoch 1, the second where the old or the updated code word puts
       it with epoch 2, the half sums are 0 on the short code and not both 0
       on the long one, and an epoch on the first dump sample D (or D - 1)
       shows the updated carrier word (or the old one) with the updated
       C/N0 and lock. Everything is also compared with the model.
   * - ``mbox_ack_fields``
     - On every channel, in nine rounds: a start in time, an applied update,
       an update with another generation, op ``MBOX_NONE``, a stop, an update
       of the idle slot, a late start, a second start and op ``MBOX_NONE``,
       with generations that set bit 7 and include 0 and 255, and two entries
       beyond the build per round. Every acknowledge has the channel,
       generation and op of its entry and ``late`` set exactly for a start
       whose sample is at or before the sample of its read. No acknowledge
       for a channel beyond the build, and 80 discards.
   * - ``epoch_period_1_and_2``
     - Epochs announced as ``drn_time`` does (18 cycles before the tick of
       their sample), 20 with ``EPOCH_PERIOD`` 1, then 20 with period 1
       followed by ten with period 2, then one alone, with ``meas_ready``
       high. Every entry carries the count and offset of the epoch on which
       the model latched its values, entries stream in runs of one count from
       channel 0 with ``last`` on channel 19, at most two entries of a cut
       epoch leave after the tick that cut it, every epoch is sent whole or
       its missing entries are in ``MEAS_DROP_COUNT``, and the epoch alone
       streams whole.
   * - ``epoch_label_close_epochs``
     - The checks of ``epoch_period_1_and_2`` on groups of epochs 2, 3, 4, 5,
       9, 11 and 100 samples apart. The next announcement arrives before the
       stream starts at periods 3 and 4 and during it at period 5. A stream
       of 20 entries may end 41 cycles after its tick, so at periods 9 and 11
       ``meas_ready`` is held low from 24 cycles after the tick until 6 cycles
       after the next announcement, which then falls inside the stream as it
       does on the large build with ``meas_ready`` high. At period 100
       ``meas_ready`` is low for 30 cycles. Entries taken after the next
       announcement are a cover point at periods 3 to 11.
   * - ``status_after_reset``
     - Every slot run to E of at least 3 and reset asserted in each of the
       ten slot cycles of a sweep, then the power-up reset of three models
       with their own random initial state (seeds 2, 3 and 4). The test
       makes its own models, one at a time, after the suite's model is
       dropped. ``CHAN_STATUS`` and ``CHAN_EPOCH`` of every channel read 0
       before the first tick, after exactly one tick and after 40. A start
       then reads armed with E = 0, and running with E within one of the
       model.

trk
~~~

The top is ``drn_trk`` on the large build. The testbench plays the
correlator. It accepts mailbox words with every ``mbox_empty`` flag low one
cycle in eight, acknowledges each word 6 cycles later (a start is late when its
sample is no later than the current count plus 20), and drives the tick
with the sample count of the last dump. Every dump, command and handover is
passed to the model in the order the design takes them (a dump ahead of a
command taken in the same cycle), and every mailbox word and every symbol to
``drn_fsync`` is compared with the model field by field. Loops are closed through one dump generator per
channel, fed with the mailbox words of the design.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``registers``
     - ID, VERSION and every reset value (``PL_HOLD`` and ``PULL_LIMIT``
       included), answers within one cycle, refused writes to ID, an
       unmapped offset, ``CHAN_STATUS`` of channel 80, and the width of
       ``PL_CONFIRM``.
   * - ``reset_ready``
     - Reset with a start in flight. Readies and valids low in reset and the
       readies low in the first cycle after it, ``CHAN_STATUS`` read at
       once, and the next start carries generation 1.
   * - ``first_start``
     - The first start after reset: generation 1, one ``init_valid``,
       ``CMD_OK`` on the acknowledge.
   * - ``update_exact``
     - Four channels at 45, 38, 32 and 27 dB-Hz with start errors of up to
       40 Hz, 400 epochs. Every mailbox word bit-exact (over 1,500 words).
   * - ``pull_in_plus``, ``pull_in_minus``
     - A handover with +300 Hz and +0.25 chip, or -300 Hz and -0.25 chip, of
       error at 45 dB-Hz. The start word (start sample and code fraction)
       and every update bit-exact, phase lock within 4 s, and phase and code
       error below 0.05 cycle and 0.05 chip at the end.
   * - ``retask``
     - A locked channel restarted on another PRN and Doppler, with a dump of
       the old assignment arriving after the start. ``STALE_DUMPS``, lock on
       the new PRN and every word against a model that starts from a fresh
       loop state.
   * - ``host_update``
     - A 30 Hz step of the satellite and a host update with the new
       frequency. The next mailbox word is within 15 Hz of it, the loop
       stays within 3 Hz for 500 ms and the update completes with
       ``CMD_OK``.
   * - ``update_stopped``
     - An update of a channel that never started completes with
       ``CMD_NOT_RUNNING`` within 20 cycles and writes no mailbox word.
   * - ``stale_handover``
     - A handover with generation 0 for a started channel. No mailbox
       word, ``CMD_STALE`` with ``host`` = 0, ``HO_DISCARDED``.
   * - ``stale_dump``
     - Dumps with a wrong generation and for an idle channel. No word, no
       symbol, ``STALE_DUMPS`` = 2.
   * - ``deadline``
     - 80 channels started and one dump of each queued at once, mailbox
       always ready. Each update within 1,000 cycles and all 80 within
       80,000.
   * - ``loss_research``
     - A channel without signal until loss of lock, with a host update
       accepted just before the losing dump. One ``MBOX_STOP``, the
       re-search request against the model, ``CMD_NOT_RUNNING`` for the
       update, ``ATTEMPTS`` = 1 and ``LOSSES``. The request's doppler is
       within 100 NCO LSBs of the folded carrier word.
   * - ``update_retired``
     - A host update waiting while a handover restarts the channel completes
       with ``CMD_STALE``.
   * - ``command_errors``
     - A command for channel 100 (``CMD_BAD_CHANNEL``), a late host start
       (``CMD_START_LATE``, channel inactive), handovers with a capture 2^25
       samples old, one in the future and one for channel 90, and slips of
       the current and an old generation (``SLIPS``, ``SENSE`` and the
       ``carrier_sense`` output).
   * - ``late_handover``
     - A handover start acknowledged late: ``CMD_START_LATE`` with ``host``
       = 0, the stop word of the loss, ``evt_lock_lost`` and a re-search.
       Then the same with ``MAX_ATTEMPTS`` at 0: ``evt_released``, no
       re-search, ``RELEASES`` and ``LOSSES``.
   * - ``false_lock_step``
     - A locked channel with ``FL_THRESH`` written to 1 and ``FL_CONFIRM``
       to 3, so noise alone triggers the false-lock step. A carrier step of
       500 Hz, the phase lock bit cleared, every word bit-exact.

   * - ``stop_bumps_generation``
     - A host stop of a locked channel. ``chan_gen`` rises by one at the
       stop and by one more at the next start, ``MBOX_STOP`` carries the new
       generation, and a dump of the old generation sent after the stop only
       counts in ``STALE_DUMPS``.
   * - ``host_update_if``
     - A different IF word on each input (1.023, 4.092 and 2.5575 MHz) and a
       host update 40 Hz below a locked channel on input 2. The mailbox words
       of the next 20 epochs bit-exact.
   * - ``bad_channel_ops``
     - A start, a stop and an update for each of the channels 80, 100 and
       127 complete with ``CMD_BAD_CHANNEL`` within 20 cycles, and
       ``cmd_ready`` is high again. No mailbox word, no start notice and no
       change of ``chan_gen``.
   * - ``done_collision``
     - A handover for channel 90 offered 0 to 39 cycles after a host start,
       with the mailbox always ready. Every trial gives exactly one
       ``CMD_OK`` for the start and one ``CMD_STALE`` with ``host`` = 0 for
       the handover. The cover point is the one trial in which the discard
       falls on the acknowledge's cycle and leaves one cycle after it.
   * - ``gain_sets``
     - PLL, FLL and DLL gains of set 1 written off their reset values, a channel
       at 45 dB-Hz started 5 Hz off, then ``PL_THRESH`` and ``PL_HOLD`` at
       0xFFFF for 200 epochs and back at their reset values. Every word bit-exact, and the
       phase lock bit rises twice and falls once. The model uses the FLL
       of each set at least once.
   * - ``fll_gate``
     - With the former 10 Hz set-0 gains written by the test, a channel at
       45 dB-Hz and one at 32 dB-Hz, both started 4 Hz off, for 600 epochs, then ``PL_THRESH`` and ``PL_HOLD`` at 0xFFFF for
       200 epochs and back for 300. Every word bit-exact. Cover points in
       the model are updates without the FLL before 2^(CN0_K + 1) updates,
       with the set-0 FLL on the strong channel while it pulls in, without
       it on the weak one, without it during a confirmation run, and with
       the set-0 FLL again after the lock dropped.
   * - ``fll_weak_gate``
     - A channel at 40 dB-Hz kept pulling in (``PL_THRESH`` and ``PL_HOLD``
       at 0xFFFF, ``PULL_LIMIT`` at 0) with ``CN0_K`` at 8, so the bound is
       255. The FLL is out for exactly the first 255 updates and in for the
       next 345. With ``WEAK_CN0`` at 200, more than 12 above the estimate,
       it is out for all of the next 300, and with ``WEAK_CN0`` at the
       estimate plus 4 it is in again. Every update holds the PLL rate
       term out, and every word is bit-exact.
   * - ``fll_gate_cn0_boundary``
     - The same channel setup at 40 dB-Hz, kept pulling in for 300 epochs.
       Then, 10 times over, eight single updates with ``WEAK_CN0`` written
       to the previous estimate plus 12, 5, 13, 5, 12, 4, 0 and 12. The FLL
       is in, in, out, out, out, in, in and in, so the gate holds its state
       at plus 5 and plus 12 and is out in exactly 30 updates. Every word
       is bit-exact.
   * - ``pull_in_rate``
     - Set-0 FLL gains at 0 and a channel at 45 dB-Hz started 3 Hz off for
       600 epochs. The rate state of the model never changes in an update
       that pulls in, confirmation runs occur, phase lock is reached, and
       every word is bit-exact, so the RTL holds its rate term out as well.
   * - ``weak_costas``
     - A channel at 31 dB-Hz started at the right frequency for 1,500
       epochs. Phase lock is reached, the normalized Costas error is used in
       more than 100 updates, and every word is bit-exact. The test prints
       the number of pull-in updates with the FLL gate on.
   * - ``false_lock_sideband``
     - Two channels locked at 45 dB-Hz whose signals then move by +500 Hz
       and -500 Hz with continuous phase. 20 ms later both still show
       phase lock about 500 Hz off (the sideband), and within 250 updates
       the false-lock step moves each carrier word by 500 Hz in the
       direction of the signal. At the end both are in phase lock within
       5 Hz, no lock is lost and every word is bit-exact, so the design
       clears its rate state at the step as the model does.
   * - ``half_cycle_slip``
     - A channel locked at 45 dB-Hz whose carrier phase steps by half a
       cycle twice, 200 ms apart. The prompts sent to ``drn_fsync`` agree
       with the data in at least 195 of 200 symbols or in at most 5, and
       their polarity inverts at each step. Phase lock holds and the
       carrier stays within 10 Hz of the signal. A slip of the current
       generation sent after each step sets and then clears ``SENSE`` and
       ``carrier_sense``, and ``SLIPS`` reads 2. Every word and symbol is
       bit-exact.
   * - ``research_release``
     - A channel without signal and ``CL_LIMIT`` at 4. Each loss is answered
       with a handover of the request's generation. ``ATTEMPTS`` counts 1, 2
       and 3 and is kept by the handover starts, the fourth loss releases
       the channel (``evt_released``, ``RELEASES`` = 1, ``LOSSES`` = 4) and
       sends no request, and every request and word matches the model.
   * - ``start_convention``
     - Twelve handovers on channels 20 to 31 with random phases, Dopplers
       up to +/-10 kHz and capture ages. Every start word matches the model,
       and the code epoch that the word gives (start count plus spacing,
       less the code fraction over the code word) lies within 0.002 sample
       of the record's sample less half a sample plus a whole number of
       code periods of the record's Doppler.
   * - ``handover_first_tick``
     - A handover offered from the release of reset, with ticks held back,
       finds ``handover_ready`` low for 60 cycles. After the first tick it
       is taken and starts channel 7 with the start word of the model,
       which converts against that tick's count. ``HO_TOO_OLD`` and
       ``HO_DISCARDED`` stay 0, so the record was not checked against the
       count of 0.
   * - ``research_outcomes``
     - ``MAX_ATTEMPTS`` at 2. Channel 61 loses lock without signal and each
       re-search request is answered with an ``HO_NOT_FOUND`` record of its
       generation. The first record sends a new request and sets
       ``ATTEMPTS`` 2 and ``OUTCOME``, and the second releases the channel
       (``RELEASED``, ``evt_released``, ``RELEASES``). Channel 35 gets an
       ``HO_REJECTED`` record, which releases it at once with ``ATTEMPTS``
       1. No record writes a mailbox word or a completion or changes the
       generation, and a failed record of an older generation is discarded
       as stale. A stop keeps ``OUTCOME`` and ``RELEASED``, a host start
       clears them and ``ATTEMPTS``, and a failed record for the running
       channel is discarded as stale and changes nothing.
   * - ``failed_record_late``
     - The sample count is past 2^25 when channel 44 loses lock, and its
       request is answered with an ``HO_NOT_FOUND`` record whose
       ``capture_count`` and other fields not taken from the request are 0.
       The record counts as an attempt (``ATTEMPTS`` 2, a new request) and
       neither ``HO_TOO_OLD`` nor ``HO_DISCARDED`` moves.
   * - ``research_aborted``
     - ``MAX_ATTEMPTS`` at 2. Channel 52 shows ``OUTSTANDING`` with its
       request taken. A first ``HO_ABORTED`` record sends a new request with
       ``OUTCOME`` 3 and ``OUTSTANDING`` still set, the second releases the
       channel and clears it, and one of an older generation is discarded.
       ``OUTSTANDING`` is also cleared by a stop (channel 53, whose late
       record is then stale), by a found record discarded as too old and by
       a host start (channel 54). ``CHAN_STATUS`` matches the model after
       every step.
   * - ``research_rejected``
     - Channels 66 and 67 lose lock with ``MAX_ATTEMPTS`` at 3 and 15, and
       each request is answered with ``HO_REJECTED``. Each record releases
       its channel at once (``evt_released``, ``RELEASES``) with ``ATTEMPTS``
       1, ``OUTCOME`` 2, no new request, mailbox word or completion.
   * - ``research_held``
     - ``research_ready`` is held low. Channel 71 loses lock and its request
       waits at the port with neither ``RESEARCH`` nor ``OUTSTANDING`` set.
       A stop is then executed and the request taken, and ``OUTSTANDING``
       stays clear because the request's generation is no longer the
       channel's.
   * - ``phase_lock_run``
     - A channel locked at 45 dB-Hz keeps its lock with ``PL_THRESH`` at
       0xFFFF while ``PL_HOLD`` is at its reset value, and drops it on
       exactly the ``PL_CONFIRM``-th update after ``PL_HOLD`` is written to
       0xFFFF. With ``PL_THRESH`` at 0xFFFF the bit stays clear. A run of
       ``PL_CONFIRM`` less 10 updates above the reset ``PL_THRESH``, broken
       by one update below
       it is not counted, and lock is declared on exactly the
       ``PL_CONFIRM``-th update of the next run. Every word is bit-exact.
   * - ``phase_lock_confirm``
     - A channel locked at 45 dB-Hz with its counter at 150 gets
       ``PL_CONFIRM`` 10 and both thresholds at 0xFFFF, and drops its lock
       on exactly the tenth update. With ``PL_CONFIRM`` 0 the bit is set in
       every one of the next 20 updates. Every word is bit-exact.
   * - ``pull_limit``
     - ``PULL_LIMIT`` at 400, ``CL_THRESH`` at 0 and ``MAX_ATTEMPTS`` at 0.
       A channel without signal writes 399 update words and is stopped by
       its update 400 (one ``MBOX_STOP``, one loss, one release). A channel
       locked at 45 dB-Hz whose lock is then dropped with both thresholds
       at 0xFFFF runs on past the bound. With ``PULL_LIMIT`` at 0 the
       channel without signal runs 450 updates without a loss.
   * - ``pull_limit_below_declaration``
     - ``PULL_LIMIT`` at 100, below the earliest declaration, with
       ``CL_THRESH`` and ``MAX_ATTEMPTS`` at 0. The register reads back 100.
       With the reset ``PL_K`` and ``PL_CONFIRM`` a channel without signal
       writes 211 update words and is stopped by its update 212, while a
       channel at 45 dB-Hz declares phase lock and runs on. With ``PL_K`` 8
       and ``PL_CONFIRM`` 20 the channel without signal is stopped by its
       update 275, and with ``PULL_LIMIT`` 290 by its update 290. Three
       losses and three releases, every word bit-exact.
   * - ``command_none``
     - Op ``CMD_NONE`` on channels 3, 79, 80 and 127 completes with
       ``CMD_OK`` each time, writes no mailbox word and leaves
       ``CHAN_STATUS`` of channel 3 at 0.
   * - ``soft_prompt``
     - Channels at 31, 38 and 48 dB-Hz, started on frequency, for 1,500
       epochs. The first soft prompt of each is 0, and over the last 1,000
       symbols the mean soft prompt, with the data sign of the dump
       generator removed, is within 5 % of 10,240 on each channel. Every
       symbol is bit-exact against the model.
   * - ``soft_scale_random``
     - Four channels (3, 27, 52 and 79) fed for 900 epochs with random
       prompts, quadratures and noise taps on a fixed seed, each at its own
       noise level (0.2 to 0.8 of the amplitude) and an amplitude between
       2^6 and 2^20 that steps by up to a factor of 8 either way every 150
       epochs. Channel 27 is retasked at epoch 450, so its soft amplitude
       restarts from 0 and runs through the growing shift again. Every
       symbol (3,600 in all) is bit-exact against the model, and each channel
       gives at least 850 symbols, 800 of them not 0.
   * - ``start_phase_error``
     - The lock settings of ``top_dr`` (``CN0_K`` 1, ``PL_K`` 1,
       ``PL_CONFIRM`` 2) with the former 10 Hz set-0 gains written by the
       test, on two channels at 50 dB-Hz started on the true
       frequency, one with a Costas phase error of 0.2 cycle and one on
       phase. The first declares no phase lock in 16 updates, its carrier
       word stays 2 to 8 Hz below the truth in updates 2 to 16 while the
       loop closes the phase, its true error is still above 0.1 cycle at
       update 16, and lock follows before update 400. The second declares
       lock within 8 updates. Every word is bit-exact.
   * - ``start_phase_pull_in``
     - The settings of ``top_e2e`` at 48 dB-Hz with ten start phases from 0
       to 0.45 cycle: each declares phase lock, on updates 14 to 29, bit-exact.
   * - ``failed_run_rate``
     - A confirmation run that ends without a declaration writes the rate
       state back as 0.
   * - ``handover_code_fine``
     - Every ``code_fine`` from -2 to +2 on two records moves the start by
       exactly that many input samples.
   * - ``pl_declare_turning_phase``
     - Dumps whose phase turns at 0.25 to 1.16 Hz through the RTL and at
       1.155 to 1.17 Hz on the model, with the reset lock detector: the true
       phase error at every declaration is 44.0 degrees or less.
   * - ``pl_declare_turning_phase_noise``
     - 160 seeds at 1.18 Hz and 40 dB-Hz on the model, the two that declare
       first also through the RTL bit for bit: fewer than half of the
       declarations lie beyond 45 degrees.
   * - ``takeover_overshoot_1g``
     - A start 4.75 Hz off with a quarter cycle of Costas error under 1 g.
       At 80 dB-Hz through the RTL the peak error after the declaration is
       44 +/- 1 degrees and no more than 45, and 30 seeds at 45 dB-Hz on the
       model neither drop nor slip within 1 s.
   * - ``dll_set0_settle``
     - Start errors of +0.25 and -0.25 chip without noise: within 10 % of
       0.096 chip after 60 updates and of 0.025 chip after 144, and a time
       constant within 5 % of 62.5 updates.

Mutants
~~~~~~~

The rows of unit ``trk`` in ``dv/mutants/mutants.tsv`` are deliberate test
bugs. Each was applied to a copy of the tree, located by its text, and
``make test-trk`` was run on the copy.

.. list-table::
   :header-rows: 1
   :widths: 10 40 20 30

   * - Row
     - Fault
     - Verdict
     - Failing test
   * - M02
     - A host stop does not bump the generation.
     - killed
     - ``stop_bumps_generation``
   * - M05
     - A clear of a channel's code lock bit sets it instead.
     - killed
     - ``update_exact`` and 13 others
   * - M06
     - Folding a host carrier word adds the IF word instead of
       subtracting it.
     - killed
     - ``host_update_if``
   * - M12
     - The completion of a stop for a missing channel is never raised.
     - killed
     - ``bad_channel_ops``
   * - M13
     - A sequencer completion that meets an acknowledge completion is
       lost.
     - killed
     - ``done_collision``
   * - M15
     - A slip is taken without ``slip_valid``.
     - killed
     - ``command_errors``

The table was drawn before the unit was split into smaller modules. M05 is
still on its recorded line of ``drn_trk_chan.sv``. The other five rows
sit in ``drn_trk_seq.sv`` (M12 on line 259, M02 on 264, M15 on 443, M13 on
495 and M06 on 587) and were found by the lines around them in the version
of ``drn_trk.sv`` from which the table was drawn, because the text of M12
alone occurs several times.

Loop statistics
~~~~~~~~~~~~~~~

``make measure`` runs ``dv/scripts/run_loop_stats.sh``, which builds
``dv/scripts/drn_loop_stats.cpp`` with the tracking model and the dump
generator and runs ``dv/scripts/loop_theory.py``. The script compares the PLL
phase jitter with the thermal-noise figure of a Costas loop,
sqrt(Bn / (C/N0) x (1 + 1 / (2 T C/N0))) / 2 pi cycles with Bn = 10 Hz and
T = 1 ms, and it judges handover pull-in against the lock targets of the
tracking chapter. Every run uses the register reset values. The jitter,
slip and settling runs use a signal at 1,234.5 Hz without Doppler rate.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Run
   * - Jitter
     - Start at the right frequency, pull in at 45 dB-Hz for 2 s, hold at the
       test level (30, 35, 40 and 45 dB-Hz) for 1 s and measure for 10 s.
       Seed 1.
   * - Slips
     - As the jitter case at 35 dB-Hz, with DME pulse pairs at 5 % duty
       from the moment the level drops, on seeds 1, 2 and 3. Slips are
       counted over all 11 s at the test level.
   * - Settling
     - Start at the right frequency straight at 30 dB-Hz, and at 35 dB-Hz
       next to the reset value of ``WEAK_CN0``, and run for 10 s from the
       first update, on seeds 1, 2 and 3. Slips are counted from the first
       update.
   * - Handover pull-in
     - 200 runs of 5 s at each of 35, 40 and 45 dB-Hz, once with a
       constant Doppler and once with a Doppler rate of 39.49 Hz/s (1 g
       along the line of sight at 1,207.14 MHz) of random sign. Seeds 1 to
       200 in every case, so every case sees the same start errors.

A pull-in run starts the channel with the carrier and code words that a
handover with the drawn errors gives, which sets the same loop state as the
handover start (F from the Doppler, A = 0). Each run draws one record, by
its seed and with replacement, from the detected searches at 40 dB-Hz of
the acquisition statistic (``acq_stats.csv`` beside the output folder of
``make measure``, or a file given as the second argument), and takes its
frequency and code errors together. Without that file the script runs the
500 signal searches of the statistic itself. The start error of a record is
the one at its capture, without the code drift of its frequency error up to
the start, and the 40 dB-Hz records serve at every C/N0. The carrier phase
is uniform and the Doppler uniform within +/-4 kHz. Each run records the update of the first declared lock,
every update that sets the phase lock bit while the true phase error (taken
modulo half a cycle) exceeds 45 degrees, every drop of the bit, the slips
counted from the first declared lock, and a loss of lock. A run passes when
it declares lock within 1 s and then keeps it with no slip and no loss to
the end. A case passes when its share of passing runs meets the target, no
update sets the bit beyond 45 degrees and no lock is dropped in a run
without a slip. The updates in which the bit is set while the error exceeds
45 degrees are counted as well, but only for information. The runs are
spread over ``DRN_MEASURE_THREADS`` processes (every core when unset), and
the failing runs are listed after the table and in ``pullin_failures.txt``.

The pulses are generated as samples at 61.38 MS/s and run through the
front-end model with blanking on at the reset values of its registers. They
are the pairs of the signal synthesizer (3.5 us wide, 12 us apart) at
150 kHz from the carrier, with Poisson arrivals at 7,143 pairs per second
(a pair is about 7 us above half amplitude) and an amplitude of 12 noise
standard deviations, so the 4-bit quantizer clips them at its gain of two.
For every millisecond the dump generator removes the fraction of samples
that the blanker zeroed, from signal and noise alike, and scales its noise
by the power of the kept samples against noise alone. Pulse energy left
after blanking therefore enters the dumps as white noise.

The script also computes the noise bandwidth of the PLL with the reset
gains of set 1 and the delay of one integration between a dump and its
carrier word, from the impulse response of the loop. It is 10.53 Hz, so a
jitter ratio of about 1.03 is expected against the 10 Hz figure.

The jitter is the standard deviation of the true phase error of the replica
at mid-integration, taken modulo half a cycle. A slip is a change of that
error by half a cycle or more. The 95 % interval assumes 4 Bn independent
errors per second. A jitter case passes within 20 % of theory with no slip
and no loss of lock, and a slip or settling case passes with no slip and no
loss of lock. The script ends with the line ``N passed, N failed`` and exits
with an error when a case fails. It needs NumPy and SciPy and runs outside
``make test``.

Results
~~~~~~~

The counts are from ``make test-corr`` and ``make test-trk``. The ``trk``
count was taken with the tracking RTL that carries the phase lock run and
hold thresholds, the pull-in bound with its floor, the soft prompt scale
with its averaged amplitude, the pull-in FLL gate bit with its hysteresis
and the rate state cleared by a false-lock step, and with the tests and
model of this chapter. Every test
matched the model word for word and symbol for symbol, so no model and RTL
disagreement is open.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 60

   * - Suite
     - Passed
     - Failed
     - Failing tests
   * - ``corr``
     - 20
     - 0
     -
   * - ``trk``
     - 52
     - 0
     -

.. list-table:: Targets
   :header-rows: 1
   :widths: 34 18 28 20

   * - Target
     - Requirement
     - Measured
     - Command
   * - PLL jitter at 45 dB-Hz against theory (0.00285 cycle)
     - within 20 %
     - 0.00311 cycle, 1.09 (1.02 to 1.17)
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - PLL jitter at 40 dB-Hz against theory (0.00516 cycle)
     - within 20 %
     - 0.00572 cycle, 1.11 (1.04 to 1.19)
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - PLL jitter at 35 dB-Hz against theory (0.00963 cycle)
     - within 20 %
     - 0.01001 cycle, 1.04 (0.97 to 1.12)
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - PLL jitter at 30 dB-Hz against theory (0.01949 cycle)
     - within 20 %
     - 0.01945 cycle, 1.00 (0.93 to 1.07)
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - Cycle slips in 10 s at 35 dB-Hz with DME pulses at 5 % duty,
       blanked by the front-end rule
     - none
     - none on seeds 1, 2 and 3 in 11 s. The blanker zeroed 7.63 to
       7.65 % of the samples, and the kept samples carried 1.10 times the
       noise power (0.4 dB)
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - Settling for 10 s at 30 dB-Hz from the right frequency
     - no slip, lock held
     - no slip and lock held on seeds 2 and 3; seed 1 never declares lock
       and is stopped by ``PULL_LIMIT`` at 2 s (missed)
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - Settling for 10 s at 35 dB-Hz from the right frequency
     - no slip, lock held
     - no slip and lock held on seeds 1, 2 and 3
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - Handover pull-in at 45 dB-Hz, runs that declare phase lock within
       1 s and keep it with no slip
     - 99 %
     - 100.0 % without Doppler rate, 100.0 % with 1 g
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - The same at 40 dB-Hz
     - 99 %
     - 99.5 % and 99.5 %
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - The same at 35 dB-Hz
     - 95 %
     - 89.5 % and 87.0 % (missed)
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - Pull-in runs with an update that sets the phase lock bit while the
       true error exceeds 45 degrees
     - none
     - none of 1,200
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - Pull-in runs that drop a declared lock with no slip
     - none
     - none
     - ``make measure`` (``dv/scripts/run_loop_stats.sh``)
   * - Cycles from a dump taken to its mailbox word accepted
     - 1,000
     - 86
     - ``make test-trk``
   * - 80 dumps of one epoch on the large build
     - 80,000 cycles
     - 6,960 cycles
     - ``make test-trk``

The last run of ``dv/scripts/run_loop_stats.sh``, run on its own with the
present reset registers, ended with 16 passed, 3 failed (the settling miss
at 30 dB-Hz and the two pull-in cases at 35 dB-Hz), and every figure of this
table comes from it. It took 770 s of wall time and 792 s of processor time
with three processes, on records of 500 signal searches of the acquisition
statistic run before it (1,428 s of processor time). ``make measure`` runs its three scripts in turn and fails when
any of them fails. ``dv/scripts/run_ldpc_fer.sh`` was last run on its own.
It ended with 3 passed, 0 failed in
16 min of wall time and 28 min of processor time with two threads, and its
comparison with the floating-point decoder repeated the figures above
(0.207 dB, 95 % interval 0.172 to 0.244 dB). The jitter, slip and settling figures come from the model and the dump
generator, and each jitter ratio is followed by its 95 % interval. The
RTL matches the model word for word in every closed-loop test of ``trk``,
over 4 s per pull-in, but the 10 s runs themselves were not made on the RTL.

Not covered
~~~~~~~~~~~

The following is not verified by the suites ``corr`` and ``trk``:

* ``drn_corr`` is built with two engines, so the round robins are seen with
  two engines only. The large build of ``drn_corr`` is not simulated.
* A full dump FIFO (``DUMP_DROP_COUNT``) is not driven, because it also
  fires an assertion of the design.
* ``visit_edges``, ``mbox_at_dump`` and ``latch_every_slot`` place their
  edge cases by the cycle in which a word is offered, and derive the
  expected outcome from the cycle in which it was taken. A ready that takes
  a word a cycle later still passes but moves the case off its edge. Each
  test prints how many entries were read in the planned sample, which was
  every entry on the present RTL.
* A mailbox write in the cycle in which a dump record leaves the output
  register is met only through the random stalls of ``dump_ready``.
* The dump generator is checked against the correlator for its prompt and
  noise levels at 45 dB-Hz only. Its early and late noise correlation, the
  prompt halves and its behaviour at low C/N0 are not compared with
  correlated samples.
* The sideband lock of ``false_lock_sideband`` is reached by moving the
  signal of a locked channel. A channel started 500 Hz off is pulled in by
  the set-0 FLL before phase lock in model runs, so a sideband lock at
  pull-in is not tested. A stop meeting a start is not driven.
* Register writes in the middle of an update and the clear of a counter in
  the cycle of its increment are not tested.
* Only the pull-in runs of the loop statistics have a Doppler rate, and
  none has jerk. Pulse energy left after blanking enters the dumps as white
  noise, not as the correlation of the pulse samples with the replica.
* The pull-in statistic starts the loop state of a handover through a host
  start with the same words. The handover conversion itself is compared
  with the RTL in ``pull_in_plus``, ``pull_in_minus`` and
  ``start_convention``.
* The normalized Costas error is compared bit for bit at 31 and 32 dB-Hz
  only. Whether those runs reach a decision-directed error larger than the
  amplitude (the CORDIC ratio beyond one) is not counted. The normalized
  error is used with ``WEAK_CN0`` at its reset value only, and the FLL
  gate's 9-bit sums are not driven with a C/N0 at 244 or above. How often the
  gate switches for a channel whose estimate stays near the threshold is
  not measured by any test.
* The soft prompt scale is compared symbol for symbol in every closed-loop
  test and on random dumps in ``soft_scale_random``, and its mean is checked
  at 31, 38 and 48 dB-Hz only. The saturation
  of a soft prompt at 24 bits, which needs a prompt far above its average
  amplitude, is not driven.

Acquisition
-----------

The suites ``acq`` and ``acq_cycles`` test ``drn_acq`` together with
``drn_snap``. The top is the wrapper ``drn_acq_tb`` in ``dv/tests/acq``,
which connects the two units by name. ``acq`` builds it with 256 lanes, 20
channels and three inputs, so that reuse across inputs can be tested.
``acq_cycles`` builds it with ``DRN_CFG_LARGE``. Expected values come from
``drn_acq_model``, which is written from the drn_acq chapter.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Content
   * - ``drn_acq_model``
     - The search as the chapter states it: lane sums, partial rounding and
       saturation, the 32-point transform with its twiddles and rounding,
       cell values, accumulation with the per-bin drift shift, the floor,
       the peak list and second peak, the alpha and beta tests, the
       verification dwells with phase propagation and edge aliases, the
       quarter-bin refinement, the code-phase step ``code_fine``,
       re-searches (centred on the channel's
       frequency, refined, and rejected for code lengths other than 10,230)
       and the result and handover record with its reference count. Lane
       sums are taken either from the definition or, for full
       searches, from one FFT correlation per partial over every phase of
       the capture.
   * - ``acq_synthesize`` (in ``drn_acq_model``)
     - A snapshot of one or more satellites made by ``drn_signal`` and the
       snapshot path of ``drn_fe_model``, restarted at the capture count with
       the capture's NCO offset after a warm-up of 12,288 input samples.

The testbench drives a tick every 10 cycles, as drn_time does, and emulates
the front ends. On ``cap_ctl.start`` the selected input restarts, and
snapshot sample k of the restart at count S0 is sent 12 cycles after the tick
of count S0 + 4 + 3k, so outputs are 30 cycles apart and outputs still in the
pipeline at the restart are dropped. A capture of N = 1 takes about 1.26
million cycles. The model is given the snapshot that the emulator sent for
the capture count that ``cap_rsp`` reports, so a reuse replays the same
samples in both.

A module bound into every ``drn_ram_sp`` reports each write of a 256-bit RAM
to the testbench, which keeps its own image of each RAM. The partial buffer
and the noncoherent banks are found by their instance paths (``pbuf`` and
``ncoh``). Because the chapter does not give the word address of a partial,
the partial words written during a search are compared with the model as a
multiset. Each of the four noncoherent banks must equal exactly one of the
four bank images (address parity, bin bit 4) that the chapter's word and slot
rule gives for the model's last pass.

Every search of the suites that runs to its end is run again on the model and
compared field by field: the capture requests (NCO word, N, fresh, input,
PRN), each replay request and its sample count, ``RESULT`` and its flags,
the result phase, ``RESULT_FINE``, frequency, peak, second, floor and
capture count, the handover record with its ``code_fine``, generation and
age, and the number of ``evt_done`` and ``evt_handover`` pulses. The reuse decision of drn_snap is predicted by
the testbench from the snapshot chapter.

Tests and model searches use these settings unless a test states otherwise.
The model's default settings are the register reset values, and the reset
values of ``REQ_THRESH`` and ``VERIFY`` are the statistics settings.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Setting
     - ``acq`` suite
     - ``acq_cycles`` and statistics
   * - Lanes, N
     - 256, 1 to 4
     - 1,024, 10
   * - Alpha, beta (Q8.8)
     - 0x0300 or 0x0400, 0x0100 or 0x0180
     - 0x0300, 0x0100
   * - ``VERIFY`` alpha, edge alpha
     - 0x0400, 0x0400 (written by the suite)
     - 0x0280, 0x0366 (reset values, written by ``acq_cycles`` as well)
   * - ``EDGE.NONCOH``, ``SCALE``, ``DRIFT``
     - reset values
     - reset values

acq
~~~

In the last run of ``.ci/run`` the suite gave 120 passed, 0 failed in
1,079 s of processor time with coverage counters, the group
``queue_refused`` among them (about 1 s). The last run of ``make test-acq``
alone (116 passed, 0 failed, on the RTL with the half-sample code-phase
step) took 2,871 s of processor time, 84 s
of them for the build, and 919 s of wall time with three jobs on a host at a
load average of about 22. Of the groups added with it, ``code_fine_wrap``
takes 46 s of processor time (most of it the re-search on the design),
``drift_scale`` 20 s, ``code_fine_round`` 10 s and ``edge_first_dwell_wins``
6 s. An earlier run (107 passed, 0 failed, on the RTL with the code-phase
refinement) took 2,176 s of processor time, 104 s of them for the build, and
46 minutes of wall time at a load average of about 17. The run before the code-phase and queue tests were added took
2,400 s (78 s for the build) and 68 minutes at a load average of about 19,
so the difference lies within the variation of the shared host. Run alone
through the suite's binary, ``code_fine_edges`` takes about 11 s of
processor time and the flush and leave groups under 1 s. Most of the suite's
time goes to captures at the front end's rate. Its time-out is
5,400 s (``SUITE_TIMEOUT``), as is that of ``acq_cycles``, because on a
loaded host both take more than the default 1,800 s of wall time.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``reset_quiet``
     - No assertion of the design fires in the 200 cycles after the first
       reset from random initial state.
   * - ``registers``
     - ID, VERSION and every reset value of the region, refused write to ID
       and unmapped read, snapshot ID.
   * - ``bit_exact_partials``
     - One pass of N = 2 around a 48 dB-Hz signal at 2,100 Hz. Every one of
       the 640 partial words written equals the model's.
   * - ``bit_exact_cells``
     - The same search. All 8,192 cells in the four noncoherent banks equal
       the model's after the pass.
   * - ``bit_exact_result``
     - The same search, found and handed over to channel 5. The generation
       is stamped when the request is queued (0x5A, changed to 0x5B after the
       submit).
   * - ``doppler_m10000``, ``doppler_m9800``, ``doppler_0``,
       ``doppler_p9800``, ``doppler_p10000``
     - Verified searches of a 47 dB-Hz signal at -10,000, -9,800, 0, +9,800
       and +10,000 Hz. Edge candidates get both alias dwells. Result against
       the model, correct sign, handover frequency within 250 Hz and code
       phase within 2 half-chips of the truth at the dwell capture.
   * - ``reuse_first_capture``, ``reuse_valid``, ``reuse_prn_searched``,
       ``reuse_larger_n``, ``reuse_smaller_n``, ``reuse_other_input``,
       ``reuse_fresh``, ``reuse_too_old``, ``reuse_after_abort``
     - A sequence of one-pass searches on one capture and its successors.
       Each must reuse or capture as the snapshot chapter decides (capture
       starts, ``cap_rsp.reused``, ``REUSES``, ``RESULT.REUSED``), and each
       result matches the model on the snapshot actually served. For
       ``reuse_too_old`` drn_snap's ``MAX_AGE`` is set to 100,000 samples,
       below the length of one capture, instead of waiting for the age.
   * - ``reuse_if_change``
     - A search on input 0 (N = 2), then ``if_write`` of input 0 with the
       emulated front end's ``IF_WORD`` moved by 2,500 Hz, then a search
       for a 48 dB-Hz satellite at 1,800 Hz that drn_snap could otherwise
       reuse. It must capture again, end FOUND and report the Doppler
       against the new word (-700 Hz) within 625 Hz.
   * - ``reuse_abort_setup``
     - Abort while capturing: ABORTED, one ``cap_abort`` cycle, ``ABORTS``
       and the description cleared.
   * - ``abort_capture``, ``abort_replay``
     - Abort while capturing and while replaying, with a second request
       queued and a submit in the first cycle after the abort write. ABORTED,
       no handover, ``cap_abort`` only for the capture, an aborted replay read
       to its end.
   * - ``abort_capture_queued``, ``abort_capture_next``,
       ``abort_replay_queued``, ``abort_replay_next``
     - The queued search and the search submitted after the abort run next,
       in that order, served by reuse or capture as drn_snap decides, and
       match the model.
   * - ``abort_end_found_sweep``, ``abort_end_verified_sweep``
     - A one-pass search (N = 1) of a 48 dB-Hz satellite, FOUND and handed
       over, and the same with the verification dwell, VERIFIED. Each is
       first run unaborted against the model from its last ``cap_done``,
       which gives the cycles of the handover offer and of ``evt_done``.
       From that state the testbench then writes ``CMD.ABORT`` once in
       every cycle from 64 cycles before the result to three cycles after
       it, each in its own branch. Up to a fixed cycle before the offer the
       outcome is ABORTED with no handover and one ``evt_done``. From that
       cycle on the abort is ignored and the result registers and the
       record equal the unaborted run's. No abort ends the search again
       after the first ignored one, and no assertion fires. In every eighth
       branch and in the branches writing from 12 cycles before the offer
       to 4 after it, a search for another PRN on the same capture is
       submitted in the first cycle after ``evt_done``. It reuses the
       capture, except in the first branch of each sweep, where it asks for
       a new one, and it must match the model.
   * - ``abort_end_found_waiting``, ``abort_end_verified_waiting``
     - The same searches with ``handover_ready`` held low for 13 cycles
       from the offer and ``CMD.ABORT`` written three cycles after it. The
       abort is ignored, the result and record equal the unaborted run's,
       and the next request runs normally.
   * - ``abort_end_latency``
     - The last ``CMD`` write that ends the search lies the same number of
       cycles before the offer in both searches, at most four.
   * - ``noise_only_0`` to ``noise_only_2``
     - Noise only, two passes, verification and handover requested. No
       handover, NOT_FOUND or REJECTED, result against the model.
   * - ``queue_full``
     - Eight requests queue behind a running search and the ninth is
       refused with an error (``PSLVERR`` at the top). ``STATUS`` FULL and
       count, FLUSH, and the refused submits of the request checks (N of 0
       and 11, start phase 20,460, zero passes, handover channel 20, code
       length 10,229, FLUSH with SUBMIT).
   * - ``queue_refused_flush``
     - Two host requests wait behind a search in its capture. ``CMD``
       written with SUBMIT and FLUSH, with a valid request staged, is
       refused with an error and leaves ``STATUS`` unchanged (busy, two
       queued). The search and then each request are aborted in turn, and
       the two requests ask for their captures in queue order, with one and
       then no request left in ``STATUS``.
   * - ``queue_refused_abort``
     - A search waits for its capture with one request queued. ``CMD``
       written with SUBMIT and ABORT is refused with an error, once with N
       of 0 staged and once at a full queue with a valid request staged.
       After each write ``STATUS`` is unchanged, and no ``evt_done`` or
       ``cap_abort`` follows for 20,000 cycles. A plain ``CMD.ABORT`` then
       ends the search within 20,000 cycles with one ``cap_abort`` cycle and
       ``RESULT`` ABORTED, and the queued request runs next. Both writes are
       made only while the search waits for its capture.
   * - ``research_handover``
     - A re-search from the ``research`` port centred on the signal's phase
       at an earlier count. FOUND, handed over with the re-search's
       generation, ``RESULT.RESEARCH``, result against the model.
   * - ``research_stale``, ``research_duplicate``
     - A re-search with an old generation is dropped without a capture
       (``DROPS.STALE``). A second re-search for a channel with one pending
       is dropped (``DROPS.DUPLICATE``), and the pending one runs after the
       host search, with ``RESEARCH.NONCOH`` at 1.
   * - ``research_centre_on_bin``, ``research_centre_quarter``
     - Re-searches with ``RESEARCH.NONCOH`` at 2 for a 47 dB-Hz satellite
       at the channel's own frequency (2,210 Hz) and a quarter bin above it
       (2,366.25 Hz). FOUND, result against the model, handover frequency
       within 125 Hz of the satellite and phase within 2 half-chips.
   * - ``research_length_2046``, ``research_length_10231``
     - Re-searches of a 2,046-chip and a 10,231-chip code for one channel,
       the second sent after the first has ended. Each ends REJECTED with
       ``RESULT.RESEARCH`` and the channel, ``CYCLES`` of 1, ``SEARCHES``
       counted, no capture, replay or handover, nothing in ``DROPS``, no
       assertion, and the model's result.
   * - ``research_length_held``
     - The rejected re-search's record is held at the port for 20 cycles.
       ``CYCLES`` stays 1.
   * - ``research_not_found_record``, ``research_rejected_record_2046``,
       ``research_rejected_record_10231``
     - A re-search that finds nothing, and re-searches of other code
       lengths, each offer one record with status ``HO_NOT_FOUND`` or
       ``HO_REJECTED``, the request's channel, generation, input, PRN and
       code and every other field 0, without ``evt_handover`` or
       ``RESULT.HANDED_OVER``.
   * - ``research_duplicate_host_submit``
     - A re-search is queued behind a running search, and its duplicate is
       accepted in the cycle before a host submit is presented, so it
       arrives with the submit. The duplicate is dropped in that cycle, the
       host request is queued, and ``STATUS`` and ``DROPS`` match the queue
       model. After an
       abort with flush and a new generation, the unit idles with one stale
       and one duplicate drop and no record.
   * - ``research_newer_gen``, ``research_duplicate_full``
     - A stale re-search waits behind a host request when a re-search of a
       newer generation for the same channel arrives. The newer one is
       searched and returns its record, the stale one is dropped
       (``DROPS.STALE``) and a true duplicate is dropped. A duplicate is
       accepted and dropped at a full queue. A newer generation and a copy
       of it are accepted into the input register, a third copy is refused
       while both wait, and it is accepted once an abort and flush make
       room.
   * - ``research_flush``
     - ``CMD.FLUSH`` with host requests and a re-search queued removes the
       host requests only. The re-search runs and returns its record.
   * - ``research_flush_offer``
     - A re-search of a 2,046-chip code ends REJECTED and its record is held
       at the port, so the unit stays busy while two host requests and a
       re-search wait. ``CMD.FLUSH`` is then written twice, each in the
       cycle in which an accepted re-search arrives at the queue. A new one
       is queued behind the kept re-search, and a duplicate of the kept one
       is dropped. ``STATUS``, ``DROPS``, the order of the
       records and the absence of any capture match the queue model.
   * - ``research_leave_stale``
     - Two re-searches wait behind a held record. In one cycle the head's
       channel gets a new generation and a re-search of that channel with
       the head's generation, accepted in the cycle before, arrives. It is dropped as a duplicate while
       the head leaves as stale, and the same re-search offered later is
       queued, because the channel's pending generation is now empty. The
       second head is then made stale in the cycle of an offer with the
       newer generation arriving, which is queued, and a repeat of it is a
       duplicate.
       ``STATUS`` and ``DROPS`` after every step and the records match the
       queue model.
   * - ``research_host_submit_arrival``
     - Seven host requests wait behind a held record. A re-search that is
       not a duplicate is accepted in the cycle before a host submit is
       presented, so both arrive at the queue together. The host request
       takes the last place without an error and the re-search stays in
       the input register. After a flush it is queued, and ``STATUS``,
       ``DROPS`` and the records match the queue model.
   * - ``research_leave_run_before``, ``research_leave_run_early``,
       ``research_leave_run_same``, ``research_leave_run_after``,
       ``research_leave_run_newer``, ``research_leave_run_cycle``
     - A rejected re-search waits behind a held record and leaves the queue
       to run after that record is taken. The cycle in which it leaves is
       read from its record, which is offered in the next cycle. A re-search
       of its channel with its generation is offered in the cycle of the
       ``evt_done`` ahead of it, two cycles before it leaves (placed from
       the release of the held record with the distance to ``evt_done`` of
       the first run), in the cycle before it leaves and in the cycle in
       which it leaves, and one with a newer generation in the cycle before
       it leaves, each in its own run. The head leaves one cycle after
       ``evt_done``, so the first run also arrives with the leave. The queue model is stepped
       cycle by cycle from the acceptance or the leave, whichever is first,
       to the later of the leave and the arrival, and ``STATUS``, ``DROPS``
       and the records match it, also after a second offer of the same
       request. ``research_leave_run_cycle`` checks that two offers arrived
       at the queue in the cycle of the leave and one in the cycle before.
   * - ``research_abort_capture``, ``research_abort_replay``,
       ``abort_cmd_research``
     - A running re-search aborted during its capture, during its replay
       and at chosen cycles of its sequence offers one record with status
       ``HO_ABORTED``.
   * - ``research_max_age``
     - A re-search with ``MAX_AGE`` at 1,000 still hands over.
   * - ``window_clamp_registers``, ``window_clamp_research_0``,
       ``window_clamp_research_15``
     - Writes of 0, 11, 15, 10 and 1 to ``RESEARCH.NONCOH`` and
       ``EDGE.NONCOH`` read back clamped to 1 to 10, and re-searches with
       ``RESEARCH`` written 0 and 15 run one and ten windows on captured
       samples only.
   * - ``strong_found``, ``strong_verified``, ``strong_research``
     - Searches, dwells and re-searches at 55 dB-Hz with the reset
       ``SCALE``. No decision reads a cell at its limit, the phase is within
       its limit and the handed-over frequency within 160 Hz, against the
       model.
   * - ``pass_wrap``, ``partial_shift_zero``, ``research_registers``
     - Passes that wrap past phase 20,459, ``SCALE.PARTIAL_SHIFT`` of 0, and
       ``RESEARCH`` and ``RESEARCH_THRESH`` written after a re-search is
       queued (the values taken at queueing are used), against the model.
   * - ``research_old``, ``dwell_old_propagated``, ``dwell_old_rejected``,
       ``age_saturation``
     - A re-search and dwells propagated over dt of 2^32 - 1 and 2^32 counts
       (the second ends REJECTED), and a handover age at its saturation
       value.
   * - ``handover_wait``, ``replay_wait``, ``abort_cap_waiting``
     - ``handover_ready`` and ``replay_req_ready`` held low leave ``CYCLES``
       and the record unchanged, each against a run forked after the same
       search capture, and an abort while the capture request waits ends
       with one ``cap_abort`` pulse.
   * - ``abort_cmd_search``, ``abort_cmd_dwell``
     - ``CMD.ABORT`` presented in a sweep of cycles around ``cap_done``,
       propagation and dwell setup and an armed pass, each followed by a
       request in the first cycle after the search ends.
   * - ``phase_search_0`` to ``phase_search_15``
     - Searches for 50 dB-Hz satellites whose chip 0 starts 0.1 to 2.91
       input samples into a cell, 16 offsets 0.1875 samples apart, at
       phases from 700 to 19,690 and Doppler from -5,503 to +5,877 Hz.
       Eight satellites share each of two captures (N = 1 and N = 2) whose
       start count the testbench sets, and the searches after the first on
       each capture reuse it. The last search is verified, so its record
       comes from the dwell's capture. Each search is FOUND or VERIFIED
       with a handover, matches the model, and its record (with
       ``code_fine``) names an input sample within 2 samples of the first
       sample of chip 0.
   * - ``phase_bias``
     - The mean error of the 16 records of ``phase_search_*`` against the
       first sample of chip 0 is at most 0.1 half-chip either way.
   * - ``code_fine_low_late``, ``code_fine_low_early``,
       ``code_fine_high_late``, ``code_fine_high_early``
     - Four 55 dB-Hz satellites share one capture of N = 1. Chip 0 of each
       lies 1.3 input samples after or before the epoch of a cell, half a
       sample before the sample that the cell names, and the cell lies at
       address 4 or L - 5 of its one-pass search. Each search is FOUND on
       that cell with ``code_fine`` of +1 or -1 in the model, and the design
       matches the model. A design without the code-phase refinement fails
       all four.
   * - ``handover_start``
     - Model only. 64 one-pass searches of 50 dB-Hz satellites, eight to a
       capture, whose chip 0 lies at 64 offsets spread evenly over one
       half-chip around a cell. The mean start error of the records, as the
       tracking chapter defines it and with ``code_fine``, is within 0.03
       chip, and every record names the first sample of chip 0 to within
       one sample. The mean, standard deviation and largest error are printed
       with and without ``code_fine``.
   * - ``code_fine_doppler``
     - Model only. Verified searches and re-searches at +/-8,000 and
       +/-9,800 Hz and host searches at the centres of bins 15 and -16, all
       with N = 10 and 60 dB-Hz, chip 0 placed 0.75 samples before and
       after a cell's start (20 records). Every start error is within the
       Start convention's 1/4 chip.
   * - ``code_fine_doppler_rtl_bin15``, ``code_fine_doppler_rtl_bin_m16``
     - Host searches with N = 5 at +/-9,687.5 Hz on the design, whose later
       windows shift by one address. Cells, result and record against the
       model, start error within 1/4 chip, a drift correction other than 0
       (+1 and -1), and ``RESULT_FINE`` equal to the record's ``code_fine``.
   * - ``code_fine_wrap``
     - Model only. Verified searches (bins 14 and -15, so no edge dwell) and
       re-searches at +/-10,000 Hz with N = 4 whose record phase is below
       L/2, so that the winning cell lies past the wrap of its pass, chip 0
       placed -0.75, 0 and +0.75 samples from the cell's start. All 12
       records come from wrapped cells and have start errors within 1/8
       chip.
   * - ``code_fine_wrap_rtl``
     - A re-search at -10,000 Hz with N = 4 on the design, centre propagated
       over 600,000 samples to phase 100. Result against the model, a phase
       below L/2 and a start error within 1/8 chip.
   * - ``code_fine_round``
     - Model only. Re-searches at -8,000 Hz with N = 3, +9,800 Hz with N =
       10 and -10,000 Hz with N = 4, 12 each with chip 0 spread evenly over
       one input sample. The mean start error of each set is within 0.03
       chip. The means with the step and the drift each rounded to whole
       samples are printed beside.
   * - ``edge_first_dwell_wins``
     - Model only. A satellite at -9,800 Hz gives an edge candidate in bin
       -16 of a search at F0 = 0. With ``EDGE.NONCOH`` 5 and 10 (three
       starts each) both dwells run, the first wins, its drift correction is
       -1 at ``EDGE.NONCOH`` 5, and every start error is within 1/4 chip.
       ``doppler_m9800`` runs the same case on the design.
   * - ``drift_scale``
     - VERSION reads 0x0001_0002 on the design. On the model, dwells at
       9,800 Hz with N = 10 and five starts keep every start error within
       1/4 chip at ``DRIFT`` 20,460, and at least one exceeds it at 5,554,
       the reset value of the earlier map. The figures at 10,230 are
       printed. The design is not run with another ``DRIFT``, because ten
       windows take well over 30 s of processor time.
   * - ``old_capture_stale``, ``old_capture_verified``
     - With ``MAX_AGE`` at 100,000 samples, a PRN found on a reused capture
       older than that ends STALE without a handover, and with verification
       it is handed over from the dwell's fresh capture.
   * - ``reset_mid_search``
     - Reset during a replay with a request queued. Ready and valid outputs
       low in reset, ``research_ready`` low in the first cycle after it, a
       register read in that cycle, ``STATUS``, ``RESULT`` and ``SEARCHES``
       cleared, and a search after the reset that captures again and matches
       the model.

Handover phase accuracy
~~~~~~~~~~~~~~~~~~~~~~~

``phase_search_*`` and ``phase_bias`` compare each record with the
synthesized signal. The record names input sample ``capture_count + 3
code_phase + code_fine + SNAP_GROUP_DELAY``, and the truth is the first
input sample that the synthesizer draws from chip 0. The error against the instant at which
chip 0 starts is given as well. Because the synthesizer samples the code at
whole input samples, that instant lies on average half an input sample
(0.17 half-chip) before the first sample of chip 0.

.. list-table:: Measured by ``make test-acq`` (16 records, half-chips)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Truth
     - Mean error
     - Standard deviation
     - Largest error
   * - First input sample of chip 0
     - -0.042
     - 0.114
     - 0.333
   * - Start of chip 0
     - +0.121
     - 0.107
     - 0.300

These figures come from a run on the RTL with the code-phase refinement.
Of the 15 records taken from the planned captures, 14 named the first
sample of chip 0 and one named the sample before it. The verified record
comes from a dwell capture whose start the testbench does not set, and it
named the sample before the first. An earlier run without ``code_fine``
gave standard deviations of 0.269 and 0.272 half-chip and a largest error
of 0.550 half-chip against the start of chip 0.

acq_cycles
~~~~~~~~~~

``acq_cycles`` runs full searches of one PRN with verification on the large
build, at 45 dB-Hz, and reads ``CYCLES``. ``settings`` first checks that
``SCALE``, ``DRIFT``, ``VERIFY``, ``EDGE`` and ``MAX_AGE`` read the model's
default settings after reset, and then writes ``VERIFY`` and ``EDGE`` from
them, so the design and the model run the dwells with the same thresholds.
Each search is also compared with the model (``full_search_model``,
``full_search_edge_model``). Lanes 0 and 1,023 of the large build close
their partials together, so ``full_search_partials`` and
``full_search_edge_partials`` compare every partial word written during
each search, its 21 passes and its dwells, with the model as a multiset, and
``full_search_cells`` and ``full_search_edge_cells`` compare the four
noncoherent banks after the last dwell. These checks add no simulated
cycles. The group ``bit_exact`` runs one pass with N = 1 on the large build
and compares every partial word (``bit_exact_partials``), every noncoherent
cell (``bit_exact_cells``) and the result (``bit_exact_result``) with the
model, which shows the second dump of lane 1,023 in a short run.

.. list-table:: Measured by ``make test-acq_cycles``
   :header-rows: 1
   :widths: 34 22 22 22

   * - Search
     - ``CYCLES``
     - Plan budget
     - Requirement
   * - PRN 9 at +3,100 Hz (bin 4, one dwell)
     - 4,565,170
     - 4,566,704
     - 4,600,000
   * - PRN 10 at -9,900 Hz (bin -16, two edge dwells)
     - 4,581,695
     - 4,584,111
     - 4,600,000

Both searches also match the model. The figures are from a run with the
code-phase refinement, which adds two cycles to each search (4,565,168 and
4,581,693 without it). That run took 752 s of processor time, 112 s of them
for the build, against 738 s for the suite and the RTL before the partial
and cell checks and the refinement were added. The suite is kept apart from
``acq``.

Detection statistics
~~~~~~~~~~~~~~~~~~~~

``dv/scripts/run_acq_stats.sh <folder>`` builds ``dv/scripts/acq_stats.cpp``
with the model and runs 500 full searches with a signal and 500 on noise
only, at the large build's settings in the table above. Each signal search
draws its PRN, a Doppler uniform over +/-10 kHz, a code phase uniform over
the code and a carrier phase, with data symbols on. A detection is a
VERIFIED search whose handover code phase lies within 2 half-chips and whose
frequency lies within 625 Hz of the truth at the winning dwell's capture. A
false alarm is a VERIFIED search on noise. The program checks its FFT path
against the definition on 10,240 lane sums before it starts and ends with
the line ``N passed, N failed`` for the two targets. ``dv/scripts/acq_theory.py``
then prints the theoretical detection against Doppler and the false-alarm
rate for the same thresholds (noncentral chi-square cells, with the losses
named in the script).

.. list-table:: Measured by ``dv/scripts/run_acq_stats.sh`` (40 dB-Hz, 500 searches each)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Model
     - Theory
     - Requirement
   * - Detection
     - 468 (93.6 %)
     - 91.8 %
     - at least 90 %
   * - False alarm per search (noise only)
     - 2 (0.40 %)
     - 0.34 %
     - at most 1 %
   * - Verified at a wrong cell with signal present
     - 0
     -
     -

.. list-table:: Detection against Doppler
   :header-rows: 1
   :widths: 40 30 30

   * - Doppler (Hz)
     - Model
     - Theory
   * - -10,000 to -8,000
     - 27 of 49
     - 0.67
   * - -8,000 to -6,000
     - 51 of 53
     - 0.89
   * - -6,000 to +6,000
     - 303 of 303
     - 0.98 to 1.00
   * - +6,000 to +8,000
     - 50 of 51
     - 0.93
   * - +8,000 to +10,000
     - 37 of 44
     - 0.76

Every missed search ended REJECTED: the first stage chose a noise cell over
the weakened signal and the dwell refused it. Detection is lowest at the
negative edge because the capture NCO's half bin puts -10 kHz at a residual
of -10,312.5 Hz, where the 50 us partials lose 4.2 dB. The first stage
passed on 498 of the 500 noise searches, as intended for a threshold set at
the largest noise cell. The run takes about 45 minutes of processor time,
spread over ``nproc`` threads. The figures were measured before results
and records carried the reference count, one sample before the capture's
start count. That change leaves every cell and every pass and dwell
decision of the model as it was and moves each record's phase error against
the truth by a third of a half-chip. The model part of the run (the
``acq_stats`` binary that the script builds, with its 500 searches) was
repeated after the change and gave the same figures, 468 of 500 detected
and 2 false alarms, with the same counts in every Doppler band.

For the detected searches at 40 dB-Hz and at 55 dB-Hz the program also
prints the start error of the record as the tracking chapter defines it
(Start convention), with ``code_fine``: its mean, its largest magnitude and
the number within 0.1 chip. No target is set for it. ``make measure`` has
not been run since the statistic was added (see the known issues chapter).

Limits
~~~~~~

Handover ages are checked against the chapter's rule (the count three cycles
before ``handover_valid`` rises), and ages near ``MAX_AGE`` are avoided. The
RAM probe finds the partial buffer and the noncoherent banks by instance
names seen when the design runs, and the partial words are compared without
their addresses. ``CYCLES`` is read, not modelled, so only the target is
checked. ``acq_cycles`` ignores assertion reports of its first reset, which
``acq/reset_quiet`` covers, and fails on any report during its searches.

Every group starts from its own reset, with a tick count and noise seeded
from its own name, so a group run alone gives the same result as in the full
suite.

Not tested: a re-search of another code length whose generation is also
stale, a host request with handover that leaves the queue in the cycle in
which a re-search of its channel arrives, and ``SCALE`` values other than
the reset value. ``DRIFT`` other than its reset
value runs on the model only (``drift_scale``), and ``PARTIAL_SHIFT`` of 0
has its own group. The model reads
"the pass is centred on" for a re-search as for a dwell, tau0 = (tau' - L/2)
mod 20,460. The noise-only tests use three seeds and say nothing about the
false-alarm rate, which only the statistics run measures.

The requirement asks for the bit-exact model to match the RTL on 20 of the
500 statistics searches. ``dv/scripts/run_acq_stats.sh`` also builds
``dv/tests/acq_cycles/acq_match.cpp`` on the ``acq_cycles`` testbench
(1,024 lanes) and runs signal searches 12, 37, 62 and so on up to 487 (every
25th, from 12) in two processes beside the model run. Each search takes the
trial's own signal, settings and request from the model (``AcqTrial``), and
the testbench holds the tick count at each capture's planned start count
until ``cap_ctl.start``, so drn_snap records exactly the samples that the
measurement synthesized. The result, the handover record and the replays are
compared with the model on the captures served, and that model result must
equal the measurement's own run of the same search.

One run was made by hand, with the binary that the script builds and its
two processes, and it was stopped before the end. Fourteen of the 20
searches finished (12, 37, 62, 87, 112, 137, 162, 187, 212, 237, 262, 287,
312 and 337), and all fourteen matched the model bit for bit. Every one
ended VERIFIED with the same code phase, Doppler, peak, second, floor,
capture count and handover record as the measurement's own run. The other
six were not run to their end, because one full search with both captures
takes about 18 million cycles of the large build and the two processes got
only a fraction of a processor each (10 to 30 minutes per search).
``CYCLES`` of the finished searches was 4,565,125 to 4,565,178.

.. list-table:: Design review rows
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Tests
   * - DR-2
     - ``acq``: ``doppler_m10000``, ``doppler_m9800``, ``doppler_0``,
       ``doppler_p9800``, ``doppler_p10000``. ``acq_cycles/full_search_edge``
       on the large build.
   * - DR-5
     - ``acq``: the ``reuse_*`` tests, with ``reuse_valid`` and
       ``reuse_smaller_n`` served without a capture, and ``reuse_if_change``
       for a capture made before an ``IF_WORD`` write.
   * - DR-8
     - ``dv/scripts/run_acq_stats.sh`` (see Detection statistics), with
       the RTL matched on the searches given above.
   * - DR-10 (in part)
     - ``acq``: ``old_capture_stale`` (STALE and no handover from a reused
       capture older than ``MAX_AGE``), ``old_capture_verified`` (handover
       from the dwell's own capture with its age). The top-level test with a
       late PRN locking is not written.
   * - DR-11
     - Not covered here. It needs synthesis timing of drn_acq.
   * - DR-12
     - ``acq/bit_exact_cells``.
   * - DR-13
     - ``acq_cycles``: ``full_search_cycles`` and ``full_search_edge_cycles``
       on the large build with verification on.

Mutants
~~~~~~~

The rows of units ``fe`` and ``acq`` in ``dv/mutants/mutants.tsv`` are
deliberate test bugs. ``make mutants`` applies each row to a copy of the
tree, on its recorded line or else on the one line that carries its old
text, and runs the suite named in the row on the copy. A suite written as
``acq:<group>`` runs one group of the ``acq`` testbench, because the whole
suite ran past 30 minutes on the shared machine. ``run_mutants.sh`` passes
the group as the testbench's last argument, and ``reset_quiet`` and
``registers`` run before every group.

.. list-table::
   :header-rows: 1
   :widths: 8 46 12 34

   * - Row
     - Fault
     - Verdict
     - Failing test
   * - M01
     - ``EARLY`` counts down.
     - killed
     - ``early_stale_underrun``, ``clean_irregular``
   * - M08
     - The statistics window restarts only on a restart and a flush
       together.
     - killed
     - ``statistics`` and 5 others
   * - M09
     - The blanker's output valid is set in reset.
     - waived
     - none, see below
   * - M10
     - ``BLANK_CAPS`` counts down.
     - killed
     - ``reset_clean_traffic`` and 3 others
   * - M11
     - The snapshot path fires on every third sample once primed, or when
       no restart is pending.
     - killed
     - ``align_skew`` and 24 others
   * - M16
     - Requantization shifts one bit too far before rounding.
     - killed
     - ``align_skew`` and 24 others
   * - M21
     - The aligner pops whenever its window is open.
     - killed
     - ``align_skew`` and 24 others
   * - M22
     - The blanker's threshold product is taken as signed.
     - killed
     - ``blank_pulses`` and 6 others
   * - M26
     - An underrun is counted in every cycle without a held sample.
     - killed
     - ``registers`` and 7 others
   * - M27
     - The ``HIST_I`` decode is inverted.
     - killed
     - ``registers``, ``statistics``, ``clean_registers``
   * - M28
     - A write to ``UNDERRUN`` is refused.
     - killed
     - ``early_stale_underrun``
   * - M30
     - The clamp at ``-OUT_MAX`` compares with ``<=``.
     - equivalent
     - none, see below
   * - M18
     - The lanes' half-chip phase resets to 1.
     - waived
     - none, see below
   * - M19
     - The extra dump of lane L-1 writes to word group ``WORD_GROUPS + 1``.
     - killed
     - ``acq_cycles:bit_exact``: ``bit_exact_cells``, ``bit_exact_result``
   * - M24
     - The partial buffer's group position counts down.
     - killed
     - ``acq:bit_exact``: ``bit_exact_cells``, ``bit_exact_result``
   * - M25
     - A noncoherent bank read is never enabled.
     - killed
     - ``acq:bit_exact``: ``bit_exact_cells``, ``bit_exact_result``
   * - M29
     - The noncoherent rounding stage writes a third field.
     - killed
     - ``acq:bit_exact``: ``bit_exact_cells``, ``bit_exact_result``
   * - M31
     - The partial buffer's group counts down.
     - killed
     - ``acq:bit_exact``: ``bit_exact_cells``, ``bit_exact_result``

M09 sets the blanker's output valid in reset, so the notches take one extra
sample in reset and in the first cycle after it. Both notches are bypassed
then, because ``CLEAN_CTRL`` reaches them only with the first aligned
sample, and the extra sample is 0, so every notch output keeps its reset
value and no port of ``drn_fe`` changes. This is argued, not proved. A miter
of the whole ``drn_fe`` needs invariants over the notch pipeline for the
first cycles after a reset, which are not written, so the row is waived
(``dv/mutants/waivers.txt``). It still runs the ``fe`` suite, and it passed
every test there.

M30 is equivalent, because the clamp sends ``-OUT_MAX`` to ``-OUT_MAX``, the
value the other branch passes. ``dv/mutants/equiv.tcl`` proves every matched
signal of ``drn_fe`` equal (``equiv_simple`` and ``equiv_induct``), which
holds here because both copies leave reset in one state and the mutant
changes no reset value.

M18 resets the lanes' half-chip phase to 1. Every arm clears the phase and
only a running pass reads it, so the mutant is equivalent, but this is
argued, not proved. A miter of the whole ``drn_acq_lanes`` at the small
build's 256 lanes was built (the product against the mutant copy on the same
inputs, both from one arbitrary state with a reset in the first cycle, every
output and every flop compared in every cycle except the phase, which must
match whenever the lanes are not idle). k-induction (``smtbmc`` with yices,
depth 2) was stopped after 5 minutes and ``abc pdr`` after 3 minutes without
an answer, and at 1,024 lanes the miter has about 60,000 cells and its
preparation alone ran past ten minutes. The row is therefore waived
(``dv/mutants/waivers.txt``) and runs its ``acq:reset`` group.

M30 is listed with its proof in ``dv/mutants/equivalent.txt``, and ``make
mutants`` runs the proof again on the mutant copy instead of a suite. A
proof that fails or ends undecided counts as failed.

M19 acts only where the lanes outnumber the samples of a period and make a
second dump, which the 256 lanes of ``acq`` never do. Its row names the
group ``bit_exact`` of ``acq_cycles``, a one-pass search on the large build. M23 was dropped with the sticky
discard register it changed, and M31 was drawn for it from ``drn_acq`` and
``drn_fe`` with ``python3 dv/scripts/draw_mutants.py 1 --units acq,fe
--kinds data``.

The groups of ``acq`` do not all stand alone. On the copy carrying M19, whose
change cannot act at 256 lanes, ``doppler`` run alone failed
``doppler_m10000`` (outcome 1, no handover), which the whole suite passes.
Only ``bit_exact`` and ``reset`` are named in rows. Both passed alone on the
copy carrying M18.

The run time of the whole table is given under Mutant run below.

Top level end to end
--------------------

The suite ``top_e2e`` runs ``drn_top_small`` from samples to memory, with
the sample driver on input 0 and the AXI slave on the master port. The slave
accepts addresses 70 % and data beats 80 % of the cycles and answers each
burst 1 to 25 cycles after its last beat. Samples come from the signal
synthesizer (seed 11) with two satellites and random data symbols, and the
tests run as one scenario of 50 ms of samples (30.69 million cycles), each
test starting from the state the previous one left.

The scenario forks once. After ``saturation_in_lock`` the simulation process
calls ``fork()``, and the child runs ``reset_mid_traffic`` and then
``full_ring`` from that cycle, with a cycle watchdog of its own, while the
parent tracks on until sample 3,069,000 and then checks every measurement
entry of the run. Both go on in parallel, because the model state is copied
with the process. The parent then waits for the child and adds the child's
verdicts to its own. If the child is killed by a signal, exits with an error,
or ends without its closing count or with a count that differs from its
verdicts, the parent adds the failed test ``reset_branch``. The child is
killed when the parent dies, so the time-out of ``run_tests.sh`` (5,400 s
for this suite, set by ``SUITE_TIMEOUT`` in its ``suite.mk``) stops both.
A model built with ``--threads`` cannot be forked this way.

.. list-table:: Scenario
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Satellite 0
     - PRN 5 of ``codes.txt``, 48 dB-Hz, Doppler +1,562.5 Hz (the centre of
       bin 2), code phase 3,456.7 chips at sample 0. Found by a ranged search
       and handed over to channel 3 (engine 0).
   * - Satellite 1
     - PRN 11, 48 dB-Hz, Doppler -2,340 Hz, code phase 7,777.3 chips at
       sample 0. Started by the host on channel 12 (engine 1), with the
       prompt tap placed on the true code phase.
   * - Search
     - One pass of 256 lanes, N = 1, alpha 12, beta 1.5, no verification
       dwell. The pass starts 128 half-chips before the phase predicted from
       the sample count at the submit.
   * - Test register settings
     - ``FILTER`` = 0x622 (C/N0 and phase lock filter shifts 2),
       ``PL_CONFIRM`` = 6, ``HO_MARGIN`` = 30,690 samples (0.5 ms). The reset
       values need 128 updates before phase lock can be declared, which does
       not fit the run.
   * - Epochs
     - Every 2 ms from 0.5 ms after the host start, into a measurement ring
       of 64 entries that software never reads. Two channels per epoch
       fill 47 entries by 50 ms.
   * - Time steps
     - Receiver time offset +61,380,000 samples from 2 ms after the search
       submit (inside the capture, before the handover), then -30,690,000
       samples from the fourth epoch exactly.
   * - Saturation
     - 307 samples (5 us) with both components on a random rail, after both
       channels are in lock, with ``SAT_LIMIT`` of input 0 set to 150 just
       before. Noise at the harness gain (a quantizer step of half a noise
       deviation) saturates about 82 samples of a 1 ms window, and the burst
       puts at least 154 into one window even when it straddles two.
   * - Length
     - The parent runs to sample 3,069,000 (50 ms). The forked child runs
       from about 24 ms until its two tests end.

Code phases are compared at the prompt tap, which trails the reported early
replica phase (``chip`` and ``code_fraction``) by the spacing d, that is by
d/6 chip. The true phase is taken from the synthesizer at the entry's sample
count. The sample count is checked to start at the first sample after reset,
so sample count n is synthesizer sample n.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``reset_clean``
     - No assertion fires in the first 20 cycles after a reset from random
       initial state.
     - reset of 8 cycles
   * - ``setup``
     - The parity-check table from ``ldpc_h.txt`` (324 entries) is written
       over APB and passes the decoder's table check. Both rings are
       configured and enabled, and the sample count matches the driver's
       sample index within 2.
     - ``TABLE_READY``
   * - ``search_handover``
     - Outcome FOUND with ``HANDED_OVER``, PRN and channel of the request,
       phase within 2 half-chips of the truth at the recorded capture count,
       Doppler word 109,332 (bin 2), handover interrupt raised.
     - one ranged search, a time step during its capture
   * - ``handover_start``
     - The channel becomes active within 2 ms, no armed-start failure, no
       handover discarded or too old, no loss of lock.
     - handover start
   * - ``host_start``
     - The host start completes with ``CMD_OK`` for channel 12, ``BUSY``
       clear and ``DONE`` set, and the channel is active.
     - start on engine 1
   * - ``update_stopped_channel``
     - An update of channel 7, never started, completes with
       ``CMD_NOT_RUNNING`` and ``BUSY`` clears. An update of channel 25
       completes with ``CMD_BAD_CHANNEL``. A ``CMD`` write while ``BUSY`` is
       set is refused, and a stop of the stopped channel completes with
       ``CMD_OK``.
     - not running, bad channel, refused command
   * - ``host_update``
     - An update of the tracking channel 12 completes with ``CMD_OK`` and the
       channel stays active.
     - update while tracking
   * - ``track_to_lock``
     - Both channels active with code and phase lock, the host-started one
       by 32 code periods after its start (the start phase error is pulled in
       first), C/N0 within 4 dB of 48 dB-Hz, no loss of lock.
     - two channels in lock
   * - ``saturation_in_lock``
     - After the saturation and 4 ms more, both channels keep code and
       phase lock and ``LOSSES`` stays 0. The front-end saturation bit of
       ``IRQ_RAW``, clear before the burst, is set, and the last window, of
       noise alone, holds no more than 150 saturated samples.
     - saturation in lock, ``top_saturated_in_lock``
   * - ``measurement_entries``
     - Checked at the end of the 50 ms run over every entry written since
       the first epoch. Every entry in memory has the marker and zero unused
       bits. Counts lie on the epoch grid in order, no channel appears twice
       in an epoch, every running channel appears in every epoch, so an
       entry latched on another sample count than the rest of its epoch
       fails, ``PUBLISHED`` equals the write index and nothing is dropped. From 10 ms after each start,
       the prompt code phase is within 0.25 chip and the carrier word
       within 25 Hz of the truth at the entry's sample count, for both
       channels of an epoch. It fails at present on the code phase of the
       handed-over channel (0.28 chip, a known failure).
     - 2 channels per epoch, at least 4 compared entries
   * - ``time_steps``
     - The offset of every entry is the one in force at its sample count
       (0, then +61,380,000, then -30,690,000 from the fourth epoch on). The
       first epoch is the programmed one, no epoch is missing or repeated
       and ``EPOCH_SKIP`` stays 0.
     - forward step before the handover, backward step on an epoch
   * - ``reset_mid_traffic``
     - In the forked child. ``rst_n`` asserted while a measurement burst is
       on the bus. ``awvalid``, ``wvalid``, ``bready``, ``pready`` and
       ``irq`` are low in every cycle of reset, and all but ``irq`` in the
       cycle in which ``rst_n`` rises, two cycles before the release cycle.
       An APB read whose setup phase is that cycle completes, no burst is
       issued, the ring indices are 0 and both channels are inactive.
     - reset with a burst open
   * - ``full_ring``
     - After the reset, a ring of two entries that software never reads,
       with one running channel and epochs every 3,069 samples. Exactly two
       entries are published, every other entry is counted in
       ``DROP_FULL``, ``OFFERED`` equals ``PUBLISHED`` plus ``DROPPED``, and
       each of the two slots is written once.
     - ring full for 18 entries

Results
~~~~~~~

The figures below are from the ``top_e2e`` suite of one ``make test`` run
with ``DRN_TEST_JOBS=2``, on a host of 8 cores shared with other jobs at a
load average of 15 to 21.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Result
   * - Tests
     - 13 passed, 0 failed, two of them (``reset_mid_traffic`` and
       ``full_ring``) in the forked child
   * - Search
     - FOUND, phase 13,143 against 13,143.3 true, Doppler word 109,332,
       peak 12,945 over a floor of 331
   * - Phase lock of both channels
     - by 19.24 ms of samples, C/N0 47.00 and 49.00 dB-Hz
   * - Measurement entries
     - 47 from the first epoch to 50 ms, none dropped. Every entry passed
       the grid, channel and offset checks, and every entry from 10 ms after
       its channel's start passed the code phase and carrier checks.
   * - Full ring
     - 20 offered, 2 published, 18 dropped on a full ring
   * - Length
     - Parent 50.00 ms of samples (30,690,024 cycles) in 3,528 s of wall
       time, after a model build of 324 s. The child ended at 24.81 ms of
       samples (15,228,909 cycles), 122 s of wall time after the fork.

Run time
~~~~~~~~

``top_e2e`` is meant to finish within 10 minutes without coverage, and it
does not. ``make test-top_e2e`` took 25 min 2 s of wall time on the 8-core
host shared with other jobs (load average 15 to 24), a model build of 103 s
(170 s of processor time, user plus system) and a run of 1,399 s (944 s of
processor time). The parent's 50 ms cannot be split, because every test
after the search depends on the loops that the run before it has pulled in.

A profile of the binary (``perf record`` over 30 s of tracking, 11,077
samples) puts about 75 % of the processor time in the clocked blocks of the
verilated model, 10 % in the copy of the sampled values that the concurrent
assertions read, 4 % in Verilator's assertion control, 4 % in wide-word
inserts and under 1 % in the testbench. The run time therefore follows the
number of cycles simulated, and the options are those of the model build.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Build
     - Model build, wall and processor time
     - Run, wall and processor time
     - Kept
   * - ``-O1`` (``SIM_OPT`` unset)
     - 103 s, 170 s
     - 1,399 s, 944 s
     - yes
   * - ``-O2`` (``SIM_OPT=-O2``)
     - 407 s, 365 s
     - 1,334 s, 827 s
     - no

``-O2`` saves 12 % of the run's processor time but compiles a few very large
functions serially, so the whole target took 16 % longer. An earlier trial
to ``handover_start`` (1,909,056 cycles) found the same for ``-O2`` and
slower runs with ``--output-split-cfuncs 1000`` and with ``--threads 2``.
Threads are ruled out anyway, because a model with threads cannot be forked
for the reset branch. The top-level benches step without the evaluation
after the falling clock edge, which no process of the RTL is sensitive to,
and the APB driver evaluates the model only in the first cycle of an access.
Run side by side without coverage, the whole of ``top_e2e`` took 876 s of
processor time against 916 s before, with identical verdicts and logs.

The models are compiled with clang++ where it is installed. Run side by side
with coverage off, the search of ``top_e2e`` (1,295,200 cycles) took 23.2 s
and 26.4 s of processor time with clang++ 14 against 29.1 s and 31.6 s with
g++ 12, both at ``-O1``, and the model of ``drn_top_small`` compiled in 206 s
against 225 s.

Not covered
~~~~~~~~~~~

The following is not written in ``top_e2e``:

* The message part, which ``top_msg`` covers.
* The verification dwell, the re-search after a loss of lock and a retask
  are not exercised. A retask with a queued job is in ``top_msg``.
* The event input and PPS, which ``top_ctl`` covers.
* The AXI slave never returns an error response in this suite. Bus errors
  on both rings are in ``top_msg`` and ``top_ctl``.
* The suite does not meet the aim of about three minutes. In the
  ``make test`` run above it took 3,528 s of wall time after the model
  build, under its time-out of 5,400 s. Its processor time was not
  recorded. The earlier 25 ms run used 1,049 s of
  processor time for 15.2 million cycles, so the 50 ms parent can be
  expected to need about 35 minutes on an idle machine.

Top level with short codes
--------------------------

A 1 ms symbol is 613,800 cycles of simulation, so the suites ``top_msg``,
``top_ctl`` and ``top_large`` track PRNs of the code table cut to 511 or
1,023 chips. The code length is a field of the channel start
(``STG_LENGTH``), so nothing in the design changes. Symbols and dumps come
every 0.05 ms or 0.1 ms and the loops update at that rate. The test settings
below follow from the short integration.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Reason
   * - ``FLL_W0``, ``FLL_A0``, ``FLL_W1``, ``FLL_A1`` = 0
     - The half-period prompts are 0 on a code shorter than 5,116 chips, so
       the FLL has no discriminator.
   * - ``CL_THRESH`` = 0
     - C/N0 is estimated for 1 ms integrations and reads 10 dB (1,023 chips)
       or 13 dB (511 chips) low.
   * - Satellites at 54 dB-Hz, Doppler 0 or known, carrier phase 1/32 cycle
     - The host start is placed on the true code phase and carrier, and the
       first entry of the local oscillator table sits at 11.25 degrees, so
       symbol 0 gives a positive prompt from the first dump.
   * - ``SOFT_SHIFT`` = 0
     - Every soft symbol saturates at +31 or -31, so the decoder input is
       known without reading the design.
   * - ``FILTER`` = 0x622, ``PL_CONFIRM`` = 6 (``top_ctl``, ``top_large``)
     - The lock detector settings of ``top_e2e``, so that phase lock is
       declared within the run.

Top level message path
----------------------

The suite ``top_msg`` runs ``drn_top_small`` with six satellites on input 0,
each on its own channel and with its own symbol stream, and PRNs cut to 511
chips. A 1,000-symbol frame does not fit in a run, so each frame is preloaded
through the RAM backdoor of ``drn_fsync`` (``u_ring.u_even``,
``u_ring.u_odd``, ``u_chan.u_state`` and ``u_chan.u_delay``, in the layout
of the frame sync chapter). The preload is written between two symbols, when
the channel's next ring index is i (i = 1 mod 8), for a frame at position
i + 4. The channel state is synced at that position (or searching with one
open candidate there), the ring holds every codeword symbol but the last
four, and the staged entry holds the symbol before them. The last four
codeword symbols, the next sync and its status then arrive as samples. The
frame's lap gives its sequence number, and its receive count is the sample
count read at the preload, stored in its low 26 bits as the chapter states.

Expected entries come from the model: the galois-compatible encoder of
``drn_ldpc_code`` builds the codeword, the EMS model decodes the saturated
soft values, and ``drn_msg_model`` decides each frame. Entries in memory are
matched to the model by channel and sequence number and compared field by
field, including the 486 payload bits. The message ring has four entries.
The AXI slave accepts addresses 70 % and data 80 % of the cycles and answers
after 0 to 24 cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``setup``
     - Table load, five host starts, each generation one above the one
       before the start.
     - five channels on two engines
   * - ``preload_and_queue``
     - Every preload lands at its ring index. With the decoder disabled, four
       jobs are taken into its queue and none is decoded.
     - jobs waiting in the queue
   * - ``retask_stale_job``
     - Channel 17 is started again on PRN 7 while its job waits. After the
       decoder is enabled, ``DROP_STALE`` is 1 and ``DROP_INVALID`` 0, and
       the decoder-drop interrupt reaches ``irq``.
     - stale job at decoder start
   * - ``message_entry``
     - The type-10 frame of channel 2 against the model: marker, channel,
       generation, PRN, type, SOW, status, iterations, flags, sequence
       number, receive count, payload, and zero reserved bits.
     - CRC-passed entry
   * - ``bad_crc_dropped``
     - Channel 5 starts searching with a candidate. The next sync confirms
       it (``SYNC_COUNT`` 1, frame-sync interrupt), the confirming job
       carries a codeword that is valid but whose CRC fails, and it is
       dropped (``DROP_CRC_COUNT`` 1, message-drop interrupt). No entry in
       memory fails the CRC.
     - confirmation, CRC failure
   * - ``type_63_masked``
     - Type 63 disabled in ``TYPE_MASK``: ``DROP_MASKED_COUNT`` 1, no type-63
       entry.
     - masked type
   * - ``retask_new_prn``
     - The frame of the new task is in memory with PRN 7 and the new
       generation. No entry carries the old generation.
     - retask
   * - ``message_ring_full``
     - Five releases into a ring of four that software does not read:
       ``OFFERED`` 5, ``PUBLISHED`` 4, ``DROP_FULL`` 1, every slot written
       once, the SOW frames 604,799 and 0 in memory and continuous, and the
       frame released on the full ring absent.
     - full ring, end of week
   * - ``sow_week_end_and_jump``
     - After ``READ`` is advanced, the next entry wraps to slot 0 and carries
       the SOW jump flag. ``SOW_JUMP_COUNT`` is 2, as in the model (the
       dropped frame jumped too), and the message-ring interrupt reaches
       ``irq``.
     - ring wrap, SOW jump
   * - ``decoder_flush_queued_job``
     - A job waiting in the disabled decoder is flushed (``COMMAND.FLUSH``
       with an APB access in the next cycle): ``DROP_FLUSH`` 1, nothing
       decoded.
     - flush with a queued job
   * - ``message_ring_bus_error``
     - The next message burst is answered SLVERR: the ring halts, the write
       index stays, ``DROP_BUS`` 1, ``OFFERED`` 7 = ``PUBLISHED`` 5 +
       ``DROPPED`` 2, the halt interrupt reaches ``irq``, and the ring runs
       again after ``RESUME``.
     - bus error on the message ring
   * - ``noisy_soft_symbols``
     - A type-4 frame on channel 14 whose stored codeword symbols are soft
       values of amplitude 10 with Gaussian noise of 7 (about 3 dB Eb/N0),
       drawn on a fixed seed and saturated at 31. The staged and the four
       arriving symbols keep the full-scale values of the tracked signal.
       The model decodes the frame to the message sent, converged in more
       than one iteration (3), and the entry in memory matches the model,
       iterations included.
     - several decoder iterations
   * - ``sync_in_data``
     - The sync pattern at positions 17 to 32 of channel 2's next frame
       opens no candidate, the channel stays synced at position 5 with no
       missed sync, and ``MISS_LOSS_COUNT`` is 0.
     - sync pattern in data
   * - ``inverted_sync_slip``
     - Channel 11's symbols are inverted from the next frame on, as after a
       half-cycle slip of the carrier. Its sync arrives inverted:
       ``SLIP_COUNT`` and the tracking ``SLIPS`` are 1, the channel stays
       synced with polarity 1, the tracking status shows SENSE, and the slip
       interrupt reaches ``irq``.
     - inverted sync after a slip

Top level decoder queue and ring overload
-----------------------------------------

The suite ``top_queue`` runs the overload case DR-9 of the design review on
``drn_top_small``. Every one of its 20 channels is synced, the decoder is
disabled while frames complete, and the message ring's AXI writes are then
held off while the decoder releases frames. Each channel tracks its own
satellite on input 0 (PRNs 1 to 20 cut to 511 chips, 54 dB-Hz, code epochs
25.5 chips apart), with the loop settings of the other short-code suites.
Frames are preloaded through the frame sync backdoor as in ``top_msg``.

The first preload of every channel is placed at one ring index i (i = 1 mod
8, a few symbols after the starts), so every channel is preloaded within the
same symbol. A frame preloaded at index j has its job queued at j + 6, and
the ring word that holds its first codeword symbol is written again at
j + 38. Frames carry a valid CRC, type 10 + channel and the SOW
1,000 x channel + sequence number, and the message ring has 32 entries, so
it never fills.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 24 38

   * - Round
     - Index
     - Channels
     - Decoder and AXI
     - Expected
   * - 1 (seq 40)
     - i
     - 0 to 19
     - decoder disabled
     - 20 jobs wait in the queue.
   * - 2 (seq 41)
     - i + 16
     - 0 to 9
     - decoder disabled
     - Ten jobs find the queue full. The first job of each of these channels
       is no longer the channel's most recent.
   * -
     - i + 38
     - 10 to 19
     - decoder disabled
     - The first codewords of these channels are overwritten.
   * -
     -
     -
     - decoder enabled, AXI held
     - The 20 waiting jobs are dropped as invalid.
   * - 3 (seq 41 or 42)
     - i + 48
     - 0 to 19
     - AXI held
     - 20 frames decoded and released. One burst is granted and waits on the
       address channel, four entries fill the FIFO and 15 are dropped there.
   * -
     -
     -
     - AXI released
     - The five kept entries land in slots 0 to 4 in release order.
   * - 4 (seq 42 or 43)
     - i + 80
     - 7 to 12
     - AXI open
     - Six entries land in slots 5 to 10.

While AXI is held the slave accepts neither addresses nor data. Once it is
released it accepts addresses 70 % and data 80 % of the cycles and answers
after 0 to 24 cycles. Expected entries come from the EMS decoder model and
``drn_msg_model``, and every burst is checked by ``drn_ring_model`` against
the entries offered (slot address, order, and data of an offered entry). The
decoder takes jobs first in, first out, so the release order is predicted
from the order of the preloads, which are polled every 200 cycles against
about 1,500 cycles between the symbols of two channels.

The design review's figures are a decoder disabled for over a second and AXI
held off for 50 ms. A second of samples is about 614 million cycles, far more
than a CI run can simulate, so the suite reaches the same states on 0.05 ms
symbols with preloaded frames, which shorten the 1,000 symbols between two
frames of a channel to 16 to 48 symbols. The decoder is disabled for 2.49 ms
of samples (about 50 symbols) and AXI is held for 0.8 ms. The states are
those of the long case: a job waiting for every channel, jobs arriving on a
full queue, waiting jobs whose codeword has been overwritten or superseded,
and an entry FIFO that fills while the decoder keeps releasing frames. The
load is heavier than in the long case, because 20 frames are released during
the hold where a 50 ms hold at the real frame rate sees about one. Counters
are not driven past a few dozen events, and each channel has at most two
frames dropped or invalidated.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``setup``
     - Table load and 20 host starts, each answered OK.
     - all channels started
   * - ``one_job_per_channel_queued``
     - Every first preload lands at its ring index, all 20 channels show
       SYNCED in ``CHAN_STATE``, and with the decoder disabled ``JOBS`` and
       ``STATUS.QUEUE_COUNT`` are 20.
     - queue holding one job per channel
   * - ``queue_full_drops``
     - After the second frames of channels 0 to 9, ``JOBS`` is 30,
       ``DROP_FULL`` 10 and ``QUEUE_COUNT`` still 20. The frame sync
       ``JOB_DROP_COUNT`` is 0, and the decoder-drop interrupt reaches
       ``irq``.
     - job on a full queue
   * - ``overwritten_jobs_invalid``
     - Every channel is past i + 38 and no third frame has been preloaded
       when the decoder is enabled. ``DROP_INVALID`` and the frame sync
       ``INVALID_COUNT`` are 20, ``DECODED`` and ``DROP_STALE`` 0, the
       queue is empty, and the decoder-drop interrupt reaches ``irq`` again.
     - overwritten codeword, superseded job
   * - ``ring_fifo_drops_while_held``
     - With AXI held, ``JOBS`` 50, ``DECODED`` 20 and no further invalid
       job, ``RELEASE_COUNT`` and ``OFFERED`` 20 as in the model,
       ``DROP_FIFO`` 15, ``PUBLISHED`` 0, one burst outstanding and four
       entries queued in ``STATUS``, and no burst accepted by the slave.
     - full entry FIFO, decoder not stalled
   * - ``ring_resumes_in_order``
     - After the release, ``PUBLISHED`` and ``WRITE`` are 5,
       ``OFFERED`` = ``PUBLISHED`` + ``DROPPED`` with every drop in
       ``DROP_FIFO``, the FIFO and outstanding counts are 0, the ring model
       accepts every burst, slots 0 to 4 hold releases 1 to 5, and the
       message-ring interrupt reaches ``irq``.
     - resume after a hold
   * - ``frames_after_overload_land``
     - The six fourth frames are decoded (``DECODED`` 26), released as in
       the model and published in slots 5 to 10 as releases 21 to 26.
       ``DROP_FIFO`` stays 15.
     - recovery after the overload
   * - ``landed_entries_match_model``
     - Every address written lies in slots 0 to 10 and is written once.
       Each entry equals the model's entry in every field and the payload,
       has its marker and zero reserved bits, passes CRC-24Q and carries the
       channel's current generation.
     - nothing corrupted
   * - ``counts_balance``
     - The decoder is idle with an empty queue and ``JOBS`` (56) equals
       ``DECODED`` + ``DROP_FULL`` + ``DROP_STALE`` + ``DROP_INVALID`` +
       ``DROP_FLUSH``. ``CONVERGED`` equals ``DECODED``, ``DROP_INVALID``
       equals the frame sync ``INVALID_COUNT``, and the seven message
       counters equal the model's.
     - counters after the overload

Top level time, interrupts and soft controls
--------------------------------------------

The suite ``top_ctl`` runs ``drn_top_small`` with one satellite on a PRN cut
to 511 chips. Expected times come from the time base chapter: the tick of
sample c is 15 cycles after input 0's strobe of that sample, ``pps_out``
rises ``PPS_DELAY`` + 3 cycles after the tick of a whole second, and an event
edge is stamped with the latest tick at or before the cycle in which
``event_in`` is first sampled high.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``pps_after_adjustments``
     - An adjustment puts a whole second 300 samples after ``ADJ_AT``, and a
       second adjustment moves the next one 800 samples later. Both rises
       come in exactly the expected cycle and last ``PPS_WIDTH`` (150)
       cycles, ``OFFSET`` shows the last offset, and the PPS interrupt
       reaches ``irq``.
     - PPS before and after an adjustment
   * - ``event_capture``
     - Two edges before the first stamp is read: two entries, each with its
       count and phase. A pop of the empty FIFO is refused. Five edges give
       four stamps and ``EVT_OVERFLOW`` 1. The event interrupt reaches
       ``irq``.
     - second edge, overflow
   * - ``command_sources``
     - A command done and a start whose count has passed (channel stays
       inactive) each reach ``irq``. With two sources enabled, ``irq`` stays
       high until the last one is cleared.
     - last enabled source cleared
   * - ``front_end_sources``
     - A burst of 100 saturated samples with ``SAT_LIMIT`` 20 and
       ``BLANK_CAP`` 16: ``BLANK_CAPS`` counts, and the saturation and
       blank-cap interrupts reach ``irq``.
     - both front-end sources
   * - ``measurement_sources``
     - Entries of a tracked channel on every symbol raise the
       measurement-ring interrupt. A burst answered SLVERR halts the ring,
       counts in ``DROP_BUS`` and raises the halt interrupt.
     - bus error on the measurement ring
   * - ``ring_reset_mid_traffic``
     - ``CTRL.RESET`` while bursts are outstanding (responses 40 to 80 cycles
       late), with an APB read in the next cycle. The reset completes with
       issue, write and read indices at 0, entries continue, and
       ``OFFERED`` = ``PUBLISHED`` + ``DROPPED``.
     - reset pending with bursts outstanding
   * - ``pulses_in_lock``
     - DME-style pulse pairs (12 noise deviations, 5 % duty) with blanking
       on: the tracked channel keeps code and phase lock, samples are blanked
       and no blank run reaches the cap.
     - pulses in lock
   * - ``channel_stop_mid_traffic``
     - A stop of the tracked channel with an APB read in the next cycle:
       ``CMD_OK``, the channel inactive and its generation one higher.
     - stop while tracking
   * - ``loss_sources``
     - A channel on a PRN that is not in the signal, with ``CL_THRESH`` 255,
       ``CL_LIMIT`` 4 and ``MAX_ATTEMPTS`` 0: one loss and one release, and
       both interrupts reach ``irq``.
     - loss and release
   * - ``search_abort``
     - ``CMD.ABORT`` during a capture with an APB read in the next cycle: the
       search ends, with no FOUND outcome and no handover.
     - abort during capture
   * - ``decoder_flush_idle``
     - ``COMMAND.FLUSH`` of an empty decoder with an access in the next
       cycle. A flush with a queued job is in ``top_msg``.
     - flush while idle

Top level tracking
------------------

The suites ``top_trk`` and ``top_sideband`` run ``drn_top_small`` from one
test program, ``dv/tests/top_trk/test_top_trk.cpp``, which runs the cases of
``top_sideband`` when it is given ``+sideband``. Each suite runs its cases as
one scenario with every satellite on input 0. The acquisition searches whole
10,230-chip codes only, so the re-search, release and sideband cases track
full codes with 1 ms updates. Only the slip case uses a PRN cut to 511 chips,
on the preload scaffolding of ``top_msg`` (``dv/tb/drn_top_cases.h``), and
the short-code re-search case of ``top_sideband`` a PRN cut to 1,023 chips. The
AXI slave accepts addresses 70 % and data 80 % of the cycles and answers
after 0 to 24 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Reason
   * - ``FLL_W0``, ``FLL_A0``, ``FLL_W1``, ``FLL_A1`` = 0
     - The half-period prompts are 0 on the 511-chip code of the slip case,
       and the sideband has to be found by the false-lock detector rather
       than pulled off by the FLL.
   * - ``FILTER`` with ``CN0_K`` and ``PL_K`` 0, ``PL_CONFIRM`` = 1
       (2 in ``top_sideband``)
     - Lock and loss are declared from single dumps within three updates. In
       ``top_sideband`` phase lock needs two updates, so that the noise dumps
       of the release case cannot clear its attempt count.
   * - ``CL_THRESH`` = 160 (40 dB-Hz), ``CL_LIMIT`` = 1
     - The first update below 40 dB-Hz loses lock. The slip channel reads
       C/N0 13 dB low on its 0.05 ms dumps, so its satellite is at 63 dB-Hz,
       the others at 54 dB-Hz.
   * - ``MAX_ATTEMPTS`` = 2 (1 in ``top_sideband``), ``HO_MARGIN`` =
       3,069 samples
     - Two re-searches for a satellite that never returns, one per loss in
       ``top_sideband``, and a handover start 0.05 ms after the conversion
       plus whole code periods.
   * - ``RESEARCH`` = 1, ``RESEARCH_THRESH`` alpha 20, beta 1.5
     - A re-search capture of 2 ms. With N = 1 the 8,192 cells of a pass are
       exponential on noise, so about 2.7 of them are expected above the
       reset alpha of 8 times the floor, and a search for a lost satellite
       could pass on noise. Alpha 20 puts that expectation at 2 x 10^-5.
   * - Doppler 0, carrier phase 1/32 cycle
     - The host starts are placed on the code phase and the carrier, as in
       the short-code suites.
   * - Channel 3's satellite comes back 10,933 carrier NCO units
       (156.2 Hz, a quarter bin) higher
     - Bin 0 of a re-search is centred on the channel's own frequency, so
       the satellite lies halfway between the centres of bins 0 and 1 and
       the quarter-bin refinement puts the handover on it. The 10 Hz PLL
       without FLL could not pull in a larger error within the run. Without
       noise the neighbouring bin holds about half the peak against the
       chapter's step threshold of 11/32, so noise could still leave the
       handover at the channel's frequency.
   * - Its carrier phase is set when the re-search reports
     - The start sample of the handover start is computed from the result
       registers (phase, Doppler word, capture count and age) with the
       conversion rules of the tracking chapter, and the carrier is placed
       on the replica at that sample, because the 10 Hz PLL needs tens of
       milliseconds to pull in an arbitrary phase.
   * - In ``top_sideband``, PRN 13 at +1,843.7 Hz with code Doppler, on
       channel 17
     - The satellite is removed after the release case and comes back as
       soon as the channel has lost lock, at the same Doppler, which is on
       the centre of bin 0 of the re-search. A capture that kept the
       half-bin offset of a host search would put it on the edge between
       bins -1 and 0. ``FL_CONFIRM`` is set to 0 before the removal.

.. list-table:: ``top_trk``
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``setup``
     - Register settings, both rings configured, no assertion in reset.
     -
   * - ``track_before_loss``
     - Channels 3 and 15 (PRNs 3 and 7) reach code and phase lock. The
       decoder table is loaded meanwhile.
     - two 1 ms channels in lock
   * - ``carrier_step_slip``
     - Channel 8 on PRN 11 cut to 511 chips, preloaded with a frame at
       position 5. The satellite's carrier turns by half a cycle a quarter
       into symbol 5, the first sync symbol of the next frame. ``SLIP_COUNT``
       and ``SLIPS`` are 1, frame sync stays synced with polarity 1 and no
       missed sync, the channel keeps code and phase lock with ``SENSE``
       set, and the slip interrupt reaches ``irq``.
     - slip from a carrier step
   * - ``slip_phase_correction``
     - The carrier phase of channel 8's measurement entries (every 3,066
       samples) minus the synthesizer's phase is constant before the step,
       half a cycle off from the step to the slip, and back at its value
       before the step from the first epoch after the end of the inverted
       sync.
     - half-cycle correction of the entries
   * - ``message_after_slip``
     - The frame before the step (sequence 40) and the next frame (sequence
       42), preloaded after the slip with the polarity that frame sync holds
       and completed by four symbols through the inverted carrier, are in
       memory as the model decides them, the second with the polarity flag.
     - message with polarity 1
   * - ``loss_on_signal_removal``
     - Channel 3's satellite is removed from the samples. Within three
       updates the channel is inactive with the next generation,
       ``ATTEMPTS`` is 1, ``LOSSES`` 1 and ``RELEASES`` 0, no release is
       raised, and the loss interrupt reaches ``irq``.
     - loss with an attempt left
   * - ``research_handover``
     - The re-search finds the returned satellite: FOUND with
       ``HANDED_OVER`` and ``RESEARCH``, PRN and channel, phase within 2
       half-chips of the truth at its capture count, Doppler word 10,933
       above the channel's within 10 Hz, capture after the loss. The
       search-done and handover interrupts reach ``irq``.
     - re-search handover
   * - ``research_tracks``
     - The handover start makes channel 3 active with the generation two
       above the one before the loss, code lock follows, ``ATTEMPTS`` is
       kept until phase lock, and no handover is discarded and no armed
       start fails.
     - handover start after a loss
   * - ``research_phase_lock``
     - Phase lock, and ``ATTEMPTS`` cleared by it.
     - attempt count cleared
   * - ``research_not_found``
     - Channel 15 loses its satellite one update later, and the satellite
       does not return. Its re-search reports NOT_FOUND with ``RESEARCH``
       and without ``HANDED_OVER``, and the channel stays inactive with
       ``ATTEMPTS`` 2 and ``OUTCOME`` NOT_FOUND while the retry runs. The
       retry reports NOT_FOUND the same way and releases the channel:
       ``RELEASED`` set, ``ATTEMPTS`` 2, ``OUTCOME`` NOT_FOUND, the
       generation unchanged since the loss, ``LOSSES`` 2, ``RELEASES`` 1,
       and the release interrupt reaches ``irq``. In the 0.5 ms after it no
       search, handover or armed-start failure follows.
     - re-searched ``MAX_ATTEMPTS`` times, then released
   * - ``research_entries``
     - Measurement entries of channel 3 before the loss and from one code
       period after the handover start: carrier word within 25 Hz of the
       truth (0 Hz, then 156.2 Hz), and prompt code phase within 0.25 chip
       of the truth before the loss. After the handover the prompt is
       expected within 0.1 chip of the start error that the record gives
       (the record's sample less half a sample against the synthesizer's
       epoch), because the 1 Hz DLL does not pull the start in within the
       run.
     - tracking after the re-search
   * - ``research_start_on_truth``
     - The input sample that the re-search's record names (``capture_count
       + 3 code_phase + code_fine + SNAP_GROUP_DELAY``) is within one sample of the
       first sample of chip 0 in the synthesizer. The start error of
       channel 3's first entry after the handover start, in the tracking
       chapter's definition, is within a quarter chip of 0.
     - start placed by a re-search

.. list-table:: ``top_sideband``
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``setup``
     - Register settings, the measurement ring configured.
     -
   * - ``sideband_false_lock``
     - Channel 6 on PRN 5 is started 500 Hz below its satellite, whose
       carrier phase is placed so that the sideband's prompt lies on the I
       axis, with ``FL_K`` 0 and ``FL_CONFIRM`` 1. Phase lock is declared on
       the sideband at update 3, the second update at the filter bound of 2,
       and the next update steps the carrier and clears phase lock. An entry in the middle of each of eight integrations
       shows -500 Hz up to the integration after the step and 0 Hz (within
       25 Hz) from the second after it, because an update's words take
       effect at the next code epoch, and its lock field is set from the
       integration after the lock to the step and clear after the step. The
       channel stays active in its generation.
     - false lock on the 500 Hz sideband
   * - ``research_release``
     - Channel 12 (PRN 9) loses its satellite after code lock. The
       satellite returns for the re-search and leaves again before the
       handover start. The first loss sets ``ATTEMPTS`` to 1, the re-search
       hands over (FOUND, ``HANDED_OVER``, ``RESEARCH``), the start keeps
       ``ATTEMPTS`` 1 with the generation two above the first, and when the
       start loses lock on noise the channel is released: ``RELEASES`` 1,
       ``LOSSES`` 2, generation three above the first, ``RELEASED`` set with
       ``OUTCOME`` 0, no further search in the 0.5 ms after it, and the
       loss and release interrupts reach ``irq``.
     - release with the attempts spent
   * - ``old_doppler_loss``
     - Channel 17 (PRN 13), in code and phase lock since its host start,
       loses its satellite: inactive with the next generation, ``ATTEMPTS``
       1, one more loss and no release.
     - loss before a return at the old Doppler
   * - ``old_doppler_handover``
     - The re-search finds the returned satellite: FOUND with
       ``HANDED_OVER`` and ``RESEARCH``, PRN and channel, phase within 2
       half-chips of the truth, capture after the loss, and a Doppler word
       within a quarter bin (10,933, 156 Hz) of the satellite's, the
       chapter's refinement step. A grid with the half-bin offset would
       hand it over half a bin off.
     - re-search at the old Doppler
   * - ``old_doppler_relock``
     - The handover start makes channel 17 active with the generation two
       above the one before the loss. Code lock within 5 ms of that and
       phase lock within 3 ms more, ``ATTEMPTS`` cleared, no handover
       discarded and no armed start failed.
     - lock again after a return at the old Doppler
   * - ``old_doppler_start_on_truth``
     - The record and the first entry after the start against the
       synthesizer, with the rules of ``top_trk/research_start_on_truth``.
       Entries are latched every 12,276 samples from just after the start.
     - start placed by a re-search at the old Doppler
   * - ``old_doppler_carrier``
     - At least four entries from phase lock on, each with its carrier word
       within 25 Hz of +1,843.7 Hz.
     - tracking at the old Doppler
   * - ``short_code_research_rejected``
     - Channel 18 on PRN 19 cut to 1,023 chips is started by the host,
       reaches code lock and loses its satellite. The loss leaves an attempt,
       and the re-search that follows ends REJECTED with ``RESEARCH``, the
       channel and ``CYCLES`` 1, without ``HANDED_OVER``. ``SEARCHES`` is
       one higher, ``CAPTURES`` and ``DROPS`` are unchanged, the unit is
       idle and no handover interrupt is raised. The rejected record releases
       the channel at once: in the 0.2 ms after it the channel stays stopped
       with ``ATTEMPTS`` 1, ``RELEASED`` set, ``OUTCOME`` REJECTED and
       ``OUTSTANDING`` clear, one more loss and one more release, and the
       release interrupt reaches ``irq``. No assertion fires.
     - re-search of a code shorter than 10,230 chips

The old-Doppler and short-code cases run one after the other once
``research_release`` has ended, because their losses and searches would
change the counts that it checks. That doubles the suite's run to 20.8 ms of
samples. The acquisition chapter gives a re-search no verification dwell, so
no dwell is run on a re-search handover.

Top level front end
-------------------

The suite ``top_fe`` runs ``drn_top_small`` on noise and feeds every sample
that input 0 receives to ``drn_fe_model`` as well. Samples are stopped
before registers are written or compared, so the design and the model stand
at the same sample.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``dc_and_statistics``
     - An offset of +2 and -1 codes (clamped to the 4-bit range) with
       ``STAT_LEN`` 4,096: ``DC_I`` and ``DC_Q`` equal the model and lie
       within half a code of the offset, and ``STAT_SEQ``, the window sums,
       the saturation and blank counts, all 32 histogram bins and the
       saturation interrupt equal the model.
     - DC offset, three windows
   * - ``cw_notch``
     - A CW tone at +500 kHz (3 noise deviations) with notch 0 on and
       ``NOTCH_CFG.STEP`` 18: after 40,000 samples the zero equals the model
       and its angle is within 10 % of the tone's 0.0512 rad per sample.
     - notch converged on a tone

Top level, large build
----------------------

The suite ``top_large`` runs ``drn_top_large`` with all three inputs. Input
0 carries noise only, input 1 arrives 3 cycles and input 2 8 cycles after
input 0's strobe.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``id_registers``
     - ID and VERSION of all 12 regions, PSLVERR for regions 12 to 15 and
       offset 0xFFC, one to eight wait states, ``HW_CONFIG`` 80 channels,
       3 inputs, 8 engines.
     - all 16 regions
   * - ``reset_mid_traffic``
     - ``rst_n`` asserted in an APB access phase with three inputs running,
       three times. Outputs stay quiet in the last six cycles of reset and
       in the cycle in which ``rst_n`` rises, two cycles before the release
       cycle, and the regions answer afterwards.
     - three resets of different length
   * - ``release_cycle``
     - The checks of ``top_smoke/release_cycle`` on the large build, with
       three inputs running.
     - 7 checks (six cycles and one read)
   * - ``first_cycle_access``
     - APB setup in the first cycle after reset: four reads and a refused
       write.
     - read and write
   * - ``refused_writes_<region>``
     - The checks of ``top_smoke/refused_writes_<region>`` on the large
       build, with front ends 0 to 2 and channels 0 to 79, before the
       scenario starts.
     - 892 registers (front end 147, correlator 163, tracking 82, frame
       sync 83, the other regions as on the small build)
   * - ``host_start_last_channel``
     - Host start of channel 79 (engine 7, slot 9) on input 1, PRN 11 cut to
       1,023 chips.
     - last engine
   * - ``search_handover_input2``
     - A ranged search of one pass of 1,024 lanes (N = 1) on input 2, PRN 5,
       48 dB-Hz, +1,562.5 Hz: FOUND and handed over to channel 41, phase
       within 2 half-chips of the truth, Doppler word of bin 2, channel 41
       active, and the search-done and handover interrupts reach ``irq``.
     - search on input 2
   * - ``track_to_lock_channel79``
     - Code and phase lock of channel 79, no loss.
     - lock in the last engine
   * - ``measurement_entries_channel79``
     - Entries every 0.1 ms: marker, epoch grid, order, channel 79 in every
       epoch, and from 1 ms after the start the prompt code phase within
       0.25 chip and the carrier within 25 Hz of the truth.
     - at least 4 compared entries
   * - ``skewed_inputs``
     - ``EARLY``, ``STALE`` and ``UNDERRUN`` stay 0 on all three inputs.
     - skews 0, 3 and 8 cycles

Top level, time steps and late handover
---------------------------------------

The suite ``top_dr`` runs ``drn_top_small`` through the cases DR-3 and DR-10
of the design review as one scenario. Acquisition refuses any code length
but 10,230 chips, so every satellite here is on its full code and the loops
update once per millisecond. Input 0 carries four satellites at 50 dB-Hz
with random data symbols. The AXI slave accepts addresses 70 % and data
80 % of the cycles and answers after 0 to 24 cycles.

``drn_time_model`` runs in lockstep with the block. It is fed input 0's
strobes 14 cycles late, as the front-end chapter gives for ``sample_valid``,
and every time register written over APB is entered into it when the write
completes. Its epoch announcements (count and offset) and its PPS rises are
the expected values.

.. list-table:: Scenario
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Satellites
     - PRN 5 at -1,562.5 Hz, PRN 11 at +4,062.5 Hz, PRN 17 at -5,312.5 Hz
       and PRN 23 at +1,562.5 Hz, each at the centre of its bin. PRN 31 is
       searched but absent.
   * - Host channel
     - Channel 14 is started by the host on PRN 5 before the first search,
       with the prompt on the true code phase, and runs to the end.
   * - Searches
     - One pass of 256 lanes, N = 1, alpha 12, beta 1.5, each centred on the
       true phase. PRN 5 takes a fresh capture. PRNs 11, 31, 17 and 23
       follow on the same capture.
   * - Ages
     - ``MAX_AGE`` of the acquisition region is 127,000 samples, just above
       the 125,829 samples that a capture with N = 1 takes, so PRN 17 and
       PRN 23 find the capture too old for a handover without a dwell.
   * - Late handover
     - PRN 23 asks for verification and a handover to channel 9.
       ``HO_MARGIN`` is 15,345 samples (0.25 ms).
   * - Loop settings
     - ``FILTER`` = 0x611 (C/N0 and phase lock filter shifts 1) and
       ``PL_CONFIRM`` = 2, so that lock can be declared from the sixth
       update. The other loop registers keep their reset values.
   * - Epochs
     - Every 12,276 samples (0.2 ms) from 1,000 samples after the host
       start, into a measurement ring of 256 entries.
   * - Time steps
     - Five adjustments. The first applies 1 ms after the first submit,
       inside its capture, and puts a whole second 3,000 samples later. The
       second applies 1 ms after the late submit, inside the verification
       capture, and puts the next whole second 2,000 samples later, which
       steps receiver time back. While both channels run, the third applies
       on an epoch and steps forward over two whole seconds, the fourth one
       sample after an epoch steps back to a whole second 1,500 samples
       later, and the fifth one sample before an epoch steps forward by 5.
   * - PPS
     - ``PPS_DELAY`` 5, ``PPS_WIDTH`` 200 cycles.

The true phase of a search is taken in the convention of the handover
record, the code epoch at sample count ``capture_count + 3 code_phase +
code_fine + SNAP_GROUP_DELAY``. The handover places the late channel's code epoch half a
sample before that sample, so the record's own error moves the start, and
the 1 Hz DLL removes little of that within the run. That placement is
computed from the record and the synthesizer and is the expected code error
of the late channel.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``setup``
     - Registers, ring, PPS and epochs configured, host start of channel 14
       completes with ``CMD_OK``.
     - host start on engine 1
   * - ``fresh_capture_with_step``
     - PRN 5 FOUND, not reused, phase within 2 half-chips of the truth at
       the recorded capture count, Doppler word on its bin centre or one
       quarter-bin refinement step from it, ``CAPTURES`` 1.
       The first step falls inside the capture.
     - forward step inside a capture
   * - ``searches_on_one_capture``
     - PRN 11 FOUND and PRN 31 NOT_FOUND, both reused with the capture count
       of PRN 5. ``CAPTURES`` 1, ``REUSES`` 2, and the PRN map holds PRNs 5,
       11 and 31.
     - three PRNs on one capture
   * - ``stale_capture_no_handover``
     - PRN 17 with a handover and no verification: outcome STALE, no
       ``HANDED_OVER``, ``RESULT_AGE`` above ``MAX_AGE``, no handover
       interrupt, channel 5 inactive, ``HO_DISCARDED`` and ``HO_TOO_OLD``
       unchanged.
     - handover refused for age
   * - ``late_prn_verified_handover``
     - PRN 23, the fifth PRN on the capture: VERIFIED and handed over to
       channel 9. The record's capture count is the verification capture,
       after the late submit, and its age is at least the capture length and
       at most the samples from that capture to the read of the result.
       Phase within 2 half-chips of the truth, Doppler word within a quarter
       bin, ``CAPTURES`` and ``REUSES`` one higher. The second step falls
       inside the verification capture. Channel 9 becomes active without an
       armed-start failure.
     - handover from the verification capture, backward step before it
   * - ``search_phases_centred``
     - The input sample that each of the four found searches names in its
       record (PRNs 5, 11, 17 and 23, the last from its verification
       capture) is within one sample of the first sample of chip 0 in the
       synthesizer, and the four offsets average within half a sample of 0.
     - phase of host searches against the truth
   * - ``late_channel_locks``
     - Channel 9 reaches code and phase lock and keeps them 1 ms later,
       channel 14 keeps code lock, ``LOSSES`` stays 0.
     - lock after five steps
   * - ``epochs_against_model``
     - Every entry lies on an epoch of the model, carries the model's offset
       for that epoch, appears once per channel and in order. The model's
       epochs are contiguous from the first one, channel 14 is in every one
       of them, and channel 9 in every one from its first, which falls
       after the earliest and before the latest start the handover allows.
       ``EPOCH_SKIP`` and the model's skips are 0 and nothing is dropped.
       The epochs next to the last three steps carry the offsets that the
       time chapter gives.
     - epoch on, one after and one before a step
   * - ``tracking_across_steps``
     - From code lock on (channel 14) or code and phase lock (channel 9),
       every entry's prompt code phase is within 0.25 chip of the truth
       (channel 14) or within 0.1 chip of the record's placement and 0.5 chip
       of the truth (channel 9), and its carrier word within 25 Hz.
     - at least 8 compared entries
   * - ``pps_follows_steps``
     - ``pps_out`` rises in exactly the cycles of the model's three whole
       seconds (after the first, second and fourth steps) and nowhere else,
       each pulse lasts ``PPS_WIDTH`` cycles, and ``OFFSET`` equals the
       model's offset after all five adjustments.
     - PPS moved back by a step, second skipped by a step
   * - ``late_start_on_truth``
     - The start error of channel 9's first entry after its handover start,
       in the tracking chapter's definition, is within a quarter chip of 0,
       as in ``top_trk/research_start_on_truth``.
     - start placed by a verified host search

Limits of ``top_dr``
~~~~~~~~~~~~~~~~~~~~

* Channel 14 is held to code lock only. Started on the true phase and
  frequency of PRN 5 at -1,562.5 Hz, it kept its carrier word 5 to 7 Hz
  below the truth and declared no phase lock within 16 ms at the settings
  above. A scratch run of the same scenario without the time steps gave
  the same code phases and carrier words for it on all 84 common epochs,
  so the steps are not the cause. In a scratch program the loop model,
  driven by the dump generator at the same settings and started with a
  carrier phase error of 0.16 to 0.34 cycle, declared phase lock only after
  14 to 26 updates and was 3 to 6 Hz off at update 16, so a slow pull-in
  near a quarter cycle is expected. ``trk/start_phase_error`` tests
  this at the same settings, and ``top_dr`` prints channel 14's own start
  error, 0.234 cycle modulo half a cycle in its last run.
* Four searches give a coarse test of bias. Their records name input
  samples within one of the first sample of chip 0, as the acquisition
  chapter states, but the mean over four is only held within half a
  sample of 0. A record that names the sample one after the first lets
  the start trail the signal by up to 1.5 input samples (a quarter of a
  chip), the limit of ``late_start_on_truth``. The start accuracy over 16
  handovers is measured by ``top_start``.
* The late channel's start sample is bounded by the handover rules, not
  computed exactly, and its code error is compared with the placement that
  its record gives rather than with zero.
* Every adjustment is armed at least 2,000 samples ahead, so an arming
  write inside the 80 cycles before ``ADJ_AT`` and ``ADJ_CTRL.CANCEL`` are
  left to the ``time`` suite.
* A run took 436 s of wall time, and the last run 902 s in the binary on
  a host at a load average of about 24, against an aim of about 8 minutes
  for one suite. Two captures of 2 ms each and about
  6 ms of 1 ms loop updates before lock cannot be shortened while
  acquisition searches only whole codes.

Top level handover start accuracy
---------------------------------

The suite ``top_start`` measures how far the prompt replica of a handover
start lies from the synthesized signal, over 16 handovers of the RTL at the
top level of ``drn_top_small``. Input 0 carries 16 satellites at 50 dB-Hz on
full 10,230-chip codes, PRNs 2 to 17, with random data symbols and Dopplers
within 30 Hz of a bin centre, from -4,687.5 Hz to +4,687.5 Hz. Chip 0 of
satellite k lies (k + 1/2)/16 of a search cell (3 input samples) past a cell
boundary at sample 0, so the starts sample the whole cell. The first search
takes a fresh capture and the other 15 reuse it. Each is one pass of 256
lanes centred on the true phase, N = 1, alpha 12 and beta 1.5, with a
handover to channel 2 + k. ``HO_MARGIN`` is 15,345 samples (0.25 ms), and
epochs every 6,138 samples (0.1 ms) write every active channel's code phase
into a measurement ring of 4,096 entries.

The start error is the tracking chapter's (Start convention), the prompt's
code phase minus the signal's at the same sample, taken from the channel's
first entry after its start, before its first loop update has taken effect,
so the DLL plays no part.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Checks
     - Cover points
   * - ``setup``
     - Registers, ring and epochs configured, no assertion in reset.
     -
   * - ``handovers_found``
     - Every search is FOUND and handed over to its channel, on the first
       search's capture, with its phase within 2 half-chips of the truth
       and its Doppler word on the centre of its bin or one quarter-bin
       refinement step from it. Every channel is active in
       generation 1, no armed start failed and no handover was discarded.
     - 16 handover starts on one capture
   * - ``start_on_record``
     - Each start error is within 0.02 chip of the error that its record
       gives, the record's sample (with ``code_fine`` from ``RESULT_FINE``)
       less half a sample against the synthesizer's epoch, so the conversion
       of drn_trk is checked apart from the search.
     - start convention at the top level
   * - ``start_accuracy``
     - The mean start error of the 16 handovers is within 0.08 chip of 0,
       and every start error within 0.35 chip, the specification's limits.
     - start accuracy against the signal

In a run of ``make test-top_start`` on the RTL with the code-phase
refinement (4 passed, 0 failed, 4.49 ms of samples, 73 s of processor time
after a build of 231 s), the 16 searches ended by 2.99 ms of samples with
``code_fine`` from -2 to +2. The start errors ran from -0.079 to +0.081
chip, with a mean of -0.004 chip, and each was within 0.005 chip of the
error that its record gives. Before the refinement an earlier run gave
-0.265 to +0.259 chip with a mean of -0.025 chip.

Top-level results
-----------------

The figures below are from one run of each make target with
``DRN_TEST_JOBS=1`` on a host shared with other jobs, so wall times vary with
the load. Processor time is the user time of the run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Result
   * - ``make test-top_msg``
     - 14 passed, 0 failed, with ``noisy_soft_symbols``, with the tracking
       RTL of the soft prompt scale and of the pull-in FLL gate. 75 s of
       wall time and 70 s of processor time, of which the build took 31 s
       and 26 s with most objects cached. The same count was seen with the
       tracking RTL of the soft prompt scale alone. The earlier run without the noisy frame gave 13 passed, 0
       failed, 2.47 ms of samples (1.52 million cycles), 95 s of wall time
       and 88 s of processor time.
   * - ``make test-top_ctl``
     - 12 passed, 0 failed. 2.56 ms of samples (1.57 million cycles), 118 s
       of wall time, 105 s of processor time. Both PPS rises came in the
       expected cycle. 2,500 samples were blanked in the 30,000-sample window
       with the pulse pairs.
   * - ``make test-top_fe``
     - 3 passed, 0 failed. 32 s of wall time, 28 s of processor time.
       DC estimate 1.761 and -1.062 codes for the clamped offset of +2 and -1,
       notch zero at 0.0511 rad per sample against 0.0512 for the tone.
   * - ``make test-top_queue``
     - 9 passed, 0 failed. 4.89 ms of samples (3.00 million cycles), 184 s
       of wall time and 181 s of processor time, with the Verilator model
       already built. The last job decoded took 1,545 cycles
       (``LAST_CYCLES``), so the 20 jobs of round 3 were read long before
       their codewords were overwritten.
   * - ``make test-top_large``
     - 21 passed, 0 failed in the coverage run of the last ``.ci/run``. A
       run of the target alone with 9 of these verdicts took 2.46 ms of
       samples (1.51 million cycles), 453 s of wall time and 226 s of
       processor time in the binary on a host at a load average of about 40. Search phase 13,202 against 13,201.6 true,
       Doppler word 109,332. 23 measurement entries, none
       dropped, 13 compared.
   * - ``make test-top_dr``
     - 10 passed, 1 failed (``search_phases_centred``, see the known
       issues). 12.13 ms of samples (7.44 million cycles), 899 s of wall
       time and 445 s of processor time in the binary on a host at a load
       average of about 40. Phase errors of the four found searches -0.27,
       -0.07, +0.33 and -0.34 half-chips, and their records name input
       samples -1, -1, 0 and -1 from the first sample of chip 0 (mean
       -0.75). The late channel was active at 4.44 ms of samples and locked
       6.69 ms later. Its first entry had a start error of +0.242 chip, the
       error that its record gives. The PPS rises came in the model's
       cycles. Later runs with the tracking RTL of the soft prompt scale
       and the pull-in bound, and then also of the pull-in FLL gate, gave
       the same verdicts (the last in 530 s of wall time and 412 s of
       processor time, the build included), the same lock of the late
       channel 6.69 ms after it was active, and a start error of 0.234
       cycle for channel 14.
   * - ``make test-top_trk``
     - 12 passed, 0 failed. 10.91 ms of samples (6.70 million cycles),
       1,218 s of wall time and 473 s of processor time in the binary on a
       host at a load average of about 40. Loss one update after the
       removal, re-search phase 20,115 against 20,114.4 true, Doppler word
       10,932 for the satellite at 10,933, code and phase lock again at
       10.10 ms. The record names the input sample one after the first
       sample of chip 0, and the first entry after the start had a start
       error of -0.214 chip, against -0.217 chip that the record gives.
       Channel 15's re-search and its retry both ended NOT_FOUND, the retry
       0.32 ms after the first, and released the channel.
       Of the carrier phase entries, 4 came before the step, 16 after it
       were uncorrected and 40 corrected, from the first epoch after the
       inverted sync, none off.
   * - ``make test-top_start``
     - 4 passed, 0 failed. 4.49 ms of samples (2.76 million cycles), 576 s
       of wall time and 219 s of processor time in the binary on a host at
       a load average of about 40.
   * - ``make test-top_sideband``
     - 9 passed, 0 failed. 20.84 ms of samples (12.79 million cycles),
       1,840 s of wall time and 894 s of processor time in the binary on a
       host at a load average of about 40. Carrier -500.0 Hz in
       integrations 0 and 1, -498.7 to -499.5 Hz up to integration 5, then
       0.9 and 1.3 Hz. Channel 17 lost lock 1.5 updates after the removal,
       and its re-search handed over Doppler word 129,014, 0.1 Hz from the
       satellite, with phase 20,115 against 20,114.5 true. The record names
       the input sample one after the first sample of chip 0, and the first
       entry after the start had a start error of -0.189 chip, the error
       that the record gives. The 1,023-chip re-search ended REJECTED with
       ``CYCLES`` 1 and released its channel with ``OUTCOME`` REJECTED.

Earlier runs of the same targets under a heavier load took 584 s of wall
time and 129 s of processor time (``top_msg``) and 622 s and 243 s
(``top_large``). The
search of ``top_large`` alone needs 2.1 ms of samples, because a capture with
N = 1 takes 2 ms plus 1,023 samples.

Interrupt sources
~~~~~~~~~~~~~~~~~

Every source of the interrupt map is raised by its unit at the top level and
taken through ``IRQ_ENABLE`` and ``IRQ_RAW`` to the ``irq`` pin by the
environment's interrupt path check.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Suite
     - Sources
   * - ``top_ctl``
     - Command done, armed start failed, loss of code lock, channel
       released, measurement ring advanced, measurement ring halted, event,
       PPS, blank run cap, saturation.
   * - ``top_msg``
     - Decoder job dropped, message dropped, frame sync confirmed, message
       ring advanced, message ring halted, half-cycle slip.
   * - ``top_large``
     - Search done, handover issued.
   * - ``top_queue``
     - Decoder job dropped (full queue and invalid codeword), message ring
       advanced.
   * - ``top_trk``
     - Loss of code lock, search done and handover issued for a re-search,
       channel released after the last failed re-search, half-cycle slip
       from a carrier step.
   * - ``top_sideband``
     - Loss of code lock, channel released after the last re-search and
       after a rejected re-search.

Not covered at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The short-code suites run the loops at 0.05 ms or 0.1 ms updates with the
  FLL off and ``CL_THRESH`` at 0. Tracking at the shipped 1 ms operating
  point is only in ``top_e2e`` and ``top_dr``.
* The soft symbols that ``top_msg`` receives from its tracked signals
  saturate, and only the preloaded codeword of ``noisy_soft_symbols`` is
  noisy, so the top level never decodes noise that came through the
  correlators and the soft prompt scale.
* Expected PPS cycles and event stamps of ``top_ctl`` are computed in the
  test from the time base chapter. Only ``top_dr`` runs ``drn_time_model``
  at the top level, for epochs and PPS.
* ``search_abort`` checks that the aborted search reports neither FOUND nor a
  handover, not the exact outcome code.
* The re-search cases of ``top_trk`` and ``top_sideband`` use one-window
  re-search captures. The acquisition chapter gives a re-search no
  verification dwell, so the dwell is run at the top level only for a host
  search in ``top_dr``.
* ``cw_notch`` uses ``NOTCH_CFG.STEP`` 18. With the reset value 14 the model's
  zero on the same tone at 2 noise deviations wandered between 0.017 and
  0.071 rad per sample over 400,000 samples, too far for a convergence
  check.
* ``top_queue`` runs DR-9 on a shortened scale (2.49 ms of samples with the
  decoder disabled and 0.8 ms with AXI held, against a second and 50 ms).
  A job that arrives in the cycle in which the decoder takes the head of a
  full queue, and a job whose codeword is overwritten while it waits behind
  an enabled but busy decoder, are not run at the top level.

Features at the top level
-------------------------

The table maps each feature of the block to the top-level tests that drive
it through the ports of ``drn_top_small`` or ``drn_top_large``. Tests are
named as suite/test, from the test lists of the suites' sources. A name
here does not say that the test passes, and failing tests are in the known
issues chapter. Unit suites are not listed. Where no top-level test drives
a feature or part of one, the last column says so.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Feature
     - Top-level tests
     - Not driven at the top level
   * - Sample inputs and alignment
     - ``top_large/skewed_inputs`` (three inputs skewed by 0, 3 and 8
       cycles, no early, stale or underrun count). Every other suite drives
       input 0.
     - Early strobes and underruns.
   * - DC removal
     - ``top_fe/dc_and_statistics``, against ``drn_fe_model``.
     -
   * - Statistics and saturation count
     - ``top_fe/dc_and_statistics`` (window sums, histogram, saturation
       count), ``top_ctl/front_end_sources`` (saturation interrupt),
       ``top_e2e/saturation_in_lock`` (rails for 5 us in lock).
     -
   * - Pulse blanking
     - ``top_ctl/front_end_sources`` (blank run cap counted),
       ``top_ctl/pulses_in_lock``.
     - Blanked samples against the model.
   * - Notch filters
     - ``top_fe/cw_notch`` (notch 0 converged on a tone, against the model).
     - Notch 1 and the two notches in cascade.
   * - Correlator requantization and snapshot path
     - Every tracking and search test, among them
       ``top_e2e/search_handover`` and ``top_large/search_handover_input2``
       (input 2).
     - A bit-exact comparison with the model.
   * - Snapshot capture and reuse
     - ``top_dr/fresh_capture_with_step``,
       ``top_dr/searches_on_one_capture`` (reuse counts and PRN map),
       ``top_ctl/search_abort`` (abort during a capture).
     - Reuse refused for input, N, age or an ``IF_WORD`` write, and
       ``CTRL.INVALIDATE``.
   * - Acquisition
     - One-pass ranged searches: ``top_e2e/search_handover``,
       ``top_large/search_handover_input2`` (1,024 lanes),
       ``top_dr/searches_on_one_capture`` (a found and an absent PRN).
       Verification dwell: ``top_dr/late_prn_verified_handover``. Age
       limit: ``top_dr/stale_capture_no_handover``. Record phases against
       the synthesizer: ``top_dr/search_phases_centred``.
     - A full search, edge-bin candidates, a full request queue and
       ``CMD.FLUSH``.
   * - Handover
     - ``top_e2e/handover_start``, ``top_large/search_handover_input2``,
       ``top_dr/late_prn_verified_handover``, ``top_dr/late_channel_locks``,
       ``top_trk/research_handover`` (from a re-search). First code phase
       after the start against the synthesizer:
       ``top_dr/late_start_on_truth``, ``top_trk/research_start_on_truth``,
       ``top_sideband/old_doppler_start_on_truth``.
     - A handover discarded as stale or too old.
   * - Correlators and measurement latches
     - ``top_e2e/measurement_entries``,
       ``top_large/measurement_entries_channel79`` (engine 7, slot 9),
       ``top_dr/epochs_against_model``, ``top_dr/tracking_across_steps``.
       A start whose count has passed: ``top_ctl/command_sources``.
     -
   * - Tracking loops at 1 ms
     - ``top_e2e/track_to_lock`` (two channels, C/N0 within 4 dB),
       ``top_dr/late_channel_locks``. False lock on a 500 Hz sideband and
       its step: ``top_sideband/sideband_false_lock``.
       ``top_ctl``, ``top_msg`` and ``top_large`` track codes cut to 511 or
       1,023 chips with the FLL off.
     -
   * - Lock detectors, loss and re-search
     - ``top_ctl/loss_sources`` (loss and release on an absent PRN).
       ``top_trk``: ``track_before_loss``, ``loss_on_signal_removal``,
       ``research_handover``, ``research_tracks``, ``research_phase_lock``,
       ``research_not_found``, ``research_entries``.
       ``top_sideband/research_release`` (release after the last attempt).
       Return at the old Doppler: ``top_sideband``: ``old_doppler_loss``,
       ``old_doppler_handover``, ``old_doppler_relock``,
       ``old_doppler_carrier``. Re-search of a 1,023-chip code:
       ``top_sideband/short_code_research_rejected``.
       Half-cycle slip: ``top_trk``: ``carrier_step_slip``,
       ``slip_phase_correction``, ``message_after_slip``, and
       ``top_msg/inverted_sync_slip``.
     -
   * - Channel commands
     - ``top_e2e``: ``host_start``, ``host_update``,
       ``update_stopped_channel``. ``top_ctl/channel_stop_mid_traffic``,
       ``top_msg/retask_new_prn``, ``top_msg/retask_stale_job``,
       ``top_large/host_start_last_channel``.
     -
   * - Frame sync
     - ``top_msg``: ``bad_crc_dropped`` (confirmation of a candidate),
       ``sync_in_data``, ``inverted_sync_slip``, with each frame preloaded
       through the backdoor of ``drn_fsync``.
     - A sync search over whole frames of samples and the loss after missed
       syncs.
   * - Decoder
     - ``top_msg``: ``preload_and_queue``, ``message_entry``,
       ``retask_stale_job``, ``decoder_flush_queued_job``.
       ``top_ctl/decoder_flush_idle``. ``top_queue``: ``queue_full_drops``,
       ``overwritten_jobs_invalid``, ``counts_balance``.
     - Noisy codewords (every soft symbol saturates) and the iteration
       limit.
   * - Messages
     - ``top_msg``: ``message_entry``, ``bad_crc_dropped``,
       ``type_63_masked``, ``message_ring_full`` (end of week),
       ``sow_week_end_and_jump``.
     -
   * - Message ring
     - ``top_msg``: ``message_ring_full``, ``sow_week_end_and_jump`` (wrap),
       ``message_ring_bus_error``.
     -
   * - Decoder queue and message ring under overload (DR-9)
     - ``top_queue``: ``one_job_per_channel_queued`` (20 channels synced),
       ``queue_full_drops``, ``overwritten_jobs_invalid``,
       ``ring_fifo_drops_while_held``, ``ring_resumes_in_order``,
       ``frames_after_overload_land``, ``landed_entries_match_model``,
       ``counts_balance``.
     - The review's durations of a second and 50 ms (the suite's section
       gives the shortened scale).
   * - Measurement ring
     - ``top_e2e/full_ring``, ``top_e2e/reset_mid_traffic``,
       ``top_ctl/measurement_sources`` (bus error),
       ``top_ctl/ring_reset_mid_traffic``, ``top_dr/epochs_against_model``.
     - Errors on the first, a middle and the last of four outstanding
       bursts, which the ``host`` suite covers.
   * - APB registers
     - ``top_smoke/id_registers``, ``top_smoke/read_only_and_strobes``,
       ``top_large/id_registers``, ``top_smoke/refused_writes_<region>`` and
       ``top_large/refused_writes_<region>`` (writes to read-only and
       refused registers). Every suite programs the block over APB.
     -
   * - Receiver time and epochs
     - ``top_e2e/time_steps``, ``top_dr/epochs_against_model`` (against
       ``drn_time_model``), ``top_ctl/pps_after_adjustments``.
     - ``ADJ_CTRL.CANCEL``.
   * - PPS
     - ``top_ctl/pps_after_adjustments``, ``top_dr/pps_follows_steps``.
     -
   * - Event capture
     - ``top_ctl/event_capture``.
     -
   * - Interrupt
     - Every source, see Interrupt sources above.
       ``top_ctl/command_sources`` (two sources enabled).
     -
   * - Reset
     - ``top_smoke``: ``reset_mid_traffic``, ``release_cycle``,
       ``first_cycle_access``. ``top_e2e/reset_mid_traffic`` (a burst open),
       ``top_large``: ``reset_mid_traffic``, ``release_cycle``,
       ``first_cycle_access``.
     -
   * - Soft controls
     - ``top_ctl``: ``ring_reset_mid_traffic``, ``channel_stop_mid_traffic``,
       ``search_abort``, ``decoder_flush_idle``, each with an access in the
       next cycle. ``top_msg/decoder_flush_queued_job``.
     - ``ADJ_CTRL.CANCEL``, snapshot ``CTRL.INVALIDATE`` and acquisition
       ``CMD.FLUSH``.
   * - Small build
     - Every top-level suite but ``top_large``.
     -
   * - Large build
     - ``top_large`` (three inputs, eight engines, 1,024 lanes).
     - Messages, decoder, time and PPS on the large build.

Formal proofs
-------------

``make formal`` runs every task of every SymbiYosys file
``dv/formal/*/*.sby`` and prints ``PASS formal/<folder>/<file>/<task>`` or
``FAIL`` with the tail of the log for each, then the closing count. A task
that fails, errors or ends undecided counts as failed. The solvers take only
immediate assertions, so each harness states its properties as
one-expression assertions over helper registers. The RTL carries the same
properties as concurrent assertions, which run in the Verilator suites.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Task
     - Method
     - Property
   * - ``corr_slot``
     - ``abc pdr``, unbounded
     - A channel's contexts, code generator state and valid bit are used
       only in the stages of its own visit (see the correlator chapter).
   * - ``ring/order``, ``once``, ``overwrite``, ``count``
     - bounded, depth 12 from reset
     - Ordering, nothing written twice, no overwrite of a slot in flight or
       unread, and every entry counted (see the host chapter).
   * - ``ring/bus``
     - k-induction, depth 6
     - AW and W hold until accepted, no burst crosses 4 KB, the fixed AW
       attributes, ``wstrb`` and ``bready``.
   * - ``ring/progress``
     - k-induction, depth 10
     - Progress of every ring entry, below.
   * - ``ring/cover``
     - cover, depth 20
     - The seven reachability covers of the host chapter.
   * - ``ldpc_queue/prove``
     - k-induction, depth 3
     - Progress of the decoder's head job, below.
   * - ``ldpc_queue/cover``
     - cover, depth 20
     - A job is taken and read.

Ring progress
~~~~~~~~~~~~~

The ring harness keeps, for every slot of each entry FIFO, the age of the
entry in it and whether ``awready``, ``wready`` and a free response slot
(fewer than four bursts outstanding) have held in every cycle since the
entry was pushed. Every entry for which they held must be granted or dropped
before its age reaches 4 x (B0 + B1 + 2) cycles, where B0 and B1 are the
burst lengths of the two rings, and a grant must show ``awvalid`` and
``wvalid`` in the next cycle. The bound is 20 cycles in the harness (two and
one beats) and 104 cycles in the design (16 and 8 beats), where
``a_entry_bound`` and ``a_burst_follows_grant`` in ``drn_host_ring_writer``
check it in simulation. The induction needs two helper invariants, also
asserted: the FIFO's pointers agree with its count, and the head waits fewer
than B0 + B1 + 2 ready cycles, so an entry p places behind the head is no
older than p steps of that size plus the head's wait. With a step of 3
cycles the base case fails, so the check is not vacuous.

Decoder job progress
~~~~~~~~~~~~~~~~~~~~

``dv/formal/ldpc_queue`` runs ``drn_ldpc`` at the small build's 20
channels with the core and the table replaced by modules whose outputs are
free in every cycle, so the proof holds whatever they do. When the decoder
takes the head job (idle, enabled, table ready, a job queued, no flush), the
next cycle must be the fetch state with the job delivered by the queue, and
unless that job is stale or a flush comes, the cycle after must be the read
state. The queue's share is ``a_pop_delivers`` in ``drn_ldpc_queue``. The
state machine's share is checked only by the proof, because ``drn_ldpc``
carries no concurrent assertion for it. With the read state renumbered in
the harness the base case fails, so the check is not vacuous.

Ring ordering is bounded
~~~~~~~~~~~~~~~~~~~~~~~~

The tasks ``order``, ``once``, ``overwrite`` and ``count`` are bounded model
checks from reset to depth 12 (``smtbmc`` with boolector), so they hold for
every input sequence of 12 cycles and say nothing beyond. They were not
turned into induction proofs, for two reasons:

* The harness numbers each offered entry and keeps its own queues of
  addresses and first beats. k-induction (``smtbmc`` with yices, depth 8)
  fails in its induction step on ``count`` and ``once``. Its counterexamples
  start from unreachable states, and the invariants that would exclude them,
  tying the harness's queues and counters to the ring FIFOs, the burst order
  FIFO of the AXI master and the write index, are not written.
* ``order`` and ``once`` compare 7-bit sequence numbers with ``>``, which
  holds only until the numbers wrap, so these two properties are false
  beyond 128 entries as written and need a form that is free of the wrap
  before any unbounded proof.

``abc pdr`` on ``order`` and ``count`` was stopped after three minutes,
still adding frames (12 and 29). Depth 16, used before, took 4 to 13 minutes
per task on a loaded host, and at depth 14 ``order`` did not end within
three minutes, so the depth is 12 to keep the run within a few minutes.
Three of the seven covers are first reached at step 13 (two publishes on
each ring, an error response followed by three dropped bursts, and a drop on
a full ring after two publishes), so the bounded tasks do not reach these
cases.

``make formal`` ended with ``10 passed, 0 failed`` in 3 min 36 s of wall
time and 53 s of processor time (user and system, ``/usr/bin/time -v``) on a
host shared with other jobs.

Mutant run
----------

``make mutants`` runs ``dv/scripts/run_mutants.sh`` over every row of
``dv/mutants/mutants.tsv`` whose unit is listed in
``dv/mutants/enabled_units.txt``, three rows at a time unless
``DRN_MUTANT_JOBS`` says otherwise, or as slots of the pool in ``DRN_POOL``
become free when CI shares one pool between the mutant rows and the
coverage run. Rows of the suites with the longest time-outs start first, and
each row's wall and processor time are printed after the verdicts. For each
row it copies the tracked files
of the tree, applies the row on its recorded line or else on the one line
that carries its old text, builds the row's suite on the copy and runs the
testbench. The testbench is stopped at its first failed test, because one
failure kills the row, so a killed row costs the tests up to the one that
kills it. The copies share one compiler cache, so only the code of the
mutated module is compiled again.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Verdict
     - Condition
     - Counted as
   * - killed
     - A test failed, the cycle watchdog fired or an assertion stopped the
       run.
     - passed
   * - equivalent
     - The row's proof in ``dv/mutants/equivalent.txt`` passed on the copy.
     - passed
   * - waived
     - Every test passed and the row is in ``dv/mutants/waivers.txt`` with
       its reason.
     - neither
   * - survived, unproved
     - Every test passed, or the row's proof failed or ended undecided.
     - failed
   * - time-out
     - The suite's wall-clock limit ended the run. This is never a kill.
     - failed
   * - no build, gone
     - The copy does not build, or the old text is on no line or on more
       than one.
     - failed

``DRN_MUTANT_JOBS=3 /usr/bin/time -v make mutants`` ended with ``28 passed,
0 failed`` (27 rows killed, M30 equivalent, M09 and M18 waived) in 51 min
37 s of wall time and 42 min 23 s of processor time (2,432 s user, 111 s
system) on a host shared with other jobs. The compiler cache held the
objects of an earlier run, so a run with an empty cache costs more. The
figure is above the 40 minutes of processor time that the mutant run is
meant to stay within. The longest rows were M19, which ran a full search on
the large build before ``acq_cycles`` reported its first failure and now
runs the one-pass group ``bit_exact`` (about 121 s of processor time on a
copy instead of 713 s), and the waived M09, which runs the whole ``fe``
suite.


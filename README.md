# Dronne-GNSS

Dronne-GNSS is a GNSS baseband IP block for BeiDou B2b-class signals, written
in SystemVerilog. It takes up to three 4-bit I/Q sample streams at 61.38 MS/s,
acquires satellites with a PMF-FFT search, tracks up to 80 channels with
time-multiplexed correlators and a shared loop processor, decodes the
GF(64) LDPC frames, and writes CRC-checked messages and measurement epochs to
two rings in memory over AXI4. Software controls it over APB4.

```
 in[0..2] --> drn_fe --4-bit I/Q--> drn_corr (engines x 10 slots) --dumps--> drn_trk --prompts--> drn_fsync
                |                       ^ mailboxes                            |   ^                  | jobs
                +--2-bit I/Q--> drn_snap --> drn_acq --handover----------------+   | re-search         v
                                               ^-----------------------------------+              drn_ldpc
                                                                                                      |
  APB4 <--> drn_host <--message entries-- drn_msg <--decoded frames-----------------------------------+
  AXI4 <--- drn_host (message ring, measurement ring)       drn_time: sample count, epochs, PPS, events
```

## Features

- Three sample inputs (one on the small build) with alignment to the master
  tick, DC removal, statistics, pulse blanking with a blank-run cap, two
  adaptive notch filters, requantization for the correlators and a
  decimate-by-3 snapshot path.
- Snapshot RAM of 229,376 samples with reuse rules (length, input, NCO word,
  age, PRNs already searched) and replay at one sample per cycle.
- PMF-FFT acquisition over 1,024 lanes (256 on the small build) with two
  32-point FFTs, square-law detection, drift-compensated noncoherent sums,
  peak-to-second-peak test and a verification dwell that produces the
  handover record.
- Eight correlator engines of 10 slots (two on the small build) with carrier
  and code NCOs, early, prompt, late and noise taps, half-period prompt latch,
  armed starts and measurement latches on one sample count.
- A shared loop processor with a pipelined CORDIC: Costas PLL with FLL
  assistance, carrier-aided DLL, C/N0 and lock detectors, false-lock step,
  channel commands, handover conversion and bounded re-search.
- Frame sync with polarity resolution, confirmation at 1,000-symbol spacing,
  soft-symbol rings and slip detection; a GF(64) extended min-sum LDPC
  decoder with early stop; CRC-24Q and SOW checks with a per-type mask.
- APB4 registers, shadowed channel commands, interrupt aggregation, time base
  with epochs, PPS and event capture, and an AXI4 writer for the message and
  measurement rings.

## Builds

| Build | Top | Inputs | Channels | Acquisition lanes |
|---|---|---|---|---|
| large | `drn_top_large` | 3 | 80 | 1,024 |
| small | `drn_top_small` | 1 | 20 | 256 |
| gate | `drn_top_gate` | 1 | 10 | 64 |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/drn.f` lists every file |
| `include/drn_regs.h` | register header for software |
| `doc/` | reference manual (reStructuredText); `doc/interface.rst` specifies ports and registers |
| `dv/model/` | C++ transaction-level reference model |
| `dv/tb/`, `dv/tests/` | Verilator C++ harness and test suites |
| `dv/formal/` | SymbiYosys proofs |
| `syn/` | elaboration check, synthesis and layout scripts for the ASAP7 reference flow |

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys and the
OpenROAD flow (for `make synth` and `make pnr`), with Python 3, NumPy, SciPy
and galois for the table generators, and ccache to share compiled objects
between suites and mutant copies. The verilated models are compiled with
clang++ where it is installed, because its code runs about a fifth faster
than that of g++, which is used otherwise.

| Command | Runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, checked for latches, loops and undriven or multiply driven nets |
| `make test` | every suite in `dv/tests`, longest first, `acq` in groups; `make test-<suite>` runs one |
| `make coverage` | every suite with coverage counters and the cover points, then the line, branch and cover point checks |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, each on a copy) |

CI runs `bash .ci/run`. It installs make, g++, clang, ccache and a Python venv
with NumPy, SciPy and galois, fails when a tool is missing from the path,
and then starts `make coverage`, `make mutants`, `make formal`, `make lint`
and `make elab` together. They share one pool of job slots, one per core
(`DRN_CI_JOBS`, all cores when unset), and a job holds its slot for its whole
build and run. A job is a suite or one group of `acq` in the coverage run, a
mutant row, or one of the formal, lint and elab targets. The pool is a folder
of lock files named by `DRN_POOL`. Without it, `make coverage` runs
`DRN_TEST_JOBS` jobs (6 when unset) and `make mutants` runs `DRN_MUTANT_JOBS`
rows (3 when unset) of their own.

`acq` runs as one job per group of its testbench, all from one binary
(`SUITE_GROUPS` in `dv/tests/acq/suite.mk`), and the test run fails when the
testbench selects a group that no job runs. The long single suites start
first. No test case was moved out of CI. The coverage run takes the place of
`make test` in CI: its suites keep their assertions, seeds and verdicts, and
its counters cost less than a second simulation of every suite. The run ends
with one line `N passed, N failed` over all targets and a non-zero exit
status on any failure.

CI must finish within 30 minutes of wall time on 8 cores and 3 hours of CPU
time (user plus system), so that a 2-core host stays inside its 120-minute
limit. The last run, on a clean clone of this tree on the 8-core host, was

```
env -i PATH=/usr/local/bin:/usr/bin:/bin HOME=<empty folder> CI=true bash .ci/run
```

It closed with `582 passed, 0 failed` in 15 min 12 s of wall time and
86.3 minutes of CPU time (83 min 52 s user, 2 min 25 s system), with no
other work on the host, so it meets both its 30 minutes and its 3 hours. At
this CPU time a 2-core host would need about 45 minutes. The coverage run
gave `tests: 498 passed, 0 failed` (no test is listed as a known failure),
97.3 % of lines (1,476 of 1,517) and 98.2 % of branches (1,777 of 1,810)
over `rtl/`, and all 42 cover points hit. `make mutants` gave 28 passed
(M09 and M18 waived, M30 proved equivalent) and `make formal` 10 passed.

| Target | Wall | User CPU | System CPU |
|---|---|---|---|
| `make coverage` | 897 s | 3,910 s | 61 s |
| `make mutants` | 596 s | 987 s | 76 s |
| `make formal` | 31 s | 18 s | 2 s |
| `make lint` | 57 s | 39 s | 1 s |
| `make elab` | 82 s | 64 s | 4 s |

The CPU time of the coverage runs is led by `acq` (969 s in the runs of its
groups), `top_e2e` (816 s), `acq_cycles`, `top_sideband`, `top_dr` and
`top_trk`, and the
longest mutant row is the proof of M30. Without coverage, `make
test-top_e2e` takes about 15 to 25 minutes of wall time, depending on the
load of the host (`doc/known_issues.rst`), against an aim of 10.

`make measure` runs the acquisition, loop and decoder statistics on the
model (and the RTL match of the acquisition statistics), `make synth`
synthesizes and times a build for ASAP7, and `make pnr` runs the reference
flow on the eleven blocks of `syn/blocks.txt`, each of which passed the
script that it runs (Layouts below).
The gate-level checks run on the netlist of `drn_top_gate`, see Gate-level
checks below.

## Measured results

Each figure names the make target that measured it. Statistics marked model
were run on the bit-exact C++ model, which the unit suites match against the
RTL.

| Target | Requirement | Measured | Target run |
|---|---|---|---|
| Full search of one PRN, large build, verification on | 4.6 M cycles or fewer | 4,565,170 cycles; 4,581,695 with an edge-bin candidate | `make test-acq_cycles` |
| Detection at 40 dB-Hz, 500 searches (model) | 90 % detected, 1 % false alarm or less | 93.6 % detected on the present model (its 500 signal searches run alone); 0.4 % false alarm on the model before the code-phase step was rounded once with its drift correction | `acq_stats` of `make measure`, run alone |
| RTL against the model on 20 of the 500 searches, large build | bit for bit | 20 of 20 bit for bit, on earlier states of the RTL (not rerun) | `make measure` |
| Handed-over frequency at 40 dB-Hz, Doppler uniform over the search range (model) | 99 % within 250 Hz, 95 % within 160 Hz, at least 200 detected searches | 468 of 500 detected: 99.6 % within 250 Hz, 97.2 % within 160 Hz, largest error 453.7 Hz, present model | `acq_stats` of `make measure`, run alone |
| Handed-over frequency and saturation at 55 dB-Hz (model) | no decision saturated | 250 of 250 detected, all within 160 Hz, no decision at a cell's limit, on the model before the single rounding | `acq_stats` of `make measure`, run alone |
| Mean start error of a handover, 64 records over a half-chip (model) | within 0.03 chip | -0.003 chip, largest 0.210 chip | `make test-acq` (`handover_start`) |
| Mean start error of 16 handovers at the top level (RTL) | within 0.08 chip, every start within 0.35 chip | -0.014 chip, largest 0.218 chip | `top_start` in `make coverage` of `.ci/run` |
| PLL jitter at 10 Hz, 30 to 45 dB-Hz (model) | within 20 % of theory | 1.00 to 1.11 times theory | `make measure` |
| Cycle slips in 10 s at 35 dB-Hz, 5 % DME pulses through the blanker model (model, 3 seeds) | none | none, 7.6 % of samples blanked | `make measure` |
| Settling for 10 s at 30 dB-Hz from the right frequency (model, 3 seeds) | no slip (not a stated target) | met on seeds 2 and 3; seed 1 never declares lock and is stopped at 2 s (missed) | `make measure` (`run_loop_stats.sh` run alone) |
| Settling for 10 s at 35 dB-Hz from the right frequency (model, 3 seeds) | no slip (not a stated target) | no slip, lock held | `make measure` (`run_loop_stats.sh` run alone) |
| Handover pull-in at 40 and 45 dB-Hz, without and with 1 g of line-of-sight acceleration, 200 runs of 5 s each from the acquisition statistic's records (model) | 99 % declare phase lock within 1 s and keep it with no slip | 100.0 % and 100.0 % at 45 dB-Hz, 99.5 % and 99.5 % at 40 dB-Hz | `make measure` (`run_loop_stats.sh` run alone) |
| Handover pull-in at 35 dB-Hz, as above (model) | 95 % | 89.5 % and 87.0 % (missed) | `make measure` (`run_loop_stats.sh` run alone) |
| Runs setting phase lock beyond 45 degrees of true error, same runs (model) | none | none of 1,200 | `make measure` (`run_loop_stats.sh` run alone) |
| Locks dropped in a run with no slip, same runs (model) | none | none | `make measure` (`run_loop_stats.sh` run alone) |
| LDPC FER distance to floating point at 10^-2, behind the soft prompt scale as in operation (model) | 0.3 dB or less | 0.203 dB (95 % interval 0.176 to 0.230 dB); 0.326 dB (0.286 to 0.352 dB) with the scale before its amplitude was averaged | `make measure` (`run_ldpc_fer.sh`, second run) |
| LDPC FER distance to floating point at 10^-2, plain operating point (model) | 0.3 dB or less | 0.207 dB (95 % interval 0.172 to 0.244 dB) | `make measure` (`run_ldpc_fer.sh`, first run) |
| Move of the LDPC 10^-2 point at one eighth and eight times the nominal amplitude, behind the soft prompt scale (model) | 0.1 dB or less | +0.005 dB and +0.002 dB | `make measure` (`run_ldpc_fer.sh`, third run) |
| LDPC latency at 32 iterations | 60,000 cycles or fewer | 44,170 cycles | `make test-ldpc` |
| Loop update per dump | 1,000 cycles or fewer | 86 cycles; 80 dumps in 6,960 cycles | `make test-trk` |

### Synthesis at 613.8 MHz

`make synth` (large build) and `make synth-small` synthesize bottom up with
the reference flow's Yosys and its hierarchical settings (`syn/run_synth.sh`).
The build is elaborated once, and `syn/split.tcl` compares the elaborated
modules, so that every distinct module is synthesized once, with its
submodules as black boxes, in jobs run side by side (`NUM_CORES` of them,
every core by default). The module netlists are joined into one hierarchical
netlist, which OpenSTA times whole at the slow corner against the 1,629 ps
period, so that paths between units are timed as well. Before timing,
`repair_design` buffers and resizes the overloaded nets with its
pre-placement gain buffering, so the synchronized reset reaches its clear
pins through a buffer tree, and the recovery and removal of its release
are timed with the data paths, without wires. The report
(`timing.rpt` beside the netlist) gives cells, area and macros per unit, the
worst slack per unit, the worst paths and the failing endpoints of each
unit, and the script fails on a missing section or on negative slack. Its
last section lists every path that runs combinationally through a unit from
an input pin to an output pin (`doc/architecture.rst`, Unit boundaries).
`make synth-engine` runs the same script on one correlator engine
(`drn_corr_engine`) alone, and the correlator chapter gives its figures.

Slang gives every instance a module of its own, so instances whose
elaborated logic is the same are merged before synthesis, while modules that
differ only in a constant, such as a correlator engine's index, stay
distinct. On the small build the 232 elaborated modules gave 134 jobs, and on the large build 359 gave 156.

`NUM_CORES=3 make synth` and `NUM_CORES=2 make synth-small`, started
together on one copy of the tree, both passed on the same RTL: the present
RTL except the held table check of `drn_ldpc` and some comments, which came
after them (see below). The large build gave 2,223,004 cells, 457,009 um^2
and 150 macros, a worst setup slack of +7.7 ps and no failing endpoint, in
107 minutes on this 8-core machine while other work kept its load between 6
and 25. Its worst path runs from the dwell index of `drn_acq_ctrl` to the
cleared-cell flags of `drn_acq_refine` (30 levels), and the next are the
path of `drn_trk` from its sequencer through the correlator's slot logic to
the state RAM enable (+47.2 ps).

| Unit | Instance | Cells | Area (um^2) | Macros | Worst setup slack (ps) |
|---|---|---|---|---|---|
| `drn_fe` | `g_fe[0]` to `g_fe[2]` | 41,861 to 41,913 each | 5,805 to 5,812 each | 0 | +253.5 |
| `drn_snap` | `u_snap` | 13,806 | 40,230 | 14 | +702.5 |
| `drn_acq` | `u_acq` | 544,468 | 126,748 | 38 | +7.7 |
| `drn_corr` | `u_corr` | 980,735 | 153,920 | 0 | +570.6 |
| `drn_trk` | `u_trk` | 107,282 | 16,828 | 9 | +47.2 |
| `drn_fsync` | `u_fsync` | 37,328 | 36,842 | 56 | +214.4 |
| `drn_ldpc` | `u_ldpc` | 319,944 | 51,919 | 33 | +282.0 |
| `drn_msg` | `u_msg` | 35,000 | 4,775 | 0 | +305.0 |
| `drn_time` | `u_time` | 8,257 | 1,231 | 0 | +592.9 |
| `drn_host` | `u_host` | 50,525 | 7,093 | 0 | +191.8 |
| reset synchronizer and top | | 8 | 1 | 0 | +797.9 |

The slack of a unit is the worst at its registers, macro inputs and, for the
top, the output ports, so a path from another unit counts where it ends.
The small build gave 1,082,289 cells, 232,596 um^2 and 134 macros, a worst
setup slack of +191.8 ps and no failing endpoint, in 94 minutes beside the
large build. Its worst path runs from the read index of the measurement
ring to the issue index of the message ring in `drn_host` (30 levels), and
the next ones from the lock shift of `drn_trk_loop` into its multiplier.

| Unit (small build) | Cells | Area (um^2) | Macros | Worst setup slack (ps) |
|---|---|---|---|---|
| `drn_fe` | 41,861 | 5,805 | 0 | +253.5 |
| `drn_snap` | 14,024 | 40,245 | 14 | +617.1 |
| `drn_acq` | 263,648 | 57,122 | 38 | +199.5 |
| `drn_corr` | 249,769 | 39,229 | 0 | +673.3 |
| `drn_trk` | 81,521 | 15,356 | 3 | +193.9 |
| `drn_fsync` | 24,574 | 11,151 | 48 | +349.3 |
| `drn_ldpc` | 329,688 | 52,862 | 31 | +260.4 |
| `drn_msg` | 18,621 | 2,507 | 0 | +349.4 |
| `drn_time` | 8,257 | 1,231 | 0 | +592.9 |
| `drn_host` | 50,319 | 7,087 | 0 | +191.8 |
| reset synchronizer and top | 7 | 1 | 0 | +797.9 |

The tables above predate the new correlator engine, the exported mailbox
flags, the divided decoder, the averaged soft scale, the held winning cell
of `drn_acq_refine` and the re-search input register of `drn_acq`.

`NUM_CORES=2 make synth-small` passed again on the RTL with the new
correlator engine and the mailbox flags, but before the other four changes,
in 76 minutes beside other work: 964,245 cells, 216,117 um^2, 172 macros and
a worst setup slack of +191.8 ps (the measurement ring's read index to the
message ring's issue index in `drn_host`, as before). `drn_corr` fell from
249,769 cells and 39,229 um^2 to 131,929 cells and 22,729 um^2 with 38
register-file macros. The `unit boundary paths` section listed 156 timed
paths through `drn_snap`, `drn_acq` and `drn_ldpc`, all with at least
+737.8 ps and all of the shapes in the architecture chapter's table. Those
through `drn_acq` from `drn_trk` back to `drn_trk` are the re-search ready,
which the input register has since removed. The large build has not been
synthesized again. All the runs of this section timed data pins only, with
the plain `repair_design` that inserts no buffers, so the release of the
synchronized reset of the two shipped builds and of the units alone has not
been timed. `make synth-gate` times it on `drn_top_gate` (Gate-level checks).

A unit of the large build is synthesized alone with `syn/run_synth.sh
<folder> <unit>`, because the configuration struct of a unit defaults to
the large one, and its ports then take the delays of `syn/constraints.sdc`.
The runs below were made beside other work.

| Unit alone | RTL | Cells | Area (um^2) | Macros | Worst setup slack (ps) | Command |
|---|---|---|---|---|---|---|
| `drn_corr_engine` | former engine | 119,696 | 18,930 | 0 | +661.4 | `make synth-engine` |
| `drn_corr_engine` | present | 60,534 | 10,646 | 19 | +661.4 | `make synth-engine` |
| `drn_ldpc` | present | 323,009 | 52,436 | 33 | +264.3 | `syn/run_synth.sh <folder> drn_ldpc` |
| `drn_trk` | present | 108,190 | 17,288 | 10 | +147.7 | `syn/run_synth.sh <folder> drn_trk` |
| `drn_acq` | before the re-search input register | 546,024 | 126,942 | 38 | -46.8 | `syn/run_synth.sh <folder> drn_acq` |
| `drn_acq` | present | 542,906 | 126,817 | 38 | +171.5 | `syn/run_synth.sh <folder> drn_acq` |

In the first `drn_acq` run every path from a register to a register had at
least +393.7 ps, and the former worst path of the large build, from the
dwell index to the cleared cells of the frequency refinement, had +413.1 ps
(+79.2 ps without the held winning cell), both read from the netlist with
OpenSTA. Its failure was the port path from `reg_req` to `research_ready`,
which the re-search input register removed. In the run on the present RTL
the worst path runs from the `cap_rsp` port to the capture count of
`drn_acq_ctrl` (11 levels), and the only path through the unit is
`handover_ready` to `evt_handover` (+581.9 ps). The
engine's figures per block are in the correlator chapter, and the decoder's
per module in the decoder chapter.

### Gate-level checks

The gate-level checks run on `drn_top_gate` (`rtl/top/drn_top_gate.sv`),
which instantiates `drn_top` from the same RTL with a configuration struct
of one input, one correlator engine, 10 channels and 64 acquisition lanes.
These are the fewest the struct allows: at 32 lanes the lane multiplexer of
`drn_acq_lanes` has no select bits and the build does not elaborate. The
small build's netlist could not be simulated, because Icarus used more than
10 GB while compiling it and was stopped. The file is in `rtl/drn.f`, and
`make lint` and `make elab` check it with the two builds.

| Command | Runs |
|---|---|
| `make synth-gate` | bottom-up synthesis of `drn_top_gate` with `syn/run_synth.sh`, netlist in `synth/drn_top_gate/drn_top_gate.v` of the build folder |
| `make gate-reset` | Icarus on that netlist with the platform's `*RVT*.v` and `empty.v` cell models and the RAM models of `dv/gate/drn_gate_macros.v`: every flop and RAM word starts unknown, and each control output (`pready`, `pslverr`, `awvalid`, `wvalid`, `bready`, `irq`, `pps_out`) must be 0 or 1 in the last reset cycle and in the 64 cycles after it |
| `make gate-sim` | the top-level test `dv/gate/test_gate_top.cpp` in Verilator on the same netlist and models, built as one library per unit of `dv/gate/blocks.txt`, run with `+verilator+rand+reset+2` |
| `make gate-sim-rtl` | the same test on the RTL of `drn_top_gate` |

`GATE_NETLIST` selects another netlist. The Verilator model is built with
`--cc --exe --timing --x-assign unique --x-initial unique` rather than
`--binary`, because the testbench is the C++ harness of the top-level
suites with its signal synthesizer and model. The netlist is too large for
one Verilator run within 10 GB, so `dv/gate/run_sim.sh` splits it into one
file per module and verilates each unit of `dv/gate/blocks.txt` on its own
as a library (`--lib-create`). The units are built in waves, a unit that
contains others is built with their wrappers, and the rest of the top is
verilated with the wrappers and linked with the libraries. The netlist is
not changed. Objects are compiled at `-O0`, with clang where it is installed
(`GATE_CXX` selects another compiler), and a library is kept while the
netlist, the RAM models, the options and its wave are unchanged. The wrapper
that Verilator writes renames a port whose name is a C library function
(`abort` becomes `__SYM__abort`), so the script gives the port its netlist
name back and renames the DPI arguments. Its tests are:

| Test | Checks |
|---|---|
| `registers` | identification of three regions, `HW_CONFIG` (1 engine, 1 input, 10 channels), a write and read of `HO_MARGIN`, and the error of an absent region, then, with one verdict per region (`refused_writes_<region>`), an all-ones write to every read-only register and to every register refused right after reset, answered with `pslverr` and leaving the value read before it |
| `code_lock` | a host start on a PRN cut to 511 chips at 54 dB-Hz, with `CL_THRESH` 140 and `CN0_K` 2, reaches code lock within 14 code periods of the start command |
| `search_handover` | a fresh search of one pass of 64 lanes (32 chips) centred on a 50 dB-Hz satellite with a full code, FOUND within 2 half-chips of the synthesizer's phase, in its Doppler bin or a quarter bin from it, handed over to channel 6 and started there in generation 1 |

`NUM_CORES=2 make synth-gate` passed on the RTL of this landing in about 22
minutes beside other work: 917,533 standard cells after the pre-placement
buffering (79,356 of them buffers), 94 macros and 193,687 um^2. The worst
setup slack is +118.3 ps, from one radix step of the variable-node selector
of `drn_ldpc` to the next (31 levels), and the release of the synchronized
reset meets recovery with at least +1,304.6 ps through six levels of
buffers. No endpoint fails, and the 135 bit paths through units have at
least +856.4 ps. `make gate-reset` passed on that netlist with 7 passed, 0
failed (Icarus, about 4 minutes), and `make gate-sim-rtl` with 15 passed,
0 failed, the `registers` test and its eleven `refused_writes_*` verdicts,
one per region, among them. `make gate-sim` was last
built on the netlist of an earlier state of the RTL, in about 104 minutes on
a loaded host, and passed `registers`, but `code_lock` had not ended after
51 minutes, below about 125 simulated cycles per second of CPU time, and the
run was stopped, so `code_lock` and `search_handover` have not run at gate
level (`doc/known_issues.rst`).

### Layouts

`make pnr` lays out each block of `syn/blocks.txt` with `syn/run_pnr.sh`
from the one `syn/config.mk` and `syn/constraints.sdc`. `syn/check_pnr.sh`
passes a block when the router reports no DRC violation, no signal net of
the final layout is without wires, and none of the setup, hold, recovery
and removal slacks is negative at the WC or the BC corner (a block without
reset flops reports `no_clear_pins` for the last two). It reads these
figures from the flow's reports and from `6_corners.rpt` and the clock
latency reports, which `syn/corner_report.tcl` writes at the end of the
flow, and it fails on a missing report or figure and on any line it cannot
parse. `syn/run_pnr.sh <folder> <block>` lays out a block that is not
listed.

The ports of a block are timed against its own clock tree, because the
registers of the neighbouring units sit at the same depth of the chip's
tree. Every input delay refers to the clock pin that the tree reaches
first and every output delay to the pin that it reaches last
(`syn/port_clock.tcl`), so each corner times the ports with that corner's
insertion delay, taken at the end of the tree's span that is worse for
hold. A port delay keeps one reference pin, so setup at the ports is
credited with up to the skew of the tree (the span is in the table). Clock
tree synthesis and its repair work against the pins that synthesis named.
The delays are then moved to the ends of the built tree
(`syn/port_clock_cts.tcl`) before the repair after global routing, and
again to the ends of the final tree before the corner report measures. Every
port has a maximum input or output delay of 30 % of the period (15 % for
`drn_cgen`, the budget its ports have inside the correlator engine) and a
minimum of 20 ps.

The `rst_n` port of a block is, in the chip, the synchronized reset that
`drn_reset_sync` drives in `drn_top`. It is timed as an input like the
others, so its release must meet the recovery and removal checks of every
flop that it clears. Only the `rst_n` pin of a build top, which feeds the
synchronizer, and `event_in`, which enters through `drn_sync2`, are false
paths.

Every block is placed at a core utilization of 40 % except `drn_host_apb`,
which is placed at 25 % because its 1,052 ports do not fit on the edge of
the smaller die, and `drn_fsync_small`, which is placed at 20 % because its
48 RAM macros leave the standard cells no room at 40 %.

A unit past 40,000 cells after synthesis is laid out at a reduced
configuration or as its largest submodules. The thin tops for this are in
`syn/blocks/`, one per block, named after the block.

| Block | Configuration | Cells after synthesis / layout | Area (um^2) | WC setup / hold / recovery / removal (ps) | BC setup / hold / recovery / removal (ps) | Tree at WC / BC (ps) | DRC | Run time (min) | Result |
|---|---|---|---|---|---|---|---|---|---|
| `drn_cgen` | 10 slots, as in a correlator engine | 9,310 / 9,645 | 1,393 | +203.0 / +29.4 / +1,224.2 / +54.8 | +654.8 / +0.7 / +1,289.5 / +11.6 | 149 to 175 / 82 to 99 | 0 | 22 | passed |
| `drn_time` | same in every build | 8,015 / 10,199 | 1,345 | +116.7 / +41.9 / +585.4 / +53.1 | +646.5 / +4.0 / +836.9 / +15.7 | 148 to 171 / 82 to 97 | 0 | 19 | passed |
| `drn_host_apb` | default (`TIMEOUT` 16), as in `drn_host` | 1,774 / 2,705 | 230 | +531.3 / +41.3 / +947.6 / +51.2 | +848.2 / +5.7 / +1,024.9 / +13.2 | 77 to 88 / 40 to 46 | 0 | 4 | passed |
| `drn_host_regs` | large | 4,726 / 7,014 | 803 | +331.3 / +32.2 / +684.9 / +40.4 | +735.3 / +4.4 / +911.7 / +7.4 | 138 to 164 / 70 to 85 | 0 | 13 | passed |
| `drn_fe_snap` | default (`Y_W` 17), as in `drn_fe` | 5,252 / 6,325 | 880 | +356.9 / +44.1 / +761.4 / +65.0 | +752.7 / +4.9 / +941.2 / +16.6 | 113 to 132 / 61 to 74 | 0 | 10 | passed |
| `drn_fe_stats` | default, as in `drn_fe` | 7,096 / 10,597 | 1,330 | +424.0 / +39.6 / +602.1 / +28.9 | +795.7 / +4.9 / +833.2 / +6.8 | 123 to 147 / 68 to 83 | 0 | 17 | passed |
| `drn_fe_blank` | default, as in `drn_fe` | 7,300 / 9,019 | 1,165 | +39.8 / +45.3 / +753.7 / +40.2 | +609.9 / +3.9 / +923.8 / +13.2 | 117 to 141 / 65 to 76 | 0 | 14 | passed |
| `drn_fe_notch` | default (`Y_W` 17), as in `drn_fe` | 16,887 / 18,006 | 2,298 | +46.2 / +48.8 / +709.4 / +52.7 | +597.4 / +4.7 / +900.1 / +9.8 | 146 to 174 / 81 to 99 | 0 | 31 | passed |
| `drn_host_meas_ring` | measurement ring of `drn_host` (512-bit entries, 4 deep) | 14,111 / 17,104 | 2,239 | +59.9 / +32.1 / +770.2 / +55.7 | +362.9 / +1.6 / +922.9 / +6.6 | 154 to 181 / 87 to 105 | 0 | 30 | passed |
| `drn_host_axi` | default (`ADDR_W` 40), as in `drn_host` | 6,805 / 9,602 | 1,140 | +180.8 / +34.0 / +940.5 / +62.1 | +424.3 / +2.8 / +1,027.2 / +14.2 | 116 to 136 / 64 to 77 | 0 | 23 | passed |
| `drn_host_msg_ring` | message ring of `drn_host` (1,024-bit entries, 4 deep) | 23,148 / 28,889 | 3,708 | +78.6 / +36.3 / +660.2 / +99.8 | +383.6 / +5.6 / +896.0 / +29.7 | 174 to 209 / 102 to 128 | 0 | 45 | passed |
| `drn_msg` | large, 80 channels | 35,347 / 38,428 | 5,121 | -0.8 / +41.4 / +648.3 / +61.6 | +588.8 / +4.6 / +858.3 / +18.8 | 214 to 246 / 127 to 153 | 0 | 87 | failed, setup at WC |
| `drn_snap` | large | 13,661 / | | | | | | | not laid out with the present port clock |
| `drn_fsync_small` | small, 20 channels | 24,160 / | | | | | | | failed in floorplanning (power grid of its RAM macros) |
| `drn_ldpc_table` | default, as in `drn_ldpc` | 18,581 / 21,351 | 3,578 | +3.2 / +58.0 / +594.0 / +51.9 | +304.2 / -11.0 / +860.3 / +13.3 | 200 to 234 / 116 to 138 | 0 | 33 | failed, hold at BC |

Every figure of a passing block comes from `syn/run_pnr.sh` on the RTL and
scripts of this landing (one comment of `drn_fe_notch` aside), with `NUM_CORES=2`, three blocks at a time beside
a synthesis, another layout and test runs on this 8-core machine. The run
time is the sum of the flow's steps.
`make pnr` runs the same script on the blocks one after another and has
not been run as one command. The `drn_ldpc_table` row comes from
`syn/run_pnr.sh` with `NUM_CORES=3` on the same RTL, with flow scripts that
differ from these only in comments. The `drn_msg` row comes from `syn/run_pnr.sh` with
`NUM_CORES=2` on the RTL and scripts of this landing. The cell
count after layout includes the tap cells, the clock tree and the repair
buffers, and the area is that of the standard cells. The tree column gives
the earliest and latest clock arrival at the register clock pins of the
final layout (`report_clock_latency`), which is the span that the port
delays refer to. `doc/known_issues.rst` gives the state of the other units.

The units past 40,000 cells divide as follows. A figure is the cell count
after the synthesis step of `syn/run_pnr.sh` (the flow's `synth` target
alone) unless the row says otherwise, and it counts a module with its
submodules.

| Unit | Cells | Blocks for layout |
|---|---|---|
| `drn_fe` | 41,845 | `drn_fe_notch` with its four multipliers (17,207), `drn_fe_blank` (7,278), `drn_fe_stats` (7,110), `drn_fe_snap` (5,151) and the rest of `drn_fe` (5,099). Every front end is built alike, so the configuration struct cannot make it smaller. |
| `drn_host` | 50,515 | `drn_host_msg_ring` (23,148), the measurement ring `drn_host_meas_ring` (14,162), `drn_host_axi` (6,588), `drn_host_regs` (4,487) and `drn_host_apb` (1,776). The entry FIFOs are sized in `drn_host_pkg`, not by the configuration struct. |
| `drn_trk` | 101,978 (large), 81,692 (20 channels) | At 20 channels `drn_trk_loop` with its submodules is 49,183 cells, so it goes in two blocks, its own logic with the lock detector and soft multiplier (26,321) and `drn_trk_ops` with the CORDIC and its multiplier (22,862). |
| `drn_ldpc` | 323,009 (`syn/run_synth.sh`) | Every module is under 40,000 cells. Blocks: the six `drn_ldpc_combine` of the check node (14,516 each), `drn_ldpc_decide` with its two `drn_ldpc_expand` (30,674), the three other `drn_ldpc_expand` (9,007 each), `drn_ldpc_table` (18,489), in each selector `drn_ldpc_rank` (9,270 and 9,382), the thirteen `drn_ldpc_radix` steps (35,315 and 33,394 together) and the rest of `drn_ldpc_select` (12,403 and 12,273), the rest of `drn_ldpc_check` (9,968), the rest of `drn_ldpc_core` (28,440), and `drn_ldpc` with `drn_ldpc_queue` (7,509). Module figures from `syn/run_synth.sh <folder> drn_ldpc`, each without its submodules. The selector blocks and the three remainders have no thin top yet. |
| `drn_acq` | 521,266 | At 64 lanes and 10 channels (`make synth-gate`) its distinct modules still add up to more than 113,000 cells, mostly `drn_acq_regs` (38,320), `drn_acq_lanes` (26,206) and `drn_acq_ncoh` (20,355). |
| `drn_corr` | 980,923 (former engine) | Each engine is laid out as its blocks, measured with `make synth-engine` on the present engine: `drn_corr_accum` (24,902, 6 register-file macros), `drn_corr_mbox` (17,067), `drn_corr_nco` with `drn_cgen` (14,641, 8 macros), `drn_corr_meas` (1,202, 5 macros) and the rest of the engine (2,722). None has a thin top or a layout yet. |

`drn_fsync` (37,424 cells in the large build) is under 40,000 cells. Its
small-build top `drn_fsync_small` (20 channels) has 24,160 cells and 48
RAM macros.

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

## Builds

| Build | Top | Inputs | Channels | Acquisition lanes |
|---|---|---|---|---|
| large | `drn_top_large` | 3 | 80 | 1,024 |
| small | `drn_top_small` | 1 | 20 | 256 |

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
OpenROAD flow (for `make pnr`), with Python 3, NumPy, SciPy and galois for the
table generators.

```
make lint elab test
```

This is the command CI runs. `make coverage`, `make formal` and `make mutants`
run the longer checks, and `make synth` and `make pnr` run the reference flow.

# Opunake-TMR

Opunake-TMR is a triple-modular-redundant lockstep subsystem for the three
in-order RISC-V cores of an electric power steering controller. It votes the
cores' retire streams and AXI4 traffic 2-of-3, bit by bit, counts and
classifies every disagreement, and requests the safe state on common-cause
faults. The specification is `doc/interface.rst`.

```
             core 0         core 1         core 2
   retire,AXI |  ^   retire,AXI |  ^   retire,AXI |  ^  R, B, readies, irq,
              v  |              v  |              v  |  halt, reset release
        +-----------------+-----------------+------------------------+
        | retire aligner  |   bus voter     |   input distributor    |
        |  + wb voter     | AW W AR IACK    | response buffers,      |
        |                 |                 | per-core delay lines   |
        +--------+--------+--------+--------+-----------^------------+
                 |                 |                    |
        +--------v------+  +-------v--------+           |
        | shadow state  |  | voted AXI4     |-----------+---- chip AXI4
        | SEC-DED       |  | master         |
        +---------------+  +----------------+
        +---------------+  +----------------+  +----------------------+
        | fault         |->| error signal,  |->| error pair, fault    |
        | classifier    |  | self test      |  | codes, safe state    |
        +---------------+  +----------------+  +----------------------+
        +---------------+
        | APB4 config   |<--- chip APB4
        +---------------+
```

## Features

| Feature | State |
|---|---|
| Two builds from one RTL: large (2 retire lanes, RV64, AXI 40/128, 16 outstanding) and small (1 lane, RV32, AXI 32/64, 4 outstanding) | Built |
| Retire aligner and bitwise writeback voter with window, hang time, run-ahead and no-majority rules | Built |
| Bus voter for AW, W, AR and interrupt acknowledge into one voted AXI4 master | Built |
| Input distributor with 12-entry response buffers and per-core stagger delay lines | Built |
| Shadow architectural state with live and verified copies, SEC-DED on data and flags | Built |
| Fault classifier with 16-bit counters, leaky buckets and common-cause safe state | Built |
| APB4 configuration registers with parity and lock | Built |
| Error pair, fault-code FIFO and voter self test | Built |
| Resynchronization, dual-core rollback with store hold, mode and power manager | Not built |

## Use

The test command is `make ci` (lint, unit and top-level tests, Yosys
elaboration and the mutant run). CI calls it through `.ci/run`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/waivers.vlt` |
| `make test` | Unit testbenches and the top-level testbench, both builds, fixed seeds |
| `make elab` | Yosys `read_slang` of both builds, fails on a latch, logic loop, undriven or multiply driven net |
| `make mutants` | The rows of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test |
| `make formal` | SymbiYosys proofs |
| `make model` | rumur protocol models (outside CI) |

The build is chosen by the file list, `rtl/opk_large.f` or `rtl/opk_small.f`.
The register header for software is `sw/opk_tmr_regs.h`.

Spike is not served by any package registry reachable here, so the program
traces in `dv/tests/cases/traces` were produced by QEMU 10.0.13
(`qemu-system-misc`) and converted to the Spike `--log-commits` format by
`dv/tests/cases/programs/iss2commit.py`.

## Measured results

RESULTS_HERE

## Known issues

KNOWN_HERE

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

Every figure below was measured by the make target named with it, on the
state of this repository. Simulation figures come from the top-level
testbench (`make test`, target `top_tests`), whose reference model predicts
the voted streams.

| Figure | Target | Measured | Requirement |
|---|---|---|---|
| Added latency, retire and AW, W, AR, interrupt acknowledge, S = 2 | `make test` | 4 cycles (S + 2) | at most S + 2 |
| Voted R and B beat to core with offset d, S = 2 | `make test` | 2 + d cycles | at most 2 + d |
| R throughput, back-to-back bursts | `make test` | no stall cycle | one beat per cycle |
| Stagger sweep S = 0 to 3 | `make test` | see `doc/test_plan.rst` | at most S + 2 |
| Setup slack at 2,500 ps, slow corner, before layout, large / small | `make synth` | +173 ps / +582 ps | no negative slack |
| Cells, flops, clock gates, large build | `make synth` | 254,268, 44,738, 618 | |
| Flops behind a clock gate, large / small | `make synth` | 97.3 % / 95.3 % | |
| Single-fault masking of aligner and voter, 8-bit records | `make formal` | bounded proof, depth 12, reduced sizes | proof |
| Protocol models, mode and store hold | `make model` | no error, 453 k and 1.54 M states | no deadlock or violation |

The flop table per unit and the failing timing checks are in
`doc/implementation.rst`. Resynchronization time, rollback time and idle power
are not measured, because the units that they need are not built.

## Known issues

KNOWN_HERE

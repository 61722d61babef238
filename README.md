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
| `make mutant_proofs` | eqy proofs of the table rows that are equivalent (outside CI) |
| `make formal` | SymbiYosys proof of single-fault masking (outside CI for now) |
| `make model` | rumur protocol models, Debian package `rumur` (outside CI) |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 400 MHz, needs `FLOW_HOME` (outside CI) |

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
| Added latency, retire, AW, W, AR and interrupt acknowledge, S = 0, 1, 2, 3 | `make test` | 2, 3, 4, 5 cycles | at most S + 2 |
| Voted R and B beat to the core with offset 2S, S = 0, 1, 2, 3 | `make test` | 2, 4, 6, 8 cycles | at most 2 + 2S |
| R throughput at S = 3, back-to-back line fills | `make test` | no stall cycle | one beat per cycle |
| Voted streams with one faulty core, every injection kind on every core | `make test` | equal to the fault-free trace | equal |
| Unit and top-level test cases, both builds | `make test` | 1,230 passed, 0 failed, 2 known failing | |
| Deliberate test bugs caught | `make mutants`, `make mutant_proofs` | 22 of 30 killed, 2 waived, 3 proved equivalent, 3 known survivors | every survivor tested or proved, at most two waived |
| Full CI run (`make ci`, `JOBS=8`) on 8 cores shared with other jobs | `make ci` | 48 minutes, 5,340 CPU seconds (lint 23, test 2,482, elab 55, mutants 2,781) | 10 minutes aimed |
| Setup slack at 2,500 ps, slow corner, before layout, large / small | `make synth` | +173 ps / +479 ps | no negative slack |
| Hold slack, slow corner, before layout, large / small | `make synth` | +51 ps / +61 ps | no negative slack |
| Cells, flops, clock gates, large build | `make synth` | 254,265, 44,740, 618 | |
| Cells, flops, clock gates, small build | `make synth` | 140,413, 24,465, 572 | |
| Flops behind a clock gate, large / small | `make synth` | 97.3 % / 95.3 % | |
| Single-fault masking of aligner and voter, 8-bit records | `make formal` | bounded proof, depth 12, reduced sizes | proof |
| Protocol models, mode and store hold | `make model` | no error, 453 k and 1.54 M states | no deadlock or violation |

The flop table per unit and the failing timing checks are in
`doc/implementation.rst`. Resynchronization time, rollback time and idle power
are not measured, because the units that they need are not built.

## Known issues

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The failing tests stay in the suite and are listed in
`dv/known_issues.txt` and `dv/tb/known_issues.txt`.

| Item | Kind | Reason |
|---|---|---|
| Resynchronization engine | Not built | A transiently faulty core stays excluded until reset. The resynchronization bound of 3,000 cycles is not measured. |
| Rollback and store-hold buffer | Not built | Dual mode cannot run. The rollback bound of 400 cycles and the store-hold rules are checked only in the protocol models (`make model`). |
| Mode and power manager | Not built | The top level releases the cores once every Q-Channel runs, takes the stagger at that release and keeps QREQn high. MODE accepts only TMR in effect. |
| Idle power below 10 % of full-rate TMR | Not measured | Needs the power flow on simulation activity, not set up yet. |
| `fcu_overflow_large_s1`, `fcu_overflow_small_s1` | Failing test | At most four fault codes reach the FIFO before the safe state while resynchronization is missing, so the FIFO cannot be overflowed from the ports. |
| Aligner and bus-voter slot storage in flops | Missed rule | The retire aligner keeps 21,120 bits of copies in flops (large build) and the W, AW and AR slots of the bus voter 9,280 and 4,416 bits each, above the 4,096-bit threshold for a RAM macro, because each slot array is read at two places every cycle (`make synth`). |
| Reset recovery and removal before layout | Not checked | `make synth` times data pins only before placement, because `rst_ni` reaches every asynchronous reset pin as one unbuffered net until layout builds its tree. Layout was not run, so recovery and removal are unchecked. Hold is met against a minimum input delay equal to the clock-to-Q of the launching flop, at the slow corner only. |
| Proof of single-fault masking | Reduced | `make formal` is a bounded proof of depth 12 on an 8-deep ring with a 4-cycle window and stagger 0 or 1, TMR only. It does not reach the run-ahead case. |
| Slang conversion warnings | Waived | `make lint` runs slang with `-Wextra` but not `-Wconversion`, whose sign-conversion findings are integer loop indices. |
| Mutants M20, M21, M26 | Surviving | Of the 30 deliberate test bugs in `dv/mutants/mutants.tsv`, M22, M23 and M31 are proved equivalent by eqy on both builds (`make mutant_proofs`) and M09 and M11 are waived. M20 is not equivalent: it changes the lane that a COMMON_CAUSE code names when one core is charged on a lower lane and two cores on a higher lane in the same cycle, which no test raises. M21 is proved on the large build only, and M26 changes the self-test walk order, which the ports do not show. The rule that every survivor is tested or proved is unmet for these three. |
| CI run time | Not shown | `.ci/run` took 17.5 minutes on 8 cores before the mutant copies reused the objects of `make test`. The last `make ci` needed 5,340 CPU seconds, which is 11 minutes on 8 cores even when they are fully used, and it ran 48 minutes on a machine shared with other jobs. The longest mutant rows are the four of the bus voter, about 490 s each, because its unit testbench builds and runs both builds in turn. |
| Fault-code details | Open | Seen in top-level runs and not yet explained or checked: in one `single_skip_irq_c2` run a VALUE code on RET1 came without a COUNTER[2][1] increment, TRANSIENT codes carry a non-zero first_bit where section 6.4 gives 0, and a LATE code on a response arrives in the same cycle whichever core is slow. |
| Self-test walk order | Not observable | The order in which the self test walks bits and cores is not visible at the ports, so no top-level test checks that every bit and core position is reached. |

# Opunake-TMR

Opunake-TMR is a triple-modular-redundant lockstep and rollback subsystem for
the three in-order RISC-V cores of an electric power steering controller. It
votes the cores' retire streams and AXI4 traffic 2-of-3, bit by bit, counts and
classifies every disagreement, resynchronizes a transiently faulty core by
copying the voted architectural state into all three cores, and requests the
safe state on common-cause faults. A dual-core mode with epoch checkpoints, a
store-hold buffer and rollback lets the third core be powered off through its
Q-Channel. The specification is `doc/interface.rst`.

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
        +---------------+  +----------------+  +----------------------+
        | APB4 config   |  | mode and power |->| sequence engine:     |
        +---------------+  | manager,       |  | halt, copy, release  |
              ^            | Q-Channels     |  +----------------------+
         chip APB4         +----------------+  +----------------------+
                                               | rollback unit: store |
                                               | hold, read merge,    |
                                               | epochs (between the  |
                                               | bus voter and master)|
                                               +----------------------+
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
| Sequence engine: resynchronization by state copy, with halt, drain, reset, invalidate, copy and release | Built, tested at the top level |
| Mode and power manager with one Q-Channel controller per core, dual-mode entry and rejoin | Built, tested at the top level (known issues list the failing cases) |
| Rollback unit: 32-entry store-hold buffer, read merge, device-read bracket, epoch closes | Built, tested at the top level (known issues list the failing cases) |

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
| `make formal` | SymbiYosys proofs of the store-hold buffer, read merge, absent classifier lane and single-fault masking, two jobs at a time in `make ci` |
| `make model` | rumur protocol models, Debian package `rumur` (outside CI) |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 400 MHz, needs `FLOW_HOME` (outside CI) |
| `make power` | OpenSTA `report_power` on gate-level activity of a top-level test, traffic and idle windows, small build (outside CI) |

`make ci` runs `make test` with lint and elab beside it, and then
`make mutants`. The top-level testbench of each build is converted by Verilator
and compiled by its own make call with half of the jobs, largest C++ files first,
while the unit testbenches run on the cores that are left. The top-level run
list starts with its longest groups (dual mode, traces, sequences). A
top-level mutant copy starts from the object folder of `make test` and
recompiles only the files of the changed module, and a unit testbench copy
takes its unchanged objects from the compiler cache. A top-level mutant run
starts with the tests that caught earlier mutants of the same unit and stops
at its first unexpected failure, so the whole list runs only when no test
fails.

The build is chosen by the file list, `rtl/opk_large.f` or `rtl/opk_small.f`.
The register header for software is `sw/opk_tmr_regs.h`.

Spike is not served by any package registry reachable here, so the program
traces in `dv/tests/cases/traces` were produced by QEMU 10.0.13
(`qemu-system-misc`) and converted to the Spike `--log-commits` format by
`dv/tests/cases/programs/iss2commit.py`.

## Measured results

Every figure below was measured by the make target named with it. Simulation
figures come from the top-level testbench (`make test`, target `top_tests`),
whose reference model predicts the voted streams, codes, counters and
buckets.

| Figure | Target | Measured | Requirement |
|---|---|---|---|
| Added latency, retire, AW, W, AR and interrupt acknowledge, TMR, S = 0, 1, 2, 3 | `make test` | 2, 3, 4, 5 cycles | at most S + 2 |
| Voted R and B beat to the core with offset 2S, S = 0, 1, 2, 3 | `make test` | 2, 4, 6, 8 cycles | at most 2 + 2S |
| R throughput at S = 3, back-to-back line fills | `make test` | no stall cycle | one beat per cycle |
| Voted streams with one faulty core, every injection kind on every core, TMR with resynchronization | `make test` | equal to the fault-free trace | equal |
| Resynchronization, transient fault to three cores voting, large build, 16 transactions outstanding at 40 cycles, without / with memory backpressure | `make test` (`seq_measure`, `seq_measure_bp`) | 191 / 233 cycles | at most 3,000 |
| The same, small build (4 outstanding) | `make test` | 138 / 150 cycles | |
| Resynchronization watchdog, a core that never acknowledges | `make test` (`seq_no_ack`) | safe state 3,008 cycles after the charging slot | 3,000 cycles after the fault |
| Added R latency through the rollback unit, TMR and dual mode | `make test` (`unit_rollback`) | 0 cycles | |
| Added latency in dual mode after a permanent fault, pair re-staggered to 0 and S, retire and normal reads, S = 0, 1, 2, 3, both builds | `make test` (`perm_cN_sS`, `dual_retire_latency`, `dual_ar_latency`) | 2, 3, 4, 5 cycles | at most S + 2 |
| Rollback, mismatch to both cores restarted, large build, 40-cycle memory latency, with / without backpressure | `make test` (`rollback_latency`, `rollback_latency_no_bp`) | 212 cycles with 12 reads outstanding at the mismatch / 192 cycles with 12 (both runs fail later on a stimulus gap, see known issues) | at most 400 |
| Rollback, other dual-mode runs (one mismatch per lane, both cores), large build | `make test` (`dual_mismatch_cN_LANE`) | 112 to 116 cycles, no read outstanding | at most 400 |
| Top-level results, both builds, 574 runs | `make test` (`top_tests`) | 2,453 results passed, 0 unexpected failures, 11 listed known failures (`dv/tb/known_issues.txt`); the six unit testbenches pass | |
| Deliberate test bugs caught, 40 rows | `make mutants`, `make mutant_proofs` | 31 killed; M21, M22, M23, M31 and M39 proved equivalent by eqy (M21 and M39 in the last proof runs, the others earlier); M09 and M11 waived; M19 and M20 surviving and listed | every survivor tested or proved, at most two waived |
| CI run (`.ci/run`) on a clean clone with an empty home folder, 8 cores, no other load | `.ci/run` | 1,035 s (17 minutes) for lint, unit and top-level tests, elab and the mutant run | 10 minutes aimed while coverage and formal are outside CI, 30 with them |
| Idle dynamic power against full-rate TMR, small build | `make power` | 38.7 % (0.708 mW against 1.831 mW) | below 10 % |
| Setup slack at 2,500 ps, slow corner, before layout, large / small | `make synth` | +162.6 ps / +389.9 ps | no negative slack |
| Hold slack, slow corner, before layout, large / small | `make synth` | +51.3 ps / +56.8 ps | no negative slack |
| Cells, flops, clock gates, large build | `make synth` | 300,808, 52,260, 727 | |
| Cells, flops, clock gates, small build | `make synth` | 178,084, 30,462, 676 | |
| Cell area, large / small | `make synth` | 40,446 um2 / 23,300 um2 | |
| Flops behind a clock gate, large / small | `make synth` | 97.3 % / 95.3 % | |
| Store-hold buffer: release, program order, word order, free order, snapshot pin, early-response order; drain step bound | `make formal` | full proofs on 4 entries (progress on 2) | proof |
| Read merge: snapshot pin of reads in flight; beats merged from their own read's snapshot | `make formal` | full proof; bounded proof, depth 6 | proof |
| Single-fault masking of aligner and voter, 8-bit records | `make formal` | bounded proof, depth 12, reduced sizes | proof |
| Formal stage wall time, two jobs, machine shared (load about 28 on 8 cores) | `make -j 2 formal` | 19 min 54 s; longest proof 456 s of CPU time | 30 minutes for the whole CI run |
| Protocol models, mode and store hold | `make model` | no error, 321 k and 1.54 M states | no deadlock or violation |

The flop table per unit, the timing checks and the power breakdown are in
`doc/implementation.rst`.

## Known issues

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The failing tests stay in the suite and are listed in
`dv/known_issues.txt` and `dv/tb/known_issues.txt`.

| Item | Kind | Reason |
|---|---|---|
| Rollback bound in the small build | Not measured under load | The small-build rollback-load runs never find a line fill issued with two reads in flight, so they are listed as a stimulus gap. Small-build rollbacks in the other dual-mode runs take 79 to 85 cycles with no read outstanding (`make test`). One large-build seed of each load variant also misses its armed fault. |
| COMMON_CAUSE lane of `same_cycle` | Open | The code names lane W where the model expects RET0. The record and the W beat leave the block in one cycle, but the specification does not say in which cycle each lane's report reaches the classifier, so it is open whether the design or the model is wrong. |
| Device read and a resume-PC difference | Open | A resume-PC difference found at the close that follows an issued device read rolls the epoch back, although the read cannot be replayed. The device-read rule of the specification (section 9.3) suggests the safe state there. Not tested. |
| Dual-mode AW and W latency | By design | Writes in dual mode are held until their epoch closes, so the voted AW and W of a store leave the block up to several hundred cycles after the cores issued them (`make test`, `aw_latency` and `w_latency` of the dual-mode runs). The cores receive their write response once the write is held. |
| Idle power below 10 % of full-rate TMR | Missed target | Idle dynamic power is 38.7 % of full-rate TMR on the small build (`make power`, gate-level activity of `fault_free`, with the sequence units in the netlist). Sequential power takes 85 % of the idle figure, most of it in the bus-voter lane state (`doc/implementation.rst` section 10). The large build was not measured. |
| Aligner and bus-voter slot storage in flops | Missed rule | The retire aligner keeps 21,120 bits of copies in flops (large build) and the W, AW and AR slots of the bus voter 9,280 and 4,416 bits each, above the 4,096-bit threshold for a RAM macro, because each slot array is read at two places every cycle (`make synth`). |
| File length | Missed rule | `rtl/opk_resync.sv` holds about 930 lines, above the split guideline of about 600 lines of logic. |
| Reset recovery and removal before layout | Not checked | `make synth` times data pins only before placement, because `rst_ni` reaches every asynchronous reset pin as one unbuffered net until layout builds its tree. Layout was not run, so recovery and removal are unchecked. Hold is met against a minimum input delay equal to the clock-to-Q of the launching flop, at the slow corner only. |
| Proof of single-fault masking | Reduced | `make formal` is a bounded proof of depth 12 on an 8-deep ring with a 4-cycle window and stagger 0 or 1, TMR only. It does not reach the run-ahead case. |
| Formal proofs of the rollback unit | Reduced | The read-merge data check is bounded (depth 6) and checks that bytes come from the read's own snapshot, not that each is the newest entry's. The drain step bound is proved on 2 entries. The bus voter lanes have no proof (test plan, section 9). |
| Slang conversion warnings | Waived | `make lint` runs slang with `-Wextra` but not `-Wconversion`, whose sign-conversion findings are integer loop indices. |
| Mutants M19, M20 | Surviving | Deliberate test bugs of `dv/mutants/mutants.tsv`. M19 and M20 are not equivalent: M19 drops the COMMON_CAUSE of a second core charged in the same cycle on another lane or while one core is out, and M20 names the lower lane when a higher lane charged two cores in the same classifier cycle. No top-level test raises either cycle (`common_lane`, `common_lane_low`, `same_cycle` and the sequence tests pass on both mutants). M21, M22, M23, M31 and M39 are proved equivalent by eqy (`make mutant_proofs`), and M09 and M11 are waived. |
| Safe state after an uncorrectable shadow-state error | Failing test | In `ecc_uncorr` with seed 4 (large build), two new voted ARs leave the block 2 and 3 cycles after `safe_state_o` rises, where the safe state stops new voted transactions. Seed 4 is outside the CI run list; it is listed in `dv/tb/known_issues.txt` and was not traced. |
| Repeated SELF_TEST codes | Open | With the self-test compare of a lane forced to miss, the block reports four SELF_TEST codes, three after the safe state, because the walk keeps testing the lane. The specification does not bound the number of misses reported. |
| Epoch close without a watchdog | Open | The specification gives watchdogs for resynchronization, dual entry, rejoin and rollback, none for start and close, so a close that never passes would not reach the safe state. |
| Place and route | Not run | `make pnr` is not set up. |
| CI run time | Missed aim | A clean-clone `.ci/run` takes 17 minutes on 8 cores (33 minutes with other jobs on the machine), above the 10 minutes aimed while coverage and formal are outside CI. The largest single step is the serial compile of the top-level testbench's test-setup function, which Verilator inlines into one C++ file of several MB. |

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
| Two builds from one RTL: large (2 retire lanes, RV64, AXI 40/128, 16 outstanding) and small (1 lane, RV32, AXI 32/64, 4 outstanding) | Built, tested at the top level |
| Retire aligner and bitwise writeback voter with window, hang time, run-ahead and no-majority rules | Built, tested at the top level |
| Bus voter for AW, W, AR and interrupt acknowledge into one voted AXI4 master | Built, tested at the top level |
| Input distributor with 12-entry response buffers and per-core stagger delay lines | Built, tested at the top level |
| Shadow architectural state with live and verified copies, SEC-DED on data and flags | Built, tested at the top level |
| Fault classifier with 16-bit counters, leaky buckets and common-cause safe state | Built, tested at the top level |
| APB4 configuration registers with parity and lock | Built, tested at the top level |
| Error pair, fault-code FIFO and voter self test | Built, tested at the top level |
| Sequence engine: resynchronization by state copy, with halt, drain, reset, invalidate, copy and release | Built, tested at the top level |
| Mode and power manager with one Q-Channel controller per core, dual-mode entry and rejoin | Built, tested at the top level |
| Rollback unit: 32-entry store-hold buffer, read merge, device-read bracket, epoch closes, close watchdog | Built, tested at the top level, store hold and read merge proved in `make formal` |

## Use

The test command is `make ci` (lint, unit and top-level tests, Yosys
elaboration, formal proofs, coverage and the mutant run). CI calls it through
`.ci/run`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/waivers.vlt`, and a check that every RTL file equals the Verible formatter output with the flags of `rtl/lint/verible.flags` (`make format` writes it back) |
| `make test` | Unit testbenches and the top-level testbench, both builds, fixed seeds |
| `make elab` | Yosys `read_slang` of both builds, fails on a latch, logic loop, undriven or multiply driven net |
| `make coverage` | Line and branch coverage of `rtl/` and the test-plan cover points, from the data that `make test` wrote; exclusions in `dv/coverage/exclusions.tsv` |
| `make mutants` | The rows of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test |
| `make mutant_proofs` | eqy proofs of the table rows that are equivalent (outside CI) |
| `make formal` | SymbiYosys proofs of the store-hold buffer, read merge, absent classifier lane, single-fault masking of the aligner and voter, and single-fault masking of the bus voter |
| `make model` | rumur protocol models, Debian package `rumur` (outside CI) |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 400 MHz, needs `FLOW_HOME` (outside CI) |
| `make pnr` | OpenROAD flow layout of the small build's units one at a time, from one configuration and one SDC, timed at the slow and fast corners, needs `FLOW_HOME` (outside CI) |
| `make pnr_synth` | The flow's synthesis step alone for the same units, with the cell count and longest path of each, failing on a unit above 40,000 cells (outside CI) |
| `make gate_xcheck` | Icarus run of the synthesized builds from an unknown reset, checking that every control output is known (outside CI) |
| `make gate_test` | The port record of an RTL run of the top-level test `fault_free`, replayed on the netlist of each build under Icarus and compared cycle by cycle (outside CI) |
| `make power` | OpenSTA `report_power` at the slow corner on the netlists of `make synth`, with the activity of every cell pin dumped by an Icarus replay of the port record of `full_rate` (traffic and idle windows) and `dual_entry` (dual idle window) on the netlist, outputs compared in every cycle, both builds (outside CI) |

`make ci` starts `make formal` at once, beside `make lint`, `make elab` and
`make test`, which run side by side. Once these three have passed, `make
coverage` and `make mutants` run side by side. The test binaries carry
Verilator's line and cover-property counters, so coverage needs no second
build. The top-level testbench of each build is converted by Verilator and
compiled by its own make call with half of the jobs, largest C++ files first,
while the unit testbenches run on the cores that are left. The top-level run
list starts with its longest groups (dual mode, traces, sequences). A top-level
mutant copy starts from the object folder of `make test` and recompiles only
the files of the changed module, and a unit testbench copy takes its unchanged
objects from the compiler cache. A top-level mutant run starts with the tests
that caught earlier mutants of the same unit and stops at its first unexpected
failure, so the whole list runs only when no test fails.

The build is chosen by the file list, `rtl/opk_large.f` or `rtl/opk_small.f`.
The register header for software is `sw/opk_tmr_regs.h`.

The program traces in `dv/tests/cases/traces` were produced by QEMU 10.0.13
(`qemu-system-misc`) and converted to the Spike `--log-commits` format by
`dv/tests/cases/programs/iss2commit.py`.

## Measured results

Every figure below was measured by the make target named with it, in the
clean-clone `.ci/run` of this release on its shipped RTL unless a row says
otherwise. Simulation figures come from the top-level testbench (`make test`,
target `top_tests`), whose reference model predicts the voted streams, codes,
counters and buckets.

| Figure | Target | Measured | Requirement |
|---|---|---|---|
| Added latency, retire, AW, W, AR and interrupt acknowledge, TMR, S = 0, 1, 2, 3 | `make test` | 2, 3, 4, 5 cycles | at most S + 2 |
| Voted R and B beat to the voting cores, S = 0, 1, 2, 3 | `make test` | 2 cycles to the leading core at every S, and 2, 4, 6, 8 cycles to the core with offset 2S (`doc/test_plan.rst` section 7) | 2 to the leading core, within S + 2, and 2 + d to a core with offset d through the stagger delay line, so 2 + 2S at the core with offset 2S |
| R throughput at S = 3, back-to-back line fills | `make test` | no stall cycle | one beat per cycle |
| Voted streams with one faulty core, every injection kind on every core, TMR with resynchronization | `make test` | equal to the fault-free trace | equal |
| Resynchronization, transient fault to three cores voting, large build, 16 transactions outstanding at 40 cycles, without / with memory backpressure | `make test` (`seq_measure`, `seq_measure_bp`) | 192 / 215 cycles. Reads and writes outstanding at the charging slot: count checked in the run (at least 16 reads), figure not recorded | at most 3,000 |
| The same, small build (4 outstanding) | `make test` (`seq_measure`, `seq_measure_bp`) | 139 / 132 cycles. Reads and writes outstanding at the charging slot: count checked in the run (at least 4 reads), figure not recorded | at most 3,000 |
| Resynchronization watchdog, a core that never acknowledges, fault at the core ports to `safe_state_o`, S = 2, 0, 3, HANG_TIME 256 | `make test` (`seq_no_ack`, `seq_no_ack_s0`, `seq_no_ack_s3`) | 2,729, 2,730, 2,736 cycles | at most 3,000 |
| The same after a lone AR at the core port (the hang time is subtracted from the count, specification section 8), S = 0 and 3 | `make test` (`seq_pc1b_s0`, `seq_pc1b_s3`) | 2,986 cycles | at most 3,000 |
| Rollback watchdog, a pair core that never restores, mismatch at the core ports to `safe_state_o`, S = 2, 0, 3 | `make test` (`rollback_watchdog`, `_s0`, `_s3`) | 399, 397, 400 cycles | at most 400 |
| Every resynchronization and rollback of every top-level run ends or raises the safe state within its bound, counted from the fault at the core ports | `make test` (results `NAME_recovery`) | checked in every run, largest without the watchdog 382 cycles (resynchronization) and 268 cycles (rollback), runs and exceptions in `doc/test_plan.rst` section 6 | 3,000 / 400 |
| Added R latency through the rollback unit, TMR and dual mode | `make test` (`unit_rollback`) | 0 cycles | |
| Added latency in dual mode after a permanent fault, pair re-staggered to 0 and S, retire and normal reads, S = 0, 1, 2, 3, both builds | `make test` (`perm_cN_sS`, `dual_retire_latency`, `dual_ar_latency`) | 2, 3, 4, 5 cycles | at most S + 2 |
| R beat and interrupt to the pair after a permanent fault, leading / trailing core, S = 0 to 3 | `make test` (`perm_cN_sS`) | R 2 / 2 + S, interrupt 0 / S cycles | |
| Rollback, mismatch to both cores restarted, 40-cycle memory latency, S = 3, worst of three rollbacks per run and seeds 1 and 2, with / without backpressure, large build | `make test` (`rollback_latency`, `rollback_latency_no_bp`) | 231 cycles (12 reads outstanding at the mismatch) / 203 cycles (15) | at most 400 |
| The same, small build | `make test` (`rollback_latency`, `rollback_latency_no_bp`) | 190 cycles (4 reads outstanding) / 179 cycles (4) | at most 400 |
| Longest epoch counted at the core ports, full retire rate, S = 3, large / small | `make test` (`rollback_latency`) | 232 / 236 retires | at most EPOCH_LEN (256) |
| Dual-mode throughput on the steering-loop trace, 40-cycle memory, S = 2, large / small | `make test` (`throughput_tmr_steering`, `throughput_dual_steering`) | dual mode keeps 74 % / 75 % of the TMR retire rate at 41.7 / 44.8 epochs per 1,000 retires (rates and closes by trigger in `doc/test_plan.rst` section 7) | |
| The same on the store-heavy trace `stress_mem`, 20-cycle memory, replayed to record 1,655 | `make test` (`throughput_tmr_stress_mem`, `throughput_dual_stress_mem`) | dual mode keeps 93 % / 98 % of the TMR retire rate at 47.3 / 37.9 epochs per 1,000 retires (`doc/test_plan.rst` section 7) | |
| Rollback with the mismatch in a rejoin's Q-Channel phase, power controller answering after 2,500 cycles, large / small | `make test` (`mode_rollback_exit`, `pc8b`) | 113 to 163 / 80 to 83 cycles; the rejoin completes 2,597 to 2,765 cycles after its request | at most 400 |
| Interrupt acknowledges through a rejoin under an interrupt storm, handlers of one MRET, memory latency 80 to 100 cycles, S = 0 / 3, both builds | `make test` (`dual_iack_rejoin_storm_s0`, `_s3`) | 481 acknowledges on the chip for 481 interrupts of the verified stream; the pair raised 27 / 29 acknowledges from the MODE write to its halt, and at most 27 / 29 were held | one per interrupt, no queue overflow |
| Normal reads over held writes with up to 8 such reads in flight, memory latency 39, S = 0 / 3, large / small build | `make test` (`dual_fill_latency_deep_s0`, `_s3`) | 2 / 5 cycles on both builds, from the leading core's handshake to the voted master | at most S + 2 |
| Normal reads over held writes with the voted reads at the outstanding limit (16 large, 4 small), memory latency 9 (S = 1) and 39 (S = 3), both builds | `make test` (`dual_fill_limit_s1`, `_s3`, `dual_fill_limit_words_s1`, `_s3`) | worst 3 / 5 cycles from the leading core's handshake, or from the last cycle the limit held the read; 16 / 4 reads in flight, the limit reached 128 and 152 times on the large build | at most S + 2 |
| The same at the rollback unit, a read shown in every cycle below the limit, memory latency 1 to 40 | `make test` (`unit_rollback`, case `merge_full_limit`) | every read on the master in the cycle it was shown, 16 / 4 reads with snapshots in flight, every beat equal to the sequential reference | no added cycle |
| Test results, unit testbenches and 951 top-level runs, both builds | `make test` | 11,273 results passed (6,969 of them top-level), 0 unexpected failures; 22 failing top-level results listed as known, the walk-period results of the self-test runs | |
| Line and branch coverage of `rtl/`, both builds, after 7 written exclusions | `make coverage` | 99.2 % of lines, 99.3 % of branch arms; 121 of 122 test-plan cover points hit, 1 listed as a known miss | 90 %, every cover point |
| Deliberate test bugs caught, 39 rows | `make mutants`, `make mutant_proofs` | In the clean-clone `.ci/run` of this release 33 of the 34 rows run in CI were killed and M09 survived as waived (its line is a parameter guard that elaborates to the same logic in every shipped build). The 5 rows M21, M22, M23, M31 and M39 are eqy proof rows, run by `make mutant_proofs` outside CI, and all 5 were proved equivalent by eqy on both builds of this release (548 s with a layout run beside it) | every survivor tested or proved, at most two waived |
| CI run (`.ci/run`) on a clean clone with an empty home folder, 8 cores | `.ci/run` | passed in two runs of this release with no other job beside it, in 1,806 s and 1,869 s (30 and 31 minutes): lint, elaboration and the tests in the first 22 minutes, with the formal proofs beside them, then coverage and the mutant runs side by side. A clean-clone run of the same RTL and tests beside a layout run on the same 8 cores passed in 2,800 s. The time on fewer cores was not measured | 30 minutes |
| Store-hold buffer: release, program order, word order, free order, snapshot pin, early-response order, writes in flight within the outstanding limit, no new write shown in the safe state; drain step bound below the limit | `make formal` (`formal_store_hold_safety`, `formal_store_hold_progress`) | full proofs (`abc pdr`, every depth) on 4 entries, the smallest size with a write behind two older open writes, 321 s of wall time in the quiet CI run of this release; progress on 2 entries | proof |
| Read merge: snapshot pin of reads in flight; beats merged from their own read's snapshot; idle with no read in flight. Two harness configurations, 64-bit bus with 2 slots (engine per slot) and 128-bit bus with 4 slots (engine per beat position) | `make formal` (`formal_read_merge_pin`, `_merge`, `_beat_pin`, `_beat_merge`) | full proofs, 10 s and 44 s of solver time; bounded proofs, depth 6 on both, 14 s and 37 s | proof |
| Single-fault masking of aligner and voter, 8-bit records | `make formal` | bounded proof, depth 12, reduced sizes | proof |
| Single-fault masking of the bus voter: voted AW, W, AR and acknowledge streams equal the fault-free stream, every report names only the faulty core, 4-bit records, 8 slots, stagger 1 | `make formal` (`formal_bus_voter`) | bounded proofs, depth 12 (AW, AR), 13 (acknowledge), 10 (AW with W); each of the 18 assertions fails on at least one of 27 planted faults | proof |
| Vote-mask entry of the bus voter: a returning core finds no slot open and no copy held on any lane | `make formal` (`formal_bus_voter_mask`, `formal_bus_voter_cover_mask`) | bounded proof, depth 16 (`doc/test_plan.rst` section 11.8) | proof |
| Classifier with the absent lane of the small build: counters of RET1 stay zero from reset | `make formal` | full proof (k-induction) | proof |
| Protocol models, mode and store hold | `make model` | no error, 321 k and 1.54 M states | no deadlock or violation |

### Sign-off figures

The figures below name the RTL revision on which they were measured. The RTL
of revision ff391b4 is the shipped RTL. Of the units laid out on c4badd0 and
b867eee, only the read merge changed since, and it was laid out again on
ff391b4.

| Figure | Target | RTL revision | Measured | Requirement |
|---|---|---|---|---|
| Setup slack at 2,500 ps, slow corner, before layout, small / large build | `make synth` | ff391b4 | +283.5 ps (from the head pointer of the store-hold buffer to a clock-gate enable of the sequence engine, 50 cells) / +101.8 ps (from the mode flag of the mode and power manager through the vote mask into the delay offset of the aligner, 50 cells) | no negative slack |
| Hold slack, slow corner, before layout, small / large build | `make synth` | ff391b4 | +56.8 ps / +51.3 ps | no negative slack |
| Cells, flops, clock gates, small build | `make synth` | ff391b4 | 202,194, 31,718, 928 (99.8 % of flops behind a clock gate, 56 ungated, each with its reason in `doc/implementation.rst` section 10.2) | |
| Cells, flops, clock gates, large build | `make synth` | ff391b4 | 352,692, 61,045, 1,003 (99.9 % of flops behind a clock gate; the read merge has 64,747 cells and 10,152 flops of them) | |
| Cell area, small / large build | `make synth` | ff391b4 | 26,139 / 47,471 um2 | |
| Control outputs known after an Icarus run of the netlist from an unknown reset, small / large build | `make gate_xcheck` | ff391b4 | passed on both builds | every control output known |
| Gate-level test: port record of the RTL run of `fault_free` replayed on the netlist, every output compared in every cycle after reset, flops and macro words starting at random values, small / large build | `make gate_test` | ff391b4 | 3,461 / 3,247 cycles, no mismatch | every check passes |
| Idle dynamic power against full-rate TMR, activity from a gate-level replay of the top-level test on the netlist, small build | `make power` | ff391b4 | 1.73 % (0.0654 mW idle against 3.7840 mW at full rate), dual mode with core 2 powered off 0.085 mW, 1.06 clock gates open per idle cycle | below 10 % |
| The same, large build | `make power` | ff391b4 | 0.46 % (0.0782 mW idle against 16.831 mW at full rate), dual mode with core 2 powered off 0.099 mW, 1.06 clock gates open per idle cycle | below 10 % |
| Layout units after the flow's synthesis, small build | `make pnr_synth` | ff391b4 and earlier | The read merge, the largest unit, has 37,951 cells and a longest path of 28 cells on ff391b4. On earlier revisions, not repeated on this release, the bus voter runs as its four lanes (largest, the W lane, 34,926 cells with the hang stamps) and the logic between them, and the retire aligner runs at 8 slots (21,692 cells), whose longest path of 25 cells is 2 short of the 27 of the shipped 16 slots (`doc/implementation.rst` section 11.2) | at most 40,000 cells per unit, logic depth of the shipped build |
| Routed units of the recent mends, small build, every net routed, 0 DRC violations, slow / fast corner setup and hold slack | `make pnr` | ff391b4, c4badd0, b867eee | read merge (42,525 cells, setup repair margin 30 ps) +21.1 / +27.3 and +500.0 / +20.9 ps on ff391b4; store-hold buffer (23,434 cells) +296.2 / +40.1 and +841.8 / +19.5 ps, rest of the rollback unit (2,648 cells) +358.5 / +27.3 and +678.6 / +20.9 ps, sequence engine (2,328 cells) +662.9 / +10.4 and +846.1 / +14.0 ps, input distributor (12,307 cells) +180.7 / +30.8 and +622.6 / +20.6 ps, all on c4badd0; mode and power manager (1,430 cells) +600.5 / +17.2 and +817.8 / +22.2 ps and classifier (9,531 cells) +171.0 / +31.0 and +819.1 / +21.6 ps on b867eee | no negative slack |
| Other routed units of the small build | `make pnr` | earlier | routed with no negative slack (worst setup +0.8 ps at the W lane); the four bus lanes before their hang stamps and the error signaling before its own safe-state flop for the vote mask (`doc/implementation.rst` section 11.4) | no negative slack |


The flop table per unit, the timing checks and the power breakdown are in
`doc/implementation.rst`.

## Known issues

Each line names a missed target, a reduced check or a limit, with its reason.
A failing test stays in the suite and is listed in `dv/known_issues.txt` or
`dv/tb/known_issues.txt`. The first is empty, and the second lists the
walk-period results of the self-test runs.

| Item | Kind | Reason |
|---|---|---|
| Dual-mode AW and W latency | By design | Writes in dual mode are held until their epoch closes, so the voted AW and W of a store leave the block up to several hundred cycles after the cores issued them (`make test`, `aw_latency` and `w_latency` of the dual-mode runs). The cores receive their write response once the write is held. |
| Power from zero-delay activity | Reduced | `make power` takes its activity from a zero-delay Icarus replay on netlists before layout, so glitches, wire capacitance and the clock tree are not counted, and the register-file macro power comes from the platform's power tables, which were not checked against another source. Both builds were measured on the shipped RTL. The per-unit power tables of `doc/implementation.rst` sections 10.1 to 10.6 are of earlier netlists. |
| Flops clocked in idle cycles | Accepted exception | In the idle window of the small build 56 flops have no clock gate and 90 clock gates take the free-running clock, each group with its reason, such as the Q-Channel synchronizer, which must sample every cycle (`make gate_count`, `doc/implementation.rst` section 10.2). |
| Slot storage in flops | Accepted exception | The retire aligner copies and the W slots of the bus voter (5,952 and 4,672 bits on the small build) and, on the large build, also the AW and AR slots are kept in flops above the 4,096-bit threshold for a RAM macro, because each core's slot ring is read at the decision slot and the close slot in the same cycle while the macro has one read port. The merge overlays of the read merge in the large build (9,216 bits) are kept in flops because the overlay of a read beat is read in the cycle the beat arrives, and the macro gives its data a cycle after the address. The array check of `make synth` lists them by instance with that reason and fails on any other array above 4,096 bits in flops (`doc/implementation.rst` section 5). |
| Reset recovery and removal before layout | Partly checked | `make synth` times data pins only before placement, because `rst_ni` reaches every asynchronous reset pin as one unbuffered net until layout builds its tree. Recovery and removal are checked only in the units routed by `make pnr`. Hold before layout is met against a minimum input delay equal to the clock-to-Q of the launching flop, at the slow corner only. |
| Proof of single-fault masking | Reduced | `make formal` is a bounded proof of depth 12 on an 8-deep ring with a 4-cycle window and stagger 0 or 1, TMR only. It does not reach the run-ahead case. |
| Formal proofs of the rollback unit and bus voter | Reduced | The read-merge data check and the bus-voter proofs are bounded, the drain step bound is proved on 2 entries, and the bus-voter proofs cover only stagger 1 in TMR mode (`make formal`, `doc/test_plan.rst` sections 9 and 11.8). |
| Clock gates in the formal proofs | Reduced | The proofs of `make formal` read `opk_clock_gate` with `FORMAL` defined, where it passes the clock on, because the solvers take one global clock. The group and leaf gate enables of the voters and the store-hold buffer are therefore checked by the simulation assertions of each unit (a write only with its group gate open), not by the proofs. |
| Slang conversion warnings | Waived | `make lint` runs slang with `-Wextra` but not `-Wconversion`, whose sign-conversion findings are integer loop indices. |
| Test-plan cover points | Not hit | 1 of the 122 cover points of the test plan is never hit, listed with its reason in `dv/coverage/known_misses.txt`: the cycle watchdog, which only a failing run reaches (the mutant runs that end on it count it as a kill). |
| High-water mark of the store-hold buffer | Changed | The epoch closes at 4 held entries of 32, not at the 24 of the architecture plan, because up to 28 stores can still need an entry between the close trigger and the halt (`make test`, `throughput_dual_stress_mem`, `doc/test_plan.rst` section 7). |
| CI run time | Near the aim | `.ci/run` took 1,806 s and 1,869 s on 8 cores with no other job beside it, against the 30-minute aim, and 2,800 s beside a layout run. A machine with fewer cores was not measured. |
| Place and route | Partly run | The read merge, the unit this release changed, was routed on the shipped RTL without violation, with a setup repair margin of 30 ps for its AR-to-hit path. Its layout is of the small build, whose merge logic is unchanged by this release, so the engine per beat position of the large build has no layout. The error signaling was laid out before its own safe-state flop for the vote mask, the retire aligner runs at 8 slots instead of 16, the four bus lanes are of the RTL before their hang stamps, the large build has no layout and paths between units are timed only by `make synth` (`make pnr`, `doc/implementation.rst` sections 11.4 and 11.6). |
| Counter and bucket prediction | Partly exact | Every top-level test compares every COUNTER, BUCKET0 to BUCKET2 and PAIR_BUCKET with the model at its end (`make test`, results `NAME_counters`). Where the first charged lane of a TMR fault or of a dual_kind mismatch depends on timing, the model gives the set of lanes, and the number of lanes charged in the first charge cycle comes from the copies seen at the core ports by the report timing of specification section 5.5. That timing does not model a bus decision held back by the outstanding limit or by a full voted output, so the lane count of such a run can be wrong where that happens. Every faulty top-level run but `bucket_leak` sets LEAK_PERIOD to 65535. `bucket_leak` (`make test`) reads BUCKET1 through the drains of two transient faults at a leak period of 64 and checks that the second fault stays transient. It passed on both builds. |
| Self-test walk period | Known issue | The specification (section 11) gives neither the delay from a self test to the report that moves the walk nor a bound on how long a test waits for an idle cycle under traffic. The testbench takes the idle step as SELF_TEST_RATE + 2 cycles. The bus lanes take SELF_TEST_RATE + 3 cycles with no traffic, and every lane waits longer under traffic, so 22 `NAME_period` results of the self-test runs fail and are listed in `dv/tb/known_issues.txt` (`make test`, `doc/test_plan.rst` section 4.3). Every stuck lane was still reported within one walk period. |
| Top-level reach of two dual-mode cases | Reduced | `safe_dual_held_ar_s0` and `_s3` let the core models issue a normal load right behind a device load and reach a normal read waiting behind an open device-read bracket when the safe state rises. They pass on both builds and failed on the large build of the design before its mend, where the read was presented 26 cycles after the rise. `safe_dual_ack_bracket_s0` fails on both builds of the design before the mend of the held acknowledges in the safe state and passes after it, but `_s3` reaches its case and passes on that design too. `dual_iack_retake` also passes on the small build of the design before its mend, so the drop of acknowledges that arrive after the discard is shown by the rollback unit case `ack_discard`, while `dual_iack_storm` shows the queue overflow at the top level (`make test`). |
| Snapshot pin in the cycle of a read's acceptance | Relies on the core contract | The read merge pins the entries of a read's snapshot from the cycle after its acceptance on the voted master. An entry freed in the cycle of the acceptance could take a new write in the next cycle, and the later beats of the read would then merge that write. This needs a write that follows a read before the read returns, which rule 3 of specification section 4 excludes. The finding came from reading the RTL, has no test, and the formal harness of the read merge assumes that rule. |
| Vote-mask entry with a slot open | Reduced | A core may return to the vote mask only while no aligner or bus-lane slot is open and no copy is held. The lanes assert this at every entry and it held in every run, but that the mode and power manager and the sequence engine keep the rule is checked only by simulation and by a bounded proof of the lanes (`make test`, `make formal`, `doc/test_plan.rst` section 11.8). |

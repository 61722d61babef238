===============================
Opunake-TMR Top-Level Test Plan
===============================

1. Testbench
============

The top-level testbench (``dv/tb/opk_tb_top.sv``) instantiates ``opk_tmr_top``
of one build with three core models, a plant on the voted master, a
Q-Channel power controller model per core, a fault collection unit model and
an APB4 master. Each build is compiled once by Verilator and every test is a
run of that binary with ``+test=NAME +seed=N``. Every run starts from random
initial state (``+verilator+rand+reset+2``) with assertions on. The make
target ``top_tests`` builds both builds and runs the whole list.

The parts of the testbench are listed below.

=====================  =================================================================
Part                   Function
=====================  =================================================================
Program                List of operations: retire records, loads, stores, line fills,
                       stalls, interrupt points and the test end
Random generator       Seeded instruction stream with dual retire, CSR writes, traps,
                       loads, stores, line fills, device accesses and timer interrupts
Trace loader           Reads the commit-log traces of the test programs into a program
Core engine            One class instance per core; replays the program on the core's
                       own timeline and obeys the core contract
Plant                  AXI memory with 40-cycle latency, backpressure, response reorder
                       across IDs, torque sensor, gate driver, test end and timer
Reference model        Predicts the voted retire, AW, W, AR and acknowledge streams and
                       the classifier decisions from the program and the fault commands
Scoreboards            Compare the monitor port and the voted master with the model
Watchdog               Fails a run that does not end within its cycle budget
=====================  =================================================================

2. Stimulus
===========

The three cores run the same program, so fault-free cores are identical. A
core engine sees only what the block delivers to it, and its response readies
follow a random sequence seeded alike in every core and stepped on the core's
own timeline. A core retires at most one group per cycle, two lanes in the
large build. Stores issue one single-beat write within one aligned XLEN/8-byte
word, device reads wait until every older write is accepted, and line fills
are bursts of 64 bytes with up to the build's outstanding limit in flight.
Interrupts are taken at fixed points of the program while the timer request is
high, so every core takes them at the same instruction.

The plant map is given below.

=====================  ===========================  ===============================
Region                 Address                      Behaviour
=====================  ===========================  ===============================
RAM                    0x8000_0000, 256 KiB         Initial contents from an address
                                                    hash, or preloaded from a trace
Torque sensor          0x1000_0000, read            Sample sequence of the trace
                                                    generator
Gate driver            0x1000_0008, write           Write is recorded, read returns
                                                    the last write
Test end               0x1000_0010, write           Value 0 ends the test
Timer compare          0x1000_0018, write           ``irq_i[0]`` rises after the
                                                    written number of cycles and
                                                    falls on the voted acknowledge
=====================  ===========================  ===============================

A core engine injects the faults of the following table on command.

==================  ==============================================================
Fault               Effect on the commanded core
==================  ==============================================================
flip_wb             One bit of a retired register value flips
corrupt_reg         One register bit flips and surfaces at its next use, in a value,
                    a store's data or an address
wrong_aw, wrong_ar  One address bit of a write or read request flips
flip_w              One data bit of a write beat flips
hang                The core stops retiring and issuing
late                The core retires 20 cycles late and then continues
run_ahead           The core skips a 60-cycle stall and runs ahead
skip_irq            The core does not take an interrupt that the others take
lone_ar, lone_ret   The core sends a spurious read request or retire record during
                    a stall longer than the hang time
==================  ==============================================================

3. Checks
=========

Every record on the monitor port must equal the next record of the fault-free
stream, on the same lane, and every voted AW, W, AR and acknowledge must equal
the next one of its stream. With at most one faulty core the streams must be
complete and exact. With two faulty cores the model names the slot that must
not be forwarded, and the streams must be exact up to it. The voted master must
hold valid and payload while its ready is low. During reset every ready and
valid output must be low, the cores must be held in reset and the safe state
must be low. The safe state must be requested exactly when the model predicts
common cause and must stay asserted.

Fault codes are checked in a second result of each run (``NAME_codes``). A
fault-free run must produce no code. In a single-fault run the first
disagreement code (VALUE, LATE, AHEAD, LONE or NO_MAJORITY) must name the
faulty core with the kind and lane of the table below, a TRANSIENT decision
must name the same core, and no code may name another core, a permanent
decision or a common cause. A run with two faulty cores must produce
COMMON_CAUSE or NO_MAJORITY. The order of decision and disagreement codes is
not checked. The expected first disagreement of each fault is listed below.

==================  ==================  ======================================
Fault               First code kind     Lane
==================  ==================  ======================================
flip_wb             VALUE               RET0 or RET1 of the record, and the
                                        bit of the value field
wrong_aw, wrong_ar  VALUE               AW or AR, and the address bit
flip_w              VALUE               W, and the data bit
hang, late          LATE                Any lane
run_ahead           AHEAD               RET0 or RET1
corrupt_reg         VALUE, LATE or      Any lane
                    AHEAD
skip_irq            VALUE, LATE or      Any lane
                    AHEAD
lone_ar, lone_ret   LONE                AR or RET0
==================  ==================  ======================================

4. Tests
========

Each test runs on both builds. The tests are listed below.

=====================  ==================================================================
Test                   Purpose
=====================  ==================================================================
fault_free             Full-rate dual retire with loads, stores, fills, CSR writes,
                       traps and timer interrupts, no fault
latency                As fault_free with a burst of line fills; asserts the latency
                       bounds and one R beat per cycle
backpressure           Random ready and valid gaps on every voted channel, core
                       response readies and the fault-code stream
rready_hold            All three cores hold RREADY low for 10 cycles in every 97;
                       no core may be charged
reset_mid              Block and plant reset in mid-traffic, then the program again
                       with a read and a write in the first cycles after release
reset_ready            Voted RREADY and BREADY must be high in the first cycle after
                       reset
reset_stale            A read beat of an abandoned transaction is presented in the
                       first cycle after a block reset; it must be accepted and
                       never reach a core
first_access           A read and a write as the first operations after reset
single_KIND_cN         One fault of each kind of section 2 on each core; masked,
                       no safe state
double_word            Cores 0 and 1 flip different bits of one record; voted value
                       correct, safe state
split_ret              Core 0 hangs, later cores 1 and 2 differ on a record; that
                       record is never forwarded, safe state
split_aw               Core 2 is excluded, later cores 0 and 1 differ on a write
                       address; that write never reaches the voted master, safe state
random_fault           One random fault kind on a random core at a random point
trace_NAME             Replay of each commit-log trace of the build; seed 2 runs with
                       the backpressure of that test and a 12-cycle memory latency
=====================  ==================================================================

5. Cover points
===============

Each run prints its cover hits as ``COVER`` lines and ``top_tests`` sums them
over the regression. The covergroups of the testbench sample the same events.
The cover points are listed below.

=========================  ==========================================================
Cover point                Event
=========================  ==========================================================
fault.cN.KIND              Fault KIND commanded on core N (covergroup cg_fault)
code.KIND.laneL            Fault code of KIND on lane L received (cg_code)
retire.laneL               Record forwarded on monitor lane L (cg_retire)
stagger.S                  Run at stagger S (cg_run)
expiry.window              A LATE code, the window expired
expiry.hang                A LONE code, the hang time expired
safe_state.requested       The safe state was requested
reset.mid_traffic          Reset applied in mid-traffic
watchdog.expired           The cycle watchdog ended a run
=========================  ==========================================================

6. Measurements
===============

Each run prints the measured added latency, taken from the leading voting
core, as ``MEASURE`` lines. The latency test fails when a figure exceeds its
bound. The bounds are those of the interface specification, section 3.2: S + 2
from a core retire or AW, W, AR or acknowledge handshake to the voted output, 2
from a voted R or B handshake to the leading core and 2 + d to a core with
offset d, and 2 from ``irq_i`` to the leading core. R throughput is measured
as the number of cycles in which the voted R channel was valid and not ready,
which must be zero in the latency test.

7. Results
==========

The figures below were measured by ``make top_tests`` in the latency test on
both builds, which gave the same figures, at S = 2.

==================================  =========  =========
Path                                Measured   Bound
==================================  =========  =========
Retire lane to monitor port         4          S + 2
Core AW, W or AR to voted master    4          S + 2
Core acknowledge to chip            4          S + 2
``irq_i`` to leading core           0          2
Voted R or B beat to core 0         2          2
Voted R or B beat to core 1 (d 2)   4          2 + d
Voted R or B beat to core 2 (d 4)   6          2 + d
Voted R stall cycles                0          0
==================================  =========  =========

Failing results are listed with their reasons in ``dv/tb/known_issues.txt``.
``top_tests`` reports them as KNOWN and does not fail on them. A failure that
is not listed fails the run.

8. Limits
=========

The stagger is the reset value of the STAGGER register (2). It takes effect
only at a release after resynchronization or rejoin, so runs at stagger 0, 1
and 3 wait for those sequences. The tests take S from one place in the
configuration and are written for any S. Resynchronization, dual mode and
rollback, the configuration registers, the mode and power manager and the
error signaling and self test have no top-level tests yet. The Q-Channel
models stay in run state, the state port of each core model acknowledges
nothing, and the APB master is idle. Counters and buckets are neither
predicted nor read, because they are seen only through the registers. In
reset_mid the plant is reset together with the block, and only reset_stale
keeps a response of the plant across a block reset.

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
Q-Channel model        Power controller of one core; can hold its domain stopped after
                       reset and answer the exit request after a set number of cycles
APB4 master            Register accesses, including one whose setup phase is in the
                       first cycle after reset and one cut by a reset
Register model         Expected read data and PSLVERR of every access, with the lock
Collection unit model  Takes fault codes with random or held-off ready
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

A test that configures the block writes its registers from the first cycle
after reset and reads each value back. Where the setting must hold from the
first release (STAGGER, SELF_TEST_RATE), the Q-Channel models keep every domain
stopped (QACCEPTn low) and answer the exit request of the block only after a
fixed delay, so the cores are released after the write. A run with one fault
sets LEAK_PERIOD to 0xFFFF, so no bucket drains inside the run.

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
flip_pc             One PC bit of a retired record flips
slow_rready         RREADY falls at a 150-cycle stall of the program and stays low
                    for 30 cycles from the first R beat shown, while every core
                    stalls, so the retire stream is unchanged
slow_bready         As slow_rready for BREADY and the B beats of three stores
                    issued before the stall
==================  ==============================================================

3. Checks
=========

Every record on the monitor port must equal the next record of the fault-free
stream, on the same lane, and every voted AW, W, AR and acknowledge must equal
the next one of its stream. With at most one faulty core the streams must be
complete and exact. With two faulty cores the model names the slot that must
not be forwarded, and the streams must be exact up to it. The read stream
follows the L1 of the core models (core contract rule 5). A line fill that the
leading voting core had queued but not handed over when a halt took effect is
taken from its place and expected at the first use of its line after the halt,
because the core keeps every other line. After a restore, which invalidates the
L1, every line filled before the resume point is expected again at its first
use. A missing, extra or changed read still fails the run. The voted master must
hold valid and payload while its ready is low. During reset every ready and
valid output must be low, the cores must be held in reset and the safe state
must be low. The safe state must be requested exactly when the model predicts
common cause and must stay asserted.

A run reports up to eight results. ``NAME`` holds the stream checks above,
``NAME_codes`` the fault codes, ``NAME_signal`` the error pair and the code
handshake, ``NAME_recovery`` the bounds of the recovery sequences (below),
``NAME_counters`` the counter readout, ``NAME_safe`` the safe state,
``NAME_safe_rules`` the safe-state rules of section 3.1 and
``NAME_outstanding`` the outstanding limit of section 3.1. ``NAME_counters``
and ``NAME_safe`` are reported only where the model predicts them,
``NAME_safe_rules`` only in a run that reaches the safe state and
``NAME_outstanding`` in every run with a transfer on the voted master.

Fault codes are checked in ``NAME_codes``. A
fault-free run must produce no code. In a single-fault run the first
disagreement code (VALUE, LATE, AHEAD, LONE or NO_MAJORITY) must name the
faulty core with the kind and lane of the table below, a TRANSIENT decision
must name the same core, and no code may name another core, a permanent
decision or a common cause. A run with two faulty cores must produce
COMMON_CAUSE or NO_MAJORITY. The order of the codes is checked in every run
(section 3.1). The expected first disagreement of each fault is listed below.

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
slow_rready         LATE                AR, bit 0
slow_bready         LATE                AW, bit 0
==================  ==================  ======================================

The error pair must be complementary and toggle every cycle until the first
fault, and it must be held at ``err_p_o`` low and ``err_n_o`` high in reset. Once
both lines are low they must stay low until reset. They may fall only in a run
whose model raises a kind set in SIGNAL_MASK or the safe state, never before the
fault is injected, and no later than the cycle after the first code of a
signaled kind is offered to the collection unit. A code held off by the
collection unit must keep its valid and value. Every run must see ``mode_o`` at
0 while the safe state is low. A COMMON_CAUSE, NO_MAJORITY or OVERFLOW code must
carry core 3, and no run may produce a SELF_TEST code.

In a run with two or more faulty cores every COMMON_CAUSE and NO_MAJORITY code
must name the lane where the common cause is found, as listed below. Where
slots of several lanes are charged in one cycle, the reference model takes the
lowest lane whose report charged two cores or had no majority, or else the
lowest lane charged.

=====================  ===========================================================
Test                   Accepted lane
=====================  ===========================================================
double_word,           RET0 or RET1 of the flipped record, the slot in which both
safe_state,            cores are charged
safe_reset
split_ret              RET0, because a retire slot without majority is reported
                       on RET0 whatever the lane of the record
split_aw               AW, the write address slot without majority
same_cycle             RET0, the lower of two lanes that each charge one core in
                       one cycle
common_lane            W, the lane that charges two cores, above RET0 that
                       charges one in the same cycle
=====================  ===========================================================

In double_word, safe_state, safe_reset, same_cycle and common_lane the faults
fall on one instruction and every slot keeps a majority, so the voted copies are
forwarded exactly. These runs must produce a COMMON_CAUSE code and no NO_MAJORITY or
PERMANENT code. Each disagreement code must be a VALUE code of a faulty core on
the lane of its fault, with the lowest bit in which any copy of that slot
differs. In same_cycle COUNTER[0][W] and COUNTER[1][RET0] must read 1, BUCKET0
and BUCKET1 BUCKET_INC and FAULT_STATUS VALUE and COMMON_CAUSE, with TRANSIENT
allowed. same_cycle and common_lane fail when core 2 does not transfer the
store's retire record and W beat in one cycle, or when the record on the
monitor port and the W beat on the voted master are not first shown in one
cycle. Both paths have the same latency in the fault-free runs, so records
shown together were decided together, and the charges of both lanes reached
the classifier in one cycle.

The counter readout at the end of a run compares every COUNTER of every core
and present lane, BUCKET0 to BUCKET2, FAULT_STATUS, FAULT_LOST and PAIR_BUCKET
with the model. Every top-level run ends with a readout of every COUNTER. The
register tests that leave the rest of the readout out (parity_REG, walk_order,
walk_traffic, walk_miss_iack, ecc_corr, ecc_uncorr, regs_rules and the two
regs_same runs) compare every COUNTER with the model, which expects zero,
because parity, ECC and self-test events charge no counter. The exception is
regs_same_w1c, which keeps the single charge of its fault, whereas the last
round of regs_same_clear writes COUNTER_CLEAR after the charge. The dual-mode
readout is given in section 4.1. The register tests also compare each bucket
with BUCKET_INC times the charges of the model. A faulty core is charged in
one cycle only, because it leaves the vote at its first charge, and each report
of that cycle moves the counter of its lane. Where the first lane depends on
timing (a hung core with a request waiting, or a load or store that differs
first after a register corruption), the model gives the set of lanes that may
be charged, and the testbench finds the cycle of the first charge from the
copies that the cores transferred at their ports, by the report timing of the
interface specification (section 5.5). The counters of the faulty core must
then add up to exactly the number of lanes whose reports fall in that cycle,
only lanes of the model's set may move, and the bucket must equal BUCKET_INC
times that number. The charge of each fault is listed below.

==================  =====================  ==================================
Fault               Counter                FAULT_STATUS
==================  =====================  ==================================
flip_wb             1 on RET0 or RET1 of   VALUE, TRANSIENT
                    the record
wrong_aw, wrong_ar  1 on AW or AR          VALUE, TRANSIENT
flip_w              1 on W                 VALUE, TRANSIENT
run_ahead           1 on RET0              AHEAD, TRANSIENT
lone_ar, lone_ret   1 on AR or RET0        LONE, TRANSIENT
slow_rready         1 on AR                LATE, TRANSIENT
slow_bready         1 on AW                LATE, TRANSIENT
hang, late          1 per lane of the      LATE, TRANSIENT
                    first charge cycle
corrupt_reg,        1 per lane of the      VALUE, LATE or AHEAD, TRANSIENT
skip_irq
==================  =====================  ==================================

In a run that reaches the safe state, ``mode_o`` must read 2 and the error pair
must be low while ``safe_state_o`` is high, and the voted master is held to
the address rule of section 3.1. At the end STATUS
must show mode 2 and the safe bit, every accepted read and write must have
completed at the plant and the voted master must be idle.

Every run also holds each resynchronization and rollback to its bound, counted
from the fault at the core ports. The testbench compares the copies that the
voting cores transfer at their ports, counted from each core's release as the
voter slots are, and takes the fault cycle from the first disagreement of a
core that carries an injected fault. The table below gives the fault cycle of
each disagreement. R and B takes are judged on the cores' own timelines, and
only in TMR mode.

====================================  ============================================
Disagreement                          Fault cycle
====================================  ============================================
Copy differs from two agreeing        Cycle in which the faulty core transfers it
copies, or a pair copy differs
Copy or take missing past the         Cycle in which the other two voting copies
8-cycle window (TMR mode)             arrived
Copy early by more than the window,   Cycle in which the faulty core transfers it
or alone past the window and 2S
(TMR mode)
Pair copy alone (dual mode)           Cycle of the mismatch of the interface
                                      specification, section 5.1: the hang time
                                      plus one cycle after the copy, or the
                                      arrival of the group that puts its core the
                                      slot depth ahead, whichever is earlier
====================================  ============================================

Differing halt acknowledges of the pair are a mismatch in the cycle of the
later one, but only where neither pair core has a copy alone at that point.
The close compares the resume PCs only once every slot before its boundary is
decided (interface specification, section 9.1), so a pair halted at different
records is judged by its copies left alone.

``NAME_recovery`` fails when neither the end nor the rise of ``safe_state_o``
comes within the bound, as the table below gives. A recovery still open at the
end of a run that has not failed otherwise also fails it. A block reset ends a recovery without a verdict,
and a fault that ends in a dual-mode entry is not held to these bounds.

===================  ===============================================  ========
Recovery             End                                              Bound
===================  ===============================================  ========
Resynchronization    Release of the leading core after every core     3,000
(TMR mode)           was reset, or of the other two where the faulty
                     core's domain is out of its run state
Rollback (dual       Release of the second pair core after both were  400
mode)                reset
===================  ===============================================  ========

3.1 Code order and safe-state rules
-----------------------------------

The order of the codes taken by the collection unit model is checked in every
run and reported in ``NAME_codes``. The codes between two block resets form one
sequence. A sequence that holds an OVERFLOW code has lost codes and is skipped,
and a group of codes cut off by a reset or by the end of the run is not judged.
Sequence, ECC and bus-error codes and the codes that the FIFO takes ahead of a
classifier code (OVERFLOW, CFG_PARITY, SELF_TEST) may sit between a decision
and its lane codes. A COMMON_CAUSE code with lane 0 is not judged, because a
sequence and a device-read bracket raise it with lane 0 as well. The rules
follow sections 6.2 to 6.4 and 11 of the interface specification and are listed
below.

==============================  ==================================================
Code                            Rule
==============================  ==================================================
TRANSIENT or PERMANENT of       The next lane code names core m on lane l, and the
core m on lane l                lane codes of m that follow rise in lane order.
                                Where no safe state was requested, a further code
                                of m on the same or a lower lane before its
                                RESYNC_DONE or REJOIN_DONE fails
ROLLBACK on lane l above 0      The next lane code is on lane l
COMMON_CAUSE on lane l above 0  The lane codes that follow rise in lane order up
                                to a code on lane l. No TRANSIENT, PERMANENT or
                                ROLLBACK follows the first such code, except one
                                ROLLBACK right after it (pair bucket at its
                                threshold)
SELF_TEST                       At most one between two resets
==============================  ==================================================

The safe-state rules of sections 10.3 and 11 of the interface specification are
checked in every cycle of every run and reported in ``NAME_safe_rules``. They
are listed below.

* The error pair is low in every cycle in which ``safe_state_o`` is high, and
  ``mode_o`` reads 2 exactly in those cycles.
* In every mode, a voted AW or AR valid after the cycle in which
  ``safe_state_o`` rises must be one that was already high in that cycle and
  has waited for its handshake ever since. Section 10.3 of the interface
  specification stops the decisions from the rise cycle on and excludes only
  an address that the voted master "did not already present in that cycle".
  An address raised in the rise cycle itself comes from a decision in an
  earlier cycle, because a bus slot is decided into an empty or taken voted
  output (section 5.2), so it is allowed and may stay until its handshake.
* No core leaves reset and no resume is sent later than 2S + 1 cycles after
  ``safe_state_o`` rises, taken at S = 3, which is the latest a release pulsed
  before the safe state reaches its last core.
* At the end of the run no core is out of reset and still in its run state,
  because the safe state sends halt to every running core.
* ``irq_ack_valid_o`` is low in every cycle in which ``safe_state_o`` is high,
  in every mode (interface specification, section 10.3).

The outstanding limit of the interface specification (section 1.1) is checked
in every cycle of every run and reported in ``NAME_outstanding``. At most 16
writes and 16 reads (large build) or 4 and 4 (small build) may be in flight on
the voted master. A write is in flight from its AW handshake to its B
handshake and a read from its AR handshake to its last R beat. A transaction
no longer counts in the cycle in which it ends, and a response with no open
transaction of its ID, such as a beat left over from before a block reset, is
not counted.

4. Tests
========

Each test runs on both builds, the tests up to random_fault with seeds 1 and
2 (random_fault with seeds 1 to 4) and the newer tests with seed 1. Three
runs at further seeds come from the seed sweep of section 4.2. The
rready_window tests measure the lag of every R take of core 1 behind the later
of the other two cores, counted from each core's release, and fail when the lag
is not the one the test sets. The tests
are listed below.

=====================  ==================================================================
Test                   Purpose
=====================  ==================================================================
fault_free             Full-rate dual retire with loads, stores, fills, CSR writes,
                       traps and timer interrupts, no fault
full_rate              Every retire lane of every core valid in every cycle, with
                       stores, CSR writes and line fills issued beside a retire at a
                       plant latency of 16 cycles; traffic and idle windows of
                       make power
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
single_KIND_cN         One fault of each kind of section 2 except flip_pc on each
                       core; masked, no safe state
double_word            Cores 0 and 1 flip different bits of one record; voted value
                       correct, safe state
split_ret              Core 0 hangs, later cores 1 and 2 differ on a record; that
                       record is never forwarded, safe state
split_aw               Core 2 is excluded, later cores 0 and 1 differ on a write
                       address; that write never reaches the voted master, safe state
same_cycle             On one store core 0 flips a W data bit and core 1 a PC bit
                       of the retire record; both slots close when core 2's copies
                       arrive in one cycle, COMMON_CAUSE, safe state
common_lane            On one store core 0 flips a PC bit of the retire record and
                       cores 1 and 2 different W data bits; RET0 charges one core
                       and W two in one cycle, COMMON_CAUSE on W, safe state
rready_window_in       Core 1 holds RREADY so that it takes a fill beat exactly 8
                       cycles after the later of the other two cores (own
                       timelines); no charge
rready_window_out      As rready_window_in with a lag of 9 cycles; LATE on AR
random_fault           One random fault kind on a random core at a random point
stagger_sS             Domains held at boot while STAGGER is written to S (0 to 3), then
                       the latency program; offsets, inputs of every core shifted by
                       exactly its offset, latency bounds and back-to-back R bursts
regs                   Reset values, every RW field, PSLVERR cases, LOCK, a reset in
                       mid-access and accesses in the first cycle after reset, then
                       locked writes during traffic
counter_clear          flip_wb on core 1; counters read, then COUNTER_CLEAR clears the
                       counters and keeps the buckets; FAULT_STATUS W1C
signal_mask            flip_wb on core 0 with VALUE and TRANSIENT masked; the pair keeps
                       toggling; FAULT_STATUS sticky and cleared bit by bit
signal_resync_done     flip_wb on core 1 with SIGNAL_MASK holding RESYNC_DONE alone; the
                       pair keeps toggling through the VALUE and TRANSIENT codes until
                       the cores are reset and falls after RESYNC_DONE, and FAULT_STATUS
                       holds VALUE, TRANSIENT and RESYNC_DONE
fcu_overflow           Core 0 hangs and later cores 1 and 2 differ, with the collection
                       unit held off until 100 cycles after the safe state
self_test_rR           SELF_TEST_RATE R (1 and 4) from the first release, no fault. Every
                       lane's walk is read until the program ends (section 4.3)
self_test_rR_KIND_cC   As self_test_rR with one fault (flip_wb on core 1 at rate 1,
                       wrong_aw on core 2 at rate 4)
safe_state             Cores 0 and 1 flip different bits of one record while the line
                       fills of the latency program are outstanding
safe_reset             As safe_state, then a block reset; the safe state clears and the
                       pair toggles again
latency_full_rate      The full_rate program with the bounds of the latency test on the
                       retire, AW, W and AR paths and on R and B delivery, no voted R
                       stall, and core 0 retiring on every lane in at least 90 % of the
                       cycles from its first to its last retire
bucket_leak            BUCKET_INC 4, LEAK_PERIOD 64, BUCKET_THRESHOLD 8 and two flip_wb
                       faults on core 1, 1,000 operations apart. BUCKET1 is read back to
                       back through both drains: each charge must take it from 0 to 4
                       and each drain step must follow the previous change by 64
                       cycles, within the largest read spacing. Both faults must be
                       TRANSIENT and repaired, with no PERMANENT code
trace_NAME             Replay of each commit-log trace of the build; seed 2 runs with
                       the backpressure of that test and a 12-cycle memory latency.
                       The stress_mem replays stop after 1,655 records, which hold
                       five (small) or seven (large) of its 16 rounds, and then
                       write the test end
trace_NAME_KIND_cN     Replay of trace NAME of the build with one fault of KIND on
                       core N, placed a third of the way into the replayed records:
                       flip_wb on core 1 and wrong_aw on core 2 in steering, flip_w
                       on core 0 and wrong_ar on core 1 in stress_mem. stress_mem
                       runs over the records of its trace_NAME replay at a memory
                       latency of 20 cycles, so that the run stays within one leak
                       period. The codes, counters and resynchronization
                       are checked as in resync_KIND_cN, except that the release
                       must only come before the last record of the trace. The
                       voted retire, AW, W and acknowledge streams must also equal
                       those of a model of the trace without the fault, whereas the
                       reads follow the model with the refills after the invalidate
resync_KIND_cN         One fault of each kind on each core with warm caches, followed
                       by a resynchronization; three cores vote and agree for at
                       least 10,000 cycles after the release, and every core model
                       checks the state written to it against its own trace
seq_*                  Resynchronization cases: minstret and mcycle read after it, a
                       second fault on a voting core (safe state), a further fault on
                       the resynchronized core (ignored), differing resume PCs, a
                       core that never acknowledges (watchdog, at S = 2 and, with
                       the leading core faulty, at S = 0 and 3), protocol cases PC-1,
                       PC-1b, PC-3 and PC-6, the bound measurement with 16 (4)
                       transactions outstanding with and without backpressure, and a
                       block reset during the state copy
regs_rules,            Every register field, PSLVERR cases, LOCK, same-cycle set and
regs_same_*            clear of FAULT_STATUS and of a counter against COUNTER_CLEAR;
                       STATUS is polled after the charge until the resynchronization
                       of core 1 has ended and must then read three cores voting
parity_REG             Upset of a field bit and of the parity bit of each register
walk_order,            The self-test walk position and pass count of every lane
walk_traffic           against the order, rate and walk period of section 4.3
self_test_stuck_LANE   The self-test compare of LANE (ret0, ret1 in the large build, aw,
                       w, ar and iack) is held failing through its upset point
                       (implementation description, section 8.3). The walk passes 1 to
                       2 W positions under traffic at SELF_TEST_RATE 4 and is held at
                       rate 0, the compare is forced and the rate restored. Exactly one
                       SELF_TEST code with the lane and the held position must follow
                       within one walk period (section 4.3), then the safe state,
                       FAULT_STATUS with the SELF_TEST bit alone and the walk held,
                       and the voted streams are the fault-free ones
throughput_MODE_NAME   Trace NAME (steering, stress_mem) of the build in TMR mode
                       (MODE tmr) or with a dual-mode entry at record 200 (MODE dual);
                       retire rate and epoch closes, measurement only (section 6).
                       stress_mem stops after the records of its trace_NAME replay
perm_code              A permanent decision on one charge; codes field by field
fcu_overflow           Seven transient faults, each repaired, with the collection unit
                       held off; the 16 oldest codes, OVERFLOW and FAULT_LOST
dual_*, perm_cN_sS,    Dual mode: entry by register and on a permanent fault, exit and
mode_*, reset_*,       rejoin, Q-Channel deny and random power-controller delays,
rollback_*, pcN_sS     mismatches on each pair core and lane, rollback latency and
                       watchdog, two held writes to one word, a device load after held
                       stores, a bus error, mode writes during sequences, block resets
                       in every mode, and protocol cases PC-2, PC-4, PC-5 and PC-7 to
                       PC-14 at stagger 0 and 3 (section 4.1 lists the store-hold and
                       rollback tests)
rollback_latency_*     Seeds 1 and 2 at S = 3. The program is 6,000 operations of
                       random sections, each followed by line fills as deep as the
                       outstanding limit and 24 single-lane records, with an ALU run
                       of three epochs at the full retire rate every sixth section.
                       Three rollbacks, each a flipped write-back value on RET0 of
                       the record that the leading core retires next in such a
                       window while at least half the outstanding limit of reads (8
                       in the large build, 2 in the small) is in flight at the
                       plant's 40-cycle latency. rollback_latency runs with
                       backpressure on every channel, rollback_latency_no_bp without
pc8_sS                 The resume PC of core 1 is flipped at the first halt of the
                       pair after core 2's Q-Channel is back in run, so the rejoin
                       close meets a mismatch and the rollback preempts the rejoin
=====================  ==================================================================

4.1 Dual mode and rollback
--------------------------

A dual-mode run is judged by the scoreboards of section 3 together with the
rules of store hold. Every voted AW, W and interrupt acknowledge in dual mode
must belong to a record below the last passed close, or below a device read
whose bracket has released the older writes. The voted write and acknowledge
streams are compared in program order and are never rewound at a rollback, so
a store of a discarded epoch, or one written twice, fails the run. A write to a
word must wait for the response of the older write to that word, a device write
and a device read for every older write response, and each device read may
leave the block once. At the end the RAM and the gate register must equal those
of the fault-free program. Every epoch counted at the leading pair core's port
must stay within EPOCH_LEN retires (result ``NAME_epoch``), and every rollback
is measured against 400 cycles except in the dual_kind tests, where the ports
do not show the cycle of the mismatch.

Every dual-mode run, those that end in the safe state or pass through a block
reset included, ends with a readout of every COUNTER (result
``NAME_counters``). A single fault in TMR mode charges its core on its lane,
and a mismatch in dual mode charges both pair cores on its lane. A mismatch of
a lane 1 record may be reported on either retire lane, so the two retire
counters of a pair core are held to their exact sum. Where the lane of a
mismatch depends on timing (the dual_kind tests), the testbench takes the
copies that the pair transferred before the reset of the rollback and finds
the lanes whose reports fall in the cycle of the first mismatch, by the report
timing of the interface specification (section 5.5). The counters of each
pair core must then move by exactly that number of lanes, whatever the kind of
the reports. A resume PC
difference moves no counter. PAIR_BUCKET must equal BUCKET_INC times the
mismatches of the model, and each core bucket BUCKET_INC times the charges of
its core in TMR mode, because dual mode charges the pair bucket only.
LEAK_PERIOD is set to 65535 in every dual-mode run, so no bucket can drain,
and a run of 65535 cycles or more fails this check because it has no exact
prediction.

The table below maps the dual-mode requirements to the tests that cover them.
Every test runs on both builds with seed 1, and the status comes from the run
list of ``top_dual_tests`` run on both builds.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Requirement
     - Tests
     - Status
   * - Every injection kind on each pair core, then a rollback and a
       fault-free continuation
     - flip_wb, wrong_aw, flip_w and wrong_ar in
       ``dual_mismatch_cC_LANE`` (C 0 and 1), the other kinds in
       ``dual_kind_KIND_cC``
     - Pass on both builds, the counter results included
   * - Device load after held writes to the same address reads the written
       value from the device
     - ``dual_dev_load``, ``pc12_s0``, ``pc12_s3``
     - Pass on both builds
   * - Two writes to one word with different IDs, out-of-order write
       responses, then a load of the word
     - ``dual_same_word_ooo``, ``dual_two_writes``, ``pc9_s0``, ``pc9_s3``
     - Pass on both builds. ``pc9`` does not delay the directed word
       (section 8)
   * - A store, then a device read to another address, completing without a
       rollback
     - ``dual_store_dev_read``
     - Pass on both builds
   * - W data corrupted on one core just before a device read at S = 3, no
       write of that epoch on the voted master
     - ``dual_w_dev_read_s3``, and ``pc12b_s3`` with a retire value
     - Pass on both builds
   * - Interrupt taken, then a mismatch before the close, and after the
       rollback taken again and acknowledged once on the chip side
     - ``dual_irq_rollback``
     - Pass on both builds
   * - Corrupted resume PC on one core at a close, rollback to the previous
       checkpoint
     - ``pc5_s0`` and ``pc5_s3`` (core 0), ``dual_resume_pc_c1``
     - Pass on both builds
   * - Resume PC difference at the close that follows an issued device read
       requests the safe state (interface specification, section 9.3)
     - ``dual_dev_read_pc``
     - Pass on both builds (safe state with COMMON_CAUSE and ROLLBACK
       codes, no rollback)
   * - minstret read after a rollback
     - ``dual_minstret``
     - Pass on both builds
   * - BUS_ERROR response on a released write
     - ``dual_bus_error``
     - Pass on both builds
   * - Repeated mismatches reaching PAIR_THRESHOLD, safe state
     - ``dual_pair_threshold`` (three mismatches), ``perm_second`` (one)
     - Pass on both builds
   * - A rollback that does not finish, watchdog and safe state at most 400
       cycles after the mismatch at the core ports
     - ``rollback_watchdog`` (S = 2), ``rollback_watchdog_s0``,
       ``rollback_watchdog_s3``
     - Pass on both builds: the safe state comes 397 to 400 cycles after
       the mismatch (section 6)
   * - A mismatch while a released write's AW and a line fill's AR wait on
       the voted master (AWREADY and ARREADY held low for 100 cycles from
       the fill). Both must be accepted and answered before the pair reset,
       and the store of the discarded epoch must reach the master once,
       from the replay.
     - ``dual_drain_hold_s0``, ``dual_drain_hold_s3``
     - Pass on both builds
   * - Block reset in mid-rollback with held entries, then an access in the
       first cycle after it
     - ``reset_rollback_held``, ``reset_rollback``
     - Pass on both builds
   * - Voted AW and W checked against the verified epochs, the voted write
       stream equal to the fault-free one across any number of rollbacks
     - Every dual-mode run, and ``dual_rollbacks`` with six rollbacks
     - Pass on both builds
   * - Every epoch at most EPOCH_LEN retires at the core ports, at full rate
       and S = 3
     - ``NAME_epoch`` of every dual-mode run, with ``pc13_s3`` as a
       store-only run at full rate and ``rollback_latency``, which must
       close at least one epoch after a full-rate run
     - Pass on both builds. The longest epoch closed after a full-rate run
       of ``rollback_latency`` was 232 retires (large) and 236 (small) of
       256
   * - At most 400 cycles from a mismatch to both cores restarted
     - ``rollback_latency``, ``rollback_latency_no_bp`` (seeds 1 and 2) and
       every measured rollback
     - Pass on both builds, figures in section 7
   * - Safe state requested by the loss of a pair core's run state while the
       block holds requests. In ``_ar`` a device read is out while the chip
       holds back its data, and the normal load that the core models issue
       right behind the device load waits behind the open bracket. In
       ``_dev`` a device read waits in its bracket while the writes it
       released wait behind m_aw (AWREADY held low). The holds end 24 cycles
       after the rise, and no further AW or AR may then appear (result
       ``NAME_held`` and the rule of section 3.1)
     - ``safe_dual_held_ar_s0``, ``safe_dual_held_ar_s3``,
       ``safe_dual_held_dev_s0``, ``safe_dual_held_dev_s3``
     - ``_ar``: the held state is reached on both builds, one normal read
       behind the bracket, and no further AR appears. On the large build of
       the design before the mend both runs failed, where that read was
       presented 26 cycles after the rise. ``_dev``:
       failed on both builds before the mend, where a released write that
       waited behind the held AW was presented 26 cycles after the rise, and
       passes on both builds.
   * - At most the outstanding limit of writes in flight on the voted master
       in dual mode, with about 40 % stores and write responses 30 to 40
       cycles after the W beat. The run must reach the limit.
     - ``dual_write_limit``
     - Pass on both builds. Before the mend the small build had 5 writes in
       flight in cycle 2309 and 14 at most.
   * - Protocol cases on store hold and rollback (PC-4, PC-5, PC-8, PC-8b,
       PC-9 to PC-14, PC-12b)
     - ``pcN_s0`` and ``pcN_s3``, with ``dual_read_unanswered`` and
       ``dual_read_unissued``, which reach the states of PC-10 and PC-11
     - Pass on both builds. ``pc10`` and ``pc11`` do not reach their states
       (section 8)

The expected outcome of each injection kind in dual mode follows from sections
5.1 and 5.3 of the interface specification and is listed below.

==================  ==============================================================
Kind                Outcome in dual mode
==================  ==============================================================
flip_wb, wrong_aw,  NO_MAJORITY on the lane of the fault, ROLLBACK
flip_w, wrong_ar
corrupt_reg,        NO_MAJORITY, AHEAD or LONE on the lane where the corrupted
skip_irq            value first differs, ROLLBACK
hang                AHEAD when the other core runs 16 slots ahead, else LONE
                    after the hang time, ROLLBACK
late                AHEAD and ROLLBACK when the retire counts of the pair part by
                    17 groups at the ports, LONE or AHEAD and ROLLBACK when a close
                    halts the two cores at different records, else no fault
run_ahead           AHEAD and ROLLBACK, LONE or AHEAD and ROLLBACK when a close
                    halts the two cores at different records
lone_ar, lone_ret   LONE, ROLLBACK
slow_rready,        No fault, because lateness is judged only while three cores
slow_bready         vote
==================  ==============================================================

4.2 Seed sweep
--------------

The tests whose stimulus depends on the seed were also run at seeds beyond
those of ``make test``, on both builds, with the binaries of ``make test`` and
the command line of ``dv/tb/run_top.sh``, four runs at a time. The seed draws
the program of every test and the response readies of the core models. In
random_fault it also draws the fault kind, core, position and bit, in
dual_qch_random the answer delays of the Q-Channel models, and in the dual_kind
tests it moves the fault against the epoch closes, which decides whether the
mismatch is a copy left alone or a core ahead. These families change most with
the seed and were swept widest. The resync and seq tests place their fault by a
fixed rule, so the seed moves only the program around it, and the trace
replays keep their trace and change only the readies and the flipped bit.

The runs of the sweep are listed below.

==========================  ================================  ==========  =========  ==============
Family                      Tests                             Seeds       Runs per   Failing runs
                                                                          build
==========================  ================================  ==========  =========  ==============
random_fault                random_fault                      5 to 60     56         1 (large)
Dual mode and power         dual_qch_random, mode_round_trip  2 to 12     44         0
                            and its _s0 and _s3 variants
Rollback latency            rollback_latency,                 3 to 12     20         0
                            rollback_latency_no_bp
dual_kind                   All 18 dual_kind_KIND_cC          2 to 12     198        2 (large)
Trace replays with a fault  The four trace_NAME_KIND_cN       2 to 12     44         0
seq                         The 18 ``seq_*`` tests of make    2 to 5      72         0
                            test
resync                      resync_KIND_cN of corrupt_reg,    2 to 5      48         0
                            hang, late and skip_irq
resync                      resync_KIND_cN of the other       2           27         0
                            nine kinds
==========================  ================================  ==========  =========  ==============

Every failure came from the testbench, and no design fault was found. Both
causes were corrected in the testbench and are listed below.

==========================  ==================================================================
Run                         Cause and correction
==========================  ==================================================================
random_fault, large,        skip_irq was drawn at an op past the last interrupt point of the
seed 39                     program, and the run ended in its setup without a fault. The kind
                            is now drawn again in that case, after the core and the position,
                            so every other seed keeps its fault
dual_kind_run_ahead_c0 and  An epoch close reached the pair in the cycle in which the faulty
_c1, large, seed 6          core skipped its stall, so it halted two records past the other
                            core. The block left those copies alone until the hang time and
                            then reported LONE and ROLLBACK, with both pair cores released 158
                            cycles after the mismatch of the lone copy. The testbench took the
                            differing halt acknowledges as the mismatch (414 cycles, above the
                            400 of the rollback bound) and expected AHEAD only. It now takes
                            the lone copy, as in section 3, and accepts LONE or AHEAD after a
                            split halt, as for late
==========================  ==================================================================

The three failing runs are added to the run list of ``make test`` in
``dv/tb/top.mk`` (``TOP_SWEEP_RUNS`` and ``TOP_SWEEP_DUAL_RUNS``), on the large
build only, where they failed. No other seed reached a new case. With the
corrected testbench they pass when run alone through ``dv/tb/run_top.sh``, not
yet in a run of ``make test``. So do random_fault at seeds 1 to 8 (large) and 1
to 4 (small), which keep their faults, dual_kind_run_ahead_c0 and _c1 at seeds
1 to 12, every dual_kind test at seed 1 and the resume PC, rollback watchdog
and pair threshold tests at seed 1 (pc5, pc8, pc8b, dual_resume_pc_c1,
dual_dev_read_pc, rollback_watchdog, perm_second, dual_pair_threshold), on
both builds. Every test-plan cover point but ``watchdog.expired`` is already
hit at the fixed seeds, and no run of the sweep ended on the cycle watchdog.
The sweep ran the other nine resync kinds at seed 2 only, and the seq tests
not at seeds 6 to 12.

4.3 Self test
-------------

Each voter lane walks its 3 W self-test positions in the order of section 11
of the interface specification, where W is the record width of the lane in
the build. A monitor of the testbench takes every read of a SELF_TEST register
from the APB bus, whichever sequence issued it, together with every write of
SELF_TEST_RATE, ``safe_state_o`` and reset. No bound is taken from the walk
speed of the design.

The bounds follow from SELF_TEST_RATE (R), W and the report timing. A lane's
request is raised R cycles after its previous test, and the report of a test
is taken two cycles after it, as the report of a slot is taken two cycles
after its close (interface specification, section 5.5). An idle lane therefore
passes a position at least every R + 2 cycles, and one walk period is
3 W (R + 2) cycles. At rates 1 and 2 a test may start before the report of
the previous one has moved the walk, and the repeated test still fits within
R + 2. The walk period of each lane at the rate of the stuck runs (R = 4) is
given in the following table.

==========  ==============  ==============
Lane        Large (cycles)  Small (cycles)
==========  ==============  ==============
RET0, RET1  3,960           2,232
AW, AR      1,242           1,098
W           2,610           1,314
IACK        90              90
==========  ==============  ==============

A stretch of the walk starts at reset, at each write that changes
SELF_TEST_RATE and in the cycle after ``safe_state_o`` rises. Tests served
before a rate write still report two cycles later, so the reads of a new
stretch are judged from the third cycle after the write. A read returns the
walk of its setup cycle, and L below is the number of cycles between the
setup cycles of two reads of one lane in one stretch. The checks are listed
below.

==============  ===================================================  ==========
Check           Rule                                                 Result
==============  ===================================================  ==========
Order           A read with count n shows core floor(n / W) mod 3    NAME_order
                and bit n mod W, and the count never falls
Held            At rate 0 and in the safe state every read of a      NAME_order
                stretch shows the same count
Rate            At most floor(L / R) + 1 positions pass between two  NAME_order
                reads
Period          At least floor(L / (R + 2)) positions pass between   NAME_period
                two reads
Stuck report    The SELF_TEST code of a stuck lane is accepted       NAME
                within one walk period after the last cycle at
                rate 0, and it names the lane and the held position
==============  ===================================================  ==========

The period rule assumes a lane with an idle cycle whenever its request is
raised. Under traffic a request waits for an idle cycle of its lane, which the
specification does not bound, so the period result of a run with traffic
fails when the lane is kept busy. Such a failure is listed as a known issue
with its case and stays in the regression.

The self-test runs are listed in the following table. Each run also has the
code, counter and stream checks of section 3.

========================  ==========  ====  ==================================================
Run                       Traffic     R     Reads and checks
========================  ==========  ====  ==================================================
walk_order                None        6     Every lane back to back over one walk and a
                                            step, then held at rate 0 and in the safe
                                            state of a parity upset
walk_traffic              Random      1     Every lane in turn until the program ends, then
                                            held at rate 0
walk_miss_iack            None        4     IACK compare forced before its first test; the
                                            SELF_TEST code of position (0, 0) within one
                                            IACK walk period, held in the safe state
walk_resync, walk_dual    Random      1     Every lane before and after a resynchronization,
                                            or around a dual-mode session
self_test_r1,             Random      1, 4  Every lane in turn until the program ends, and
self_test_r4                                no SELF_TEST code
self_test_r1_flip_wb_c1,  Random      1, 4  No SELF_TEST read, because the bus is left to
self_test_r4_wrong_aw_c2                    the resynchronization; no SELF_TEST code
self_test_stuck_LANE      Random      4     The lane until 1 to 2 W positions have passed,
                                            held at rate 0, compare forced and the rate
                                            restored; the stuck report, the safe state
                                            and the walk held
========================  ==========  ====  ==================================================

5. Cover points
===============

Each run prints its cover hits as ``COVER`` lines and ``top_tests`` sums them
over the regression. The covergroups of the testbench sample the same events.
The cover points are listed below.

=====================================  ==================================================
Cover point                            Event
=====================================  ==================================================
fault.cN.KIND                          Fault KIND commanded on core N (covergroup
                                       cg_fault)
code.KIND.laneL                        Fault code of KIND on lane L received (cg_code)
retire.laneL                           Record forwarded on monitor lane L (cg_retire)
stagger.S                              Run at stagger S (cg_run)
expiry.window                          A LATE code, the window expired
expiry.hang                            A LONE code, the hang time expired
safe_state.requested                   The safe state was requested
reset.mid_traffic                      Reset applied in mid-traffic
watchdog.expired                       The cycle watchdog ended a run
store_hold.read_over_unanswered_write  A voted read in dual mode covers a word whose
                                       released write is issued and not yet answered
store_hold.read_over_unissued_write    A voted read in dual mode covers a word whose
                                       released write is not yet issued
dual.kind.late_ahead                   The late pair core let the other run 17 groups
                                       ahead
dual.irq_retaken                       The interrupt was acknowledged on the chip side
                                       after its rollback
walk.after_resync                      walk_resync saw RESYNC_DONE and then reads the
                                       self-test walk
walk.after_dual                        walk_dual rejoined TMR mode after its dual-mode
                                       session and then reads the self-test walk
=====================================  ==================================================

``make coverage`` requires a hit of every point in the regression. The names
that it checks are listed in ``dv/coverage/cover_points.txt``, one per line.
That list takes every testbench fault kind on every core, every stagger and
both monitor lanes. For fault codes it takes the lanes that the fault-kind
table of the interface specification (section 6.4) allows: every voter lane
for a kind that carries the lane of its report or cause, AW for BUS_ERROR and
lane 0 for the other kinds. LATE, AHEAD and LONE charges of the retire stream
are reported on RET0 (interface specification, section 5.1), so RET1 is left
out for those three kinds. The check fails when a name of the list matches no
pattern of the table above or a pattern has no name in the list.

Points that the regression does not hit yet are listed with their reasons in
``dv/coverage/known_misses.txt``. They are reported as known and do not fail
the check, and the README lists them.

5.1 Bus-lane charges and decisions
----------------------------------

The tests below drive the disagreement codes of the bus lanes and the decisions
beyond RET0 from the ports. They use five injections of the core engine beyond
those of section 2: late_w holds one W beat back for 20 cycles while its AW
leaves in time, spurious_aw, spurious_w and spurious_iack send a write address,
a write beat or a burst of acknowledges during a stall longer than the hang
time, and flip_iack flips one bit of the cause of an acknowledge while its trap
record stays correct. The reference model predicts every charged lane, kind and
bit. A cover test checks each predicted disagreement code exactly once, no other
disagreement code, and the decision on the lowest charged lane, besides the
counters, buckets and streams that every run checks. Each test runs with seed
1, on both builds unless the table says otherwise.

=====================  ==================================================================
Test                   Injection and expected charge
=====================  ==================================================================
cover_late_w_c1        late_w on a store followed by 32 plain records; LATE on W
cover_late_iack_c2     late of 200 cycles at a timer trap whose handler runs 30 plain
                       records; the trap record and its acknowledge leave together, so
                       LATE on RET0 and IACK in one cycle and TRANSIENT on RET0
cover_lone_aw_c0,      One spurious AW, W beat or acknowledge in a stall longer than
cover_lone_w_c1,       the hang time; LONE on AW, W or IACK
cover_lone_iack_c2
cover_ahead_iack_c1    16 acknowledges in 16 cycles without a trap record; the count
                       leads the other cores by the slot depth, AHEAD on IACK
cover_ahead_aw_c2,     Large build only, stagger 3: core 2 skips a 60-cycle stall and
cover_ahead_ar_c2      then issues 16 stores or 16 line fills, one per cycle. With its
                       offset of 6 cycles the leading ready (section 5.2 of the
                       interface specification) lets it transfer exactly the slot depth
                       ahead, so AHEAD on AW and W in one cycle, or on AR
cover_flip_iack_c0     flip_iack; VALUE on IACK with the flipped bit, TRANSIENT on IACK
cover_perm_LANE        The perm_c1 run of the dual-mode harness (BUCKET_THRESHOLD equal
                       to BUCKET_INC, entry on the permanent fault) with its fault moved
                       to LANE: flip_wb of a lane-1 record (ret1, large build only),
                       wrong_aw (aw), flip_w (w), wrong_ar (ar) or flip_iack (iack);
                       PERMANENT on LANE
cover_common_ar,       Cores 1 and 2 flip different bits of one read address or of one
cover_common_iack      acknowledge cause; the slot keeps its majority and charges two
                       cores, COMMON_CAUSE on AR or IACK, safe state
=====================  ==================================================================

The core engine keeps at most the build's outstanding limit of writes or reads
without a response, 4 in the small build, and the copies of a core that runs
ahead are never answered, so the cover runs reach AHEAD on AW, W and AR in the
large build only. A core with an offset below 6 cycles cannot reach it either,
because the leading ready stops it 10 slots plus its offset past the oldest
open slot.

5.2 Lone copies behind waiting slots
------------------------------------

A lone bus copy outlasts the hang time in the (H + 1)-th cycle after its
transfer at the core port, and its LONE charge is taken three cycles later,
whatever the older slots of its lane wait for (interface specification,
sections 5.5 and 8). The tests below place a lone copy of core 1 behind older
slots that wait on the voted master or on the outstanding limit. After a quiet
stall of 150 cycles all three cores send the waiting requests, and core 1 then
sends its lone copy (spurious_ar or spurious_aw) at the start of a stall of 800
cycles, so the other cores send nothing on that lane while it waits. The
plant holds the wait for 600 cycles from the cycle in which core 0 reaches the
first request. Each test runs with seed 1 on both builds.

=================  ==================================================================
Test               Older slots and what they wait for
=================  ==================================================================
lone_wait_ar       Two line fills. ARREADY is held low, so the first voted AR waits
                   on the master and the second slot waits behind it
lone_wait_aw       Two stores. AWREADY is held low, so the first voted AW waits on
                   the master and the second slot waits behind it
lone_wait_limit    The outstanding limit of line fills (16 large, 4 small) and one
                   more. The plant returns no read data during the hold, so the
                   last fill waits for the limit. The core models keep two reads
                   more in flight than the limit, which the core contract allows
lone_wait_free     Two line fills and nothing held
=================  ==================================================================

The testbench takes the transfer cycle t of the lone copy from the core port
and expects the take in cycle T = t + H + 4. Every older copy arrives at least
40 cycles before the hang time ends, and the slot that waits cannot be decided
before the hold ends, so no close of the lane falls between and delays the
charge. Cores 0 and 2 never acknowledge the halt of the resynchronization that
the charge starts, as in PC-1b. The resynchronization therefore cannot end, and
its watchdog places the safe state at a cycle that only the take fixes: the
command is taken 4 cycles after the charge (section 8 of the interface
specification), the watchdog counts 2,976 less HANG_TIME and at least 1,024
cycles, and ``safe_state_o`` rises 2 cycles after ``seq_done`` (section 16.2).
With H = 256 this is t + 2,986.

A run fails its stream result (``NAME``) when the scenario is not set up as
intended: the copy counts of the three cores, the older copies in time, the
hold lasting at least 40 cycles past T, and the older slots waiting over the
whole hang time (the first voted request of the window presented and not
accepted, or the limit of reads accepted, none completed and the next one not
presented). The timing result (``NAME_timing``) holds the following checks.

* ``safe_state_o`` rises exactly in cycle T + 4 + max(2,976 - H, 1,024) + 2.
* The error pair does not fall before T + 1.
* The first LONE code at the collection unit names core 1, the lane of the
  copy and bit 0, comes no earlier than T + 2 and one cycle after the
  TRANSIENT code, with the collection unit ready in every cycle. Both codes
  are raised in T + 1 and the decision is passed on first (section 6.4).

The specification gives no latency from a raised code to ``fcu_valid_o``, and
its error pair falls "in the cycle after a fault" without fixing whether the
take or the raised code is meant, so neither is held to an exact cycle. In
single runs of the small build with seed 1 (lone_wait_free, single_wrong_ar_c1
and single_flip_w_c2, run as ``build/top_small/opk_tb_top +test=NAME``) the
pair fell together with the first code at the collection unit, 4 cycles after
the take that the port timing gives. The recovery result (``NAME_recovery``) also
holds the resynchronization to its bound of 3,000 cycles from the transfer.

The streams, codes, counters (1 on the lane of the copy), bucket (BUCKET_INC)
and FAULT_STATUS are checked against the reference model as in every run. The
specification gives no cycle in which a counter or bucket moves, so these are
read at the end of the run only.

Every run of every test also checks each LONE code that the collection unit
takes, in its ``NAME_codes`` result: a copy of the named core on that lane (of
either pair core in dual mode) must have stayed alone for the least HANG_TIME
of the run, and the code must come no earlier than the cycle after the take
of that copy (t + H + 5, or t + H + 4 on a retire lane in dual mode). For the
reasons above, and because the collection unit may hold its ready low, this
check has no upper bound.

5.3 Dual-mode acknowledges, fill latency and stagger changes
------------------------------------------------------------

The tests below hold three rules of the interface specification to exact
figures that the dual-mode runs of section 4.1 leave open: acknowledges of a
discarded epoch (sections 9.3 and 9.4), the read latency of section 3.2 behind
line fills over held writes, and the offsets of a release after a STAGGER
write (sections 3.1 and 12). Each test runs with seed 1 on both builds. Dual
mode is entered by a MODE write after 150 records, and the scoreboards, epoch
rules, codes and counters of section 4.1 apply as in every dual-mode run.

The scenario of each test is listed below.

==========================  ==========================================================
Test                        Scenario
==========================  ==========================================================
dual_iack_retake            Memory latency 40. After the entry the program takes 36
                            interrupts one after the other, each with a handler of 4
                            to 11 instructions and no device access. Before the
                            seventh, a line fill and 16 instructions open a gap. The
                            chip holds the interrupt level high from the entry on.
                            The acknowledge cause of core 0 is flipped at the
                            interrupt after the gap, so the IACK lane mismatches
dual_iack_storm             As dual_iack_retake with handlers of 3 to 6
                            instructions. The level falls for one cycle after every
                            voted acknowledge and rises again. A retire record of
                            core 1 early in the gap is flipped
dual_fill_latency_s0,       Memory latency of 2 to 10 cycles drawn from the seed, the
dual_fill_latency_s3        chip always ready. In each of 12 rounds two stores go to
                            each of two lines, and then each line is filled with a
                            second read of the line in the cycle after the fill
dual_fill_latency_deep_s0,  Memory latency of 30 to 40 cycles drawn from the seed,
dual_fill_latency_deep_s3   the chip always ready. In each of 10 rounds one store
                            goes to each of three lines, and then eight fills of
                            these lines follow one another, so that they are in
                            flight together over the held writes
dual_stagger_rollback       S = 2 and EPOCH_LEN 48. STAGGER is written with 3, and
                            100 to 300 cycles later a retire record of core 1 is
                            flipped
==========================  ==========================================================

Every acknowledge requests an epoch close, and the halt of that close holds
the pair through the drain of a rollback that meets it. The gap lets the record
mismatch of dual_iack_storm be found before the next close, and the line fill
keeps the drain open for about the memory latency, during which the pair runs
on and takes further interrupts. The core models normally take an interrupt
once per rise of the level. The two
acknowledge tests set ``irq_level`` in the testbench configuration, so that a
core takes the interrupt at every interrupt point while the level is high, as
a core does after an MRET with the request still pending. The pair therefore
keeps taking interrupts while a rollback drains. The core models read line 0
only, so the level is driven on both lines of ``irq_i``.

The checks of each test are listed below. A failed setup fails the stream
result (``NAME``) as well.

==========================  ==========================================================
Test                        Check
==========================  ==========================================================
dual_iack_retake,           At every acknowledge on ``irq_ack_valid_o`` the count of
dual_iack_storm             acknowledges so far must not exceed the interrupt records
                            of the reference stream below the verified record (the
                            last passed close, a device-read bracket, or both pair
                            cores halted at one boundary). At the end of a run that
                            reached its end the count must equal the interrupt
                            records of the program. Setup (dual_iack_storm): the
                            leading core takes at least one interrupt between the
                            mismatch and the rollback reset
dual_fill_latency_s0,       Every voted AR is paired with the leading core's
dual_fill_latency_s3        handshake of the same ID and address. A normal read handed
                            over in dual mode, from 8 cycles after the entry, must be
                            valid on ``m_ar_valid_o`` by t + S + 2. A read is excused
                            when, in any cycle from t to its issue, the voted reads in
                            flight (AR handshakes less last R beats on the master)
                            reach the outstanding limit or a voted AR waits on
                            ``m_ar_ready_i``. Setup: at least 12 reads of the directed
                            lines are checked without excuse
dual_fill_latency_deep_s0,  As dual_fill_latency. A write of the leading core counts
dual_fill_latency_deep_s3   as held from its handshake to its B handshake on the
                            voted master, and a read as a snapshot read when its
                            beats cover a held word at its AR handshake on the voted
                            master. Setup: at least 10 reads of the directed lines
                            are checked, and at least five snapshot reads (four in
                            the small build, its outstanding limit) are handed over
                            by the leading core and not yet answered at once
dual_stagger_rollback       Core 1 leaves reset exactly 3 cycles after core 0 at the
                            rollback release. At every close before the rollback the
                            resume of core 1 follows that of core 0 by 2 cycles, and
                            by 3 at every close after it. Setup: at least one close
                            before and one after the rollback
==========================  ==========================================================

A design assertion stops a run without a RESULT line, which ``run_top.sh``
reports as a failure. The stagger rule is that of specification section 12.

Before the mends ``dual_stagger_rollback`` and both ``dual_fill_latency`` runs
failed on both builds, ``dual_iack_retake`` failed on the small build with an
earlier form of its program, and ``dual_iack_storm`` stopped on the small
build at the acknowledge-queue assertion of the rollback unit. The current
``dual_iack_retake`` passes on the small build of that design, so it no
longer shows its defect. All five runs pass on both builds.

``dual_fill_latency_deep_s0`` and ``_s3`` reach seven (S = 0) and eight
(S = 3) reads over held writes in flight on the large build and four, the
outstanding limit, on the small build. They pass on both builds, with a worst
latency of S + 2 (2 and 5 cycles). On the large build of the design before the
mend of the merge slots, whose read merge had four slots, the fifth such read
was valid on m_ar 41 cycles (S = 0) and 44 cycles (S = 3) after the leading
core's handshake at a memory latency of 39.

``dual_fill_limit_s1``, ``dual_fill_limit_s3``, ``dual_fill_limit_words_s1``
and ``dual_fill_limit_words_s3`` hold the voted reads at the outstanding limit
while they cover held writes. Dual mode is entered by a MODE write, the chip is
always ready, writes reach RAM only when their response is due, and the memory
latency is drawn from the seed (2 to 10 cycles at S = 1, 30 to 40 at S = 3).
The core models may keep twice the limit of reads open and issue each line
fill beside an ALU retire. In each of 8 rounds a device write closes the epoch
and one store goes to each of three lines, the third of half a word. Two loads
of the stored words, twice the limit of fills of the three lines with rotating
IDs, and a third load follow. The first two tests reuse three lines and write
one word of them in every round, and the word tests write 24 words, three new
ones per round, each in a line of its own.

Every normal read that the leading core hands over in dual mode must be valid
on ``m_ar_valid_o`` by t + S + 2. A read that the limit or ``m_ar_ready_i``
held in a cycle from t on is due S + 2 cycles after the last such cycle. The
reads in flight are counted at the voted master from the cycle of the AR
handshake to the cycle of the last R beat, so the limit also holds a read in
the cycle in which the last place is taken, and the count must never exceed
the limit. The setup fails unless the count rises to the limit at least 16
times, at least 16 reads of the directed lines wait on it, and at least 90 %
of the reads of the directed lines cover a write of the leading core that has
no response on the voted master yet. The read data are checked as in every
dual-mode run. The leading core's loads and line uses reach the monitor stream,
which is compared with the reference model, and data that differed between the
pair cores would raise a rollback that the code check rejects.

The results with seed 1 are listed below, measured with the run lines that
``make top_dual_tests`` gives these tests. Latencies are in cycles, and the worst latency is
that of the reads no wait excused (S + 2 is 3 and 5). Each word test gave
exactly the figures and result of the test above with its stagger, because
the addresses do not change the timing.

==================  =====  ======  =======  =====  ======  =======  =======  ===============
Test                Build  Design  Latency  Peak   Rises   Reads    Worst    Result
                                            reads  to the  waiting  latency
                                                   limit
==================  =====  ======  =======  =====  ======  =======  =======  ===============
dual_fill_limit_s1  Large  Mended  9        16     128     128      3        Pass
dual_fill_limit_s3  Large  Mended  39       16     152     143      5        Pass
dual_fill_limit_s1  Small  Mended  9        4      64      51       3        Pass
dual_fill_limit_s3  Small  Mended  39       4      64      51       5        Pass
dual_fill_limit_s1  Large  Before  9        15     0       0        24       Fail, 12 cycles
dual_fill_limit_s3  Large  Before  39       16     8       7        53       Fail, 44 cycles
dual_fill_limit_s1  Small  Before  9        4      64      51       3        Pass
dual_fill_limit_s3  Small  Before  39       4      64      51       5        Pass
==================  =====  ======  =======  =====  ======  =======  =======  ===============

"Before" is the design before the mend of the merge slots. Every read that
waited on the limit was valid on m_ar one cycle after the limit let it go, and
every read of the directed lines covered a write without its response (280 of
280 on the large build, 88 of 88 on the small). On the large build of the design before the
mend a read of line 1 with ID 10 over held writes was valid on m_ar 12 cycles
(S = 1) and 44 cycles (S = 3) after the leading core's handshake, with 3
reads in flight. The worst latencies of these runs are those up to their stop,
20 cycles after the first failure. The small build of that design passes,
because its outstanding limit equals its four merge slots. The core models
issue INCR bursts only, so WRAP fills are not covered.

The rollback unit testbench (``make unit_rollback``) checks the same rule at
the unit in case ``merge_full_limit``. In dual mode, over 3 to 10 held writes,
it keeps the voted master's reads at the outstanding limit for 12 blocks of
250 reads and shows a new read in every cycle below the limit. The reads are
single-beat, 4-beat and full-line INCR and WRAP reads with random, often
repeated IDs, nearly all over a held word, and memory answers after 1 to 40
cycles with beats interleaved across IDs. Every read shown below the limit
must reach the master in the same cycle, every beat must equal the sequential
reference, and the limit must be reached at least 120 times with as many
snapshot reads in flight as the limit (``merge_full_limit_reach``). With seed
1 the case passes on both builds. On the large build of the design before the
mend 2,553 of the 3,000 reads came late, by up to 38 cycles, and the limit was
never reached.

6. Measurements
===============

Each run prints the measured added latency, taken from the leading voting
core, as ``MEASURE`` lines. The latency test fails when a figure exceeds its
bound. The bounds are those of the interface specification, section 3.2: S + 2
from a core retire or AW, W, AR or acknowledge handshake to the voted output, 2
from a voted R or B handshake to the leading core and 2 + d to a core with
offset d, and 2 from ``irq_i`` to the leading core. R throughput is measured
as the number of cycles in which the voted R channel was valid and not ready,
which must be zero in the latency and stagger tests.

The stagger tests also report the release offset of cores 1 and 2 after core 0
(``release_offset_coreN``, which must be S and 2S), the number of cycles in which
a core's inputs differ from those of core 0 on the same cycle of its own
timeline (``input_shift_errors``, which must be zero) and the longest run of
voted R handshakes in consecutive cycles (``r_back_to_back``), which must cover
at least two line fills.

The dual-mode runs print ``MEASURE rollback_cycles`` for each rollback, from
the cycle in which both pair copies of the mismatch are at the ports to the
release of the second pair core. A read-address mismatch shows no pair copy at
the ports, so its cycle is taken as S + 1 cycles after the fault fired. The
line also gives the voted reads in flight in the cycle of the mismatch (issued
to the plant or waiting at its ready), the read latency and whether the plant
applies backpressure. A run fails when a rollback exceeds the 400 cycles of the
interface specification (section 9.4).

The rollback_latency runs place their mismatch on a retire record, so both
pair copies show at the ports. They fail when any rollback had fewer than half
the outstanding limit of reads in flight at the mismatch, or when fewer
rollbacks were measured than were armed. Each run prints ``MEASURE
rollback_worst`` with its largest figure and the reads in flight at that
mismatch, and ``MEASURE epoch_full_rate_closes`` with the number and longest
length of the epochs whose close reached the leading pair core after at least
32 cycles in which it retired on every lane. Result ``NAME_epoch`` fails when
no such close occurred.

The throughput tests replay a trace of the build and print ``MEASURE
throughput`` with the voted retires per cycle on the monitor port, from the
600th record to the last. The same records are measured in TMR mode
(``throughput_tmr_NAME``) and in dual mode (``throughput_dual_NAME``), whose
entry at record 200 has ended by then. The dual-mode run also prints ``MEASURE
epoch_rate`` with the epoch closes per 1,000 retires and ``MEASURE
close_triggers`` with the share of closes by trigger. A close is counted at the
halt acknowledge of the leading pair core and attributed to the earliest
condition seen at that core's ports since its last release or resume and before
the halt was sent. The conditions are the fourth normal write address (the
high-water mark of 4 held entries), the retire at which the epoch count plus
the margin of the implementation description (section 9.3) reaches EPOCH_LEN,
a device read address, an interrupt acknowledge, a device write address and 64
cycles without a retire while anything is held. A device read address clears
the write count, because its bracket releases the older entries. Every rule is
judged inside the block on the slot of the trailing copy, which the ports do
not show, so a close whose second condition lies within 2 S + 4 cycles of the
first is also counted as ambiguous. The throughput tests have no bound and
fail only on the checks of their harness or when no figure was measured.

The seq_measure runs print ``MEASURE resync_cycles`` from the charging slot of
the fault, the cycle in which its last retire copy is at the ports, to the
release of the three cores. The line also gives the voted reads and writes
outstanding at the chip-side port in that cycle, counted from the AR and AW
handshakes less the last R beats and the B handshakes. A run fails when fewer
reads than the build's outstanding limit (16 large, 4 small) are outstanding
there, because the load named in the figure is then not met.

Both runs issue one line fill per outstanding slot at a plant latency of 40
cycles just before the faulted record. seq_measure_bp adds the backpressure of
the backpressure test on every channel, and its faulted record follows the
fills after a stall of 18 cycles. Every voted AR has then been accepted at the
charging slot, although the AR channel is held off in 30 % of the cycles, and
the first line has not yet returned. The runs also print the cycle of the last
voted AR handshake before the charging slot and of the first read completed
after it.

The watchdog runs print the distance from the fault at the core ports to the
rise of ``safe_state_o``: ``MEASURE watchdog_cycles`` in seq_no_ack, seq_no_ack_s0,
seq_no_ack_s3, seq_pc1b_s0 and seq_pc1b_s3, from the faulty core's wrong
write-back or, in PC-1b, the lone AR of core 1, and ``MEASURE
rollback_watchdog_cycles`` in rollback_watchdog, rollback_watchdog_s0 and
rollback_watchdog_s3, from the leading pair core's wrong retire copy. A run
fails when the safe state does not come or comes more than 3,000 (400) cycles
after that cycle. The interface specification gives the watchdog no earlier
point that the ports show, so no lower bound is checked. seq_no_ack faults
core 2 at S = 2, and its S = 0 and 3 variants fault the leading core, whose wrong
copy precedes the copies that decide its slot by 2S cycles. Every run with a
recovery also prints ``MEASURE recovery_resync`` and ``MEASURE
recovery_rollback`` with the number of recoveries and the largest distance of
the check in section 3.

The watchdog runs gave the following distances on both builds, with HANG_TIME
at its reset value of 256.

===================================  ===================  =====
Run                                  Measured             Bound
===================================  ===================  =====
seq_no_ack (S = 2), _s0, _s3         2,729, 2,730, 2,736  3,000
seq_pc1b_s0, seq_pc1b_s3             2,986                3,000
rollback_watchdog (S = 2), _s0, _s3  399, 397, 400        400
===================================  ===================  =====

Over every top-level run of ``make test`` (results ``NAME_recovery``), the
largest distance of a recovery that did not end in the watchdog was 382 cycles
for a resynchronization (seq_pc1_s3) and 268 cycles for a rollback
(dual_drain_hold_s0 and _s3), against bounds of 3,000 and 400 cycles. The entry, rejoin
and run-state-loss resynchronizations count from the take of their command,
which the ports do not show, and are not part of this check.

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

The stagger tests gave the figures below in ``make top_tests``. Both builds
gave the same figures except the longest run of back-to-back R beats, which is
64 beats in the large build and 32 in the small build (16 and 4 line fills).
The retire, AW, W, AR and acknowledge paths gave the same figure, which is
listed once as core to chip.

=====  ===============  =========  ================  ================  ===========
S      Core to chip     R or B to  Release offset    Input shift       R stall
       (S + 2)          core 2     cores 1 and 2     errors            cycles
                        (2 + 2S)   (S, 2S)           (0)               (0)
=====  ===============  =========  ================  ================  ===========
0      2                2          0, 0              0                 0
1      3                4          1, 2              0                 0
2      4                6          2, 4              0                 0
3      5                8          3, 6              0                 0
=====  ===============  =========  ================  ================  ===========

The stagger tests also check that core 2 sees every R beat exactly 2S cycles
after core 0 (the R timeline check), so the leading core saw each beat 2
cycles after the voted handshake at every S. The figure at core 2 is that
delay plus its offset of 2S, which is the delay line of the input distributor.

The rollback figures below come from the rollback_latency and
rollback_latency_no_bp runs of ``make test`` (target ``top_tests``) with seeds
1 and 2, at S = 3 and a read latency of 40 cycles. Each run makes three
rollbacks, and every one of them had at least half the outstanding limit of
reads in flight at the mismatch, because the run fails otherwise. Each figure
is the largest ``rollback_cycles`` figure of both seeds, given with the reads
in flight at its mismatch.

=====  ======================  ================  ==========
Build  Backpressure            Reads in flight   Cycles
                               at the mismatch   (<= 400)
=====  ======================  ================  ==========
large  on (rollback_latency)   12                231
large  off (_no_bp)            15                203
small  on (rollback_latency)   4                 190
small  off (_no_bp)            4                 179
=====  ======================  ================  ==========

The throughput figures below are the ``MEASURE`` lines of the throughput runs
of the ``top_tests`` run list (seed 1, S = 2), run through its script without
the other tests. Both modes
are measured over the same records, from the 600th to the last. The steering
trace runs at the plant's read latency of 40 cycles and the store trace at 20
cycles. The store trace is replayed to record 1,655, so that its window spans
five (large) or four (small) of its rounds of 209 or 265 records.

=====  ==========  =======  ===========  ===========  =====  ============
Build  Trace       Latency  TMR          Dual         Ratio  Epochs per
                            (retires     (retires            1,000
                            per cycle)   per cycle)          retires
=====  ==========  =======  ===========  ===========  =====  ============
large  steering    40       0.326        0.242        0.74   41.7
large  stress_mem  20       0.122        0.114        0.93   47.3
small  steering    40       0.291        0.217        0.75   44.8
small  stress_mem  20       0.107        0.105        0.98   37.9
=====  ==========  =======  ===========  ===========  =====  ============

The closes in the same window split by trigger as listed below, in percent of
the closes of the run. No close met the EPOCH_LEN rule or the idle rule, and
every close met at least one condition. The last column counts the closes with
a second condition within 2 S + 4 cycles of the first.

=====  ==========  ======  ==========  ======  ======  ======  =========
Build  Trace       Closes  High-water  Device  Device  IACK    Ambiguous
                           mark        read    write
=====  ==========  ======  ==========  ======  ======  ======  =========
large  steering    162     0.0         43.8    50.6    5.6     9
large  stress_mem  50      50.0        30.0    20.0    0.0     10
small  steering    156     0.0         44.2    50.6    5.1     0
small  stress_mem  40      50.0        30.0    20.0    0.0     8
=====  ==========  ======  ==========  ======  ======  ======  =========

High-water closes do not dominate. The steering loop reads the torque sensor
and writes the gate driver in every period, so device accesses close every
epoch before four normal writes are held. The store trace closes most often at
the high-water mark, but at half of its closes (5 of the 10 closes of each
round), because its device reads and writes close the rest. The store trace
runs at 20 cycles because at 40 cycles its dual-mode run over the whole trace
takes more than 65,535 cycles, beyond which the dual-mode harness cannot
predict the pair bucket.

The high-water mark is 4 held entries of 32, not the 24 of the architecture
plan, because up to 28 stores can still need an entry between the close
trigger and the halt (interface specification, sections 9.1 and 15.4, D12).
On the store trace the mark is still the largest single trigger at no more
than half of the closes, and dual mode keeps 93% to 98% of the TMR retire
rate there, so rule 5 of section 4 of the interface specification was not
tightened.

The self_test_stuck runs gave the figures below. Each run received exactly one
code, SELF_TEST on the forced lane with the position that the walk held when
the compare was forced. The delay is counted from the last cycle at
SELF_TEST_RATE 0 to the code on the collection port, and its limit is the walk
period of section 4.3 at SELF_TEST_RATE 4. The figures were measured by
``dv/tb/run_top.sh``, the runner of ``make top_tests``, on the self-test runs
of its list (seed 1, both builds).

=====  =====  ===========  =========  ========
Build  Lane   Position     Delay      Limit
              (core, bit)  (cycles)   (cycles)
=====  =====  ===========  =========  ========
large  RET0   0, 193       8          3960
large  RET1   0, 203       8          3960
large  AW     2, 62        9          1242
large  W      1, 129       9          2610
large  AR     2, 62        9          1242
large  IACK   2, 4         9          90
small  RET0   0, 48        181        2232
small  AW     1, 11        9          1098
small  W      2, 47        9          1314
small  AR     1, 10        9          1098
small  IACK   0, 0         9          90
=====  =====  ===========  =========  ========

The RET0 test of the small build waited 172 cycles longer for an idle cycle of
the retire lane, in which 178 records were voted with the compare forced.

The period results of the self-test runs fail on both builds and are listed
as known issues. With no traffic (walk_order, SELF_TEST_RATE 6) the retire
lanes passed a position every 8 cycles on average, which is the walk step of
section 4.3, while each of the 864 position changes of the bus lanes seen
in that run on the large build came 9 cycles after the previous one. The bus
lanes therefore need SELF_TEST_RATE + 3 cycles a position, one cycle more than
the bound. Under traffic the lanes are slower still. At SELF_TEST_RATE 4 the
large-build stuck runs measured 7.3 cycles a position on AR (135 positions in
990 cycles) and 8.2 on RET0 (139 in 1,146), so a full walk of RET0 would take
about 5,440 cycles against its period of 3,960. At SELF_TEST_RATE 1 the RET0
walk of walk_dual passed no position in the 58 cycles after the cores were
released.

Failing results are listed with their reasons in ``dv/tb/known_issues.txt``.
``top_tests`` reports them as KNOWN and does not fail on them. A failure that
is not listed fails the run. The list holds the period results of the
self-test runs (section 4.3), 12 on the large build and 10 on the small one.
Every other result of the 859 top-level runs of ``make test`` passed on both
builds, the lone-wait tests of section 5.2 included, which failed before the
hang stamps of the bus lanes.

8. Limits
=========

A failing dual-mode test stops at its first failure, so a dual-mode failure
listed in ``dv/tb/known_issues.txt`` would leave the checks beyond it unrun.
The rollback_watchdog runs of that list judge their safe state after the run,
and their ``NAME_recovery`` failure does not stop it, so every check of these
runs is made. The dual-mode counter prediction holds
both faults of PC-2 and drops, at a block reset, the charges of faults that
are not armed again. The number of
lanes charged by a mismatch of a dual_kind test comes from the port timing of
the pair (section 4.1), which does not model a bus decision held back by the
outstanding limit or by a full voted output. The protocol cases that depend on an exact
cycle (PC-2, PC-4, PC-8, PC-10, PC-14) place the fault by program position or
by events at the ports. In ``pc10`` and ``pc11`` the load issues before the
close of its store passes, so no voted read meets a released write and the
cover points ``store_hold.read_over_unanswered_write`` and
``store_hold.read_over_unissued_write`` stay at zero there. ``pc9`` delays the
response of a word that its directed stores do not write, so its write
responses return in order. ``dual_read_unanswered``, ``dual_read_unissued`` and
``dual_same_word_ooo`` reach these states and fail when they do not.
``reset_rollback_held`` has no bus access in the first cycle after the reset,
because the cores are released later, and checks a register read there.

Shadow-state ECC errors and a self-test miss cannot be caused from the ports.
``ecc_corr``, ``ecc_uncorr``, ``walk_miss_iack`` and ``self_test_stuck_LANE``
raise ECC_CORR, ECC_UNCORR and SELF_TEST through the upset points that the
implementation description (section 8) names. A stuck compare is forced only
while the walk is held at SELF_TEST_RATE 0, so a miss of a test already in
flight is not exercised. The bucket leak is exercised at the top level by
bucket_leak only, because LEAK_PERIOD is raised in every other faulty run. The
error pair is checked against the first signaled code offered to the
collection unit, not against the cycle of the fault inside the block.

The core models wait for the data of every load, so a normal read follows a
device read into the block only in ``safe_dual_held_ar``, which sets
``load_behind_device`` in the testbench configuration. The core models then
issue the normal load that directly follows a device load while the device
load waits for its data, as a core with a non-blocking load unit does, unless
its address register is the device load's destination. Section 4 of the
specification allows this, because a normal read waits only for older writes.
The bus voter's decision is not visible at the ports, so ``safe_dual_held_ar``
counts a read as decided when both pair copies were transferred at least
S + 2 cycles before the rise, within which section 3.2 presents a read on the
voted master. ``safe_dual_held_dev`` holds a device read in its bracket behind
released writes that the chip holds on m_aw. These tests find the held state
at the ports and must see it in the rise cycle, or they fail with a setup
error.
In reset_mid the plant is reset together with the block, and only reset_stale
keeps a response of the plant across a block reset.

random_fault does not draw slow_rready or slow_bready, because these need the
stall of their own program. The cycle in which a LATE response charge is raised
is not checked, only its core, lane and bit and the window edge of
rready_window_in and rready_window_out, for read data only. Where the lane of
a first disagreement depends on timing (a load or store that differs first
after a register corruption, or a hung core with a request waiting), the
number of lanes charged comes from the port timing of the copies (section 3),
which does not model a bus decision held back by the outstanding limit or by a
full voted output. Counter saturation is checked in unit_fault_class only.

The recovery bounds of section 3 cover the faults that the testbench injects
into a core. A resynchronization after a power domain left its run state is
not held to a bound, because it starts only once the domain runs again and its
watchdog counts from the engine's take of the command (interface
specification, section 10.1), which the ports do not show. Neither is a
dual-mode entry or a rejoin, whose watchdogs also count from the take (section
16.2). For a pair copy left alone the fault cycle is the latest point the
specification allows for the mismatch, so a rollback that the block starts
earlier is held to a looser bound, and a lone copy that the block never takes
as a mismatch is left to the checks of section 4.1. The interface
specification starts the resynchronization and rollback watchdogs at the fault
or the mismatch (sections 8 and 9.4) and, in section 16.2, at the engine's
take, so the watchdog runs check no lower bound, and a watchdog that expires
early is caught only where it ends a run that expects no safe state.

9. Formal proofs
================

``make formal`` runs SymbiYosys on harnesses in ``dv/formal`` that drive one
unit from reset at reduced sizes. Each harness keeps a reference of its own,
the sequence numbers of the held writes or the reads in flight per ID, and
states the rest of the block as assumptions. The rollback unit allocates a
single-beat write only with room and never in a discard, and a discard never
meets a release. The voted master answers only a write whose AW and W it has
taken, in order per ID, and returns read beats in order per ID. A full proof
(``abc pdr`` or k-induction) holds at every depth, and a bounded proof holds
up to its depth in cycles from reset. A failed or undecided proof fails the
target.

The bus voter harness drives one fault-free request stream on the leading
timeline and hands it, with the leading readies, to the two fault-free cores at
their offsets. The vote mask is full in TMR mode, so core c runs at offset c x
S. The third core is free on every lane in every cycle, so its requests may
differ in value, come early, late or never, or be extra, and it transfers
whenever its own delayed ready is high. The fault-free core holds a request
until it is taken and issues bursts of one or two beats, as a fixed pattern of
lengths gives them, with WLAST on the last beat. The chip's readies are free.
It reports a write done only after its AW and WLAST and a read done only after
its AR, and may raise the safe state in any cycle, after which it stays high.
The stop inputs are free. The harness watches one symbolic position of each
lane, so every position within the depth is checked. Each task carries traffic
on its own lanes and holds the requests of the others low. The sizes are listed
below.

==================================  ==========================================
Size                                Value
==================================  ==========================================
Slot depth                          8
Window                              2 cycles
Stagger S                           1, offsets 0, 1 and 2
Outstanding transactions            2 per direction
AW and AR record                    4 bits: 1-bit ID, 2-bit address, 1-bit
                                    length
W record                            4 bits: 2-bit data, 1 strobe, last
Acknowledge record                  2-bit cause
Hang time                           Any value of at least 2S + window (4)
==================================  ==========================================

The slot depth cannot be reduced further, because the leading ready keeps two
times the largest stagger of the specification (6 slots) free whatever S is.
Depth 8 keeps 2S + window + 2 within the slot depth, as the shipped builds do,
and the window is at least 2S.

The store-hold, read-merge and bus voter harnesses also have cover tasks, which
must reach a free, a head held by a snapshot, a full buffer, a discard of held
entries and two open writes of one ID in the store-hold buffer, merged beats of
a burst, of a read behind another read of its ID and of a wrap burst in the
read merge, and in the bus voter a VALUE, LATE and LONE charge and a third
voted beat on every lane, an AHEAD charge on the acknowledge lane and a
two-beat burst on the voted master (tasks ``cover_iack`` and ``cover_aw_w``, at
the depth of their proofs). The harnesses were run on copies of the RTL with a
planted fault, and each copy failed. In the store-hold buffer a bounded run of
depth 14 caught a drain of unreleased entries, a free under a snapshot, an
early response without a handshake, a W beat sent twice, a response search that
starts at entry 0 and a write that does not wait for older writes to its word,
and the progress proof caught responses of one ID that are never marked. In the
read merge a bounded run caught a slot that takes a beat without waiting for
older reads of its ID and one that starts with no older read counted (depth 6),
and a slot freed at its first beat (depth 8). A classifier that counts the
absent lane failed ``formal_fault_class``.

The bus voter harness was run on copies of ``opk_bus_voter`` renamed and
wrapped in a shell that plants one fault at its ports or in its configuration.
These are deliberate test bugs. The following table lists the first failing
assertion that ``abc bmc3`` reported for each, with its cycle from reset. For
``a_rpt_no_event`` every other assertion was removed, because a report check of
the same slot fails in the same cycle.

==============================================  ======  ======  ==================
Deliberate test bug                             Task    Cycle   Caught by
==============================================  ======  ======  ==================
Bit 0 of the voted AR inverted                  ar      4       ``a_out_value``
Bit 1 of the voted acknowledge inverted         iack    3       ``a_out_value``
WLAST of the voted W inverted                   aw_w    4       ``a_out_value``
A voted AR in the first cycle after reset       ar      1       ``a_out_behind``
Acknowledge copies of core 2 taken from core 1  iack    3       ``a_out_behind``
Core 0 added to every charge                    ar      6       ``a_rpt_core``
Every charge given as NO_MAJORITY               ar      6       ``a_rpt_kind``
Forward flag cleared in every report            ar      6       ``a_rpt_forward``
VALUE charges given as LONE                     ar      6       ``a_rpt_no_event``
A clean report in the first cycle after reset   ar      1       ``a_rpt_after``
LATE charges given as VALUE                     ar      7       ``a_rpt_late``
LATE charges given as AHEAD                     ar      7       ``a_rpt_late``
Window one cycle longer than the harness        ar      8       ``a_rpt_late``
Reports with a charge dropped                   ar      7       ``a_rpt_value``
Lowest differing bit one too high               ar      6       ``a_rpt_value``
Multi-bit flag inverted                         ar      6       ``a_rpt_value``
VALUE charges cleared                           ar      6       ``a_rpt_value``
Core 1 charged in every clean report            ar      6       ``a_rpt_clean``
Voted AR payload changed while held             ar      5       ``a_out_stable``
Safe state ignored                              aw      4       ``a_safe_aw``
Safe state ignored                              ar      4       ``a_safe_ar``
Voted AW delayed by one cycle                   aw_w    4       ``a_w_after_aw``
Writes reported done in every cycle             aw_w    8       ``a_wr_limit``
Reads reported done in every cycle              ar      8       ``a_rd_limit``
Stop of AW ignored                              aw      1       ``a_stop_aw``
Stop of AW and AR ignored                       ar      1       ``a_stop_ar``
==============================================  ======  ======  ==================

The proofs are listed below. Each property of the store-hold buffer, the read
merge and the classifier is also a concurrent assertion of the unit, which
runs in Verilator with ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 34 20 12 8 26

   * - Property
     - Unit and sizes
     - Proof
     - CPU time
     - Target and assertions
   * - Nothing from an unreleased entry reaches the voted master. Every
       released write leaves once, in program order, with its own address,
       ID and data.
     - ``opk_store_hold``, 4 entries, 1-bit ID, 4-bit address, 8-bit word on
       a 16-bit bus
     - Full
     - 296 s
     - ``formal_store_hold_safety``; ``a_drain_released``,
       ``a_out_released``, ``a_aw_once``, ``a_w_once``
   * - A write leaves only when every older write to its word has its
       response, and a device write when every older write has.
     - As above
     - Full
     - (same run)
     - ``a_word_order``, ``a_device_order``
   * - Entries free in order from the head, only after their response and
       early response, and a discard cuts the buffer at its tail.
     - As above
     - Full
     - (same run)
     - ``a_free_in_order``, ``a_pointer_order``
   * - An entry under a read snapshot is never freed.
     - As above, snapshot mask free
     - Full
     - (same run)
     - ``a_free_not_pinned``, ``a_pin_kept`` of ``opk_rollback``
   * - Early write responses reach the cores in allocation order, so in order
       per ID, one per entry and with the entry's ID.
     - As above
     - Full
     - (same run)
     - ``a_okay_order``
   * - While a released write has no response, the drain makes an AW, W or B
       handshake within 5 cycles (4 fails), so every released write has its
       response within 3 x 2 x 5 = 30 cycles. The master takes a handshake
       after at most 2 stall cycles and answers within 3.
     - ``opk_store_hold``, 2 entries, other sizes as above
     - Full
     - 33 s
     - ``formal_store_hold_progress``; ``a_drain_unblocked`` (one step)
   * - Every entry under the snapshot of a read in flight is pinned until the
       read's last beat. With no read in flight the merge is idle.
     - ``opk_read_merge``, 4 entries, 2 IDs, 2 reads per ID, 16-bit word,
       14-bit address. A 64-bit bus (8 beats a line) with 2 slots takes the
       engine per slot. A 128-bit bus (4 beats) with 4 slots takes the
       engine per beat position.
     - Full
     - 10 s, 44 s
     - ``formal_read_merge_pin``, ``_beat_pin``; ``a_pin_kept`` of
       ``opk_rollback``
   * - Each beat is merged only from the snapshot of the oldest read of its
       ID, on the lanes of the snapshot entry's word.
     - As above, addresses in one line of two pages
     - Bounded, depth 6 (both)
     - 14 s, 37 s
     - ``formal_read_merge_merge``, ``_beat_merge``; ``a_one_slot``,
       ``a_skip_distinct``, ``a_overlay_ready``
   * - The counters of the absent lane RET1 stay at zero.
     - ``opk_fault_class``, small build
     - Full
     - 1 s
     - ``formal_fault_class``; ``a_absent_lane_quiet``
   * - A single faulty core is masked in TMR mode.
     - ``opk_retire_align`` and ``opk_wb_voter``, 8-bit records, 8-deep
       ring, 4-cycle window, stagger 0 or 1
     - Bounded, depth 12
     - 176 s
     - ``formal_align_voter``
   * - With one faulty core, the voted AW, W, AR and acknowledge streams are
       the fault-free stream, in order, with no beat lost, repeated or voted
       ahead of it.
     - ``opk_bus_voter``, sizes as listed above
     - Bounded, depth 12 (AW, AR), 13 (acknowledge), 10 (AW with W)
     - 24 s, 36 s, 51 s, 41 s
     - ``formal_bus_voter_aw``, ``_ar``, ``_iack``, ``_aw_w``;
       ``a_out_value``, ``a_out_behind``
   * - Every report charges the faulty core alone, with VALUE, LATE, AHEAD or
       LONE, and every closed slot is forwarded.
     - As above
     - As above
     - (same runs)
     - ``a_rpt_core``, ``a_rpt_kind``, ``a_rpt_forward``
   * - While the faulty core has sent no more beats than the fault-free core,
       the n-th slot report comes after both fault-free copies of slot n and
       charges the faulty core exactly when its n-th copy differs (VALUE, with
       the lowest differing bit and the multi-bit flag) or is not in by the
       window end (LATE), and no AHEAD or LONE charge is made.
     - As above
     - As above
     - (same runs)
     - ``a_rpt_after``, ``a_rpt_value``, ``a_rpt_late``, ``a_rpt_clean``,
       ``a_rpt_no_event``
   * - A voted beat held by the chip keeps its payload, no AW or AR newly
       appears after the safe state rises, a W beat appears only once its AW
       is on the voted master, at most the outstanding limit of transactions
       is in flight per direction, and the AW and AR leading readies are low
       while stopped.
     - As above
     - As above
     - (same runs)
     - ``a_out_stable``, ``a_safe_aw``, ``a_safe_ar``, ``a_w_after_aw``,
       ``a_wr_limit``, ``a_rd_limit``, ``a_stop_aw``, ``a_stop_ar``

The times are solver CPU times in ``make formal``, and the two cover tasks
of the store-hold buffer and the read merge take 4 s together. With two proofs
at a time on a machine shared with other jobs (load average about 28 on 8
cores), ``make -j 2 formal`` took 19 min 54 s, of which the store-hold safety
proof alone took 1,193 s. The bus voter tasks were timed with ``make
formal_bus_voter``, which runs them one after another. Its six tasks took
205 s of CPU time, of which the two cover tasks took 23 s and 24 s, and 4 min
14 s of wall time at a load average of about 25 on 8 cores. A run before the
last reformatting of the harness took 25 s, 31 s, 34 s and 30 s for the four
proofs at a similar load, so the figures vary by up to half with the load.

The merge proof checks that each byte comes from memory or from the right
snapshot, not that it is the newest snapshot entry's byte. The full
comparison grew about fourfold in solver time per cycle and was stopped at
depth 3. The read values are checked by the rollback unit test
(``rollback_read_value``). The progress bound holds for a master that
answers in bounded time and is proved on two entries only, because the proof
on four entries was still open after a 10-minute run.

The safety proof runs on 4 entries because the buffer is indexed by pointer
bits, so its size is a power of two, and 4 is the least that holds a write
behind two older open writes. On 2 entries the word and device order could not
tell every older write from the head alone, no response of one ID could pass
an open write of the other ID while a younger write of its own ID waits, and
the head, issue, release and tail pointers could never all differ.
Wrap-around, a full buffer and a discard of held entries are reached on 2
entries too, where the proof took 10 s of CPU time against 296 s on 4 entries
(``formal_store_hold_safety``, on a machine shared with other jobs).

The bus voter proof is bounded. Depth 12 covers the slot depth, two times the
stagger and the window on the AW and AR lanes, and the acknowledge lane runs to
depth 13, the first depth at which an AHEAD charge is reported. The AW and W
task stops at depth 10, because depth 12 alone took 203 s of CPU time. A core
transfers only while its own ready is high, and the leading ready keeps every
core within the slots, so no AHEAD charge was reached on AR within depth 14 and
only the acknowledge lane exercises one. The lanes are proved one at a time
(AW with W), so traffic on AR and on the acknowledge lane never meets traffic
on another lane. Stagger 0, 2 and 3, dual mode, changes of the vote mask and
self-test requests are not covered. The check of each slot report stops once
the faulty core has sent more beats than the fault-free core, because a copy
dropped as AHEAD leaves its slot count behind, and from then on a report is
checked only for charging the faulty core alone. No property shows that a beat
is voted within a bound, so a beat that stays in its slot fails no check
within the depth. A k-induction proof would need invariants on the voter's
internal state, and an ``abc pdr`` run on the AR lane, with an earlier harness
in which the stagger and the order of the cores also varied, was stopped after
12 minutes with some of its properties still open.

The equivalence proof of mutant M21 on the small build ties the counter
inputs of the absent lane to zero, which ``formal_fault_class`` shows that
``opk_fault_class`` does from reset on.

10. Registers and error signaling
=================================

The register file, the error pair and the fault codes are checked by the
register tests of the top-level testbench and by the unit testbench of the
fault classifier (``make unit_fault_class``). The unit testbench drives the
classifier ports directly and compares every output in every cycle with its
own model of sections 6.2 to 6.4 of the interface specification, so it covers
the single classifier cycles that no top-level run can raise: two cores
charged on different lanes in one cycle, a charge while another core is
excluded, a single charge on a lower lane with two cores charged or no
majority on a higher lane, a late pulse that meets a report, the code order
of one cycle, bucket thresholds and drain, the pair bucket and counter
saturation and clear.

The table below maps each item to its tests. Open means that no test checks
the item in full. The statuses rest on reading the tests and on the known-issue
list. Of the tests in the table, regs_sweep, status_resync_cN and
unit_fault_class were run on both builds for it.

======================  =============================  ==========================================
Item                    Tests                          Status
======================  =============================  ==========================================
Register fields         regs, regs_rules,              Partly. MODE request and status, deny,
                        regs_same_w1c,                 EPOCH_LEN, REJOIN_ON_QACTIVE, counter
                        regs_same_clear,               readout and clear, FAULT_STATUS and
                        counter_clear, signal_mask,    LOCK are each checked by one of these
                        dual_entry, dual_exit,         runs. status_resync_cN requires the
                        dual_deny_entry,               resynchronization bit high with the
                        dual_rejoin_qactive,           faulty core excluded and out of the vote
                        rollback_latency, regs_sweep,  mask, then three cores voting. STATUS is
                        status_resync_cN               compared under a mask at idle points of
                                                       the dual-mode runs, and its sequence
                                                       bits are polled during rollbacks,
                                                       rejoins and resynchronizations
                                                       (section 11.3). PAIR_BUCKET is
                                                       compared exactly in every dual-mode
                                                       run.
Tied inputs             none                           Open. No test or check looks for tied
                                                       inputs of the register file or the
                                                       error signaling. Fields that tests see
                                                       change cannot be tied, and the
                                                       rollback and rejoin bits of STATUS
                                                       must be seen high (section 11.3).
Register header         none                           Open. The header was read against
                                                       section 12 of the interface
                                                       specification by hand and matched. No
                                                       test compiles it.
APB access, PSLVERR     regs, regs_rules, regs_sweep   Covered. regs_sweep reads and writes
                                                       every word address, the misaligned
                                                       addresses below 0x180 and every
                                                       lockable field before and after LOCK,
                                                       against the register model, and checks
                                                       that only a reset clears LOCK.
Configuration parity    parity_REG, 12 registers       Covered, a field bit and the parity bit
                                                       of each read-write register.
Fault codes             next table, unit_fault_class   Partly. Exact values for the kinds named
                                                       in the next table, the field rule of
                                                       section 6.4 for the others.
Counters                every run, unit_fault_class    Partly. Every run reads every COUNTER
                                                       at its end against the model (section
                                                       3). Runs whose first lane depends on
                                                       timing take the number of lanes charged
                                                       from the port timing of the copies
                                                       (sections 3 and 4.1). The unit test
                                                       checks every counter in every cycle.
TRANSIENT bit           every run, unit_fault_class    Covered by the field rule, bit 0.
LATE response cycle     rready_window_in,              Open at the top. The window edge is
                        rready_window_out              checked for read data only, not the
                                                       cycle of the charge.
Self-test walk          walk_order, walk_traffic,      Covered. walk_order reads each lane
                        walk_miss_iack, walk_resync,   through 3 W + 1 passed positions.
                        walk_dual,                     walk_resync and walk_dual run at
                        self_test_stuck_LANE           SELF_TEST_RATE 1 through a
                                                       resynchronization and through a
                                                       dual-mode session (entry, rollbacks
                                                       on RET0 and W, rejoin). Every lane must
                                                       pass further positions after each
                                                       sequence, every read must match the
                                                       walk order with a count that never
                                                       falls, no SELF_TEST code may appear,
                                                       and the streams are the fault-free
                                                       ones. A miss is raised on every lane
                                                       by a forced compare only.
======================  =============================  ==========================================

The fault kinds of section 6.4 are raised and checked by the tests below. The
field rule of section 6.4 (core 3, lane 0 or bit 0 where the kind carries
none) is applied to every code of every run.

=============  ==================================  ========================================
Kind           Raised by                           Checked
=============  ==================================  ========================================
VALUE          single_flip_wb_cN,                  Core, lane and bit against the model
               single_flip_w_cN,
               single_wrong_aw_cN,
               single_wrong_ar_cN
LATE           single_late_cN, single_hang_cN,     Core and lane, bit 0
               single_slow_rready_cN,
               single_slow_bready_cN
AHEAD          single_run_ahead_cN                 Core and lane, bit 0
LONE           single_lone_ar_cN,                  Core and lane, bit 0
               single_lone_ret_cN
NO_MAJORITY    split_ret, split_aw, fcu_overflow   Core 3, lane of the test table, bit
COMMON_CAUSE   double_word, same_cycle,            Core 3, lane against the model, bit 0
               common_lane, safe_state
TRANSIENT      every single-fault run              Core and lane of its charge, bit 0
PERMANENT      perm_code, perm_cN_sS               Core and lane of its charge, bit 0
RESYNC_DONE    resync_KIND_cN, seq_*               Core and lane 0
ROLLBACK       dual_mismatch_cN_LANE,              Core 3, field rule
               rollback_latency
WATCHDOG       seq_no_ack, rollback_watchdog       Field rule
ECC_CORR       ecc_corr                            Exactly one code, field rule
ECC_UNCORR     ecc_uncorr                          Exactly one code, field rule
CFG_PARITY     parity_REG                          Exact value
SELF_TEST      walk_miss_iack,                     Exact value, the position of the walk
               self_test_stuck_LANE
QCH_DENY       dual_deny_entry, dual_deny_edge     Core of the deny, field rule
BUS_ERROR      dual_bus_error                      Core 3 and lane AW, bit 0
OVERFLOW       fcu_overflow                        Core 3, position after the 16 oldest
REJOIN_DONE    dual_exit, dual_rejoin_qactive      Core of the rejoin, field rule
=============  ==================================  ========================================

11. Mode and power
==================

11.1 Tests
----------

The mode and power manager is exercised by the dual-mode tests of section 4
and by the mode_* tests below. They run at S = 2 with seed 1 on both builds,
and mode_round_trip, mode_deny_write, mode_rollback_exit, mode_qch_exit_deny,
mode_rejoin_counters and mode_qch_rejoin_change also at S = 0 and 3 (suffix
``_s0`` and ``_s3``). They are part of the run list of
``top_dual_tests``, and every one of them checks
the voted streams, the codes, the epoch rules and the final memory of
sections 3 and 4 in addition to its own expectations. The random programs of
mode_round_trip, mode_deny_write, mode_deny_qactive and mode_deny_continue
have 3,600, 4,800, 3,400 and 3,200 operations, so that 29 % to 38 % of their
records follow the last round. The added tests are listed below.

=======================  ==============================================================
Test                     Purpose
=======================  ==============================================================
mode_round_trip          Entry by a MODE write, rejoin by a MODE write, entry again and
                         rejoin on QACTIVE, with traffic running throughout
mode_deny_write          Ten entries, each followed by a rejoin by a MODE write. The
                         controller holds the quiescence request and is told to deny
                         it -20, -2, -1, 0, 1, 2, 3, 4, 6 and 200 cycles from the
                         start of the write, whose access phase ends 2 to 3 cycles
                         after it starts. QDENY falls 0, 1, 3, 10 or 200 cycles after
                         QREQn rises.
mode_deny_qactive        As mode_deny_write with the rejoin started by QACTIVE (offsets
                         -20, -1, 0, 1, 2, 4 and 200)
mode_deny_continue       Deny 200 cycles before the rejoin, QDENY falling 0, 1, 2, 5
                         and 600 cycles after QREQn rises
mode_perm_deny_cN        Permanent fault on core N (0 to 2) whose quiescence request is
                         denied; core held in reset and clock-gated, QCH_DENY, and a
                         later MODE write of TMR leaves dual mode in place
mode_rollback_exit       Mismatch on core 0 while the controller takes 2,500 cycles to
                         answer the power-up (QREQn high, QACCEPTn low)
mode_rollback_qactive    As mode_rollback_exit with the rejoin started by QACTIVE and
                         the mismatch on core 1
mode_rollback_continue   Mismatch on core 1 while QDENY is held 2,500 cycles after
                         QREQn rises
mode_write_entry         MODE write of TMR while the entry halt is under way; mode_o
                         must still read TMR when the write ends, and the entry must
                         complete before the rejoin runs
mode_write_copy          MODE write of dual in the rejoin's copy phase; the rejoin must
                         complete before the new entry runs
mode_reset_tmr           Block reset in TMR mode in mid-traffic
mode_reset_denied        Block reset in dual mode with the dropped core denied
mode_reset_copy          Block reset in the copy phase of a rejoin
mode_reset_safe          Safe state from the pair bucket (PAIR_THRESHOLD 16), then a
                         block reset; the program runs again without a safe state
mode_rejoin_minstret     Rejoin by a MODE write in a program with a minstret read every
                         20 to 60 operations. Every minstret read that core 2 retires
                         after the rejoin must return the count of the program up to
                         it, and the minstret written to every core at a restore must
                         equal the non-trap records before the restore point (result
                         ``NAME_minstret``)
mode_qch_late_deny       QDENY rises on the stopped channel of core 2 with QREQn low;
                         no deny bit and no QCH_DENY, core 2 held in reset, and the
                         rejoin powers it up with one exit handshake
mode_qch_late_accept     QACCEPTn falls on the denied channel of core 2 with QREQn low;
                         the deny bit stays set with one QCH_DENY, and the rejoin runs
                         without power-up
mode_qch_withdraw        The accept, then in a second round the deny, is withdrawn with
                         QREQn low; the channel keeps its first answer, and each rejoin
                         raises QREQn and completes
mode_qch_deny_copy       QDENY rises on core 2 in the copy phase of its rejoin and falls
                         300 cycles later; the rejoin completes into TMR mode with core
                         2 out of the vote mask, and core 2 is resynchronized with
                         RESYNC_DONE and no TRANSIENT code or counter charge
mode_safe_status         Safe state from the pair bucket while the entry's quiescence
                         request of core 2 waits for its answer; STATUS in the safe
                         state, a deny that arrives there (deny bit and QCH_DENY), and
                         a MODE write of TMR that starts no rejoin (result
                         ``NAME_safe_status``)
mode_qch_exit_deny       QDENY rises on core 2 20 cycles into the 200-cycle exit
                         handshake of a rejoin by a MODE write and stays high for 400
                         cycles, past the rise of QACCEPTn. Core 2 must stay in reset
                         and out of the vote mask with no deny bit, the mode must stay
                         dual until QDENY falls, and the rejoin must then complete
                         with one exit handshake and no QCH_DENY code. It also runs at
                         S = 0 and 3.
mode_rejoin_counters     As mode_rejoin_minstret with mcycle reads mixed in, at S = 0,
                         2 and 3. At the rejoin every core must be written the mcycle
                         that the model of core 0 counted up to its halt acknowledge.
                         After the rejoin every voted minstret read must equal the
                         program's count, every voted mcycle read and every mcycle read
                         of core 2 the count of the core model that retired it first,
                         with at least 5 of each (result ``NAME_rejoin_counters``)
mode_qch_entry_change    Four entries, each followed by a rejoin by a MODE write. The
                         controller answers the entry's request and changes the answer
                         one cycle later, with the accept withdrawn, QDENY raised after
                         the accept, QACCEPTn lowered after the deny and the deny
                         withdrawn. STATUS, the deny bit and the held core are checked
                         100 cycles later, and the power-up handshakes, accepts,
                         denies and QCH_DENY codes must follow the first answers.
mode_qch_rejoin_change   As mode_qch_entry_change with the request held unanswered
                         until a rejoin by a MODE write waits for it. The answer and
                         its change (1 or 2 cycles later) then reach the block before
                         it raises QREQn. It runs at S = 0, 2 and 3.
=======================  ==============================================================

The reset_close test resets the block two cycles after an epoch close has
halted the leading pair core.

The reset_start test holds the three power domains stopped for 40, 55 and 47
cycles after every reset. It resets the block in mid-traffic and then inside
each of the next three start sequences: 20 cycles after the reset while the
channels are held, two cycles after every channel reaches its run state with
no core released, and one cycle after core 0 leaves reset while core 2 is
still held. The run fails when a reset point is not met at the ports.

Every block reset of these tests and of the reset_* tests is followed by a
STATUS read whose setup phase is in the first cycle after reset. It must read
TMR mode, no sequence, no permanent core and no safe state. The program then
runs again from the start and must complete with exact streams.

11.2 Requirement coverage
-------------------------

The table below maps every test and target of the mode and power requirements
to the top-level tests that cover it. A status of passes means that every
result of every listed run passed on both builds. Known failures are named
with their entry in ``dv/tb/known_issues.txt``.

=============================================  ==============================  ==================
Requirement                                    Tests                           Status
=============================================  ==============================  ==================
TMR to dual by register, traffic throughout,   dual_entry, dual_exit,          Passes
streams equal to the fault-free program        mode_round_trip
Dual to TMR by register, same checks           dual_exit, dual_qch_random,     Passes
                                               mode_round_trip
Rejoin on QACTIVE, same checks                 dual_rejoin_qactive,            Passes
                                               mode_round_trip,
                                               mode_deny_qactive
Deny of a pending request arriving before,     mode_deny_write at S = 0, 2     Passes
at or after the rejoin request                 and 3, mode_deny_qactive,
                                               dual_deny_edge, pc7_s0, pc7_s3
Rejoin of a channel already denied, QDENY      dual_deny_entry,                Passes
falling 0 to 600 cycles after QREQn rises      mode_deny_continue
Deny of the quiescence request at dual entry   dual_deny_entry,                Passes
                                               mode_perm_deny_c0 to c2,
                                               mode_reset_denied
Permanent fault on each core, automatic        perm_c0_s0 to perm_c2_s3        Passes
entry, pair released with offsets 0 and S
Added latency after a permanent fault, S = 0   perm_c0_s0 to perm_c2_s3        Passes for retire,
to 3                                                                           AR, R and irq_i;
                                                                               AW, W and the
                                                                               acknowledge are
                                                                               held (section 9.5)
Second permanent fault, safe state             perm_second, pc2_s0, pc2_s3     Passes
Rollback within 400 cycles on a mismatch in    pc8b_s0, pc8b_s3,               Passes, figures in
the Q-Channel phase, slow controller           mode_rollback_exit,             section 11.4
                                               mode_rollback_qactive,
                                               mode_rollback_continue
MODE writes during a resynchronization, a      mode_resync, mode_rollback,     Passes
rollback, a rejoin, an entry and a rejoin      mode_rejoin, mode_write_entry,
copy phase                                     mode_write_copy
Block reset in TMR, dual and safe mode, first  mode_reset_tmr, reset_dual,     Passes
access in the first cycle after it             mode_reset_denied,
                                               mode_reset_safe
Block reset during a resynchronization, an     reset_resync, seq_reset_copy,   Passes
entry, a rollback, an epoch close and a        reset_entry, reset_rollback,
rejoin (Q-Channel and copy phase)              reset_close, reset_rejoin,
                                               mode_reset_copy
Block reset during the start sequence after    reset_start                     Passes
reset
Block reset during the resynchronization       power_loss_reset_c1,            See section 11.7
after a run-state loss (halt and copy step)    power_loss_reset_copy_c2
PC-1, PC-3 and PC-6                            seq_pc1, seq_pc3, seq_pc6,      Passes
(resynchronization)                            each at S = 0 and 3
PC-1b (watchdog at most 3,000 cycles after     seq_pc1b_s0, seq_pc1b_s3        Passes
the lone AR at the core port)                                                  (section 6)
PC-2 (fault during entry)                      pc2_s0, pc2_s3                  Passes
PC-7, PC-7b, PC-8 and PC-8b (rejoin)           pc7, pc7b, pc8, pc8b, each at   Passes
                                               S = 0 and 3
A core out of its run state is never in the    Port checks of section 9.3      Passes in the
vote mask                                                                      mode_* runs
Mask and offsets change only at a release      Port checks of section 9.3,     Passes in the
                                               release offsets of section 4    mode_* runs
Every Q-Channel output change follows the      Power-controller model in       Passes
protocol                                       every dual-mode run, port
                                               checks
minstret of the rejoined core, and minstret    mode_rejoin_minstret, state     Passes
written at every restore                       writes of every dual-mode run
mcycle written at a rejoin, voted minstret     mode_rejoin_counters at S = 0,  See section 11.6
and mcycle reads after it                      2 and 3
STATUS rejoin, rollback and                    ``NAME_status`` of every        See section 11.6
resynchronization bits during their sequences  dual-mode and mode run
QDENY after an accept, QACCEPTn after a deny   mode_qch_late_deny,             See section 11.6
and withdrawn answers while QREQn is low       mode_qch_late_accept,
                                               mode_qch_withdraw,
                                               mode_qch_entry_change,
                                               mode_qch_rejoin_change at S =
                                               0, 2 and 3
Loss of the dropped core's run state in the    mode_qch_deny_copy              See section 11.6
copy phase of its rejoin
Run state lost without a request in TMR and    power_loss_*                    See section 11.7
dual mode, with a second fault and during a
resynchronization
STATUS in the safe state, a deny there, no     mode_safe_status                See section 11.6
rejoin started by a MODE write of TMR
QDENY rising in the exit handshake of a        mode_qch_exit_deny at S = 0, 2  See section 11.6
rejoin                                         and 3
=============================================  ==============================  ==================

The Q-Channel protocol lets a device raise QDENY only in answer to a pending
quiescence request, so a QDENY that rises in the exit handshake (QREQn high,
QACCEPTn still low) is a protocol violation of the power controller. Section
10.2 of the interface specification defines the block's reaction all the
same. The channel reads as exit while QACCEPTn is low and as continue once
QACCEPTn rises with QDENY high, neither of which is the run state, and a
QDENY that rises while QREQn is high sets no deny bit and raises no QCH_DENY
code. The rejoin's Q-Channel phase ends only in the run state. The
power-controller model therefore has a command that raises QDENY in the exit
handshake for a set number of cycles, and mode_qch_exit_deny tests that
reaction.

11.3 Port checks
----------------

The concurrent-assertion requirements of the manager are checked from the
ports. The power-controller model of each core fails a dual-mode run when
QREQn falls outside the run state or rises before QACCEPTn has fallen or QDENY
has risen, and the port observer fails it when a core leaves reset while its
Q-Channel is out of run for more than 4 cycles, when quiescence is requested
before the core is in reset, or when a powered-off core receives a command.
In the mode_* tests every wait polls STATUS through APB, one read every 3
cycles, and the result ``NAME_ports`` fails on any of the following.

* The STATUS mode field differs from ``mode_o`` of the read cycle and of the
  two cycles before it.
* A vote mask bit is set without its Q-Channel run bit.
* A core is in the vote mask while its Q-Channel has been out of run at the
  ports for more than 6 cycles.
* A vote mask bit rises with no release (a reset release or resume of any
  core) from 4 cycles before the previous read up to the read. A release is
  dated on the leading timeline, at its cycle less the offset of its core, so
  a release that first shows at a lagging core because the leading core is
  held in reset is awaited for up to 7 cycles after the read.
* The rejoin or rollback bit is set in TMR mode, or the resynchronization bit
  in dual mode.
* QREQn falls while QACCEPTn is low or QDENY is high, or rises while
  QACCEPTn is high and QDENY low.

The release offsets of every release in a dual-mode run are checked by the
port observer against the mask of the reference model (section 4).

The sequence bits of STATUS are judged in result ``NAME_status`` of every
dual-mode and mode run. The STATUS polls of the mode tests, and the waits of
every dual-mode test for a rollback or a mode change, which poll STATUS too,
are each held against the sequence that the model and the port observer say is under
way, as listed below. The interface specification gives the set and clear
points of the rejoin bit only, so the rollback and resynchronization bits are
judged by the windows of their sequences.

* The rejoin bit must read 1 in at least one read between the rejoin request
  and the release into TMR mode, judged for every rejoin with at least 8 reads
  in dual mode in that window. Once read as 1, it must read 1 in every read
  that shows dual mode until the read that shows TMR mode, a rollback in
  between included. It must read 0 in dual mode with no rejoin requested, a
  MODE write of TMR with a permanently faulty dropped core included. A request
  that arrives during an epoch close may be taken when the close ends, and
  the interface specification does not say whether the bit rises at the
  request or when it is taken, so the cycle of the rise is not judged.
* The rollback bit must read 1 in at least one read between the mismatch and
  the restart of both pair cores, judged for every rollback with at least 8
  reads in that window, and 0 from 8 cycles after the restart until the next
  mismatch.
* The resynchronization bit must read 1 in at least one read between a
  transient fault in TMR mode and the release of all three cores, judged for
  every resynchronization with at least 8 reads in that window.

The reads of the safe state are left to the checks of the tests that reach
it. ``MEASURE status_sequence_polls`` gives the reads and the windows judged
in each run.

11.4 Figures
------------

The rollback figures below are the ``MEASURE rollback_cycles`` lines of the
pc8b runs (S = 0 and 3) and the mode_rollback_exit runs (S = 0, 2 and 3) of
``make test``, from the cycle in which both pair copies of the mismatch are at
the ports to the release of the second pair core.

=====  ================  ======
Build  Cycles            Bound
=====  ================  ======
small  80 to 83          400
large  113 to 163        400
=====  ================  ======

In each of these runs the rejoin completed after the rollback. In the
mode_rollback_exit runs the controller answered 2,500 cycles after QREQn rose,
and the rejoin completed 2,597 to 2,765 cycles after its request over both
builds. The figures of each run and build of this revision were not recorded.
mode_rollback_qactive and mode_rollback_continue print the same lines and pass
the 400-cycle bound.

The perm_cN_sS runs measure the added latency on the leading pair core's
timeline from the release into dual mode to the end of the run. The R figure
counts from the later of the voted handshake and the cycle after the core took
the beat before, and the ``irq_i`` figure from the change of ``irq_i``. The
table below gives the largest figure over the three faulty cores, which was
the same for each of them, as measured in the runs of the ``top_dual_tests``
list. Both builds gave the same figures.

=====  ==============  ==============  ==============  ==============  ==============
S      Retire          AR              R, lead and     ``irq_i``,      Bound of R and
       (bound S + 2)   (bound S + 2)   partner         lead and        ``irq_i``
                                                       partner
=====  ==============  ==============  ==============  ==============  ==============
0      2               2               2, 2            0, 0            2, 2
1      3               3               2, 3            0, 1            2, 3
2      4               4               2, 4            0, 2            2, 4
3      5               5               2, 5            0, 3            2, 5
=====  ==============  ==============  ==============  ==============  ==============

11.5 Open points
----------------

In dual mode the AW, W and interrupt acknowledge beats are held in the
store-hold buffer and released at an epoch close (interface specification,
sections 9.2 and 9.3), so the S + 2 bound of its section 3.2 cannot hold for
them at the voted master and is not measured. The held write response toward the
cores is not a voted beat and is not measured either.

The entry halt of mode_deny_qactive, mode_deny_write_s0 and mode_deny_write_s3
on the small build finds line fills that the cores had queued but not handed
over, and the cores fetch them again at their first use after the release.
The reference read stream expects them there (section 3), and these runs pass.

Answers that change while QREQn is low, and a loss of the dropped core's run
state in the copy phase of its rejoin, are tested against section 10.2 of the
interface specification (section 11.6), and so is a QDENY that rises during
the exit handshake (QREQn high, QACCEPTn low). A loss of the run state between
the channel reaching run and the reset of the pair cores, where either outcome
of that section may apply, is not tested. PC-3 places the late acknowledge with a random
delay, and whether it arrives after the restore is printed but not required.
In the last per-run record, made on an earlier revision, only pc8b on the
large build had reads in flight at the mismatch (9). The loaded rollback
figures are those of section 7.

11.6 Power rules and safe-state STATUS
--------------------------------------

The tests of answers that change while QREQn is low, of a QDENY in the exit
handshake, of a loss of the run state in a rejoin and of STATUS in the safe
state follow sections 10.2 and 10.3 of the interface specification. They run with seed 1 on both builds in
``make test``. The table below gives the results.

=======================  ======================================================
Test                     Result
=======================  ======================================================
mode_qch_late_deny       Passes
mode_qch_late_accept     Passes
mode_qch_withdraw        Passes
mode_qch_deny_copy       Passes
mode_safe_status         Passes
mode_rejoin_minstret     Passes
mode_qch_exit_deny       Passes at S = 0, 2 and 3
mode_rejoin_counters     Passes at S = 0, 2 and 3
mode_qch_entry_change    Passes
mode_qch_rejoin_change   Passes at S = 0, 2 and 3 on the small build. The large-build
                         runs ran past the end of the program in the last round's
                         traffic wait, which is now skipped, and are listed as known
                         issues until they are run again.
=======================  ======================================================

In mode_qch_rejoin_change every change is applied while QREQn is still low,
which the run checks, so the block sees the answer and its change one or two
cycles apart in its synchronizer before it raises QREQn.

In mode_qch_exit_deny the controller of core 2 raises QDENY 20 cycles into
the exit handshake of the rejoin and lowers it 400 cycles later, 220 cycles
after QACCEPTn rose. While the channel is in exit or continue, STATUS must
show dual mode, the rejoin bit, core 2 out of the vote mask and the run field
and no deny bit, and core 2 must stay in reset. The rejoin then completes
into TMR mode with REJOIN_DONE alone, 171 cycles after QDENY fell on the
small build and 150 on the large build.

In mode_qch_deny_copy QDENY rises on core 2 in the copy phase and falls 300
cycles later. The pair is released into TMR mode while core 2 stays in reset,
and once QDENY falls the three cores are resynchronized with RESYNC_DONE, as
section 10.2 requires. Core 2 takes the rejoin copy and then the
resynchronization copy without a falling ``core_rst_no`` between them. Later
state writes replace earlier ones (section 4, rule 6), so at every release the
state check of each core takes the last write of each register, CSR and the
PC since the core's last reset, compares it with the voted stream at the
restore point, and fails if any integer or FP register, tracked CSR, mcycle,
minstret or the PC was not written.

The rejoin bit is judged by the rule of section 11.3, which fixes only the
points that the interface specification gives. A MODE write of TMR that meets
an epoch close raises the bit only after the close resumes the pair (69 cycles
after the write in mode_round_trip_s3 on the small build), so a fixed delay
from the request is not required.

11.7 Run state lost without a request
-------------------------------------

The power_loss_* tests take a core's power domain out of its run state while
QREQn is high, as sections 10.1, 10.2 and 13.2 of the interface specification
describe. The power-controller model either drops QACCEPTn, and the domain
then counts as powered off, or raises QDENY with the domain still powered. It
restores the run state after a set number of cycles. The tests run with seed
1 on both builds and are part of the ``top_dual_tests`` list. They are listed
below.

===========================  ===========================================================
Test                         Purpose
===========================  ===========================================================
power_loss_cN                TMR mode with random traffic. QACCEPTn of core N (0 to 2)
                             falls for 400 cycles after 400 voted records.
power_loss_deny_cN           As power_loss_cN with QDENY rising instead
power_loss_c0_s0,            power_loss_c0 at S = 0 and power_loss_c2 at S = 3
power_loss_c2_s3
power_loss_deny_c1_s0,       power_loss_deny_c1 at S = 0 and 3
power_loss_deny_c1_s3
power_loss_long_c1           As power_loss_c1 with a loss of 4,000 cycles, longer than
                             the resynchronization watchdog
power_loss_dual_cN           Dual mode with core 2 dropped. QACCEPTn of pair core N
                             falls.
power_loss_dual_deny_c1      As power_loss_dual_c1 with QDENY rising instead
power_loss_second_cN         QACCEPTn of core N falls for 1,500 cycles, and 40 cycles
                             later a write-back value of core N + 1 (modulo 3) is
                             flipped
power_loss_in_resync_cN      A write-back value of core N + 2 (modulo 3) is flipped
                             while the line fills of the program are outstanding, and
                             the plant holds back its responses for 150 cycles from
                             the flip. The loss of core N starts 6S + 24 cycles after
                             the flip, while the resynchronization waits for the
                             drain. A halt sent before then fails the run.
power_loss_reset_c1          As power_loss_c1, with a block reset 3 cycles after the
                             first halt of the resynchronization that follows the
                             return of the domain
power_loss_reset_copy_c2     As power_loss_c2, with a block reset 5 cycles into the
                             state copy of that resynchronization, every core in reset
power_loss_open_c2_s3        Eight losses of core 2 of 20 cycles each at S = 3 with
                             backpressure on every channel, each starting in the cycle
                             after a handshake of core 0 on AW, AR, the acknowledge or
                             W (a cycle later in every second round), each followed by
                             its resynchronization (section 11.8)
===========================  ===========================================================

The reference model takes the lost core out of the vote mask and the
Q-Channel run field of STATUS when the loss starts. In TMR mode with three
voting cores the loss is a transient fault with no code and no charge, so a
run must end with exactly one RESYNC_DONE code naming the core, no other
code, every counter and bucket at zero and the error pair toggling. A further
loss or fault while one core is out is a second fault, which requests the safe
state with a COMMON_CAUSE code and cancels the expected RESYNC_DONE. A flip on
one of two voting cores is a slot without a majority, so NO_MAJORITY is
expected and both voting cores are charged once, each bucket by BUCKET_INC. In
dual mode the loss leaves one good core, so the safe state and a COMMON_CAUSE
code of the manager on lane 0 are expected. The block reset of
power_loss_reset_c1 and power_loss_reset_copy_c2 ends the resynchronization
before its release, so no code at all is expected. The program then runs
again from its start, and STATUS must read three voting cores in TMR mode 300
records after the reset. power_loss_open_c2_s3 must end with one RESYNC_DONE
code per loss.

The following checks are made besides the streams, codes, counters and final
memory of sections 3 and 4.

* A powered-off core stops its outputs 8 cycles after QACCEPTn falls, the time
  the block is given to see the loss through its synchronizer. A core whose
  QDENY rose keeps running, and a write-back value 30 operations ahead is
  flipped, so that a copy of the core would be charged if it voted.
* STATUS is read 40 cycles into the loss and must give TMR mode, the vote mask
  and run field without the lost core, no rollback or rejoin bit and no deny
  bit. The resynchronization bit is not judged while the domain is out.
* No core other than the lost one is reset before the domain runs again. Once
  it runs, all three cores must be reset together, restored from the voted
  stream and released with offsets 0, S and 2S within 3,000 cycles. The lost
  core never receives a resume, and STATUS must then show three voting cores.
* No core outside its run state receives a halt, resume, state write or
  invalidate more than 10 cycles after its channel left run, and no core
  leaves reset after the safe state. In every dual-mode, mode and power-loss
  run a powered-off core receives none of them later than two cycles after the
  cycle in which QACCEPTn falls, because the block sees QACCEPTn through its
  two-flop synchronizer and a command it decided before then may still leave.
* In power_loss_second_cN the slot of the flipped record has no majority and
  is never forwarded, while the groups after it may be until ``safe_state_o``
  rises (section 5.1). From the cycle in which the flip fires the retire
  monitor may pass over up to two expected records when the record seen
  matches a later one, and any other record still fails. The buckets of both
  voting cores must hold BUCKET_INC at the end of the run, because the slot
  was taken in TMR mode.
* In the safe state STATUS must give the mode, safe bit, run field and the
  vote mask of the model less the cores out of run, during the loss and after
  the domain returns. In power_loss_second_cN only the lost core's mask bit is
  judged, because the interface specification does not say whether the two
  cores charged in the slot without a majority leave the mask before
  ``safe_state_o`` rises.

The table below gives the results of the runs in ``make test``, each made
with ``+test=NAME +seed=1``, with the outcome that each run checks.

===========================  ==============================================  ======  ======
Test                         Checked outcome                                 Small   Large
===========================  ==============================================  ======  ======
power_loss_cN,               The three cores are reset together, restored    Passes  Passes
power_loss_deny_cN, the      and released with offsets 0, S and 2S once the
_s0 and _s3 runs,            domain runs again, with exactly one
power_loss_long_c1           RESYNC_DONE, no charge and the error pair
                             toggling
power_loss_dual_cN,          Safe state with a COMMON_CAUSE code of the      Passes  Passes
power_loss_dual_deny_c1      manager on lane 0, and no core leaves reset
                             after the safe state
power_loss_second_cN         The slot of the flipped record is never         Passes  Passes
                             forwarded, NO_MAJORITY and COMMON_CAUSE, safe
                             state, and BUCKET_INC in the buckets of both
                             voting cores
power_loss_in_resync_cN      No halt of the resynchronization before the     Passes  Passes
                             loss, then safe state with COMMON_CAUSE and no
                             RESYNC_DONE
power_loss_reset_c1,         No code at all, and three voting cores in TMR   Passes  Passes
power_loss_reset_copy_c2     mode 300 records after the block reset
power_loss_open_c2_s3        One RESYNC_DONE per loss; the return to the     Passes  Passes
                             vote mask with a decided slot still open is
                             not reached (section 11.8)
===========================  ==============================================  ======  ======

The following points are not decided by the interface specification and are
not tested: the STATUS resynchronization bit while a lost domain is out, a
loss while all three cores are in reset for a resynchronization of another
core (section 10.2 decides this case for a rejoin only), and what the block
sends to a core outside its run state other than sequence commands.

11.8 Bus slots across a vote-mask change
----------------------------------------

A bus slot decided before a core left the vote mask is reported by comparing
each remaining copy with the majority of the stored copies of all three cores.
That equals the voted value only while the stored copies of the slot stay
unchanged until it closes, and a core that returned to the vote mask while
such a slot was still open could change its own stored copy there (interface
specification, section 5.1).

A core leaves the vote mask by a run-state loss (in the cycle its channel
leaves run), by a fault (when the resynchronization starts, after its
charging slot has closed), by a dual-mode entry (after the halt, with every
slot before the boundary decided) and at its reset in a rejoin, rollback or
resynchronization. It returns only at a release, and every release that
returns a core follows a reset of every core of the vote mask, whose cores
then drop their places in every slot (sections 10.1, 10.2 and 16.2 of the
interface specification). Decisions go in slot order, so every older slot of
a decided slot is decided as well, and a decided slot closes no later than its
window end, 9 cycles after its second copy. Memory backpressure and a full
voted output hold the next slot undecided, not decided and open. The scenario
that comes closest is therefore a short run-state loss timed at a decision,
followed by the resynchronization with its stop, drain, halt, reset and copy
steps, which is the shortest path from a leave back to the vote mask.
power_loss_open_c2_s3 takes that path. Core 2, with the largest offset, loses
its run state in the cycle after core 0 transfers a beat, so the slot is
decided by cores 0 and 1 about when the block sees the loss and before core
2's copy arrives.

The run judges each loss from the ports. Slot n of a lane is the n-th beat
that each core transferred since its last reset and the n-th voted beat since
all cores were last in reset. A slot counts as open at the leave when its
voted beat was on the voted master within 3 cycles after the loss showed at
the ports, core 2 had not transferred its copy before that cycle, and the
window had not ended (9 cycles after the later copy of cores 0 and 1, plus 3
cycles). The situation counts as reached when core 0 leaves reset in the
release that returns core 2 no later than 3 cycles after the window end or
voted beat of such a slot, whichever is later. The margins make the cover
report a slot as open rather than closed. The cover points
``mask.open_slot_at_leave`` and ``mask.return_open_slot`` give the counts,
and the log gives each open slot and the distance from the loss to the
return.

The table below gives the results of the run on each build. A lane with a
W beat counts its AW and W slots.

=====  ======  ============================  ========================  ===========
Build  Losses  Slots open at the leave       Return after the loss     Reached
                                             (cycles)
=====  ======  ============================  ========================  ===========
small  8       1 or 2 in every loss (AW      115 to 190, bounds 12 to  No
               with W, AR, acknowledge)      13 cycles after the loss
large  8       1 to 4 in every loss (AW      144 to 251, bounds 12 to  No
               with W, AR, acknowledge)      13 cycles after the loss
=====  ======  ============================  ========================  ===========

Every loss left a decided slot open, but the resynchronization returned core 2
more than 100 cycles after its slots had closed, so the situation was not
reached. The streams, codes (one RESYNC_DONE per loss), counters, buckets and
STATUS of the run passed. No other port stimulus returns a core sooner.

The retire aligner and every bus lane assert at each entry to the vote mask
that no slot is open and no copy is held (interface specification, section
5.1), so every run of every testbench checks the rule at each return, and
``mask.return_open_slot`` counts only how close this run comes to a return
that the assertion would reject. The assertion held in the unit tests of the
aligner and the bus voter on both builds, and in all 859 top-level runs of
``make test``. The rule holds because every release that returns a core
follows a halt or reset of every voting core, and that the mode and power
manager and the sequence engine keep it is checked only by these simulations.
A bus-lane window left running after every core had left the vote mask was a
real fault, since fixed (design review record, section 4). The bus-voter proof
task ``mask`` (``make formal``) covers the four lanes alone, at the sizes of
section 9 (8 slots, stagger 1), and moves the
vote mask under the release rule of section 16.2, modelled as a return only
after the mask has been empty for the slot depth plus one cycle. It proves to
depth 16 that no lane has a slot open or a copy held at such a return, and
that with an empty mask a lane holds no copy, decides nothing and closes one
slot per cycle. Its cover task reaches a return after a decided slot closed
over an empty mask at step 11, so at depth 16 only a few slots can be open at
a leave, and the proof does not reach the ring full of decided slots that the
gap of 9 cycles covers.

11.9 Faults and losses at the end of a recovery
-----------------------------------------------

The tests of this section place a second event where a recovery ends or
where its sequence has already committed to releasing a core. They run with
seed 1 on both builds as part of the ``top_dual_tests`` list and are listed
below.

==============================  ==============================================================
Test                            Purpose
==============================  ==============================================================
resumed_mismatch_cC_rN_sS       Dual mode at stagger S. A write-back flip on pair core 1
                                starts a rollback. While both pair cores are held in reset
                                by it, record N after the restart record (0 is the first)
                                is armed with a second flip on pair core C, on the
                                write-back value when the record writes a register and on
                                the PC otherwise.
minority_loss_cM_STEP_sS        TMR mode at stagger S. A write-back flip on core m starts
                                its resynchronization. In the halt, invalidate or copy step
                                (the first halt to any core, the first invalidate or the
                                first state write to core m) QACCEPTn of core m falls with
                                QREQn high for 1,500 cycles and the domain powers off.
rejoin_loss_STEP_sS             Dual mode with core 2 dropped, then a rejoin by a MODE
                                write. In the invalidate or copy step of the rejoin, with
                                the pair in reset and core 2 in run, QACCEPTn of core 2
                                falls with QREQn high for 1,500 cycles.
==============================  ==============================================================

The run list holds resumed_mismatch_c0_r0 at S = 0 to 3, c0_r1 at S = 0 and 1,
c0_r2 at S = 0, c1_r0 at S = 0 and 1 and c1_r2 at S = 3, minority_loss_cM_copy
for every core at S = 0 and 3, minority_loss_c1 in the halt and invalidate
steps at S = 0 and 3, minority_loss_c0_halt_s0 and minority_loss_c2_inv_s3,
and rejoin_loss in both steps at S = 0 and 3.

Section 9.4 of the interface specification lets the first records of the
resumed pair raise a rollback request S + 8 cycles after the release starts,
and section 6.3 ignores only the mismatches that arrive while the discarded
epoch can still report. The second flip is therefore a mismatch like any
other. The reference model expects a second ROLLBACK and NO_MAJORITY code,
two pair-bucket increments and the pair charged twice. The restart of each
rollback must come within 400 cycles of its mismatch at the core ports, and
the run ends with exactly two such restarts. The slot of the flipped record
is never forwarded (section 5.1). The testbench follows the voted retire
stream against the trace from the first restart on: a record that is passed
over opens a gap, which only a later restart at or before it closes, so a
gap still open at the end of the run fails it. A flip on the first record
after the restart moves the monitor's rewind point to the next record,
because that record's slot is the one that is not forwarded.

Sections 10.1 and 10.2 let a sequence that has issued its command complete
when the core it is to release loses its domain. The loss tests expect the
sequence to end with RESYNC_DONE or REJOIN_DONE and the other cores released,
STATUS 30 cycles later to give TMR mode with the lost core outside the vote
mask and its run bit low, and the lost core held in reset. Its reset must not
be released before all three cores have been reset after the domain runs
again, and that release must come within 3,000 cycles of the return. The
model then expects three voting cores, RESYNC_DONE naming the core twice in
the minority tests (once in the rejoin tests), no WATCHDOG or COMMON_CAUSE code
and no safe state. A powered-off core answers no invalidate in these tests,
also one that it started before the power went. The rule of section 11.7 that
a powered-off core receives no command more than two cycles after QACCEPTn
falls holds here too.

The testbench follows the restore point and the release of a
resynchronization through the lowest-numbered core that it releases. Releases
follow the rank, so a lower-numbered core still in reset at that release is
counted as left out of the resynchronization. With l the lowest released
core, every other released core must be restored at the record of core l.
Once every core from l upward has been released, core c must have been
released (c - l) x S cycles after core l. This offset rule is therefore not
applied to a resynchronization that leaves a higher-numbered core in reset.
In the minority-loss runs of core 0, cores 1 and 2 are checked against the
restore point of core 1 and must be released S cycles apart, and the second
resynchronization must release all three cores with offsets 0, S and 2S.

On the small build of the design before the mends every loss run failed (no
completion code, and state writes to the powered-off core), and every
resumed-mismatch run at S = 0 to 2 failed (no second rollback). The large
build of that design was not run with these tests. On the final RTL every
run of this section passes on both builds (``make test``), including the
minority-loss runs of core 0 with both RESYNC_DONE codes, the STATUS read with
the domain out and the release of core 0 after its domain returns.

11.10 Acknowledges in a rejoin and in the safe state
----------------------------------------------------

The acknowledge lane has no ready, so the block must hold every interrupt
acknowledge of dual mode until its epoch is released, whatever the interrupt
rate (interface specification, section 9.3). A rejoin runs its stop step
before it halts the pair, and that step waits until no voted transaction is
outstanding (section 16.2, step 1), while the pair keeps running. The safe
state must let no acknowledge reach the chip (section 10.3), which every run
checks in ``NAME_safe_rules`` (section 3.1). The tests of this section run
with seed 1 on both builds as part of the ``top_dual_tests`` list and are
listed below.

==============================  ==============================================================
Test                            Scenario
==============================  ==============================================================
dual_iack_rejoin_storm_sS       Dual mode at stagger S, memory latency of 80 to 100 cycles
                                drawn from the seed. The program runs blocks of 60
                                interrupts, each with a handler of a single MRET, then 48
                                instructions, a line fill and 30 instructions. The chip
                                raises the level again in the cycle after each voted
                                acknowledge. Two blocks after the entry, TMR is written to
                                MODE in the cycle in which the chip takes a line fill on
                                m_ar
safe_dual_ack_bracket_sS        Dual mode at stagger S. In each of 12 rounds a device
                                write and 40 instructions, three stores, eight
                                instructions, an interrupt with a handler of a
                                single MRET and a device read. When the leading core
                                reaches the interrupt of a round, the chip holds
                                ``m_aw_ready_i`` low and QACCEPTn of core 1 falls with
                                QREQn high
==============================  ==============================================================

The storm checks that the chip sees exactly one acknowledge for each
interrupt of the voted stream, and in dual mode never more than the
interrupts below the verified record. The rejoin must end with REJOIN_DONE and
TMR mode, and the streams must equal the trace. The run prints as
``MEASURE dual_iack_rejoin`` the acknowledges of the leading core from the
MODE write to the halt of the rejoin (``acks_to_halt``) and the cycles in which
that core waited at an interrupt for its request (``waits_to_halt``). A design
that holds the interrupt requests lowers the first figure and raises the
second, so the case counts as reached when the acknowledges plus half the
waits exceed the 32 entries of the queue, and the run fails as a setup error
otherwise. A line fill is placed after a gap rather than in the burst,
because a core acknowledges a halt only with no read open, and a close that
meets an open fill would hold the pair halted for the memory latency.

The bracket test fails as a setup error unless, in the cycle in which
``safe_state_o`` rises, at least one acknowledge raised by the leading core
S + 3 or more cycles earlier has not reached the chip and a device read
handed over by the leading core has not been presented on m_ar. It prints the
case as ``MEASURE safe_dual_ack``. The codes, STATUS and port rules of the
power-loss tests (section 11.7) apply.

Both tests were run with seed 1 on both builds of the design before the mend
of the acknowledge queue and of the safe state, and on a copy of this branch
merged with that mend. The results are listed below. Storm runs end on the
assertion before their ``MEASURE`` line, so the figures are those of the
mended design, where the case was reached with 27 (S = 0) or 29 (S = 3)
acknowledges and 18 to 24 waits.

==============================  ===============================  ==============================
Test                            Before the mend                  After the mend
==============================  ===============================  ==============================
dual_iack_rejoin_storm_s0, s3   Stopped on ``a_ack_bound`` of    Pass on both builds
                                the rollback unit about 90
                                cycles after the MODE write,
                                both builds
safe_dual_ack_bracket_s0        ``NAME_safe_rules`` failed, an   Pass on both builds
                                acknowledge (cause 7) left in
                                the safe state, both builds
safe_dual_ack_bracket_s3        Pass on both builds, with the    Pass on both builds
                                case reached, so this timing
                                does not show the defect
==============================  ===============================  ==============================

With the acknowledge rule added to every run, all safe_*, dual_* and mode_*
runs of the ``top_runs.txt`` list of both builds and 30 further runs of that
list passed on the design before the mend, apart from the runs above and the
listed known issues. On the mended copy the safe_* runs of both builds were
run and passed. The other runs of the list were not run on it.

12. Code coverage
=================

Both top-level binaries of ``make test`` and the unit testbenches are built
with the line and branch counters of Verilator (``--coverage-line``) beside
the cover properties of the design (``--coverage-user``). Testbench sources
are compiled without counters. Every run writes its own data file, and
``make coverage`` merges the files of the last ``make test`` with
``verilator_coverage`` and checks them without compiling anything. Top-level
mutant runs write no data file.

Only files in ``rtl/`` count. A line is covered when a block that contains it
was entered in at least one run. A branch arm is one outcome of an ``if``
(including the implicit else), a ``case`` item or a conditional operator, as
Verilator counts them. Counts are summed over the instances of a module and
over both builds, so an arm that exists in one build only is covered by that
build. Continuous assignments carry no line counter, so a file of assignments
alone (``opk_majority.sv``) has no figure.

The limits of the check are listed below.

=========================  ========================================
Figure                     Limit
=========================  ========================================
Line coverage              at least 90 % of the lines not excluded
Branch coverage            at least 90 % of the arms not excluded
Test-plan cover points     every name hit at least once (section 5)
=========================  ========================================

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one row per file and
line range with the text of the range's first line and a written reason. Code
is excluded only when no correct run can reach it (the default arm of a case
that lists every state, a function evaluated at elaboration only) or when the
Verilator model keeps no counter for it. Verilator 5.052 emits no counter in
an ``if`` arm or ``case`` item of a function that ends in ``return``, so such
an arm reads zero whether it is taken or not. Code that no test reaches is
reported as uncovered and never excluded. A row whose text is no longer found
once in its file fails the check, and so does a row that excludes no counted
line.

The check also fails when a run of the run list left no data file, when a
unit testbench data file is missing, or when the cover totals of the
regression are missing. The report (``coverage/report.txt`` in the build
folder) gives the figures per file, the largest uncovered regions and the
branch arms never taken. The merged data is also written as an lcov file.

The figures below were measured by ``make coverage`` on the data of a
``make test`` run with 859 top-level runs and the seven unit testbenches, after
the 7 exclusions of ``dv/coverage/exclusions.tsv``, in a clean-clone run of
``.ci/run``. The one cover point
never hit, ``watchdog.expired``, is listed with its reason in
``dv/coverage/known_misses.txt``, because only a run that ends on its cycle
watchdog can hit it.

=========================  ==============  ========
Figure                     Covered         Limit
=========================  ==============  ========
Lines                      2,866 of 2,886   90 %
                           (99.3 %)
Branch arms                1,027 of 1,033   90 %
                           (99.4 %)
Test-plan cover points     121 of 122      122
=========================  ==============  ========

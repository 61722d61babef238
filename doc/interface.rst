=======================================
Opunake-TMR Interface Specification
=======================================

1. Function
===========

Opunake-TMR is placed between three identical in-order RISC-V cores and the
rest of the chip. Every core output that reaches the chip passes a 2-of-3
bitwise vote, and every chip input that reaches a core is delivered to each
core at that core's own time offset. The block votes the retire stream of each
core, lane by lane, and the AXI4 write, read and interrupt-acknowledge traffic
of each core into one voted AXI4 master and one voted acknowledge. A core that
disagrees is removed from the vote, counted and classified. A transient fault
is repaired by copying the architectural state of the voted stream back into
all three cores. A permanent fault, or a request from software, moves the block
to dual mode, in which two cores run with epoch checkpoints and rollback while
the third core is powered off through its Q-Channel. Common-cause faults raise
the safe state, which disables the motor gate driver.

The block has one clock (``clk_i``, 400 MHz in the reference flow) and one
active-low asynchronous reset (``rst_ni``). The Q-Channel inputs from the power
controller are the only asynchronous inputs and are synchronized inside the
block.

1.1 Builds
----------

Two builds are made from the same RTL. The top parameter ``Build`` selects the
build, and the package constant of that build (``OpkCfgLarge`` or
``OpkCfgSmall``) sets every size. The following table lists the build
parameters.

====================================  ===========  ===========
Parameter                             Large        Small
====================================  ===========  ===========
Retire lanes                          2            1
XLEN (PC, register and CSR value)     64           32
Shadow registers                      32 int, 32   32 int
                                      FP
AXI address, data, ID width (bits)    40, 128, 4   32, 64, 4
Outstanding transactions per          16           4
direction on the voted master
Aligner and bus slot depth            16           16
Response buffer entries (R and B)     12           12
Store-hold entries                    32           32
Epoch length (retires)                256          256
Alignment window (cycles)             8            8
Voter lanes                           6            5
====================================  ===========  ===========

2. Ports
========

Per-core ports are packed arrays whose outer index is the core number (0 to
2). Per-lane ports of the retire stream have the lane as the next index, lane 0
being the oldest instruction of a retire group. ``X`` is XLEN, ``A`` the AXI
address width, ``D`` the AXI data width and ``I`` the AXI ID width.

2.1 Clock and reset
-------------------

==========  ====  =====  =====================================================
Port        Dir   Width  Description
==========  ====  =====  =====================================================
clk_i       in    1      Clock of the block and of the cores
rst_ni      in    1      Asynchronous reset, active low, deasserted
                         synchronously to ``clk_i``
==========  ====  =====  =====================================================

2.2 Core retire ports
---------------------

Each core reports every retired instruction on its retire port. The port has
no ready signal. The fields of one lane are listed below.

=====================  ====  ======  ===========================================
Port                   Dir   Width   Description
=====================  ====  ======  ===========================================
core_ret_valid_i       in    1       Lane carries a retired instruction
core_ret_pc_i          in    X       PC, or the EPC on a trap record
core_ret_rd_valid_i    in    1       Register write
core_ret_rd_fp_i       in    1       Register write targets the FP file
core_ret_rd_idx_i      in    5       Register index
core_ret_rd_value_i    in    X       Register value, or the new mtval on a trap
core_ret_csr_valid_i   in    1       Tracked CSR write
core_ret_csr_addr_i    in    12      CSR address
core_ret_csr_value_i   in    X       New CSR value
core_ret_trap_valid_i  in    1       Record is a trap (exception or interrupt)
core_ret_trap_cause_i  in    6       Bit 5 interrupt, bits 4 to 0 cause code
=====================  ====  ======  ===========================================

Lane 1 may be valid only together with lane 0. On a trap record
``core_ret_rd_valid_i`` is low and the value field carries the new mtval.

2.3 Core AXI4 slave ports
-------------------------

Each core's AXI4 master connects to one slave port of the block. The
following table lists the signals. Unlisted AXI4 signals (region, user) are not
carried.

======================================  ====  ======  =================================
Port                                    Dir   Width   Description
======================================  ====  ======  =================================
core_aw_valid_i, core_aw_ready_o        in,   1, 1    Write address handshake
                                        out
core_aw_id_i, core_aw_addr_i            in    I, A    Write ID and address
core_aw_len_i, core_aw_size_i,          in    8, 3,   Burst attributes
core_aw_burst_i                               2
core_aw_lock_i, core_aw_cache_i,        in    1, 4,   Access attributes
core_aw_prot_i, core_aw_qos_i                 3, 4
core_w_valid_i, core_w_ready_o          in,   1, 1    Write data handshake
                                        out
core_w_data_i, core_w_strb_i,           in    D,      Write data, strobes, last
core_w_last_i                                 D/8, 1
core_b_valid_o, core_b_ready_i          out,  1, 1    Write response handshake
                                        in
core_b_id_o, core_b_resp_o              out   I, 2    Write response
core_ar_* (as core_aw_*)                in    as AW   Read address channel
core_r_valid_o, core_r_ready_i          out,  1, 1    Read data handshake
                                        in
core_r_id_o, core_r_data_o,             out   I, D,   Read data beat
core_r_resp_o, core_r_last_o                  2, 1
======================================  ====  ======  =================================

2.4 Core interrupts and state ports
-----------------------------------

The state port lets the block halt a core, write its architectural state and
release it. It is defined by this specification and every core must implement
it as described in section 4. The following table lists the signals.

====================  ====  =====  ==================================================
Port                  Dir   Width  Description
====================  ====  =====  ==================================================
core_irq_o            out   2      Interrupt requests (bit 0 machine timer, bit 1
                                   machine external), delayed per core
core_iack_valid_i     in    1      One-cycle pulse when the core takes an interrupt
core_iack_cause_i     in    5      Cause code of the interrupt taken
core_rst_no           out   1      Microarchitectural reset, active low
core_clk_en_o         out   1      Clock enable of the core's clock gate
core_halt_o           out   1      One-cycle halt command
core_resume_o         out   1      One-cycle resume command
core_halted_i         in    1      Core is halted (level), acknowledge of a halt
core_resume_pc_i      in    X      Resume PC, valid while ``core_halted_i`` is high
core_resume_priv_i    in    1      Resume privilege (1 machine, 0 user), valid
                                   while ``core_halted_i`` is high
core_sw_valid_o       out   1      State write, one per cycle, no backpressure
core_sw_target_o      out   2      0 integer register, 1 FP register, 2 CSR, 3 PC
core_sw_index_o       out   12     Register index or CSR address
core_sw_value_o       out   X      Value written
core_sw_priv_o        out   1      Privilege written with a PC write
core_inv_o            out   1      One-cycle L1 invalidate command
core_inv_done_i       in    1      One-cycle pulse when the invalidate is complete
====================  ====  =====  ==================================================

2.5 Q-Channel ports
-------------------

The block is the Q-Channel controller of each core's power domain, and the
power controller is the device. The signals follow the AMBA Low Power Interface
Specification. The inputs are asynchronous.

==================  ====  =====  ===========================================
Port                Dir   Width  Description
==================  ====  =====  ===========================================
core_qreqn_o        out   1      Quiescence request, active low
core_qacceptn_i     in    1      Quiescence accept, active low
core_qdeny_i        in    1      Quiescence deny
core_qactive_i      in    1      Power controller asks for the domain to run
==================  ====  =====  ===========================================

2.6 Chip-side ports
-------------------

The voted AXI4 master carries the same signals as a core port, with the
prefix ``m_`` and the directions reversed (``m_aw_valid_o``, ``m_aw_ready_i``,
``m_r_data_i`` and so on). The other chip-side ports are listed below.

=================  ====  ======  =================================================
Port               Dir   Width   Description
=================  ====  ======  =================================================
irq_i              in    2       Interrupt requests from the chip (level)
irq_ack_valid_o    out   1       Voted interrupt acknowledge, one-cycle pulse
irq_ack_cause_o    out   5       Cause code of the acknowledged interrupt
apb_psel_i         in    1       APB4 select
apb_penable_i      in    1       APB4 enable
apb_pwrite_i       in    1       APB4 write
apb_paddr_i        in    12      APB4 byte address
apb_pwdata_i       in    32      APB4 write data
apb_pstrb_i        in    4       APB4 write strobes
apb_pprot_i        in    3       APB4 protection (ignored)
apb_prdata_o       out   32      APB4 read data
apb_pready_o       out   1       APB4 ready
apb_pslverr_o      out   1       APB4 error
err_p_o, err_n_o   out   1, 1    Error pair, complementary and toggling while
                                 healthy
fcu_valid_o        out   1       Fault code valid
fcu_ready_i        in    1       Fault collection unit ready
fcu_code_o         out   18      Fault code (section 6.4)
safe_state_o       out   1       Safe-state request to the gate-driver disable
mode_o             out   2       Current mode: 0 TMR, 1 dual, 2 safe
mon_*              out   lane    Voted retire monitor, one record per lane with
                                 the fields of section 2.2 (``mon_valid_o``,
                                 ``mon_pc_o`` and so on)
=================  ====  ======  =================================================

Every output that is not a valid, ready, request or status signal carries
payload and is defined only while its valid is high. This includes the
qualifier fields of the monitor record (``mon_rd_valid_o``,
``mon_csr_valid_o``, ``mon_trap_valid_o``) and the LAST bits of the AXI4
channels, which can be unknown after reset until their first transfer.

3. Timelines and latency
========================

3.1 Offsets
-----------

When the cores are released, the voting cores are given offsets by rank: 0, S
and 2S in TMR mode, and 0 and S in dual mode, where S is the configured stagger
(0 to 3 cycles). The core with the lowest index in the vote mask leads. Offsets
change only at a release, and a release happens only at a quiesced boundary.
A core lost after a command was issued keeps its rank, so the other cores are
released with the offsets of the command.

Every input that the block delivers to a core is the leading timeline's value
delayed by exactly that core's offset. This covers read and write response
beats, the readies of the AW, W and AR channels, interrupt requests, halt,
resume and reset release. Because the cores are deterministic, each then
executes identically, shifted by its offset. The core-side readies are computed
once, on the leading timeline, from buffer space alone and never from a core's
payload, so a faulty core cannot change what the other cores see.

3.2 Added latency
-----------------

Added latency is measured on the leading voting core's timeline, in whole
cycles between the cycle in which a transfer happens at one port and the
cycle in which the result is first valid at the other. The bounds below hold
at the full retire rate and at one beat per cycle on every channel.

=========================================  =========================  ==========
Path                                       From                       Bound
=========================================  =========================  ==========
Retire lane to monitor port                Lead core retire at t      t + S + 2
Core AW, W or AR to voted master           Lead core handshake at t   t + S + 2
Core interrupt acknowledge to chip         Lead core pulse at t       t + S + 2
Voted R or B beat to leading core          Voted handshake at t       t + 2
Voted R or B beat to core with offset d    Voted handshake at t       t + 2 + d
Chip interrupt request to leading core     ``irq_i`` change at t      t + 2
=========================================  =========================  ==========

S in the table is the offset of the second voting core. The voted master adds
no further cycle when the chip's ready is high. The interrupt request bound
does not apply while dual mode holds the requests back (section 5.4). With
``m_*_ready_i`` low the voted beat waits, and its valid and payload stay
stable.

4. Core contract
================

The cores are outside the block. The rules below are what the block relies on,
and the core models of the testbench follow them.

1. A core is deterministic. It retires in order and reports every retired
   instruction on its retire port, which has no backpressure.
2. Every change of a tracked CSR is reported in the CSR field of the record
   that causes it. A trap (exception or interrupt) is one record with the trap
   cause, the EPC in the PC field, the new mtval in the value field and the new
   mstatus in the CSR field. MRET reports its new mstatus. Only machine and user
   modes exist. The tracked CSRs are mstatus, mie, mtvec, mscratch, mepc,
   mcause, mtval and, in the large build, fcsr.
3. The L1 data cache is write-through. Each store produces one single-beat AXI
   write of at most XLEN/8 bytes within one aligned XLEN/8-byte word, and
   misaligned stores are split. Writes are issued in program order and never
   speculatively, so the write of a store is issued only after every older
   load has returned its last beat. A normal read is issued only once the
   address and data of every older write have been accepted.
4. A device-region read (ARCACHE[1] low) is issued only when every older
   instruction has retired and every older write has been accepted. A device
   write has AWCACHE[1] low.
5. A halt takes effect at the next retire boundary. Requests that were accepted
   complete and their instructions retire first, at most 16 instructions. A
   read request that was not accepted is abandoned and re-executed after
   resume. A write request of a retired store is never abandoned, because its
   instruction has retired, so the core keeps presenting it until it is
   accepted. At most two retired stores of a core wait for their writes to be
   accepted, and a further store does not retire until one of them is. The
   halt acknowledge (``core_halted_i`` high) carries the resume PC and
   privilege and is given only once every write of the core has been accepted
   and its write response received. The cycle and retire counters do not
   advance while halted. mcycle advances in every cycle in which the core
   runs, from the first cycle with ``core_rst_no`` high, or the cycle after a
   resume command, to the cycle before ``core_halted_i`` rises.
6. State-port writes are accepted one per cycle while the core is halted or
   held in reset. The L1 invalidate completes within 128 cycles and may overlap
   register writes. A resume command restarts the core at the PC last written,
   or at its resume PC if no PC was written.
7. Software writes every integer and FP register before reading it, so the
   reset contents of a register never reach a voter. Every tracked CSR resets
   to zero in the core, because the shadow state restores a CSR that was never
   written as zero.
8. The core takes an interrupt only at an instruction boundary and only while
   its request is high in the cycle it takes it. It reports the interrupt as a
   trap record in that cycle or the next, and raises ``core_iack_valid_i`` for
   one cycle in the cycle of that trap record.
9. A core held in reset (``core_rst_no`` low) issues no request, retires
   nothing and ignores every input but the state port.

5. Voting
=========

5.1 Retire slots
----------------

A retire group is the set of lanes that one core retires in one cycle. The
aligner places the n-th group of every core in slot n, so alignment is by count
and not by time. Only copies from cores in the vote mask take part, and a copy
from any other core is ignored. The vote is bitwise over the whole lane record:
valid, PC, register write (valid, FP flag, index, value), CSR write (valid,
address, value) and trap (valid, cause). The rules of the following table decide
a slot. The window is 8 cycles, the slot depth 16 and the hang time the value
of the HANG_TIME register (256 cycles after reset).

=====================================================  ======================================
Condition                                              Outcome
=====================================================  ======================================
Two voting copies agree in every bit                   Decided at once and forwarded. The
                                                       third copy, when it arrives, is
                                                       compared with the voted value.
Every voting copy is present                           Decided by bitwise majority. A copy
                                                       that differs charges its core
                                                       (OPK_FAULT_VALUE).
A voting copy is missing 8 cycles after the second     The missing core is charged
voting copy arrived                                    (OPK_FAULT_LATE).
A core's copies run ahead of both other voting cores   That core is charged
by the full slot depth                                 (OPK_FAULT_AHEAD). In dual
                                                       mode both pair cores are
                                                       charged (section 6.2).
One voting copy alone for longer than the hang time,   The copy is discarded, its own core is
TMR mode                                               charged (OPK_FAULT_LONE) and the slot
                                                       stays open for the others.
One voting copy alone for longer than the hang time,   Mismatch (OPK_FAULT_LONE), handled as
dual mode                                              in section 9.4.
Two voting copies differ and no third voting copy can  No majority. Nothing is forwarded
decide                                                 (OPK_FAULT_NO_MAJORITY).
=====================================================  ======================================

A lone copy that outlasts the hang time in TMR mode is most likely a spurious
record of one faulty core, because two cores agree that nothing happened. If
the other two cores are really hung, the resynchronization that follows cannot
collect their halt acknowledges, and its watchdog requests the safe state.

A slot is decided in the cycle after its deciding copy arrives, provided every
earlier slot is decided, so decisions and forwarding are in slot order. A
missing voting copy is late when it has not arrived 8 cycles after the cycle
in which the second voting copy arrived, so a copy that arrives in the eighth
cycle after is on time. A core is ahead when its next group
would fall 16 slots past the oldest open slot. Its copy is then dropped and
charged, and its count does not advance. The slot depth covers a correct
leading core as long as 2S + 8 + 2 is at most 16, and the hang time must be at
least 2S + 8 cycles, or a correct leading core can be charged LONE. After a
slot has waited for its third copy, the slots behind it queue, and their
latency stays above S + 2 until an idle cycle drains the queue.

A core that leaves the vote mask loses its place in every open slot: its
copies are dropped, and so are the marks that a late or discarded lone copy
left in a slot. When it returns to the vote mask, its next group goes to the
oldest open slot. A slot decided before the core left keeps its voted value,
and the copies that still vote are compared with that value when the slot
closes. A single voting copy equal to the voted value is therefore not charged.
Every core that the sequence engine resets leaves the vote mask (section
16.2), so a reset of every voting core realigns the slot counts of all three,
and a lone copy that was discarded before the reset is not held against its
core after the release. The cores of one release return to the vote mask
together (section 13.2).

A core enters the vote mask only while no slot of the aligner or of a bus lane
is open and no voting core holds a copy in any slot. The close of a decided
slot compares the voting copies with the majority of the stored copies of all
three cores, which is the voted value only while those copies stay unchanged
until the close. A returning core writes the oldest open slot first, so it
would replace its own stored copy in a decided slot that is still open, and an
undecided slot that closes in the entry cycle would drop its first copy. The
rule holds because a release that returns a core comes only after every core
of the vote mask has left it, at a halt that passed its boundary or at a reset
(section 16.2). A halt passes only when every lane has settled, with no slot
open and no copy held, and the halted cores hand over nothing more. A voting
core that is reset without such a halt is restored, and the copy step writes
every integer register one per cycle before the release. While no core votes,
a lane holds no copy from the second cycle on, decides no further slot and
closes one decided slot per cycle, so all 16 slots have closed well before the
release. A block reset empties every lane.

Each closed slot produces one report per lane for the fault classifier. The
report gives whether the slot was forwarded, the cores charged, the reason, the
lowest differing bit of the lane record (bit 0 is the LSB of the packed record,
whose field order is that of section 2.2 from ``trap_cause`` upward) and whether
more than one bit differed. Where every voting copy is identical the slot is
reported with no core charged. Late, ahead and lone charges of the retire
stream are reported on lane RET0, and a value difference on the lane where it
occurs. A no-majority slot charges every voting core on the lowest retire lane
in which the voting copies differ, or on RET0 where none differs. An invalid
lane compares as all zeros.

5.2 Bus slots
-------------

The AW, W and AR channels and the interrupt acknowledge are voted with the same
rules, each with its own slot counter. Slot n of a channel holds the n-th beat
that each core transferred on that channel, counted from the core's last return
to the vote mask, which realigns the count as for retire slots (section 5.1).
The beat record is the full payload: for AW and AR the ID, address, length,
size, burst, lock, cache, protection and QoS, for W the data, strobes and last
flag, and for the acknowledge the cause. Each record is packed as listed, the
first field at the most significant end, as the retire record of section 5.1:
QoS at bit 0 for AW and AR, and last at bit 0, then the strobes, then the data
for W. IDs, attributes and order on the voted master are those
of the vote, so AXI ordering is that of each core.

The core-side AW, W and AR readies are the free-slot condition of the channel
on the leading timeline, delayed per core. A core that loses its vote in a slot
is never waited for again in that slot, so an outvoted core never stalls the
others past the window.

The leading ready of a channel is high while every voting core is fewer than
10 slots (the slot depth less 2 times the largest stagger) past the oldest
open slot, so a core that obeys its ready never overflows its slots. A W beat
reaches the voted master only after its AW has been decided, and WLAST on the
voted master follows the voted AWLEN. The latency bound of section 3.2 holds
for W when the AW of a burst is accepted no later than its first W beat. An AW
or AR is decided only while fewer than the outstanding limit of voted
transactions are in flight in its direction, and never in the safe state
(section 10). In dual mode a held write is in flight for this count only
until its early response, and the limit on the voted master is kept by the
drain of the store-hold buffer (section 9.2). A write on the voted master is
in flight from its AW handshake to its B handshake, and a read from its AR
handshake to its last R beat. A bus slot is also decided only in a cycle in which the voted
output of its channel is empty or taken by the chip. A slot without a
majority is decided at the end of its window (section 5.5), or as soon as its
last voting copy has arrived.

These waits hold back the decisions of the waiting slot and of the slots
behind it, but not the hang time. A lone copy is timed from its own transfer
in whichever slot it waits, so a lone copy behind a slot that waits for the
chip's ready, the outstanding limit or its missing copies is charged in the
cycle that section 5.5 gives. A copy that arrives in a slot whose earlier lone
copy was discarded is timed from its own transfer as well. A slot in which two
voting copies have met is decided by its window end, and a copy left alone
there because a core left the vote mask is not charged LONE.

A no-majority AW or AR slot is dropped and never reaches the voted master. If
the W burst of a dropped AW is already open on the voted master, it is completed
with beats whose strobes are all zero up to its WLAST. Then a rollback (dual
mode) or the safe state (TMR mode) follows.

5.3 Response delivery
---------------------

Read and write response beats from the voted master are written once into a
response buffer of 12 entries per channel. Each core has its own read pointer,
and a beat becomes visible to a core when the arrival strobe, delayed by that
core's offset, reaches it. ``m_r_ready_o`` and ``m_b_ready_o`` are the buffer's
free-space condition. An entry is freed when every voting core has taken it.
A core may hold its RREADY or BREADY low for any number of cycles.

A voting core is declared late on a beat when it has not taken the beat 8
cycles after the second voting core took it, both measured on the cores' own
timelines. A take in the eighth cycle after is on time and a take in the ninth
is late, as for retire copies. Lateness is judged on the timeline of the voting
core with the largest offset, where the takes of every core line up. The charge
therefore reaches the fault classifier in the tenth cycle after the second take
on that timeline, in the same cycle whichever core is late. In TMR mode this is
2S + 10 cycles after the second take counted in the leading core's time. Lateness is
judged only while three cores vote. With two voting cores a missing take is
left to the hang time and the watchdogs. Until the second voting core takes a
beat, the entry is kept and the voted port is backpressured if the buffer
fills, so three healthy cores that hold RREADY low together for many cycles are
never late. A late core is charged on the AR lane (read data) or the AW lane
(write response) with OPK_FAULT_LATE and stops holding entries. A beat that
arrives while the cores are held in reset is accepted and discarded.

5.4 Interrupts
--------------

The chip's interrupt requests are levels. Each core receives them delayed by
its offset. The cores acknowledge a taken interrupt with a pulse, which is voted
in the interrupt-acknowledge lane and presented to the chip on
``irq_ack_valid_o`` and ``irq_ack_cause_o``. The interrupt controller of the
chip clears the request on the voted acknowledge. If one core does not take an
interrupt that the others take, its retire stream and acknowledge disagree and
it is charged like any other faulty core.

In dual mode every interrupt request of the pair is held low while the
acknowledge queue is at or above its hold level (section 9.3). The hold is
applied on the leading timeline ahead of the offsets, so each core sees it
delayed by its own offset, and it adds no latency below that level.

5.5 Report timing
-----------------

The classifier condenses the reports that it takes in one cycle, so the rules
of section 6 that speak of one cycle depend on when each report is taken. Every
lane's report of a slot is taken two cycles after the slot closes. A slot
closes in the first cycle in which every older slot of its lane has closed,
the slot was decided in an earlier cycle, and each of its voting copies either
was transferred in an earlier cycle or is late. The window of a slot ends in
the ninth cycle after the cycle in which its second voting copy was
transferred, and a copy still missing in that cycle is late. A decided slot
with a late copy therefore closes at its window end.

Charges that do not wait for a slot close are taken three cycles after their
event. A dropped copy is ahead in the cycle of its transfer. On a bus lane a
core whose count leads both other voting cores by the slot depth is also ahead,
in the cycle after the transfer that made it lead. A lone copy outlasts the
hang time in the (H + 1)-th cycle after its transfer, where H is the value of
HANG_TIME. The report of every case is taken as the following table lists,
where C is the close cycle, W the window end, D the decision cycle, A the cycle
of an ahead copy and L the cycle in which a lone copy outlasts the hang time.

=================================  ===============  ==================  ==============
Case                               Lanes            Closes              Report taken
=================================  ===============  ==================  ==============
Decided slot, copies in or late    All              C as defined above  C + 2
No majority at the window end      RET0, RET1       W                   W + 2
No majority at the window end      AW, W, AR, IACK  D + 1               D + 3
AHEAD charge                       All              No close            A + 3
LONE charge, TMR mode              All              No close            L + 3
LONE charge, dual mode             RET0             L                   L + 2
LONE charge, dual mode             AW, W, AR, IACK  No close            L + 3
=================================  ===============  ==================  ==============

A slot without a majority at its window end occurs only in TMR mode. A bus
lane decides it at the window end (D equals W) unless the decision waits for
the outstanding limit or the voted output, as for any bus slot (section 5.2).
Retire AHEAD charges and retire LONE charges in TMR mode are reported on lane
RET0 (section 5.1).

A bus lane takes an AHEAD or LONE charge into its report stage only in a cycle
without a slot close of that lane, so each close of that lane from the cycle
after the event until the charge is taken delays the charge by one cycle.
Charges of one bus lane that wait together, and lone copies of that lane that
outlast the hang time in the same cycle, are taken in one report, which names
each charged core once. A retire charge of this kind joins the RET0 report of
the same cycle instead.
A store whose retire record and W beat are both decided in cycle t with all
copies in, for example, closes both slots in cycle t + 1, and the two reports
meet in the classifier in cycle t + 3.

A bus lane is not idle while the report of a close or a charge is in its
capture stage, in the cycle after the close or charge. A self-test report does
not keep the lane busy, because the walk can take every idle slot and a
sequence that waits for the lanes to settle would never start. The
settled condition of the sequences (section 16.6) therefore stays low until the report is on the classifier input, where
the classifier's own idle condition covers it.

The cycle in which a report is taken also decides whether it is taken after a
safe request (section 6.2). If the report of a slot that closes in cycle t
requests the safe state, the report of any slot that closes in cycle t + 1 or
later, on any lane, and every other charge taken after cycle t + 2 are taken
after the request.

6. Fault classification
=======================

6.1 Voter lanes
---------------

The fault classifier, the counters and the self test share one list of voter
lanes, shown in the following table. Lane 1 does not exist in the small build.

====  =========  ===================================
Code  Name       Voted record
====  =========  ===================================
0     RET0       Retire lane 0
1     RET1       Retire lane 1 (large build)
2     AW         Write address
3     W          Write data
4     AR         Read address
5     IACK       Interrupt acknowledge
====  =========  ===================================

6.2 Counters and buckets
------------------------

Each slot report charges the cores it names. The classifier increments the
saturating 16-bit counter of each charged core and lane, and adds the
BUCKET_INC value to the core's leaky bucket. A charged core whose bucket
reaches BUCKET_THRESHOLD is permanently faulty, and otherwise its fault is
transient. Self-test reports never change counters or buckets, and a core
outside the vote mask is never charged. A late response pulse and a slot
report are separate charges. Decisions follow the report by two cycles.
COUNTER_CLEAR clears the counters and not the buckets, so software cannot erase
the fault history that decides a permanent fault.

A core leaves the vote mask on its first disagreement and returns only after a
resynchronization or a rejoin. In TMR mode before a safe request, every report
and late pulse that names the core in the cycle in which the classifier takes
its first charge is charged, each on its own lane, and none after that cycle
until the core is back in the vote mask. A transient decision in TMR mode
starts a resynchronization (section 8). A permanent decision starts the entry
to dual mode (section 10).

Each bucket, the pair bucket included, has its own leak timer. When the charge
that takes a bucket from zero to a non-zero value is taken in cycle t, the
bucket drains by one in cycles t + P, t + 2P and so on while it is non-zero,
where P is the value of LEAK_PERIOD. A charge of a non-zero bucket does not
move these cycles, and a bucket that drains to zero waits for its next charge.

In dual mode every mismatch charges the counters of both pair cores on the
lane of its report, whatever its kind, and BUCKET_INC is added to the pair
bucket (section 6.3) and not to the core buckets. A mismatch of two cores does
not show which core is wrong: a lone copy can be a spurious copy of one core or
a missing copy of the other, and a core ahead by the slot depth can be a
correct core whose partner has stopped. The core buckets therefore keep their values through dual mode and
drain as usual. A difference in resume PC or privilege, at a close in dual
mode or in a resynchronization, is not a slot report and has no lane, so it
moves no counter and no core bucket. In dual mode it adds BUCKET_INC to the
pair bucket like any other mismatch.

Charging continues after a safe request until reset, because the counters and
buckets are the record that software reads after a safe state. A report is
taken after the safe request when the classifier takes it in the cycle after
the one in which it took the report, late pulse or shadow-state error that
requests the safe state (section 6.3), in any later cycle, or while the mode
is safe. Such a report charges every core it names that is in the vote mask,
including a core charged in the previous cycle and, in dual mode, a mismatch
during an open rollback. A report that names no core in the vote mask, a slot
without a majority included, charges nothing and queues no code. Neither does
a slot without a majority while fewer than two cores are in the vote mask,
because a single voting copy has nothing to agree with. With fewer than two
cores in the vote mask, a lone copy is not charged. Late pulses are charged
the same way. The buckets
follow the rules of the last mode before the safe state, so the core buckets
are charged after TMR mode and the pair bucket after dual mode. No TRANSIENT,
PERMANENT or ROLLBACK decision follows a report taken after the safe request.

6.3 Common cause
----------------

The safe state is requested for common cause, which the following cases
define:

* two voting cores are charged in one slot (two cores wrong in different bits
  of one word, for example),
* a slot has no majority in TMR mode,
* a core is charged in the same cycle as another core, in any lanes,
* a core is charged while another core is excluded in TMR mode,
* an uncorrectable error in the shadow state or a configuration parity error,
* a mismatch in dual mode between the release of a device-read bracket and
  the close after the read, including differing resume PCs or privileges at
  that close (section 9.3).

A cycle whose reports meet one of the first four cases decides no core, so it
queues a COMMON_CAUSE code and the codes of its reports but no TRANSIENT or
PERMANENT code. An uncorrectable error and a configuration parity error are
reported by their own codes (ECC_UNCORR and CFG_PARITY) without a COMMON_CAUSE
code.

In dual mode a mismatch requests a rollback and adds BUCKET_INC to a pair bucket
that drains like the core buckets. When the pair bucket reaches PAIR_THRESHOLD,
the safe state is requested. Resume PCs or privileges that differ at an epoch
close or at the close of a rejoin (section 9.1) are a mismatch too. The mode
and power manager reports them to the classifier in the cycle of the close
result, and they charge the pair bucket like a mismatch of a voter lane but
move no counter (section 6.2). Mismatches that arrive after the one that
started a rollback belong to the epoch that the rollback discards. They are not
charged and queue no code until the rollback releases the pair, unless they are
taken after the safe request (section 6.2). A mismatch of the resumed pair after
that release starts a rollback like any other, even while the engine still
settles the first one. A rejoin past its checkpoint drops the rollback
(section 10.1), and the ignored mismatches then end with the release of the
rejoin. The mismatch that takes the pair bucket to PAIR_THRESHOLD still
requests its rollback, so it queues a COMMON_CAUSE code and a ROLLBACK code.
After the safe request the pair bucket is charged once in each cycle with a
mismatch.

The classifier still checks the reports it takes after the safe request
against these cases. A cycle whose reports meet one of the first four cases,
or in which the pair bucket is charged to PAIR_THRESHOLD or above, queues
another COMMON_CAUSE code, and the request itself has no further effect.

6.4 Fault codes
---------------

A fault code is 18 bits wide. Its fields, from the MSB, are listed below.

===========  =====  =======================================================
Field        Bits   Meaning
===========  =====  =======================================================
kind         17:13  Fault kind, next table
core         12:11  Core number, 3 where no single core applies
lane         10:8   Voter lane (section 6.1), 0 where no lane applies
first_bit    7:0    Bit of the lane record (section 5.1), 0 where no bit
                    applies
===========  =====  =======================================================

The following table lists the fault kinds and what each kind carries in the
other three fields. A charged core is the core named by the slot report or the
late pulse, the lowest-numbered one where several are named.

====  =================  ==========================================  =========  ==============  ==============
Kind  Name               Meaning                                     Core       Lane            first_bit
====  =================  ==========================================  =========  ==============  ==============
0     VALUE              Copy differed from the majority             Charged    Of the report   Lowest
                                                                                                differing bit
1     LATE               Copy or response missing at window end      Charged    Of the report   0
                                                                                or pulse
2     AHEAD              Core ran ahead by the slot depth            Charged    Of the report   0
3     LONE               Lone copy outlasted the hang time           Charged    Of the report   0
4     NO_MAJORITY        Two voting copies differed with no third    3          Of the report   Lowest
                         to decide                                                              differing bit
5     COMMON_CAUSE       Safe state requested for common cause       3          Cause, below    0
6     TRANSIENT          Transient decision on a core                Decided    Cause, below    0
7     PERMANENT          Permanent decision on a core                Decided    Cause, below    0
8     RESYNC_DONE        Resynchronization completed                 Repaired   0               0
9     ROLLBACK           Rollback performed in dual mode             3          Cause, below    0
10    WATCHDOG           Resynchronization, rollback or close        3          0               0
                         watchdog expired
11    ECC_CORR           Corrected error in the shadow state         3          0               0
12    ECC_UNCORR         Uncorrectable error in the shadow state     3          0               0
13    CFG_PARITY         Configuration parity error                  3          0               0
14    SELF_TEST          Self-test miss                              Walk       Tested          Walk bit
15    QCH_DENY           Q-Channel deny received                     Denying    0               0
16    BUS_ERROR          Error response on a released held write     3          AW              0
17    OVERFLOW           Fault codes were lost on overflow           3          0               0
18    REJOIN_DONE        A core rejoined the vote                    Rejoined   0               0
====  =================  ==========================================  =========  ==============  ==============

The lowest differing bit is the lowest bit in which a charged copy differs from
the majority, or for NO_MAJORITY the lowest bit in which the two voting copies
differ. A retire slot with no majority is reported on the lowest retire lane in
which the two copies differ (section 5.1), so its code names that lane and the
bit in that lane's record. The lane of a decision is the lane of the disagreement that caused it.
For TRANSIENT and PERMANENT it is the lowest lane on which the decided core was
charged in the cycle of the decision, and for ROLLBACK the lowest lane with a
mismatch in that cycle. For a COMMON_CAUSE code of the classifier it is the
lowest lane whose report, with a late pulse on the same lane, charged two cores
or had no majority, or else the lowest lane charged in that cycle (section
5.5 gives the cycle in which each report is taken). For the pair bucket it is
the lane of the mismatch, and a COMMON_CAUSE code of a sequence or of a
device-read bracket carries lane 0. Differing resume PCs have no lane, so their
ROLLBACK code and a COMMON_CAUSE code of the
pair bucket that they cause carry lane 0. A decision code
carries no bit, because its disagreement code carries it. A SELF_TEST code
carries the walk position of its lane (section 11) as core and first_bit.

In one cycle the classifier queues at most one code per lane. A late pulse
that meets a report charge on the same lane is charged as usual, but only the
code of the report is queued.

After the safe request the classifier keeps queuing codes. The following
table lists which of its codes are queued for an event taken after the
request.

==========================================  ==========================================
Code                                        After the safe request
==========================================  ==========================================
VALUE, LATE, AHEAD, LONE, NO_MAJORITY       Queued for every report or pulse charged
COMMON_CAUSE                                Queued for every cycle that meets a case
                                            of section 6.3 again (at most one per
                                            cycle)
TRANSIENT, PERMANENT, ROLLBACK              Never queued
ECC_CORR, ECC_UNCORR                        Queued
Sequence codes and BUS_ERROR                Passed on as before
==========================================  ==========================================

The codes of the reports, late pulses, PC differences and shadow-state errors
that the classifier takes in one cycle (section 5.5) are raised in the next
cycle, together with the COMMON_CAUSE and decision codes that they cause. A
sequence code or a BUS_ERROR code is raised in the cycle in which it is
presented to the classifier.

Raised codes wait in a queue of eight codes toward the fault collection FIFO
(section 11). The codes raised in one cycle join the queue behind the codes
that already wait, in the following order of priority: COMMON_CAUSE, the
decision (TRANSIENT, PERMANENT or ROLLBACK), the sequence code, the ECC code,
BUS_ERROR and the voter lanes in lane order. In every cycle in which codes wait
or are raised, the oldest of them is passed on, and up to eight of the others
remain in the queue. A raised code that finds no place is lost, so the newest
codes of a cycle are lost first. A decision is therefore passed on ahead of the
disagreement codes of its cycle, and codes of one lane leave in the order of
their reports.

A code is lost only when more than eight codes wait, never because an older
code of the same source or lane still waits. Codes raised into an empty queue
are all kept unless more than nine are raised in one cycle. In general a burst
loses codes when it raises more than eight codes beyond the one per cycle that
the queue passes on, as when charges continue on several lanes after the safe
request.

7. Shadow state
===============

The shadow state holds the architectural state of the voted retire stream: 32
integer registers, 32 FP registers in the large build, the tracked CSRs, mcycle,
minstret, the resume PC and the privilege mode. It is written only from
forwarded slots. A live copy follows the stream, and a verified copy holds the
state at the last checkpoint. In TMR mode the verified copy follows the live
copy. Both copies and every flag that selects between them are protected by a
SEC-DED code. A corrected error is reported as ECC_CORR. An uncorrectable
error requests the safe state. Registers never written since reset read as
zero.

mepc, mcause and mtval are taken from trap records (EPC, cause with the
interrupt flag in the MSB, and mtval), and mstatus from the CSR field of the
trap record. minstret counts forwarded lanes other than trap records, because
a trapping instruction does not retire, and mcycle counts the cycles in which
the leading voting core runs, from its release to its halt acknowledge. A
restored core therefore receives the count that every voting core held when
it acknowledged the halt. The privilege mode and the resume PC are taken from the voted
halt acknowledge at each halt boundary.

8. Resynchronization
====================

A transient fault of core m in TMR mode starts the following sequence.

1. Core m is already out of the vote. The AW and AR leading readies are lowered,
   so every core stalls at the same request, while W beats of accepted writes
   continue.
2. Outstanding voted transactions drain and their responses are delivered.
3. Halt is sent to all three cores through the delay lines. After the halt is
   sent, the AW leading ready is raised again until every voting core has
   acknowledged, so that the write of a store that retired before the halt can
   be accepted. Those writes drain before the cores are reset. The voting cores
   halt at one retire boundary and acknowledge with equal resume PCs. Core m is
   not waited for.
4. All three cores are reset and their L1s invalidated. Integer and FP
   registers, tracked CSRs, mcycle, minstret and PC with privilege are written
   from the live shadow copy to all three in parallel.
5. All three are released with offsets 0, S and 2S, and core m rejoins the vote
   mask. RESYNC_DONE is reported.

A loss of the run state of core m after the command was issued does not stop
the sequence. Core m is then not invalidated, no answer of it is awaited, and
it stays in reset and outside the vote mask at the release (section 10.1).

A fault in a voting core during the sequence is a second fault and requests
the safe state. A further fault on core m is ignored. Differing resume PCs of
the two voting cores request the safe state.

A resynchronization ends no later than 3,000 cycles after the fault, either
with the reset of its last core released (``core_rst_no`` of the core with
offset 2S) or with ``safe_state_o`` asserted and a WATCHDOG code. The fault is
taken at the core ports as follows:

* a wrong retire record or AXI beat, in the cycle in which core m transfers it,
* a missing retire record, beat or response take, in the cycle in which the
  second of the other two voting cores transfers or takes it,
* a lone copy (LONE), in the cycle in which its core transfers it,
* a core ahead by the slot depth (AHEAD), in the cycle of the transfer that
  puts it ahead.

The watchdog of the sequence engine counts from the take of the command
(section 16.2). Its count is the bound less the latest take after the fault
and less the time from the expiry to the end at the ports. A lone copy is
charged only once it has outlasted the hang time, so the count of a
resynchronization is further shortened by HANG_TIME, but never below 1,024
cycles. The bound therefore holds for a lone copy while HANG_TIME is at most
1,952. With a larger HANG_TIME the safe state of a lone-copy resynchronization
that does not finish comes HANG_TIME - 1,952 cycles after the bound. The
following table gives the parts of the count for S = 3, the worst case, with
HANG_TIME taken as 0.

==============================================================  ======
Part                                                            Cycles
==============================================================  ======
Missing response take to the late pulse at the classifier       13
(S + 10, section 5.3)
Late pulse to the classifier's resynchronization request        2
Request to the take, through the manager's job register and     2
its command register
Fault to take (``ResyncLead``)                                  17
Take to the TIMEOUT result of the engine                        2,976
Result to the reset release of the core with offset 2S, for a   7
release in the last cycle before the expiry (2S + 1)
Bound                                                           3,000
==============================================================  ======

The safe state follows the TIMEOUT result by 2 cycles, so it is asserted no
later than 2,995 cycles after the fault. The other faults reach the take
sooner, as the following list gives for S = 3:

* a wrong copy of the leading core, 14 cycles (2S + 8), because its slot is
  decided only when the copy of the core with offset 2S arrives,
* a missing retire record or beat, 15 cycles, because the slot closes at its
  window end 9 cycles after the second copy and is reported 2 cycles later,
* a lone copy, HANG_TIME + 8 cycles, which the shorter count covers,
* an AHEAD charge, 7 cycles.

Two waits are outside the bound. A bus slot is decided only while the voted
master can take it (section 5.2), so a slot that waits for the chip's ready or
for the outstanding limit is charged that much later. A lone copy in a later
slot is not held back by that wait (section 5.2). A bus lane also delays an
AHEAD charge by one cycle for each close of that lane before the charge is
taken (section 5.5). A resynchronization after a run-state loss (section 10.1)
has no voter fault, and its safe state is asserted 2,978 cycles less HANG_TIME
(at least 1,026 cycles) after the take.

9. Dual mode and rollback
=========================

9.1 Epochs
----------

In dual mode an epoch runs from one checkpoint to the next. It closes before the
cores' ports count more than EPOCH_LEN retires, at the store-hold high-water
mark (4 held entries of 32), on a device write or interrupt acknowledge, after
64 idle retire cycles with anything held, and after every device read. A close halts both
cores at one retire boundary. The close of a device read is requested when the
read reaches the rollback unit, while the leading core still waits for its data,
and the read is issued on the voted master only after the halt of that close
has been sent. The data then reaches each core after its halt, so the halt
takes effect at the read's retire boundary (section 4, rule 5). The close
proceeds only when every slot of every voter lane before that boundary is
decided without mismatch, no mismatch is still in flight and the resume PCs and
privileges of both cores are equal. A difference in resume PC or privilege is a
mismatch and rolls back to the previous checkpoint, except after an issued
device read (section 9.3). The close then flips the shadow flags, takes the
checkpoint PC, marks the held writes and acknowledges released and resumes both
cores.

The length close is requested once the epoch's voted retires plus a margin
reach EPOCH_LEN, and never before the epoch's first retire. The margin covers
the retires that can still follow the request: 8 cycles of retires on every
lane until the halt reaches the leading core, the 16 instructions that a halt
lets complete (section 4, rule 5) and, in the large build, one retire more,
because its two lanes can step past the threshold in one cycle. It is 24
retires in the small build and 33 in the large build. EPOCH_LEN therefore
bounds the epoch for values of at least 25 (small) or 34 (large). With a
smaller value the close is requested at the epoch's first retire, and an epoch
can count up to 25 (small) or 34 (large) retires at the cores' ports.

A close watchdog starts when a halt is sent to the pair and stops when the
epoch is released at the checkpoint, discarded by a rollback or the pair is
resumed. It requests the safe state and reports WATCHDOG 3,000 cycles after the
halt was sent, for example when a core never reaches its halt boundary. The
halt of a rejoin is watched in the same way up to its checkpoint. The limit is
that of the resynchronization watchdog rather than the 400 cycles of the
rollback watchdog, because a device-read bracket can drain 32 released writes
to one word before its read, each after the response of the one before, which
takes about 1,400 cycles at a chip latency of 40 cycles. The watchdog does not
count from a mismatch to the discard or in the safe state. It guards the close
alone, and its 3,000 cycles are counted from the halt, not from a fault, so
``safe_state_o`` is asserted 3,001 cycles after the halt was sent.

The high-water mark leaves room for every store that can still need an entry
after the mark is reached in cycle t. The close request follows at t + 1, the
close command is taken at t + 3 and the halt reaches the leading core at t + 4,
and a store handed over by the leading core in cycle t - S - 2 or later enters
the buffer at t or later. At one store per cycle and S = 3 this gives 10
stores up to the halt, to which the 2 retired stores a core may still hold and
the 16 instructions a halt lets complete (section 4, rule 5) add 18. The
resulting 28 stores and the mark of 4 fill the 32 entries exactly.

9.2 Store hold and forwarding
-----------------------------

Writes from agreed slots enter the 32-entry store-hold buffer instead of the
voted master, and the buffer returns an OKAY write response once a write is
held, in order per ID. Released entries drain to the voted master in program
order with their own IDs. A released write waits for the responses of older
writes to the same word, and a device write waits for the responses of all
older writes. A released write is also issued only while fewer than the
outstanding limit of writes are in flight on the voted master, and never in
the safe state. Entries are freed in order from the head, and never while an
outstanding read's snapshot refers to them. An error response on a released
write is reported as BUS_ERROR.

A normal read goes to memory at once. When it is accepted, the buffer
snapshots every held entry, released or not, whose word falls in the read's
beats. When the data returns, each byte covered by a snapshot entry is replaced
by the newest such entry's byte. A read therefore returns the value that
sequential execution would read, whatever the order of held writes and reads to
one word. A read with a snapshot is accepted in the cycle after another such
read, as any normal read, and keeps the latency bound of section 3.2.

9.3 Device accesses and interrupt acknowledges
----------------------------------------------

Device writes and the voted interrupt acknowledge are held like writes and
released with their epoch, so a rollback discards them and the replay issues
them again. Each acknowledge requests a close.

The acknowledge lane has no ready, and a close can come long after its request,
for example after the stop step of a rejoin or after a device-read bracket,
while the pair keeps taking interrupts. The acknowledge queue has 32 entries,
and the interrupt requests of the pair are held low while it holds 26 or more,
its hold level (section 5.4). The hold reaches the leading core in the first
cycle in which the queue holds 26. That core takes its last interrupt in the
cycle before and reports it at most one cycle later (section 4, rule 8), and
its voted acknowledge enters the queue S + 2 cycles after the report. At one
acknowledge per cycle and S = 3, at most 6 acknowledges enter from the first
cycle of the hold, so the queue never holds more than 32 at any interrupt rate.

A device read cannot be replayed. It is held until every slot before it is
decided without mismatch. The older held writes and acknowledges are then
released and written, without a close, and the read is issued after their write
responses. The close is requested when the read enters this bracket, and the
read is issued only after the halt of that close has been sent, so the halt
reaches the cores while the read is still out. They halt right after its
instruction retires and the epoch closes there. A close requested only at the
response would let a core issue the next device read, which is held back until
that close passes, and the halt could then never be acknowledged. A device read
that follows held writes to the same address therefore reads the written value
from the device.

A mismatch between the release and that close, including a resume PC or
privilege difference found at the close, requests the safe state, because the
read cannot be replayed. The rollback unit reports it with a COMMON_CAUSE code
(core 3, lane 0). The classifier still charges the mismatch and reports it
with its ROLLBACK code, and the safe state ends the rollback that the mismatch
starts before anything is discarded. A device read that is still held when the
safe state starts is never issued, because the safe state starts no new voted
transaction (section 10). The same holds for a normal read that waits behind
the bracket or behind a write and for a released write that waits in the
store-hold buffer. An address that the voted master already presents stays
until its handshake. The safe state releases no bracket, and no acknowledge
leaves on ``irq_ack_valid_o`` in a cycle in which ``safe_state_o`` is high,
including one released before.

9.4 Rollback
------------

A mismatch in dual mode lowers the AW and AR leading readies, and the
outstanding voted transactions drain. Their responses still reach the cores,
which are reset next, so nothing depends on them. The cores are not reset before
the drain, because a core reset in the middle of a write burst would leave W
beats unsent. From the mismatch to the discard nothing of the epoch is released
and no close is requested. A device read still held in its bracket is dropped at
the mismatch, because it would stay outstanding and keep the drain from ending,
and the replay issues it again. The drain lowers only the address readies, so a
core can still transfer a W beat whose AW it could not send. Such a beat belongs
to the discarded epoch and never enters the buffer. When both cores leave the
vote mask at their reset, the bus voter drops their slots and also a voted W
beat that still waits for its AW while no W burst is open, so the W lane
restarts in step with the AW lane. A write address that was dropped for lack of
agreement (for example two differing copies where one core wrote and the other
did not) still opens a W burst, whose beats are discarded. When no core votes,
every such burst still open is removed, one per cycle, because the beats that a
reset core never sent would otherwise be taken from the replayed write and leave
its address without data. Every unreleased entry and acknowledge is then
discarded, both cores are reset and invalidated, and their registers, tracked
CSRs, counters and PC are written from the verified copy. A voted acknowledge
that arrives from the mismatch until the pair votes again after its reset
belongs to the discarded epoch and is dropped, because the pair keeps running
until its reset and can take an interrupt again. The shadow flags are
flipped back when the rollback starts and again at the release, because retire
records of the discarded epoch that arrive during the drain must not reach the
next verified copy. Both cores are then released with the offsets that
section 3.1 gives for the stagger at the issue of the rollback command. Released entries keep draining,
because they belong to verified epochs. ROLLBACK is reported.

A rollback ends no later than 400 cycles after the mismatch, either with the
resets of both cores released (``core_rst_no``) or with ``safe_state_o``
asserted and a WATCHDOG code. The mismatch is taken at the core ports as
follows:

* two differing copies, in the cycle in which the second of them is
  transferred,
* a lone copy, HANG_TIME cycles after its transfer, as in section 8,
* a core ahead by the slot depth, in the cycle of the transfer that puts it
  ahead,
* differing resume PCs or privileges at a close, in the cycle of the later
  halt acknowledge.

The engine counts the rollback watchdog from its take of the command. The
latest take follows a resume PC difference at a close whose core transfers its
last retire record in the cycle of its acknowledge, because the close then
waits for that record's report before it compares the PCs. The following table
gives the parts of the bound for S = 3, the worst case.

==============================================================  ======
Part                                                            Cycles
==============================================================  ======
Later acknowledge to the settled condition (slot of the last    5
record decided 1 cycle, closed 2 cycles and reported 4 cycles
after the record, classifier idle 1 cycle later)
Settled condition to the PC_DIFF result of the close            1
Result to the take through the manager's rollback register      1
Mismatch to take (``RollbackLead``)                             7
Take to the TIMEOUT result of the engine                        389
Result to the reset release of the core with offset S, for a    4
release in the last cycle before the expiry (S + 1)
Bound                                                           400
==============================================================  ======

The safe state follows the TIMEOUT result by 2 cycles, so it is asserted no
later than 398 cycles after the mismatch. The other mismatches reach the take
sooner. Two differing copies take 6 cycles (report 4 cycles after the second
copy, rollback request 2 cycles later, taken at once), a lone copy 6 cycles
after the end of its hang time and an AHEAD charge 5 cycles. A close or rejoin
in its halt step is preempted at once, and a rejoin past its checkpoint drops
the request (section 10.1). A close or entry that settles after its release
frees the engine 9 cycles after the release starts, and so does a rollback.
The first records of the resumed pair can raise a rollback request S + 8 cycles
after that start, so at S = 0 the request waits one cycle. The manager keeps a
request that arrives between the release of a rollback and its end, and that
request starts the next rollback once the engine is free. The lead is then 7
cycles and the tail 2, and the bound holds from the mismatch of the resumed
pair. The waits of section 8 for the voted master and for closes ahead of an AHEAD
charge are outside the bound here too.

10. Modes and power
===================

10.1 Modes
----------

The block has the modes TMR, dual and safe. The mode and power manager alone
writes the vote mask and the core offsets, and a core whose Q-Channel is not in
its run state is never in the vote mask. Inputs from such a core are masked.
Rollback takes priority over every other sequence except a halt-and-copy phase
already under way. Mode requests that arrive during a sequence are taken when
it ends.

Dual mode is entered on a write of dual to the MODE register or on a permanent
fault. All three cores are halted at one boundary, a checkpoint is taken, the
dropped core (core 2, or the permanently faulty core) leaves the mask, the other
two are released with offsets 0 and S, and quiescence is requested on the
dropped core. A deny leaves it powered, held in reset and clock-gated, sets its
deny status bit and is reported as QCH_DENY. QREQn then stays low, so the
channel stays in its denied state until a rejoin raises QREQn. A deny bit stays
set until a rejoin of its core completes.

The dropped core is fixed when the entry command is issued to the sequence
engine. In an entry requested by a MODE write, a TMR decision that arrives
before then makes its core the dropped core instead of core 2. Once the command
is issued, a fault on either core of the pair leaves one good core and requests
the safe state with a COMMON_CAUSE code of the manager, and a further fault on
the dropped core is ignored.

Rejoin starts on a write of TMR to the MODE register or, when enabled, on
QACTIVE of the dropped core. Its Q-Channel phase runs while the pair keeps
running in dual mode with rollback active. A deny of a quiescence request that
is still pending means the core was never powered off, so rejoin continues
without power-up. An accept is followed by the exit handshake. The pair is then
halted, its epoch closed and the held writes drained. All three cores are reset,
invalidated and written from the shadow state, released with offsets 0, S and
2S, and REJOIN_DONE is reported. A permanently faulty core does not rejoin
before the next reset, and a MODE write of TMR then leaves the block in dual
mode. With one good core left the safe state is requested. The rejoin bit of
STATUS is set from the rejoin request until the release that returns the block
to TMR mode, so it clears in the same cycle as the mode field.

A power domain can leave its run state without a request from the block, for
example when QACCEPTn falls or QDENY rises while QREQn is high. In dual mode
the loss of the run state of either pair core requests the safe state with a
COMMON_CAUSE code of the manager.

In TMR mode the core leaves the vote mask in the cycle its channel leaves the
run state and is handled as a transient fault of that core (core m of
section 8), with no TRANSIENT code and no counter charge. The state that the
core kept may be lost with its domain, so the core is held in reset
(``core_rst_no`` low) and stays outside the vote mask until the release of a
resynchronization that was issued after the loss, whatever its channel does in
the meantime. The resynchronization is issued in
the first cycle in which all three channels are in their run state and no
other sequence holds the engine, so it never starts while the domain is out.
It resets all three cores, writes them from the live shadow copy, releases
them with offsets 0, S and 2S and reports RESYNC_DONE with the core's index.
Its watchdog starts only when the engine takes the command. A fault on another
core before that release, including a loss of its run state, is a second fault
and requests the safe state with a COMMON_CAUSE code of the manager.

A loss counts in the same way from the issue of any command that is to release
the core, because the state written to it before the loss may be gone:

* A loss of core m during its own resynchronization, at any step after the
  command was issued, lets the sequence complete with RESYNC_DONE. Core m
  stays in reset and outside the vote mask after the release, and a second
  resynchronization with its own RESYNC_DONE follows once its domain runs
  again. This holds whether or not the domain lost its power, and also when
  the domain runs again before the release. A loss before the issue only
  delays the issue.
* A loss of the dropped core after its rejoin command was issued is handled
  as section 10.2 gives, with REJOIN_DONE and then RESYNC_DONE.
* A loss of any core between the issue of the start command after reset and
  its release leaves that core in reset and outside the vote mask at the
  release, and it is resynchronized once the start has completed and its
  domain runs.
* A pair core that loses its run state in dual mode requests the safe state
  and is held in reset and outside the vote mask from then on.

No step of a sequence waits for an answer of a core whose run state was lost
after the command was issued. Such a core gets no invalidate, and an
invalidate that it received before the loss is no longer awaited. A core
still powered can answer that invalidate up to 128 cycles after it, so the
next invalidate of the engine is sent only once every such answer has come or
128 cycles have passed.

In TMR mode the resynchronization bit of STATUS is set while a core waits for
its domain and while its resynchronization runs. It reads 0 for one cycle
between two resynchronizations of one core.

10.2 Q-Channel answers
----------------------

Each Q-Channel controller decodes its channel from QREQn and the synchronized
QACCEPTn and QDENY as the following table gives. Only the run state lets the
core vote or take a sequence command.

=====  ========  =====  ==========================================
QREQn  QACCEPTn  QDENY  State
=====  ========  =====  ==========================================
High   High      Low    Run
High   Low       Any    Exit, not running
High   High      High   Continue, not running
Low    High      Low    Request pending, until the first answer
Low    Low       Any    Stopped (accepted), from the first answer
Low    High      High   Denied, from the first answer
=====  ========  =====  ==========================================

The first answer to a quiescence request stands until QREQn rises again.
QACCEPTn low is an accept, also when QDENY is high in the same cycle, and QDENY
high with QACCEPTn high is a deny. While QREQn stays low, later changes of the
two inputs are ignored and the channel keeps the state of its first answer.
The power controller must not change its answer, and the block handles such
changes as follows:

* A QDENY that rises after the accept was seen sets no deny bit and raises no
  QCH_DENY code. The core counts as powered off.
* A QACCEPTn that falls after the deny was seen leaves the core counted as
  denied, with its deny bit set.
* An answer that is withdrawn (QACCEPTn back high after an accept, QDENY back
  low after a deny) does not make the request pending again.

Every quiescence request therefore raises at most one QCH_DENY code, and a
rejoin can always raise QREQn once the request is answered. After QREQn rises,
the core counts as running only when QACCEPTn is high and QDENY is low, whatever
the first answer was. A QDENY that rises while QREQn is high is no answer. It
takes the domain out of its run state like a falling QACCEPTn (section 10.1),
sets no deny bit and raises no QCH_DENY code.

A dropped core whose domain is not in its run state when its quiescence is due
gets the request when the domain runs again.

A rejoin issues its command to the sequence engine once the dropped core's
channel is in its run state and no other sequence runs. A loss of that run
state before the issue sends the rejoin back to its Q-Channel phase, and only
REJOIN_DONE is reported when it ends. From the issue on, the dropped core's
channel no longer stops the rejoin, because the command already holds the core
in its reset, restore and release sets. A loss during the stop, halt or copy
step, or after the release, lets the rejoin complete with REJOIN_DONE, and the
block enters TMR mode with that core in reset and outside the vote mask. This
holds whether or not the domain lost its power, because the copy step does
not wait for the invalidate of that core (section 10.1). It holds also when
the domain is back in its run state before the release,
because the copy written to the core may be gone. The core is then handled as a domain that
left its run state in TMR mode (section 10.1), so it is resynchronized and
RESYNC_DONE is reported once the domain runs again. It is never in the vote
mask from the cycle of the loss until the release of that resynchronization,
and it is not charged by the voters in that time. A rollback that preempts the
rejoin's halt returns it to waiting for the issue, and these rules apply again
from there.

For a test the two cases are told apart as follows. A loss before the channel
has reached its run state, or while a rollback or close keeps the engine busy,
comes before the issue. A loss from the reset of the pair cores on comes after
it. Between these points either case can apply, and both end in TMR mode with
three voting cores once the domain runs again.

10.3 Safe state
---------------

The safe state is sticky until reset. It asserts ``safe_state_o``, drives the
error pair equal, pushes a fault code, halts the cores and stops new voted
transactions while outstanding ones complete. No AW or AR slot is decided from
the cycle in which ``safe_state_o`` rises, so an address that the voted master
did not already present in that cycle never appears. In every mode
``irq_ack_valid_o`` is low in each cycle in which ``safe_state_o`` is high. The
W beats of a write whose AW was decided earlier are still forwarded. Copies
that the cores had already transferred stay in their slots, and their
transactions are never issued.

No sequence runs in the safe state, and no rejoin, dual-mode entry or
resynchronization starts. A sequence under way ends at once without its
release. The Q-Channel controllers keep working. A quiescence request already
raised waits for its answer, the quiescence that a completed dual-mode entry
started is still requested, and a rejoin whose Q-Channel phase has started
still raises QREQn once the request is answered, so the core can power up. A
deny in the safe state sets its deny bit and queues QCH_DENY.

The following table gives the STATUS fields from the first cycle in which
``safe_state_o`` is high.

================================  ==========================================================
Field                             Value in the safe state
================================  ==========================================================
Mode [1:0]                        2 (safe)
Vote mask [4:2]                   The vote mask of the last cycle before ``safe_state_o``
                                  rose, less every core whose Q-Channel is not in its run
                                  state or has left it since (section 10.1). The cores
                                  charged by the reports that requested the safe state are
                                  no longer in it.
Q-Channel run [7:5]               Follows the channels
Excluded [10:8], permanent        Classifier state (section 6)
[13:11]
Safe state [14]                   1
Resynchronization [15], rollback  0
[16], rejoin [17]
Deny [20:18]                      Kept, and set by a deny that arrives in the safe state
Lock [21]                         Unchanged
================================  ==========================================================

The voters use the same vote mask, so the W beats that are still forwarded are
voted by the cores that voted when the safe state started. With fewer than two
cores in the vote mask, such a beat is forwarded with all strobes low.

11. Error signaling and self test
=================================

The error pair toggles complementary every cycle while healthy (``err_p_o`` is
the inverse of ``err_n_o`` and both change every cycle). In the cycle after a
fault whose kind is set in SIGNAL_MASK, after a safe-state request or after a
self-test miss, both lines are driven low, and they stay low until reset.
``safe_state_o`` rises one cycle after the request that causes it.

SIGNAL_MASK resets with every kind set except RESYNC_DONE and REJOIN_DONE.
These two codes report a completed recovery, so by default they are queued and
recorded in FAULT_STATUS without driving the pair. A resynchronization after a
power domain left its run state without a request (section 10) raises no other
code, so software that wants such a loss on the pair sets bit RESYNC_DONE.

Fault codes enter a 16-entry FIFO toward the fault collection unit with a
valid and ready handshake. Up to two codes can enter in one cycle, an internal
code (OVERFLOW, then CFG_PARITY, then SELF_TEST) ahead of a classifier code. On
overflow the oldest codes are kept, an OVERFLOW code is queued when space
returns, FAULT_STATUS bit OVERFLOW is set and the number of lost codes is
counted in FAULT_LOST. A configuration parity error queues one CFG_PARITY code
and sets FAULT_STATUS bit CFG_PARITY.

The classifier passes at most one code per cycle to the FIFO from its own code
queue (section 6.4). A code lost in that queue is handled like an overflow, so
it is counted in FAULT_LOST, sets bit OVERFLOW and queues an OVERFLOW code. A
late pulse merged into a report on the same lane (section 6.4) is not a lost
code.

The self test uses idle cycles of each voter lane at the rate set in
SELF_TEST_RATE (0 disables it). A test of position (c, b) drives the lane's own
comparison datapath with a pattern P on the inputs of the two cores other than
c and with P with bit b flipped on the input of core c, whatever the vote mask
is. It checks that exactly core c and bit b are flagged and that the majority
equals P. Bit i of P is the XOR of bit 0 of i and bit 0 of c. The voted output,
counters and buckets are not loaded in a self-test cycle.

Each lane walks its positions in a fixed order. After reset it starts at
(0, 0) and steps through bits 0 to W - 1 of core 0, then of core 1, then of core
2, and then starts again at (0, 0). W is the width of the lane record, given in
the following table.

==========  =========  =========
Lane        Large      Small
==========  =========  =========
RET0, RET1  220        124
AW, AR      69         61
W           145        73
IACK        5          5
==========  =========  =========

A lane's request for its current position is raised SELF_TEST_RATE cycles
after its previous test and held until the voter serves it in an idle cycle
with a passing report for that position. The walk then moves to the next
position and the lane's count of passed positions increases by one, so after n
passed positions a lane stands at core floor(n / W) mod 3 and bit n mod W. n
counts every passed position and does not wrap. Further reports of a position already passed are checked like any other report but do
not move the walk. With SELF_TEST_RATE at zero or in the safe state the walk
holds its position. The next position and the count are read in the SELF_TEST
registers (section 12). A miss requests the safe state and is reported as
SELF_TEST. The code names the lane and, as core and first_bit, the position
that the lane's walk holds in the cycle the miss is reported. Self-test reports
are checked only while ``safe_state_o`` is low. The first miss therefore gives
exactly one SELF_TEST code, and the reports of tests that were still in flight
when the safe state was entered are discarded. Where several lanes miss in the
same cycle, the single SELF_TEST code names the lowest of them.

12. Registers
=============

The APB4 slave has a 12-bit byte address and 32-bit registers. Every access
takes two cycles with no wait state. A read returns the register contents of
its setup cycle, and a write takes effect at the end of its access cycle, so an
access that follows a write sees its effect. Byte strobes are ignored and a
write writes the whole register. Bits outside the fields of a register read as
zero and are ignored on write.

The following accesses return PSLVERR with no effect and read data zero:

* an unmapped address or an address with bits 1 to 0 non-zero,
* a write to a read-only register,
* a write to MODE of a word other than 0 or 1,
* a write to EPOCH_LEN of a word that is 0 or above 256,
* a write to a register marked L after the LOCK bit is set.

MODE and EPOCH_LEN are judged on the whole written word, so a value that only
fits once its upper bits are dropped is refused. LOCK is set by writing 1 and
cleared only by reset, and writing 0 to it has no effect. A read of
COUNTER_CLEAR returns zero. A FAULT_STATUS bit set in the same cycle as its
clear stays set. The stagger takes effect at the release of the next start,
resynchronization, dual-mode entry, rollback or rejoin that is issued after the
write. A command takes its offsets when it is issued, so a command that is
already under way releases the cores with the stagger it was issued with
(section 3.1). An epoch close resumes the pair with its offsets.

Each read-write register (MODE to LOCK) has one odd-parity bit over its field,
written with the register and checked every cycle. A parity error requests the
safe state, queues one CFG_PARITY code and stays flagged until reset.

The register map is listed below.

======  ===================  ====  ==========  ==============================================
Offset  Name                 Type  Reset       Fields
======  ===================  ====  ==========  ==============================================
0x000   ID                   RO    0x4F4B0001  Block identifier, bit 16 set in the small
                                               build
0x004   MODE                 RW    0x0         [1:0] requested mode: 0 TMR, 1 dual
0x008   STATUS               RO    0x0         [1:0] mode, [4:2] vote mask, [7:5] Q-Channel
                                               run, [10:8] excluded, [13:11] permanent,
                                               [14] safe state, [15] resynchronization,
                                               [16] rollback, [17] rejoin, [20:18] deny,
                                               [21] lock
0x00C   STAGGER              RW L  0x2         [1:0] stagger S
0x010   BUCKET_INC           RW L  0x10        [15:0] bucket increment
0x014   LEAK_PERIOD          RW L  0x400       [15:0] leak period in cycles
0x018   BUCKET_THRESHOLD     RW L  0x40        [15:0] permanent-fault threshold
0x01C   PAIR_THRESHOLD       RW L  0x40        [15:0] dual-mode pair threshold
0x020   HANG_TIME            RW L  0x100       [11:0] hang time in cycles
0x024   EPOCH_LEN            RW L  0x100       [8:0] epoch length in retires (1 to 256)
0x028   SELF_TEST_RATE       RW L  0x0         [7:0] idle cycles between self tests per
                                               lane, 0 off
0x02C   SIGNAL_MASK          RW L  0x3FEFF     [18:0] fault kinds that drive the error pair
0x030   CONTROL              RW L  0x0         [0] rejoin on QACTIVE
0x034   LOCK                 RW    0x0         [0] lock, write 1 to set, cleared by reset only
0x038   COUNTER_CLEAR        WO    0x0         [0] write 1 to clear every disagreement counter
0x03C   FAULT_STATUS         W1C   0x0         [18:0] one sticky bit per fault kind
0x040   FAULT_LOST           RO    0x0         [15:0] fault codes lost on overflow
0x044   BUCKET0              RO    0x0         [15:0] bucket of core 0
0x048   BUCKET1              RO    0x0         [15:0] bucket of core 1
0x04C   BUCKET2              RO    0x0         [15:0] bucket of core 2
0x050   PAIR_BUCKET          RO    0x0         [15:0] dual-mode pair bucket
0x080   SELF_TEST[l]         RO    0x0         [7:0] bit and [9:8] core of the next self-test
                                               position of lane l, [31:16] positions passed
                                               (wrapping), at 0x080 + 4 l
0x100   COUNTER[c][l]        RO    0x0         [15:0] counter of core c and lane l at
                                               0x100 + 32 c + 4 l
======  ===================  ====  ==========  ==============================================

STATUS is zero in reset and then follows the block state. The SELF_TEST and
COUNTER registers of lane 1 read zero in the small build, and the addresses of lanes 6 and 7 and of core 3 are unmapped.
COUNTER_CLEAR clears the disagreement counters only, not the buckets or the
SELF_TEST counts.

The register header ``sw/opk_tmr_regs.h`` gives every offset, field shift and
mask of this table as C macros, together with the fault kinds and lane codes.

13. Reset
=========

13.1 Block reset
----------------

``rst_ni`` resets every control flop of the block asynchronously. While it is
low, no port accepts a transfer: every ready and valid output is low,
``apb_pready_o`` is low, ``core_rst_no`` is low so the cores are held in reset,
``core_qreqn_o`` is high, ``safe_state_o`` is low and the error pair is held at
``err_p_o`` low and ``err_n_o`` high. Payload storage is not reset and nothing
depends on its contents.

After ``rst_ni`` rises, the block is in TMR mode with every register at its
reset value. The cores are released when all three Q-Channels are in their run
state, each through its delay line, so core c leaves reset exactly its offset
after the leading core. The voted RREADY and BREADY are registered, so they are
low in the first cycle after reset and high from the second. An APB access
whose setup phase is in the first cycle after reset completes normally and
reads reset values. A core-side request cannot occur in that cycle because the
cores are still held in reset.

There is one clock domain. A reset of the block alone, while the chip keeps
running, abandons every outstanding voted transaction, and the voted master
drops its valids. The AXI4 rules reset both ends of an interface together, so
the chip-side slave must be reset with the block. The device side of each
Q-Channel must be reset with the block, because the reset raises QREQn whatever
the state of its channel. A response that still arrives while the cores are
held in reset is accepted and discarded (section 5.3), and the outstanding
counts stay at zero.

13.2 Core and power-domain resets
---------------------------------

A core that is held in reset by ``core_rst_no`` or whose power domain is not in
its run state has its inputs masked and is never in the vote mask, with one
exception: at a release every released core enters the vote mask together
with the leading core, although a lagging core leaves reset only its offset
later. A core in reset issues no request and retires nothing, so its copies
simply arrive that offset later, as they do in normal running. Outputs toward
a core in reset stay idle. A core whose domain left its run state in TMR mode
stays outside the vote mask after its channel runs again, until the release of
its resynchronization. A reset of the power controller alone is seen by the
block as Q-Channel inputs that change without a request, and the block treats a
domain whose QACCEPTn falls or whose QDENY rises without a request as not
running. Section 10.1 gives how the block then resynchronizes the core in TMR
mode and requests the safe state in dual mode, and section 10.2 how it reads
answers that change while QREQn is low. A dropped core whose request was denied
stays in reset with QREQn low until a rejoin.

14. Requests meeting on one resource
====================================

The following table gives the outcome wherever two requests can meet on one
address or resource.

=============================================  ===================================================
Case                                           Outcome
=============================================  ===================================================
Two held writes to one word, then a read of    The read returns the bytes of the newest held
that word (dual mode)                          write over memory data (section 9.2).
Held writes to one word drain with different   The younger write waits for the older write's
IDs                                            response, so memory sees program order.
A device read after held writes to the same    The held writes are released and written first,
address                                        so the read returns the written value.
A mode request during resynchronization,       The request waits until the sequence ends.
rollback or rejoin
A mismatch during the Q-Channel phase of a     Rollback runs first and the rejoin continues
rejoin                                         after it.
A mismatch during a halt-and-copy phase        The phase completes, then the rollback runs, or
                                               the watchdog requests the safe state.
A fault in a voting core during                Second fault, safe state.
resynchronization
A fault in a voting core during rejoin         Handled as a dual-mode mismatch (rollback) in the
                                               Q-Channel phase, and as a second fault in the
                                               copy phase.
A Q-Channel deny during rejoin                 The core was never powered off, so the rejoin
                                               continues without power-up.
A Q-Channel deny when entering dual mode       The core stays powered, held in reset and
                                               clock-gated, the deny bit is set.
Interrupt taken by two cores but not the       The third core is charged on every lane that
third                                          disagrees in the deciding slot and leaves the
                                               vote, the voted stream and acknowledge follow
                                               the two.
Core response beats due in the same cycle on   Each channel has its own buffer, the order
R and B                                        between channels is free.
APB write to a locked register during          PSLVERR, no effect.
traffic
Counter increment and COUNTER_CLEAR in one     The clear wins, the increment is lost.
cycle
=============================================  ===================================================

15. Sequence protocol
=====================

The rules of this section govern the resynchronization, dual-mode, rollback,
rejoin and store-hold sequences. They were settled with two rumur models
(``make model``) before the RTL of those sequences was written.

15.1 Protocol
-------------

The mode and power manager owns the vote mask and grants the halt and
state ports of the cores to one sequence at a time. The sequences are
resynchronization (TMR mode), dual-mode entry, epoch close and rollback
(dual mode) and rejoin. Each sequence sends commands to the cores (halt,
reset, restore and release) and waits for halt acknowledges, which carry
the resume PC. The Q-Channel controller of each core drives QREQn and
receives QACCEPTn, QDENY and QACTIVE from the power controller. A core
whose Q-Channel is not in its run state (QREQn, QACCEPTn high and QDENY
low) is never in the vote mask.

The rules below were settled with two rumur models (section 15.6). A
command or acknowledge that the receiving state does not expect is a
protocol error, and the models treat it as one.

15.2 Sequences and priorities
-----------------------------

15.2.1 Priorities
~~~~~~~~~~~~~~~~~

At most one sequence holds the halt and state ports. The table below
gives the arbitration between them.

=========================  =====================================================
Request                    Outcome
=========================  =====================================================
Transient fault, TMR       Resynchronization of the faulty core, when idle
Permanent fault, TMR       Dual-mode entry dropping the faulty core, when idle
Mode write to dual         Dual-mode entry dropping core 2, when idle
Epoch close                Only when no rollback, entry or rejoin halt is active
Mismatch, dual mode        Rollback at once, preempting an epoch close or a
                           rejoin halt whose close has not passed
Rejoin request             Q-Channel phase at once, halt phase when the port
                           is free
=========================  =====================================================

A halt-and-copy phase of a rejoin is under way from the moment its epoch
close passes. No mismatch can be raised after that point, because the
pair is halted and every slot before the boundary is decided, so the
rule that rollback never preempts such a phase needs no arbitration.
Before its close passes, a rejoin halt is preempted by rollback and
retried after the rollback releases the pair. The Q-Channel phase of a
rejoin never delays a rollback.

15.2.2 Resynchronization
~~~~~~~~~~~~~~~~~~~~~~~~

Resynchronization of core m runs in this order:

1. Core m leaves the vote mask, and the AW and AR leading readies are
   lowered.
2. Outstanding voted transactions drain.
3. Halt is sent to all three cores and the AW ready is raised again.
   Retired stores that were waiting for AW are accepted, because a
   core acknowledges a halt only once every one of its writes is
   accepted. AR stays low, and reads that were not accepted are
   abandoned and re-executed after release.
4. When every voting core has acknowledged with an equal resume PC and
   the writes accepted in step 3 have completed, all three cores are
   reset and restored from the live shadow copy. Core m is not
   invalidated and its invalidate is not awaited when its domain left
   its run state after the command was issued.
5. All three cores are released and core m returns to the vote mask,
   unless its domain left its run state after the command was issued
   (section 10.1).

A fault on another voting core during the sequence requests the safe
state. A further fault on core m is ignored. Differing resume PCs from
the two voting cores are such a second fault.

A request copy from a single core that stays alone in its slot past the
hang time is discarded and counted as a disagreement of that core, which
is then resynchronized. When the other two cores are really hung, their
halt acknowledges never arrive and the resynchronization watchdog
requests the safe state.

15.2.3 Dual-mode entry
~~~~~~~~~~~~~~~~~~~~~~

All three cores are halted. The checkpoint is taken only when every
voting core has acknowledged and no classifier decision is in flight,
like an epoch close. The dropped core is the one already out of the vote
mask or, when all three vote, core 2. A fault on a second core during
the entry halt leaves one good core and requests the safe state. The
pair is released, the dropped core is reset and held, and quiescence is
requested on its Q-Channel only after its reset has taken effect.

15.2.4 Epoch close and rollback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A close halts the pair and waits for both halt acknowledges and for no
mismatch in flight. It then compares the two resume PCs. Equal PCs flip
the shadow flags and the checkpoint PC is taken from them. Differing
PCs block the close, and the pair is rolled back to the previous
checkpoint, so a resume PC from a faulty core never enters the verified
copy. The rejoin close applies the same compare. After an issued device
read the pair cannot roll back, so a difference at the close that follows
the read requests the safe state (section 9.3). A close watchdog requests
the safe state when a close has not passed 3,000 cycles after its halt
(section 9.1).

Rollback discards the unreleased entries, lowers the leading readies,
restores both cores from the verified copy, drains outstanding voted
transactions with their responses dropped and releases the pair.
Further mismatches during a rollback are ignored, because the whole
epoch is discarded.

15.2.5 Halt acknowledges
~~~~~~~~~~~~~~~~~~~~~~~~

The table below gives how the manager treats a halt acknowledge.

===================================================  ========================
Condition                                            Action
===================================================  ========================
Halt open for the core                               Recorded with its PC
Reset or restore sent to the core after the halt     Dropped
Safe state                                           Dropped
Any other case                                       Protocol error
===================================================  ========================

The halt of a core that is not waited for (core m in resynchronization,
the dropped core in entry) stays open until its reset is sent. A
rollback that preempts a close keeps the close's halts open until it
sends its restore, so late acknowledges of the preempted close are taken
and dropped. A release is sent only when the core has taken every
earlier command and no acknowledge of it is in flight.

15.2.6 Core commands
~~~~~~~~~~~~~~~~~~~~

The table below gives what a core does with each command. Any
combination not listed is a protocol error.

=======================  ===================================  ================
Command                  Accepted in                          Next state
=======================  ===================================  ================
Halt                     Running                              Halting
Reset                    Running, halting, halted, held       Held, no state
Restore (reset, state)   Running, halting, halted, held       Held, with state
Release                  Halted, held with state, or held     Running
                         with no state after a block reset
=======================  ===================================  ================

A powered-off core receives no command.

15.2.7 Rejoin and the Q-Channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rejoin starts on a mode write of TMR or on QACTIVE, unless the
dropped core is permanently faulty. Its Q-Channel phase depends on the
channel state, as the table below gives.

===========================  ===============================================
Q-Channel state at rejoin    Action
===========================  ===============================================
Request pending              Wait for accept or deny
Stopped (accepted)           Raise QREQn, wait for the run state (power-up)
Denied                       Raise QREQn, wait for the run state
Run                          Phase ends
===========================  ===============================================

A deny means that the core was never powered off, so no power-up
follows. The phase still ends only in the run state, after QDENY has
fallen, because the core joins the vote mask at the end of the rejoin.
The halt phase then closes the epoch with the PC compare, drains the
held writes, restores all three cores from the shadow state and releases
them in TMR mode. The channel state is that of section 10.2, so an answer
that changes while QREQn is low never makes the phase wait for a second
answer. A loss of the run state before the rejoin command is issued
returns the rejoin to this phase, and a later one no longer stops the
rejoin (section 10.2).

15.3 Store-hold ordering
------------------------

15.3.1 Writes
~~~~~~~~~~~~~

Writes from agreed slots are held and answered at once with OKAY. An
epoch close releases every held entry. Released entries drain in
program order. A released write waits for the responses of older writes
to the same word, and a device write waits for the responses of every
older write. A released write also starts only while fewer writes than the
outstanding limit are in flight on the voted master, and none is shown from
the cycle in which ``safe_state_o`` rises (section 10.3). Entries are freed in
order from the head, only after their write response, and never while the
snapshot of an outstanding read refers to them. A rollback discards every unreleased entry. Unreleased
entries are always younger than released ones, so the discard cuts the
buffer at its tail, and released entries keep draining.

The high-water mark must leave room for every store that can retire
between the close trigger and the halt taking effect. Otherwise the
buffer fills with unreleased entries, a retired store cannot be
accepted, the halt is never acknowledged and the close never completes.
Up to 28 stores can need an entry after the mark is reached (section
9.1), so the mark is 4 of the 32 entries.

15.3.2 Reads
~~~~~~~~~~~~

A normal read goes to memory when it is accepted, and every entry whose
word falls in its beats is snapshotted, held or released. When the data
returns, each byte covered by the snapshot is replaced by the newest
snapshotted entry's byte. Memory may serve the read before older
released writes reach it, so the snapshot must include released and
issued entries, not only held ones. The merge data of a read's first beat
is formed in the cycle of its acceptance and that of each later beat one
cycle after the one before, always before the beat can return. Because
this runs separately for every read in flight, reads with snapshots are
accepted one per cycle. A normal read is accepted only once
every older write of the core is accepted, because a write still inside
the core is in no snapshot.

The rollback unit relies on two ordering rules. The bus voter presents
the address and data of an older write to the unit no later than a
younger read, because the unit holds a read only while a write waits at
its own input. A core issues a store only after every older load has
returned (section 4, rule 3), so no write arrives while an older read
waits for the voted master or in the device-read bracket. A write that
did arrive there would be kept out of the buffer behind the read, and
behind a device read its undecided slot would keep the bracket from
releasing.

Device reads are never merged from held entries, because device
registers do not behave as memory.

15.3.3 Device read bracket
~~~~~~~~~~~~~~~~~~~~~~~~~~

A device read is held until every slot before it is decided without
mismatch. A mismatch before that drops the read (section 9.4). Otherwise
the older held entries are released and drained, and the
read is issued only when every older write has its response and the halt
of the close has been sent, so a device read that follows writes to the
same device register observes them. The cores halt after the read retires
and the epoch closes there. A mismatch between the release and that close,
a resume PC difference at the close included, requests the safe state.
Device writes and interrupt acknowledges are held with their epoch and
start a close when they enter the buffer.

15.4 Decisions
--------------

The table below lists every rule that the models had to settle beyond
the architecture, and the case that forced it.

====  =====================================================================
No.   Decision
====  =====================================================================
D1    A lone request copy past the hang time is charged to its own core,
      which is resynchronized, and the safe state is left to the
      resynchronization watchdog.
D2    The AW ready is raised again once halt is sent in resynchronization.
      Only reads are abandoned at a halt.
D3    Every dual-mode close compares both resume PCs, and a difference
      rolls back to the previous checkpoint, or requests the safe state
      after an issued device read.
D4    The dual-mode entry checkpoint waits for no classifier decision in
      flight.
D5    A second fault during the entry halt requests the safe state.
D6    A halt stays open until the reset or restore of its core is sent,
      and acknowledges after that are dropped.
D7    Rollback preempts a rejoin halt until its close passes. The
      halt-and-copy phase is under way only after the close passes.
D8    The rejoin Q-Channel phase ends only in the run state. After a deny
      it waits for QDENY to fall.
D9    Released writes to one word wait for the older write's response,
      and entries free in order from the head.
D10   Read snapshots include released and issued entries, and an entry
      under a snapshot is not freed.
D11   A device read is issued only after every older write has its
      response, and is never merged from held entries.
D12   The high-water mark plus the stores that can need an entry before
      the halt is acknowledged must not exceed the entry count. With 28
      such stores (section 9.1) the mark is 4 of 32.
D13   Close and device-read release count a slot decided in the same
      cycle as a mismatch in flight.
D14   A normal read is accepted only once every older write is accepted
      (core contract), and the bus voter presents an older write to the
      rollback unit no later than a younger read.
D15   Dual mode detects one faulty core of the pair. Two cores corrupted
      identically are outside the fault model.
====  =====================================================================

15.5 Counterexamples
--------------------

The models were first written to the plan without D1 to D14 and each
failure was recorded before its fix. The table below lists them. Each is
a directed top-level test in the protocol test cases (PC-1 to PC-14).

=====  ====================================================  =========
Test   Failure in the unfixed model                          Fix
=====  ====================================================  =========
PC-1   Lone request copy requests the safe state on one      D1
       fault
PC-2   Entry checkpoint taken with a TMR decision in         D4
       flight, which then arrives in dual mode
PC-3   Late acknowledge of the core not waited for arrives   D6
       after the restore
PC-4   Acknowledge of a close preempted by rollback          D6
PC-5   Checkpoint PC taken from a faulty core                D3
PC-6   Resynchronization deadlock on a retired store         D2
       waiting for AW
PC-7   Deny during rejoin puts a core in the vote mask with  D8
       its Q-Channel denied
PC-8   Mismatch during rejoin halt waits forever             D7
PC-9   Writes to one word reach memory out of order          D9
PC-10  Entry freed under a snapshot, read returns stale      D10
PC-11  Snapshot of held entries only, read returns stale     D10
PC-12  Device read issued before older device write          D11
       completed returns the old value
PC-13  Buffer full of held entries at a close deadlocks      D12
PC-14  Epoch closed over a mismatch in flight                D13
=====  ====================================================  =========

15.6 Models
-----------

15.6.1 Mode and power protocol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The message model contains three cores (running, halting, halted, held
in reset, powered off) with a two-entry command queue each, the halt
acknowledge channel, the manager with its vote mask, the
resynchronization engine, entry, epoch close, rollback and rejoin
sequences, one Q-Channel controller and one power controller per core
(accept, deny and any delay) and the voted bus reduced to one
outstanding flag and the AW and AR readies. The resume PC has two
values, a correct and a corrupted one. At most two faults are injected,
at any point, as transient, permanent, hang, lone request copy, two
hung cores at once, and in dual mode as latent state corruption,
corrupted resume PC or hang of one pair core.

It checks that no unexpected message is received, that a voting core
always has its Q-Channel in run and is powered, that at most one halt
sequence is active, that rollback never waits behind a rejoin halt,
that two or more cores always vote outside the safe state, that the
checkpoint PC is always the correct one, and that the safe state is
requested only with two cores lost. The core that an issued entry
command drops counts as lost, so a fault on a pair core during the entry
halt requests the safe state (section 10). Liveness checks that from every
state each sequence and each rejoin can end or the safe state is
reached, which together with the stuck-state check shows that no
sequence can hang. The watchdogs are not timed. The resynchronization
watchdog can expire only while it waits for an acknowledge from a hung
voting core, so every other wait is proved to end by the liveness check.

The model leaves out timing (stagger, window, the 3,000 and 400 cycle
bounds, which simulation measures), the retire and bus voters, the
store-hold buffer, the pair bucket, register writes during a sequence,
and permanent decisions in dual mode. A MODE write is taken only with no
decision pending and all three cores voting, so a TMR decision that
arrives between the write and the entry command, which makes its core
the dropped core, is not modelled.

15.6.2 Store-hold pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cycle model advances the whole block in one rule per clock, with
every stage reading the state from the start of the cycle. Write
responses (in any order across IDs) are separate events of the memory.
The sizes are 3 entries, high-water mark 2, epoch length 3, one normal
word and one device word, two data values, two write IDs, one read ID
and one undecided slot with a fixed decision latency of one cycle. A
stalled store holds the core. A sequential reference memory, its
checkpoint and a device write parity are kept beside the design.

It checks that no unverified write is issued and no release happens
over an undecided mismatch, that every returned read equals the
reference memory, that a settled word equals the reference (no write
lost or duplicated, device writes counted by parity), that writes to one
word reach memory in program order, that the epoch stays within its
length, and, as liveness, that the buffer can always drain.

The model leaves out byte strobes (whole-word writes), multi-beat reads,
a second normal word, a second outstanding read, the early OKAY
responses on the core side, interrupt acknowledges (modelled as device
writes) and decision latencies above one cycle. With one cycle of
latency a device read is never accepted while a slot before it is
undecided, so the wait of the bracket for decided slots (D13 for the
device read) is not exercised, and the rule that a device write waits
for writes to other words is not checked, because ordering is checked
per word only.

15.6.3 Results
~~~~~~~~~~~~~~

The table below gives the results of ``make model``, each verifier
running on one thread on a machine shared with other jobs. The target
fails when a verifier reports an error, leaves a cover point unreached
or runs past 300 s.

=====================  ============  ==============  ==========  ========
Model                  States        Rules fired     Time        Result
=====================  ============  ==============  ==========  ========
opk_mode_protocol      321,008       1,659,049       28 s        No error
opk_store_hold         1,538,625     7,326,497       256 s       No error
=====================  ============  ==============  ==========  ========

Both models list cover points for the cases above (second fault during
resynchronization, a fault on the dropped core and the safe state on a
pair-core fault during the entry halt, deny and power-up during rejoin,
rollback during the Q-Channel phase and preempting a close or a rejoin halt, differing
resume PCs, two writes to one word issued with different IDs, a read
snapshot of a held write, a device load after a store to its register
still in the buffer, a store stalled at a close). Every cover point was
reached.

Two bad variants of the store-hold model were not caught at these
sizes, as section 15.6.2 explains: a device read released without waiting
for decided slots, and a device write that does not wait for older
writes to other words.

16. Unit interfaces of the sequences
====================================

This section fixes the interfaces between the units that carry out the
sequences of sections 8 to 10 and 15. Types are those of ``rtl/opk_pkg.sv``
(``opk_seq_cmd_t``, ``opk_seq_op_e``, ``opk_seq_result_e``,
``opk_qch_state_e``). Every signal below is on the leading timeline unless it
says otherwise, and every command to a core passes through the delay lines of
the input distributor.

16.1 Division of work
---------------------

=====================  =========================================================
Unit                   Role in the sequences
=====================  =========================================================
``opk_mode_pwr``       Mode (TMR, dual, safe), vote mask, offsets, Q-Channel
                       controllers (``opk_qch_ctrl``, one per core), clock
                       enables, arbitration between sequences, rejoin phases,
                       the sequence fault codes. Issues one command at a time
                       to the engine. TMR faults, the jobs they raise, the
                       safe-state request and the fault codes sit in a module
                       of their own (``opk_mode_fault``).
``opk_resync``         The one sequence engine: stop and drain, halt and
                       acknowledge collection with the resume PC compare,
                       checkpoint, reset, invalidate, state copy from the
                       shadow state, release. Used by every sequence.
``opk_rollback``       Store-hold buffer (``opk_store_hold``), read merge,
                       device-read bracket and epoch-close triggers
                       (``opk_epoch``). Sits between the bus voter and the voted
                       master and between the voted master and the input
                       distributor.
``opk_input_dist``     Delivers per-core halt, resume and run (reset release)
                       bits of the leading timeline at each core's offset.
``opk_fault_class``    Takes the sequence and bus-error codes into its code
                       queue and reports when no decision is in flight.
=====================  =========================================================

16.2 Sequence command
---------------------

The manager raises ``seq_valid`` with a command and the engine takes it with
``seq_ready``. The engine runs the steps below in order, skipping a step whose
set or flag is empty.

1. Stop (``stop``): the AW and AR leading readies are lowered. The engine
   waits until no voted transaction is outstanding. With ``drop_resp`` low the
   responses are also delivered to every running core before it goes on.
2. Halt (``halt_set``): halt is sent once to the cores of the set, and the AW
   leading ready is raised again while any awaited acknowledge is missing.
   The engine waits for ``core_halted_i`` of every core of ``wait_set`` and
   for the settled condition (every slot before the boundary decided and
   closed, no copy held in any lane, no decision in flight, no report in the
   classifier's pipeline). The classifier takes the report of a retire slot
   two cycles after its close (section 5.5), so the settled condition rises
   no earlier than the cycle after the take of the last retire report before
   the boundary. The resume PCs and privileges of ``wait_set`` are compared.
   A difference ends the command with ``OPK_SEQ_PC_DIFF``. Equal values are
   captured into the shadow state. The shadow mcycle stops at the
   acknowledge of the first core of ``wait_set`` (section 7). Because that
   core can lag the leading timeline, the count stops on the leading timeline
   when the halt is sent and resumes from the cycle the halt reaches that core
   until its acknowledge.
3. Checkpoint (``checkpoint``): the shadow flags flip (``epoch_close``) and
   every held write and acknowledge is released (``hold_release``).
4. Drain hold (``drain_hold``): the engine waits until the store-hold buffer
   is empty.
5. Restore (``restore_set``): the cores of the set are reset and
   invalidated, and every integer register, FP register (large build),
   tracked CSR, mcycle, minstret and the PC with privilege are written from
   the shadow copy ``copy``, one state write per cycle, to every core of the
   set in parallel. The engine waits for every ``core_inv_done_i`` of the set,
   apart from the cores of ``lost_i``, which get no invalidate.
   In a rollback the shadow flags flip back (``rollback``) when the command
   is taken and again at ``rel``, because retire records of the discarded
   epoch can still reach the shadow state after the take. The unreleased
   held entries are discarded (``hold_discard``) once, in the cycle after the
   stop step has ended (at the take when the command has no stop step), when
   the bus voter holds no write of the discarded epoch that could still enter
   the buffer.
6. Reset (``reset_set``): the cores of the set are reset and stay held.
   A core of this set or of ``restore_set`` leaves the vote mask when its
   reset is sent, which drops its place in every slot of the aligner and the
   bus voter (section 5.1). While no core is in the vote mask and no W burst
   is open, a voted W beat that waits for its AW is dropped too (section 9.4).
7. Release (``release_set``): the engine pulses ``rel`` and in the next cycle
   raises the run bit (for cores that were reset) or sends resume (for halted
   cores) of every core of the set. The manager loads ``mask`` and ``offset``
   of the command in the cycle of ``rel``. The whole set returns to the vote
   mask in the cycle the release reaches its leading core, which is that
   core's offset plus two cycles after ``rel`` (section 13.2).

A command that returns a core to the vote mask takes every core of the vote
mask out of it first, by its halt step (``wait_set``) or by its reset in the
restore or reset step. The voters rely on this, because a core may enter the
vote mask only while no slot is open and no copy is held (section 5.1).

A core whose ``hold_i`` bit is set (section 10.1) is reset in the next cycle
whatever the step, gets no halt or resume and leaves the vote mask. A release
raises its run bit only when the bit is low in the cycle of ``rel``, and the
manager lowers it there only for a core that the command restored with no
run-state loss since the command was taken.

The engine pulses ``seq_done`` with the result. ``OPK_SEQ_START`` is a command
with only a release set. A rollback command is taken while a close or a
rejoin is in its halt step before its checkpoint, and the preempted command
ends with ``OPK_SEQ_ABORTED``; its halts stay open and late acknowledges are
dropped. The safe state ends any command with ``OPK_SEQ_ABORTED``, sends halt
to every running core once and keeps the AW and AR leading readies low.

The watchdog counts from the cycle in which the command is taken. A command
that has not started its release (``rel``) when the count runs out ends with
``OPK_SEQ_TIMEOUT``, and ``seq_done`` rises exactly the count after the take.
The counts are listed in the following table.

=========================  ==============  ==============================================
Command                    Count           Origin
=========================  ==============  ==============================================
Resynchronization          2,976 less      3,000 less the lead of 17 and the tail of 7,
                           HANG_TIME       less HANG_TIME, at least 1,024 (section 8)
Rollback                   389             400 less the lead of 7 and the tail of 4
                                           (section 9.4)
Entry, rejoin              3,000           Counted from the take
Start, close               None
=========================  ==============  ==============================================

The manager turns the TIMEOUT result into the safe state, which is asserted at
``safe_state_o`` 2 cycles after ``seq_done``. An entry or rejoin that expires
therefore asserts it 3,002 cycles after the take.

16.3 Ports of the sequence engine (``opk_resync``)
--------------------------------------------------

===================  ====  ==========================================================
Port                 Dir   Description
===================  ====  ==========================================================
seq_valid_i          in    Command valid (manager)
seq_cmd_i            in    ``opk_seq_cmd_t``
seq_ready_o          out   Command taken
seq_done_o           out   One-cycle pulse at the end of a command
seq_result_o         out   ``opk_seq_result_e``, valid with ``seq_done_o``
seq_op_o             out   Op of the running command
seq_busy_o           out   A command is running
seq_copying_o        out   Halt-and-copy phase under way (after the checkpoint,
                           or after the halt of a resynchronization or entry)
rel_o                out   Release pulse, the manager loads mask and offsets
safe_i               in    Safe state (sticky)
hang_time_i          in    HANG_TIME, which shortens the resynchronization count
settled_i            in    Every voter lane decided and closed, no copy held, no
                           decision in flight
wr_outstanding_i,    in    Voted transactions in flight (bus voter and store-hold
rd_outstanding_i           drain)
resp_idle_i          in    Response buffers empty
hold_empty_i         in    Store-hold buffer holds nothing
hold_release_o       out   Release every held entry (checkpoint)
hold_discard_o       out   Discard every unreleased entry (rollback)
stop_aw_o,           out   Lower the AW and AR leading readies
stop_ar_o
halt_o[3]            out   Halt, leading timeline, per core
resume_o[3]          out   Resume, leading timeline, per core
run_o[3]             out   Core out of reset, leading timeline, per core
out_mask_o[3]        out   Cores that are halted at the boundary, reset or held
                           by the engine, kept out of the vote mask; the whole
                           release set leaves it at the leading core's release
hold_i[3]            in    Cores held after a run-state loss (manager). Such a core
                           is reset at once, gets no halt or resume, and its run
                           bit stays low at a release while the bit is set
lost_i[3]            in    Cores whose run state was lost since the take of the
                           running command (manager). Such a core gets no
                           invalidate and none is awaited from it
core_halted_i        in    Per core, from the ports
core_resume_pc_i,    in    Per core, from the ports
core_resume_priv_i
core_sw_*_o          out   State writes, per core (section 2.4)
core_inv_o           out   Invalidate, per core
core_inv_done_i      in    Per core
sh_capture_o         out   Shadow: capture resume PC and privilege
sh_pc_o, sh_priv_o   out   Captured values
sh_close_o           out   Shadow: epoch close (flip flags)
sh_rollback_o        out   Shadow: rollback (flip flags back)
rs_req_o,            out   Shadow restore read port
rs_copy_o,
rs_kind_o,
rs_index_o
rs_valid_i,          in    Shadow restore data
rs_data_i,
rs_priv_i
count_cycle_o        out   The leading voting core runs (mcycle of the shadow
                           state, step 2 of 16.2)
===================  ====  ==========================================================

16.4 Ports of the mode and power manager (``opk_mode_pwr``)
------------------------------------------------------------

======================  ====  =======================================================
Port                    Dir   Description
======================  ====  =======================================================
mode_req_i              in    MODE register value
mode_wr_i               in    MODE register written (pulse, from ``opk_cfg_regs``)
stagger_i               in    STAGGER register value
rejoin_on_qactive_i     in    CONTROL bit 0
qacceptn_i, qdeny_i,    in    Synchronized Q-Channel inputs, per core
qactive_i
core_qreqn_o            out   Per core
core_clk_en_o           out   Per core
resync_req_i,           in    Transient decision (fault classifier)
resync_core_i
perm_req_i,             in    Permanent decision
perm_core_i
rollback_req_i          in    Dual-mode mismatch
excluded_i,             in    Classifier state
permanent_i
close_req_i             in    Epoch close request (``opk_rollback``)
safe_i                  in    Safe state (sticky)
safe_vote_i             in    Safe state for the vote mask, a second flop equal
                              to ``safe_i``
seq_valid_o,            out   Command to the engine (16.3)
seq_cmd_o
seq_ready_i,            in    Engine answers: command taken, end pulse and result,
seq_done_i,                   a command running, halt-and-copy phase under way,
seq_result_i,                 release pulse and the cores the engine keeps out of
seq_busy_i,                   the vote (``out_mask_o`` of 16.3)
seq_copying_i,
seq_rel_i,
seq_out_mask_i
seq_hold_o              out   Cores held in reset after a run-state loss (engine
                              ``hold_i``), cleared in the cycle of the ``rel`` that
                              readmits them
seq_lost_o              out   Cores whose run state was lost since the take of the
                              last command restoring them (engine ``lost_i``)
mode_o                  out   ``opk_mode_e``
dual_mode_o             out   Dual mode (also during rejoin)
vote_mask_o             out   Vote mask, less cores held out after a run-state loss
run_mask_o              out   Q-Channels in run state
offset_o                out   Per-core offset
readmit_o               out   Clear exclusion of the cores, and end of the ignored
                              mismatches of a rollback at its release (classifier)
pc_mismatch_o           out   Resume PCs of a close or rejoin close differ, with the
                              result pulse of the engine (classifier, not registered)
deny_o                  out   Deny status per core
resync_active_o,        out   Status bits of the STATUS register
rollback_active_o,
rejoin_active_o
seq_safe_o              out   Safe-state request (watchdog, PC difference, one good
                              core left)
seq_fault_valid_o,      out   Sequence fault code (RESYNC_DONE, REJOIN_DONE,
seq_fault_code_o              WATCHDOG, QCH_DENY, COMMON_CAUSE)
======================  ====  =======================================================

16.5 Ports of the rollback unit (``opk_rollback``)
--------------------------------------------------

======================  ====  =======================================================
Port                    Dir   Description
======================  ====  =======================================================
dual_mode_i             in    Dual mode; with it low every channel passes through
epoch_len_i             in    EPOCH_LEN register value
lead_ret_i              in    Retire valid of each lane of the leading voting core
s_aw_*, s_w_*, s_ar_*   in,   Voted AW, W, AR from the bus voter
                        out
s_iack_valid_i,         in    Voted acknowledge from the bus voter
s_iack_i
m_aw_*, m_w_*, m_ar_*   out,  Voted master (chip ports)
                        in
m_r_*, m_b_*            in,   Voted master responses (chip ports)
                        out
c_r_*, c_b_*            out,  Responses toward the input distributor
                        in
irq_ack_valid_o,        out   Voted acknowledge toward the chip, low while
irq_ack_cause_o               ``safe_i`` is high
irq_hold_o              out   Hold of the pair's interrupt requests, high in dual
                              mode from the hold level of the acknowledge queue
                              (section 9.3)
s_b_done_o, s_r_done_o  out   Write and read completions seen by the bus voter's
                              outstanding counts
hold_release_i          in    Release every held entry (engine)
hold_discard_i          in    Discard every unreleased entry (engine)
settled_i               in    Every voter lane decided, no decision in flight
mismatch_i              in    Dual-mode mismatch (classifier rollback request)
halt_i                  in    Halt sent to any core (engine, leading timeline)
resume_i                in    Resume sent to any core (engine, leading timeline)
safe_i                  in    Safe state (sticky), ``safe_state_o`` of the same
                              cycle
close_req_o             out   Epoch close requested (length, high-water mark, device
                              write, acknowledge, idle, device read in its bracket),
                              held until ``hold_release_i`` or ``hold_discard_i``,
                              low from ``mismatch_i`` to ``hold_discard_i``
hold_empty_o            out   Nothing held or draining
drain_outstanding_o     out   Released writes in flight on the voted master
safe_req_o              out   One-cycle pulse on a mismatch between a device-read
                              release and its close, or on the close watchdog
code_valid_o,           out   Fault code of the unit: BUS_ERROR of a released write,
code_o                        COMMON_CAUSE of a bracket mismatch, WATCHDOG of a close
======================  ====  =======================================================

The request and response ports carry the structs of the build as type
parameters (``opk_ax_t``, ``opk_w_t``, ``opk_r_t``, ``opk_b_t``,
``opk_iack_t``). ``dual_mode_i`` must change only while nothing is held,
draining or outstanding in the unit. ``hold_discard_i`` must come after the
stop step of the rollback, when the bus voter holds no write of the discarded
epoch, because a write that enters after the discard is held for the next
epoch.

16.6 Changes to existing units
------------------------------

* ``opk_input_dist``: ``halt_i``, ``resume_i`` and ``cores_run_i`` become
  per-core vectors on the leading timeline, each bit delivered to its core at
  that core's offset. Input ``irq_hold_i`` (``irq_hold_o`` of the rollback
  unit) forces the interrupt requests low on the leading timeline, ahead of
  the delivery line.
* ``opk_cfg_regs``: ``mode_wr_o`` pulses when a MODE write takes effect.
* ``opk_fault_class``: inputs ``seq_fault_valid_i``, ``seq_fault_code_i``,
  ``bus_fault_valid_i``, ``bus_fault_code_i`` enter the code queue as sources
  of their own, and ``idle_o`` is high when no report is in its pipeline and
  no decision is pending (below). Input ``pc_mismatch_i`` (from the manager) charges
  the pair bucket for a resume-PC difference at a close, and output
  ``drop_count_o`` gives the codes lost in its queue each cycle, which
  ``opk_err_sig`` adds to FAULT_LOST. The writeback voter presents a report
  on ``rpt_i`` one cycle after its slot closes and the bus lanes two cycles
  after, so the classifier registers the reports of RET0 and RET1 for one
  cycle before it takes them. A retire report is therefore taken one cycle
  after it appears on ``rpt_i``, a bus-lane report in the cycle it appears,
  and both two cycles after the close (section 5.5). The classifier reads
  ``mode_i`` in the safe mode too, and keeps charging and queuing codes
  after its own or another unit's safe request (section 6.2). A report is
  in the pipeline from the cycle in which it appears on ``rpt_i`` until it
  is taken. A report that names a core in the vote mask, a late pulse of
  such a core and a PC difference stay in it for one more cycle, whether
  they are charged or held back (by an open rollback, or because the core
  was charged in the previous cycle). This holds on every lane alike, so a
  retire-lane mismatch that an open rollback holds back keeps ``idle_o`` low
  in the cycle after it is taken, as the same mismatch on a bus lane does.
* ``opk_tmr_top``: instantiates the three units. The release, mode and
  safe-halt glue of the top move into ``opk_mode_pwr`` and ``opk_resync``.
  The top holds two instances, the vote path ``u_vote_path``
  (``opk_vote_path``) with the input distributor, the aligner, both voters
  and the rollback unit, and the control part ``u_control``
  (``opk_control``) with every other unit and the Q-Channel synchronizer.
  ``settled_i`` is the AND of the aligner, writeback voter and bus voter
  being idle and the classifier's ``idle_o``.
* ``opk_bus_voter``: ``idle_o`` is high when no AW burst waits for its W beats
  and every lane is idle. A lane is idle when it holds no undecided or open
  slot, its voted output register is empty and no close or charge report is
  in its capture stage (a self-test report is left out, section 5.5). A report
  in the stage after it is on ``rpt_i`` of the classifier,
  whose ``idle_o`` covers it, so no lane report is between the two idle
  conditions in any cycle.

================================
Opunake-TMR Design Review Record
================================

1. Method
=========

The plan was read against the requirements before any design work, with no
other input than the requirements and the plan. Concrete cases were worked
through the plan step by step, its budgets were recomputed, and only faults
that could be shown with a failing case were recorded. A second reading
of the plan and the requirements added the cases of section 3. Nothing was run
for either reading. The fixes are part of the specification.

The status column says whether the covering test or run exists in the
repository today. A planned test belongs to a unit that is not built yet and is
listed in the test plan.

2. Findings of the first review
===============================

The following table lists the findings, one per row.

.. list-table::
   :header-rows: 1
   :widths: 28 8 30 24 10

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - Dual mode, a store is held, then a device read is accepted and held
       until the store is released. The release needs a halting close, and the
       halt waits for the accepted device read, so both wait forever.
     - High
     - Before a device read the older held writes are released without a
       close, the read is issued, and the close follows its retire
       (specification section 9.3).
     - Top-level ``dual_store_dev_read`` (stores, then a device read to
       another address, complete without a rollback and the epoch closes
       right after the read). Store-hold model of ``make model``.
     - Exists, passes
   * - Resynchronization reset only the minority core. Its cold L1 misses where
       the warm cores hit, it leaves the window at the first load and never
       returns to lockstep.
     - High
     - Resynchronization and rejoin reset and invalidate all three cores and
       write the shadow state to all three in parallel (section 8).
     - Top-level ``resync_flip_wb_c0`` to ``c2`` and ``seq_counter_read``,
       both builds. Four lines are filled and used before the bit flip and
       again after the release, every core is halted and invalidated once,
       and the three cores vote again for at least 10,000 cycles after the
       release with the voted streams equal to the reference model and no
       further code.
     - Exists, passes
   * - A faulty core that runs ahead opened the window with the first copy and
       timed out the two correct cores, which read as common cause.
     - High
     - The window opens at the second voting copy, a core ahead by the slot
       depth is the disagreeing core, and a separate hang time covers two
       missing cores (section 5.1).
     - Top-level ``single_run_ahead_c0`` to ``c2`` (a core skips a 60-cycle
       stall, is charged AHEAD, no safe state) and the aligner unit test.
     - Exists, passes
   * - Early write responses let drained writes to one address reorder. Two
       writes to one word with different IDs drain, the second response returns
       first and frees its entry, and a later load merges the older value.
     - High
     - Released writes to one word wait for the older write's response, device
       writes wait for all older writes, entries free in order from the head
       (section 9.2).
     - Top-level ``dual_same_word_ooo`` (two writes to one word with
       different IDs, the response of the first held back 50 cycles, then a
       load of the word) and ``pc9``. Store-hold model of ``make model``.
     - Exists, passes
   * - Rollback and rejoin did not restore mcycle and minstret, so a counter
       read after them outvoted the new core or counted discarded retires.
     - High
     - Every restore writes both counters from the copy being restored
       (sections 7, 8 and 9.4).
     - Top-level ``dual_minstret`` reads minstret after a rollback, and the
       voted value must match the reference model. ``mode_rejoin_counters``
       at S = 0, 2 and 3 checks the mcycle written to all three cores at the
       rejoin against the count of the leading core at its halt acknowledge,
       and every voted minstret and mcycle read after the rejoin. The
       shadow-state unit test checks the counters of both copies.
     - Exists, passes
   * - A W mismatch still in the classifier pipeline when a device read's slot
       was decided let a wrong gate-driver command out.
     - High
     - A close or release requires every slot of every voter lane before the
       boundary to be decided without mismatch and none in flight (section
       9.1).
     - Top-level ``dual_w_dev_read_s3`` (S = 3, W data corrupted on one core
       just before a device read, no write of that epoch on the voted master)
       and ``pc14_s0``, ``pc14_s3``.
     - Exists, passes
   * - Two differing copies were treated as decided and the vote with the
       masked third input issued a read to a wrong address.
     - High
     - A no-majority slot is never forwarded. AW and AR are dropped, an open W
       burst is completed with zero-strobe beats, then rollback or safe state
       (sections 5.1 and 5.2).
     - Top-level ``split_aw`` (one core excluded, the other two differ on a
       write, nothing forwarded, safe state) and the bus-voter unit cases for
       no-majority AW, W and AR.
     - Exists, passes
   * - In dual mode the interrupt acknowledge escaped rollback, so the replay
       lost the interrupt.
     - High
     - The voted acknowledge and device writes are held with their epoch and
       trigger a close (section 9.3).
     - Top-level ``dual_irq_rollback`` (interrupt taken, then a mismatch
       before the close; after the rollback the interrupt is taken again and
       acknowledged once on the chip side).
     - Exists, passes
   * - The self test failed with fewer than three voting cores, so it requested
       the safe state during every resynchronization and in dual mode.
     - Medium
     - A self-test cycle uses all three core inputs whatever the vote mask
       (section 11).
     - Self test enabled through a resynchronization and a dual-mode session,
       no self-test miss. The aligner and bus-voter unit tests drive self-test
       requests with a reduced vote mask. Top-level ``walk_resync`` (flip_wb
       on core 1) and ``walk_dual`` (entry, rollbacks on RET0 and W, rejoin)
       run at SELF_TEST_RATE 1 in both builds. Every lane must pass further
       positions of the walk order after each sequence, with no SELF_TEST
       code and the fault-free voted streams. ``self_test_r1_flip_wb_c1``
       and ``self_test_r4_wrong_aw_c2`` also run the self test through a
       resynchronization.
     - Exists, passes
   * - A mismatch during a slow power-up queued the rollback behind the rejoin,
       which timed out or deadlocked a held device read.
     - High
     - Rollback takes priority over every sequence except a halt-and-copy phase
       already under way, and its watchdog starts at the mismatch (section 10).
     - Top-level ``pc8b_s0`` and ``pc8b_s3`` (mismatch while the quiescence
       request waits 1,500 cycles for its answer), ``mode_rollback_exit``,
       ``mode_rollback_qactive`` (power-up answered after 2,500 cycles) and
       ``mode_rollback_continue`` (QDENY held 2,500 cycles). Each rollback
       ends within 400 cycles and the rejoin completes after it. Mode model
       of ``make model``.
     - Exists, passes
   * - With 8 response entries at S = 3 the R channel gave 8 beats every 9
       cycles, because an entry stays in use for 2S + 4 cycles.
     - High
     - 12 entries per channel (section 5.3).
     - S = 3, back-to-back read bursts, one R beat per cycle on the voted
       master. Top-level ``stagger_s3`` fails on any R stall cycle and on fewer
       than two whole line fills back to back, both builds.
     - Exists, passes
   * - 32 store-hold entries of 128 data and 16 strobe bits were 4,608 bits in
       flops, over the RAM threshold, and a RAM macro cannot serve the merge.
     - High
     - An entry holds one XLEN/8-byte word with strobes and address, 2,336 bits
       in flops (section 9.2 and core contract rule 3).
     - Synthesis report shows the buffer in flops and no array over 4,096 bits
       left as flops. Section 5 of the synthesis and timing results lists
       the entry words of the buffer in flops at 2,304 bits in the large
       build, and also lists the copy storage of the retire aligner and the
       W, AW and AR slots of the bus voter left as flops above 4,096 bits.
     - Buffer met, array limit not met
   * - With the middle core excluded the two voting cores stayed 2S apart, so
       latency rose to 2S + 2.
     - Medium
     - A permanent decision enters dual mode at once and releases the pair with
       offsets 0 and S. A transient exclusion lasts only until the
       resynchronization.
     - Top-level ``perm_c0_s0`` to ``perm_c2_s3`` (permanent fault on each
       core at S = 0 to 3). Release offsets 0 and S, retire and read address
       within S + 2, R beats and ``irq_i`` within 2 + d. Writes and the
       interrupt acknowledge are held in dual mode and have no such bound.
     - Exists, passes
   * - The epoch close was triggered on the voted count, and the cores retired
       S + 3 more groups before the halt landed, so epochs ran past 256.
     - Medium
     - The close is triggered early enough that the count at the cores' ports
       stays within the configured length (section 9.1).
     - The ``NAME_epoch`` result of every top-level dual-mode run checks each
       epoch at the leading pair core's port against EPOCH_LEN, at S = 3 in
       the ``_s3`` runs and at full store rate in ``pc13_s3``.
     - Exists, passes

3. Cases of the second reading
==============================

The following table lists the cases of the second reading of the plan.

.. list-table::
   :header-rows: 1
   :widths: 28 8 30 24 10

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - Dual mode. A transient corrupts one core's next PC after a branch that
       both retired identically. The close checked only voter lanes and took
       the checkpoint PC from one halt acknowledge, so rollback restored the
       wrong PC into both cores, which then agreed.
     - High
     - The resume PCs and privileges of all voting cores are compared before a
       checkpoint is taken. A difference blocks the close and rolls back to the
       previous checkpoint (section 9.1).
     - Mode model of ``make model``, top-level ``pc5_s0`` and ``pc5_s3``
       (core 0) and ``dual_resume_pc_c1``, which check the restored PC against
       the previous checkpoint.
     - Exists, passes
   * - The per-register slot, bank and valid flags of the shadow state were
       plain flops. One upset in the bank flag selected an older word that
       passed SEC-DED, and a resynchronization copied it into all three cores.
     - High
     - Every flag is SEC-DED protected and checked on each use or copy. Single
       errors are corrected, uncorrectable ones request the safe state
       (section 7).
     - Shadow-state unit test flips a bank flag after two writes to one
       register in different banks, and flips every other flag kind.
     - Exists, passes
   * - Resynchronization lowered AW ready before the halt, while the halt
       acknowledge waits for every write to be accepted, so a retired store
       blocked the halt and the watchdog raised the safe state.
     - High
     - After the halt is sent the AW ready is raised again until every voting
       core acknowledges. Only reads may be abandoned at a halt (section 8 and
       core contract rule 5).
     - Mode model of ``make model`` and top-level ``seq_pc6_s0`` and
       ``seq_pc6_s3`` (PC-6), both builds. The chip side holds AWREADY low from
       a few stores before the fault for 160 cycles, stores retire behind the
       fault, and the test fails unless a voting core still holds a retired
       store waiting for AW when its halt arrives. The store is written once
       and no watchdog expires.
     - Exists, passes
   * - Three healthy cores holding RREADY low for 10 cycles were all declared
       late, read as common cause, and the beat could be overwritten.
     - High
     - The lateness window starts when the second voting core takes the beat,
       and until then the entry is kept and the voted port backpressured
       (section 5.3).
     - Top-level ``rready_hold``: all three core models hold RREADY low for
       10 cycles in every 97, no fault charged.
     - Exists, passes
   * - One spurious interrupt acknowledge from one core left a lone copy that
       outlasted the hang time and was read as two missing cores, so the safe
       state followed a single fault.
     - High
     - In TMR mode a lone copy past the hang time is discarded and its own core
       is charged and resynchronized (section 5.1).
     - Top-level ``single_lone_ar_c0`` to ``c2`` and ``single_lone_ret_c0``
       to ``c2`` (a spurious read request or retire record on one core,
       charged LONE, no safe state) and the bus-voter unit cases for spurious
       requests on every channel.
     - Exists, passes

4. Findings of the sequence integration
=======================================

The resynchronization engine, the rollback unit and the mode and power manager
changed the architecture, so their integration was read the same way, by
working concrete cases through the specification and the RTL, and by the
failures of the first top-level runs. The following table lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 28 8 30 24 10

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - Dual mode at the high-water mark of 24 of 32 entries. Up to 28 stores
       can still need an entry between the close trigger and the halt
       acknowledge (stores already handed over, two retired stores waiting in
       a core, and the 16 instructions a halt lets complete). The buffer
       fills with held writes, the halt is never acknowledged and the close
       never completes.
     - High
     - High-water mark 4 of 32, derived in section 9.1 and rule D12, with the
       bound of two waiting stores added to core contract rule 5 and an
       elaboration check in the epoch unit.
     - Rollback unit test ``close_fill`` (one store per cycle across a
       close). With the old mark it stalled after 8 stores. Top-level
       ``pc13_s0`` and ``pc13_s3`` (store-only run at full rate).
     - Exists, passes
   * - Stagger 3 at boot. A lagging core entered the vote mask only when its
       own release reached it, so the first slots were decided without it and
       its first records fell into later slots (no majority, safe state, no
       fault injected).
     - High
     - The whole release set enters the vote mask with the leading core's
       release (sections 13.2 and 16.2).
     - Top-level ``stagger_s3`` and ``seq_pc*_s3``.
     - Exists, passes
   * - A lone read request discarded past the hang time left a lost mark on
       the core's copy in the still-open slot. After the resynchronization
       the core's first read fell into that slot, was ignored, and the core
       was charged LATE and resynchronized a second time.
     - Medium
     - The bus lanes clear those marks for every core outside the vote mask,
       as the retire aligner does (sections 5.1 and 5.2).
     - Top-level ``single_lone_ar_c*`` and ``resync_lone_ar_c*``, bus-voter
       unit case ``lone_return``.
     - Exists, passes
   * - mcycle of the shadow state stopped when the sequence started, while
       the voting cores kept counting until their halt acknowledge, so every
       restored core got a count up to 165 cycles low.
     - Medium
     - mcycle counts the leading voting core's running cycles up to its
       acknowledge (section 7, 16.2 step 2).
     - Top-level resynchronization tests, mcycle check of every core model
       at its release.
     - Exists, passes
   * - Rollback discarded the unreleased entries when its command was taken,
       while a write of the discarded epoch could still leave the bus voter
       and enter the buffer as a write of the next epoch.
     - High
     - The discard follows the stop step (16.2 step 5), and the rollback
       drains before it resets the cores, because a reset in the middle of a
       write burst would leave W beats unsent (section 9.4).
     - Sequence-engine unit test (discard after the stop step). Top-level
       ``dual_rollbacks`` (six rollbacks, every voted write checked against
       the verified epochs).
     - Exists, passes
   * - A resume-PC difference at an epoch close rolled back without charging
       the pair bucket, so a fault visible only in the resume PC could roll
       back forever.
     - Medium
     - The difference is a mismatch and charges the pair bucket, whose
       threshold requests the safe state (sections 6.3 and 9.1).
     - Mode and power manager unit test, both kinds of close. Top-level
       ``pc5_s0``, ``pc5_s3`` and ``dual_resume_pc_c1`` check PAIR_BUCKET and
       the ROLLBACK code.
     - Exists, passes
   * - The sequence drain trusted the outstanding counts alone, which miss a
       voted AW or AR that is decided but still waiting for the chip's ready.
     - Medium
     - A voted beat waiting on the master counts as outstanding for the
       drain.
     - Top-level ``drain_hold_s0`` and ``drain_hold_s3``, both builds. The
       chip side holds AWREADY and ARREADY low for 150 cycles around a
       transient fault, so that a voted AW and a voted AR wait on the master
       from the charge on. Both must be accepted and answered before the
       first halt, and the voted streams must equal the reference model.
       ``dual_drain_hold_s0`` and ``dual_drain_hold_s3`` are the rollback
       variant. A released write's AW and a line fill's AR wait on the
       master when a mismatch is complete, both must be answered before the
       pair reset, the rollback must end within 400 cycles, and the store of
       the discarded epoch must reach the master only from the replay.
     - Exists, passes
   * - A bus lane kept the window of an undecided slot when no core voted
       any more. On the large build a rollback drain let the pair send two W
       beats of the discarded epoch whose AW was stopped: the first waited in
       the lane's output register, the second had its window opened in the
       next slot. The pair reset dropped the copies and the waiting beat, but
       the window ran on and had expired when the pair returned, so both
       cores were marked late in that slot. The replayed store's W beat fell
       into it and was ignored, the slot was never decided, and the pair
       stopped with the replayed store stuck in the bus voter.
     - High
     - With no core voting a lane holds no copy, mark or window, so the W
       lane restarts in step with the AW lane (section 9.4). A core enters
       the vote mask only with no window running (bus lane assertion).
     - Top-level ``dual_drain_hold_s0`` and ``dual_drain_hold_s3``, both
       builds.
     - Exists, passes
   * - Codes dropped in the classifier's one-per-source queue were not
       counted as lost.
     - Low
     - The classifier's drops add to FAULT_LOST and queue OVERFLOW (section
       11).
     - Top-level ``fcu_overflow`` counts FIFO losses only. A full FIFO drops
       codes without holding the classifier (section 11), so backpressure on
       the collection unit cannot fill the classifier's queue. At the ports a
       drop needs a second report on a lane whose code still waits, which only
       a second fault during the first one's codes can give. How many codes
       such a burst raises depends on the cycle in which each lane's report
       reaches the classifier, which section 6.4 leaves open, so the reference
       model cannot predict FAULT_LOST for it. No top-level test exists, and
       the drop is left to a classifier unit test.
     - Partly covered
   * - A power controller that changed its answer while QREQn was low (an
       accept withdrawn, a deny after the accept, an accept after the deny)
       sent the channel back to a pending request, which QREQn must hold, or
       raised a second QCH_DENY. A rejoin then waited for a second answer.
     - Medium
     - The first answer stands until QREQn rises, and the core runs again
       only with QACCEPTn high and QDENY low (section 10.2).
     - Mode and power manager unit cases ``deny_after_accept_held``,
       ``deny_after_accept_withdrawn`` and ``accept_after_deny``. Against the
       previous controller the last two never reach the rejoin. Top-level
       ``mode_qch_late_deny``, ``mode_qch_late_accept``, ``mode_qch_withdraw``
       and ``mode_qch_entry_change`` change the answer after an entry,
       ``mode_qch_rejoin_change`` while a rejoin waits for it (S = 0, 2 and
       3), and ``mode_qch_exit_deny`` raises QDENY in a rejoin's exit
       handshake (S = 0, 2 and 3).
     - Exists, passes. ``mode_qch_rejoin_change`` on the large build is a
       known issue
   * - In the safe state the resynchronization, rollback and rejoin bits of
       STATUS stayed set for a sequence that the safe state had ended, and
       the vote mask followed the aborted sequence and the classifier.
     - Low
     - The three bits read 0 and the vote mask keeps its value from the
       cycle before the safe state, less cores not running (section 10.3).
     - Mode and power manager unit cases ``safe_status_resync``,
       ``safe_status_rollback``, ``safe_status_rejoin_qch``,
       ``safe_status_deny`` and ``safe_status_settle``, with the safe-state
       checks applied to every unit case that ends in the safe state. The
       top-level model checks only the mode and safe bits of STATUS in the
       safe state.
     - Exists, passes in the unit test
   * - The loss of the dropped core's run state during a rejoin was not
       specified after the Q-Channel phase.
     - Medium
     - Before the rejoin command is issued the rejoin waits for the run state
       again. From the issue on it completes, and the core is resynchronized
       in TMR mode once its domain runs (section 10.2). The copy step sends
       no invalidate and no state write to a core lost after the take and
       does not wait for it, so a domain that really powered off also ends
       the rejoin with REJOIN_DONE.
     - Mode and power manager unit cases ``rejoin_loss_waiting``,
       ``rejoin_loss_halt``, ``rejoin_loss_copy``, ``rejoin_loss_release``,
       ``rejoin_loss_after`` and ``rejoin_loss_copy_return``, engine unit
       cases ``loss_rejoin_*``, top-level ``mode_qch_deny_copy`` and
       ``rejoin_loss_inv_s0``, ``_s3``, ``rejoin_loss_copy_s0``, ``_s3``.
     - Exists, passes
   * - A core whose domain left its run state in TMR mode, or after its
       rejoin command was issued, returned to the vote mask as soon as its
       channel ran again and left reset with the state it kept, before its
       resynchronization. It was charged as a transient fault of its own.
     - High
     - The manager holds such a core in reset and out of the vote mask until
       the release of a resynchronization taken after the loss. A loss during
       that resynchronization holds it past the release and a second one
       follows (section 10.1).
     - Mode and power manager unit cases ``tmr_loss_c0_idle`` to
       ``tmr_loss_c2_other_resync`` and ``rejoin_loss_copy_return``, with
       the vote mask and the hold checked against the model every cycle.
       Top-level ``mode_qch_deny_copy`` and the ``power_loss_*`` runs on both
       builds. The engine unit test does not drive the hold input.
     - Exists, passes
   * - A retire report and a bus-lane report that appear on the classifier's
       input in one cycle are taken one cycle apart. When the bus-lane report
       requested the safe state, the retire report was neither counted nor
       charged, so the counters read after the safe state missed a
       disagreement that the same slots on two bus lanes would have recorded.
     - Low
     - Charging continues after the safe request until reset, with no
       decision, and the codes queued after the request are listed (sections
       6.2 to 6.4 and 16.6).
     - Classifier unit test, random cases that straddle the safe request in
       TMR and dual mode (``random_10`` and ``random_20`` of the large build
       among them).
     - Exists, passes
   * - A mismatch held back by an open rollback never reached the second
       classifier stage, so ``idle_o`` rose in the cycle after the report was
       taken unless the report was still on the input. The classifier unit
       testbench holds a bus-lane report on the input into that cycle, so it
       saw ``idle_o`` high there for retire lanes only.
     - Low
     - A report that names a core in the vote mask stays in the classifier's
       pipeline until the cycle after it is taken, on every lane, whether it
       is charged or not (section 16.6).
     - Classifier unit test, ``dual_mismatch`` on both builds and the random
       dual-mode cases.
     - Exists, passes
   * - With charging kept after the safe request, the top-level runs
       ``same_cycle`` and ``common_lane`` (seed 2) read NO_MAJORITY codes, a
       second COMMON_CAUSE code and a charge of the one good core after the
       safe state. With a single core left in the vote mask its slots close
       without a majority, and reports of excluded cores closed the same way.
     - Low
     - After the safe request a slot without a majority is charged only where
       it names a core in the vote mask and at least two cores vote (section
       6.2).
     - Top-level ``same_cycle``, ``common_lane`` and ``common_lane_low``,
       small and large builds.
     - Exists, passes
   * - In dual mode a pair core that stops lets its partner run ahead by the
       slot depth. The AHEAD report charged only the core ahead, which is the
       correct core in this case, so the counters named the wrong core.
     - Low
     - A dual-mode AHEAD charge names both pair cores, on the retire stream
       and on every bus lane, as every other dual-mode mismatch does
       (sections 5.1 and 6.2).
     - Top-level ``dual_kind_hang``, ``dual_kind_late`` and
       ``dual_kind_run_ahead`` on both pair cores and both builds. Unit cases
       ``ahead_dual`` of the aligner and of the bus voter.
     - Exists, passes
   * - Two cores charged together on the interrupt acknowledge left the vote
       mask between the decision and the close of a bus slot whose three
       copies were equal. The close compared the copy of core 0 with the
       empty copies of the two cores that had left, and charged core 0 VALUE
       on AW and W after the safe request.
     - Low
     - A forwarded bus slot is compared at its close with the stored copies
       of every core, whose majority is the voted value (section 5.1).
     - Top-level ``cover_common_iack``, small build. Bus voter unit case
       ``mask_drop_after_decision``.
     - Exists, passes
   * - A core that returned to the vote mask while a slot decided before it
       left was still open would write its first copy into that slot. The
       close compares the other copies with the majority of the stored copies
       of all three cores, so the new copy could change that majority and
       charge a correct core. In the aligner an undecided slot closing in the
       entry cycle would also drop the first copy. No run reached the case.
     - Low
     - No RTL change. A core enters the vote mask only while no slot is open
       and no copy is held, which holds because every release that returns a
       core follows a halt or reset of every voting core (sections 5.1 and
       16.2). The aligner and every bus lane assert the rule at each entry.
     - Entry assertion in the aligner and bus-voter unit tests and in the
       top-level resynchronization, sequence, dual-mode, rollback, mode,
       protocol, reset and run-state loss runs of both builds. Bus-voter proof
       task ``mask``, bounded at depth 16.
     - Exists, passes
   * - The resynchronization and rollback watchdogs counted 3,000 and 400
       cycles from the take of the command, so the safe state of a sequence
       that did not finish came up to 3,016 cycles (resynchronization,
       ``seq_no_ack_s3``) and 411 cycles (rollback, ``rollback_watchdog_s3``)
       after the fault at the core ports, and 3,266 cycles after a lone AR.
     - Medium
     - Each count is its bound less the worst-case lead from the fault to the
       take and the tail from the expiry to the end at the ports. A
       resynchronization count is also shortened by HANG_TIME, to no less
       than 1,024 cycles (sections 8, 9.4 and 16.2).
     - Top-level ``seq_no_ack`` (S = 0, 2 and 3), ``seq_pc1b_s0``,
       ``seq_pc1b_s3``, ``rollback_watchdog`` (S = 0, 2 and 3) and the
       recovery check of every top-level run. Sequence engine unit test.
     - Exists, passes

5. Findings of the corner-case reading
======================================

The bus-voter lanes, the retire aligner and writeback voter, the rollback unit
and the sequence engine were read against the specification for state that
outlives a mode change, a vote-mask change, a halt, a drain, a rollback or a
reset, and for two events that meet in one cycle. Each suspected case was run
as a unit case or checked by an assertion at the end of its module. The
following table lists the cases that failed.

.. list-table::
   :header-rows: 1
   :widths: 28 8 30 24 10

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - HANG_TIME was lowered by an APB write while a lone bus copy waited.
       The bus lane compared its hang count with HANG_TIME for equality, so
       a count already past the new value ran on until it wrapped at 4,096,
       and the LONE charge came up to 4,096 cycles late. The retire aligner
       compares for greater than and charged at once.
     - Low
     - The lane ends the wait once its count reaches or passes HANG_TIME, so
       a lowered value takes effect at once (section 5.5).
     - Bus-voter unit case ``hang_time_lowered`` (a lone AR under a hang time
       of 1,000 cycles, lowered to 40 after 100 cycles, the charge due within
       8 cycles of the write). Against the previous lane no charge came in
       the 400 cycles of the case.
     - Exists, passes
   * - A lone bus copy waited behind a decided slot that waited for the voted
       master. The lane starts the hang count only when the copy's slot is
       the oldest undecided slot, so the LONE charge came 197 cycles late,
       after the chip took the older read, where section 5.5 times it from
       the transfer.
     - Low
     - No RTL change. Section 8 already places a bus slot's wait for the
       chip's ready or for the outstanding limit outside the sequence bounds.
       A hang stamp per slot, as in the retire aligner, would close the case.
     - Bus-voter unit case ``lone_behind_decision`` (two agreed reads wait
       200 cycles for ARREADY, a third read of core 1 alone, hang time 40).
     - Exists, passes since the hang stamps of the next row
   * - A lone bus copy waited behind an older slot that was decided but held
       by the voted master or the outstanding limit, or behind an open slot
       whose own lone copy had been discarded. The lane timed the hang only
       at the oldest undecided slot, so the LONE charge came as late as the
       wait, or not before the other cores filled the older slot, where
       sections 5.2 and 5.5 time it from the copy's own transfer.
     - Medium
     - Each slot of a bus lane keeps a 13-bit stamp of a lane tick, taken by
       the store that finds the slot without a voting copy or in the cycle
       its lone copy is discarded. A slot with one voting copy, a missing
       voting copy and no window running is charged once its age reaches
       HANG_TIME, so a lowered value still takes effect at once. Lone copies
       that outlast the hang time in one cycle share one report (section 5.5).
       In the flow's synthesis of the small build (``make pnr_synth``) the W
       lane grows from 32,303 to 34,926 cells and the AW lane from 27,012 to
       29,831, with longest paths of 21 and 22 cells against 20 and 21.
     - Bus-voter unit cases ``lone_behind_decision``,
       ``lone_behind_outstanding`` (the read past the outstanding limit waits
       200 cycles for a response) and ``lone_behind_lone`` (two lone reads of
       core 1 in consecutive slots), each charge checked for the exact cycle
       L + 3. Against the previous lane the charge came 197 cycles late in
       the first case on both builds, 186 (large) and 198 (small) cycles late
       in the second, and the third got no second charge. The bounded proof ``formal_bus_voter_ar`` caught
       an earlier form of the stamp that a copy arriving in the cycle of a
       lone charge did not restart.
     - Fixed, passes
   * - With seed 5 on the small build, the bus-voter unit case
       ``flip_w_core1`` flips bit 0 (WLAST) of one W beat of core 1 and ends
       on its cycle watchdog without draining, with the lane before and after
       the hang stamps. The testbench's core model gates its W beats on the
       bursts it has ended, counted from the flipped WLAST, which is the
       likely cause, not traced further. ``make unit_bus_voter`` runs seed 1
       only.
     - Low
     - None yet
     - Bus-voter unit test, seed 5, small build
     - Exists, fails, not in the seeds that are run
   * - Large build, dual mode, S = 3, both retire lanes full. The length
       close is requested when the epoch count plus a margin of 32 reaches
       EPOCH_LEN, and the two lanes can take the count from one below that
       threshold to one above it in one cycle. With 8 further cycles of two
       retires before the halt reaches the leading core and 16 instructions
       after it, an epoch can count EPOCH_LEN + 1 retires at the ports.
     - Low
     - The margin adds the retire lanes less one, so it is 33 in the large
       build and stays 24 in the small build. Specification section 9.1
       gives the margin, the smallest EPOCH_LEN that bounds the epoch and the
       most retires of an epoch below it.
     - Top-level ``rollback_latency`` checks every epoch against EPOCH_LEN at
       full rate (results ``NAME_epoch``). No run reaches the one-retire
       overshoot, which was found by reading the close request.
     - Fixed, not reached by a test
   * - In TMR mode, a bit flip in a retire record of core m starts its
       resynchronization. While all three cores are held in reset for the
       copy step, the domain of core m leaves its run state (QACCEPTn falls
       with QREQn high) and powers off, so core m never answers its L1
       invalidate. The engine waited for that answer, and the sequence
       watchdog ended the resynchronization with a WATCHDOG code and the safe
       state. The copy step of a rejoin waited in the same way for a dropped
       core lost after the issue.
     - High
     - The manager reports the cores lost since the take of the command
       (``seq_lost_o``), and the engine sends them no invalidate and does not
       wait for them. An invalidate that is no longer awaited can still be
       answered late, so the next invalidate waits for that answer or for
       128 cycles (sections 8, 10.1 and 10.2).
     - Engine unit cases ``loss_resync_*`` and ``loss_rejoin_*``, a loss at
       the stop, halt, invalidate and copy steps, in the cycle of the
       invalidate and of its answer, with the domain back before the release,
       around the release, and with a late answer, each followed by the
       resynchronization that releases the core. Before the fix 10 cases
       failed on the large build and 12 on the small one, the cases with a
       loss after the invalidate with TIMEOUT and the earlier ones on an
       invalidate sent to the lost core. Without the wait for a late answer
       ``loss_resync_stale`` fails on the small build. The top-level test
       of this case is written separately.
     - Fixed, passes in the unit test
   * - Dual mode, a normal line fill waits in the rollback unit behind an
       open device-read bracket or a pending write, and the safe state rises
       before it is presented. The fill, and a released write that waits for
       the response of an older write to its word, reached the voted master
       after ``safe_state_o`` rose.
     - High
     - The normal read, the device read and the store-hold drain present no
       new address from the cycle in which the safe state is high. An address
       already presented stays until its handshake and its W beat is still
       sent (specification sections 9.3 and 10.3).
     - Rollback unit cases ``safe_read`` and ``safe_write`` of
       ``tb_rollback_rules``, proof ``formal_store_hold_safety``. Against the
       previous unit both cases failed on both builds.
     - Fixed, passes
   * - Dual mode, the IACK lane mismatches while an interrupt stays pending.
       Acknowledges of the discarded epoch that arrived after the discard
       were released with the replay, and at a high interrupt rate the
       four-entry acknowledge queue overflowed (``a_ack_no_overflow``), also
       in an epoch without a mismatch.
     - High
     - Acknowledges are dropped from the mismatch until the pair votes again
       after its reset. The queue has 32 entries against the 27 that can
       arrive before the halt of the close (specification sections 9.3 and
       9.4), asserted by ``a_ack_bound``.
     - Rollback unit cases ``ack_discard``, ``ack_overflow`` and
       ``ack_burst`` (24 acknowledges on consecutive cycles). Against the
       previous unit all three failed on both builds.
     - Fixed, passes
   * - Dual mode, small build, 40 % stores with write responses 30 to 40
       cycles after the W beat. The drain of released writes kept 13 writes
       in flight on the voted master against a limit of 4.
     - High
     - The rollback unit counts writes and reads in flight on the voted
       master in every mode, and the drain issues a released write only below
       the limit (specification sections 5.2 and 9.2). The limit is asserted
       on both counts (``a_master_wr_limit``, ``a_master_rd_limit``).
     - Rollback unit case ``write_limit`` (30 released writes), top-level
       ``dual_write_limit`` and the write-limit check of every top-level
       run. Against the previous unit the unit case failed on both builds.
     - Fixed, passes
   * - Dual mode, a rejoin is due together with a close, the interrupt
       request stays high and the handlers make no memory access. The stop
       step of the rejoin keeps the close away until no voted transaction is
       outstanding, and the pair takes an interrupt in every cycle meanwhile.
       More than 32 acknowledges entered the queue, which has no ready, so
       ``a_ack_bound`` and then ``a_ack_no_overflow`` fired, and without them
       the pointers would wrap. The queue had been sized on the halt of the
       close alone, and a device-read bracket on a slow chip delays the close
       in the same way.
     - High
     - In dual mode the rollback unit raises ``irq_hold_o`` while 26 or more
       acknowledges are queued, and the input distributor holds the
       interrupt requests low on the leading timeline, ahead of the delivery
       line. At most 6 acknowledges enter once the hold reaches the leading
       core, so the queue holds at most 32 on every path. The core contract
       now requires that a core takes an interrupt only while its request is
       high (specification sections 4, 5.4 and 9.3). ``a_ack_bound`` checks
       the bound of 32.
     - Rollback unit case ``ack_hold`` of ``tb_rollback_rules``: a pair model
       takes an interrupt in every cycle its request is high, at S = 0 to 3
       and a record lag of 0 or 1, for 200 to 400 cycles without a close,
       with closes during the requests and in a device-read bracket. It
       checks the hold level, the occupancy and that every acknowledge leaves
       once and in order, and measures a peak of 32 entries (``make
       unit_rollback``). Against the previous unit, with the hold tied low,
       the occupancy and order checks failed on both builds and
       ``a_ack_bound`` stopped the run. The top-level runs were not repeated.
     - Fixed, passes
   * - Dual mode, a device read waits in its bracket with an acknowledge held,
       and a pair core's power controller lowers QACCEPTn with QREQn high,
       which requests the safe state. When the clear condition of the bracket
       rose, the release moved the acknowledge out and ``irq_ack_valid_o``
       pulsed with ``safe_state_o`` high. Released acknowledges also kept
       leaving after the rise, and in TMR mode an acknowledge passed through.
     - High
     - The bracket releases nothing in the safe state, released acknowledges
       stay queued, and ``irq_ack_valid_o`` is gated in every mode with
       ``safe_i``, which is ``safe_state_o`` of the same cycle (specification
       sections 9.3 and 10.3). Asserted by ``a_safe_no_ack`` and
       ``a_safe_no_release``.
     - Rollback unit case ``safe_ack`` of ``tb_rollback_rules`` (a bracket
       that settles after the rise, the rise while released acknowledges
       leave, a TMR acknowledge after the rise), and a check in every cycle
       of every case of that testbench that no acknowledge leaves while
       ``safe_i`` is high. Against the previous unit the case failed on both
       builds.
     - Fixed, passes
   * - Dual mode, S = 2, a rollback is under way and STAGGER is written
       with 3 before its release. The pair left reset 2 cycles apart,
       because the manager takes the offsets when it issues a command,
       whereas section 12 said the stagger takes effect at the next release.
     - Low
     - No design change. Section 12 now says that the stagger takes effect at
       the release of the next command issued after the write and that a
       command under way keeps the stagger of its issue, as section 3.1 gives
       the offsets of the command. Section 9.4 says the same of a rollback.
     - Manager unit cases ``rollback_stagger_drop0``, ``_drop1`` and
       ``_drop2`` write STAGGER while each rollback runs and check the
       offsets of its release (``make unit_mode_pwr``).
     - Specification changed, passes

6. Findings of the dual-mode rollback runs
==========================================

The following table lists the cases of dual mode that failed in top-level or
unit runs after the first build of the rollback unit, with their fixes.

.. list-table::
   :header-rows: 1
   :widths: 28 8 30 24 10

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - Dual mode, large build, S = 0 or 1. A retire-record mismatch starts a
       rollback, and the first record that pair core 0 retires after the
       release differs in one bit. Its report reaches the classifier one
       cycle before the engine ends the rollback, while the classifier still
       ignores the mismatches of the discarded epoch, and the manager drops
       every request while a rollback runs. Nothing is charged, no rollback
       follows and the record never reaches the monitor port, so the shadow
       state lacks it. At S = 2 and 3 the report comes after the end and the
       fault is rolled back.
     - High
     - The classifier ends the ignored mismatches of a rollback at the
       readmission that its release gives, and the manager no longer reports
       the end of a rollback. The manager keeps a request that arrives after
       the release of the running rollback and presents it once the engine
       ends that rollback, so it starts the next rollback within the bound
       of section 9.4 (specification sections 6.3 and 9.4).
     - Classifier unit case ``dual_mismatch_after_release`` (a mismatch 1 to
       8 cycles after the readmission, on a random lane or as differing
       resume PCs) and manager unit case ``mismatch_after_rollback_release``
       (a request 1 to 3 cycles after the release, four times). Both fail
       against the previous RTL, the classifier case with the end of the
       rollback modelled 8 cycles after the readmission.
     - Fixed, passes
   * - Dual mode at S = 2. STAGGER is written with 3, and 100 to 300 cycles
       later a retire-record mismatch starts a rollback. The rollback command
       carries the offsets that the pair already has, so core 1 leaves reset
       2 cycles after core 0 instead of 3.
     - Medium
     - The rollback command takes the offsets by rank from the vote mask and
       the current stagger, like the start, resynchronization, entry and
       rejoin commands. The epoch close keeps the offsets it has. After a
       permanent fault the pair is the two remaining cores, so it gets 0 and
       S in index order (specification sections 3.1 and 9.4).
     - Manager unit cases ``rollback_stagger_drop0``, ``_drop1`` and
       ``_drop2`` (entry by a permanent decision on core 0 or 1, or by a MODE
       write, then four rounds of a STAGGER change, a close that must keep
       the offsets and a rollback that must take the new ones). Case
       ``rollback_stagger_drop0`` fails against the previous RTL. Top-level
       ``dual_stagger_rollback`` failed on both builds before the fix.
     - Fixed, passes
   * - Dual mode, S = 0, chip always ready. Both pair cores hand over a
       4-beat line fill (ID 5) that covers held writes, and a second read of
       that line (ID 11) in the next cycle. ID 11 reached the voted master 5
       cycles after its handshake instead of S + 2. The read merge had one fill
       engine, which wrote the overlay of a burst one beat per cycle, and the
       rollback unit held the next read with a snapshot until it was done.
     - Medium
     - Every read in flight has its beats computed by a fill engine of its
       own slot or beat position, and beat 0 of a read is still formed in the
       cycle of its acceptance (specification sections 9.2 and 15.3.2, next
       row for the number of slots).
     - Rollback unit case ``merge_issue_cycle`` (rounds of four full-line
       reads, INCR or WRAP, one per cycle, to lines with held writes, master
       ready, memory latency 1 to 10 cycles), checked for the cycle each read
       reaches the master and, with ``merge_read_complete``, for every beat
       against the sequential reference. Against the previous merge 576 of
       768 reads came late on each build, the five reported ones each by 3
       cycles (large) or 7 (small). The cover task of
       ``formal_read_merge`` reaches a merged read taken right after a merged
       burst, which the previous merge could not. Top-level
       ``dual_fill_latency_s0`` and ``_s3`` failed on both builds before the
       fix.
     - Fixed, passes
   * - Dual mode, large build, S = 0 or 3, memory latency 39, chip always
       ready. Eight line fills over held writes follow one another. The read
       merge kept four slots, so the fifth fill waited until the first
       returned its last beat and reached the voted master 41 cycles (S = 0)
       and 44 cycles (S = 3) after the leading core's handshake, with fewer
       reads in flight than the outstanding limit of 16.
     - Medium
     - The merge has one slot for every read that the outstanding limit
       admits (16 large, 4 small). The large build computes the later beats
       with one engine per beat position, three in all, instead of one per
       slot (specification sections 3.2 and 9.2). The assertion
       ``a_slot_per_read`` checks that a read below the limit always finds a
       slot.
     - Top-level ``dual_fill_latency_deep_s0`` and ``_s3`` and
       ``dual_fill_limit_s1``, ``_s3`` (reads held at the outstanding limit
       over held writes), rollback unit case ``merge_full_limit``, all of
       which failed on the large build before the fix, and the ``beat_``
       tasks of ``formal_read_merge`` for the engines per beat position.
     - Fixed, passes

# ============================================================================
# top.mk  Top-level testbench build and regression
# ============================================================================

BUILD ?= build

TOP_RTL_LIST_large ?= rtl/opk_large.f
TOP_RTL_LIST_small ?= rtl/opk_small.f
TOP_RTL_WAIVERS    := $(wildcard rtl/lint/waivers.vlt)
TOP_TB_FILES := dv/tb/opk_tb_pkg.sv dv/tb/opk_tb_dual.sv dv/tb/opk_tb_qch.sv dv/tb/opk_tb_apb.sv \
  dv/tb/opk_tb_top.sv
TOP_TB_INCLUDES := dv/tb/opk_tb_state.svh dv/tb/opk_tb_seq.svh dv/tb/opk_tb_master_hold.svh \
  dv/tb/opk_tb_dual_top.svh dv/tb/opk_tb_rollback.svh dv/tb/opk_tb_mode_power.svh \
  dv/tb/opk_tb_dual_faults.svh dv/tb/opk_tb_self_test.svh dv/tb/opk_tb_throughput.svh \
  dv/tb/opk_tb_power_loss.svh dv/tb/opk_tb_reset_cases.svh dv/tb/opk_tb_full_rate.svh \
  dv/tb/opk_tb_bucket_leak.svh
TOP_TB_INCLUDES += dv/tb/opk_tb_port_dump.svh dv/tb/opk_tb_recovery.svh
TOP_TB_INCLUDES += dv/tb/opk_tb_qch_changes.svh dv/tb/opk_tb_drain_rollback.svh
TOP_TB_INCLUDES += dv/tb/opk_tb_code_order.svh dv/tb/opk_tb_safe_rules.svh dv/tb/opk_tb_signal_resync.svh
TOP_TB_REGS_HEADER := dv/tb/opk_tb_regtests.svh dv/tb/opk_tb_reg_sweep.svh dv/tb/opk_tb_lane_charges.svh \
  dv/tb/opk_tb_waivers.vlt
TOP_COVERAGE_SCOPE := dv/coverage/coverage.vlt
TOP_BUILDS   := large small
TOP_JOBS       ?= $(or $(JOBS),2)
TOP_OBJCACHE   ?= $(shell command -v ccache 2>/dev/null)
TOP_BUILD_JOBS ?= $(shell jobs=$(or $(JOBS),4); [ $$jobs -gt 4 ] && echo $$((jobs / 2)) || echo 2)

# Testbench-only waivers, and low C++ optimization because the runs are short
# and the compile dominates the regression time:
#   WIDTHTRUNC/WIDTHEXPAND  records are carried at the widest build and cut at the ports
#   UNUSEDSIGNAL            clock-enable and some APB outputs of the DUT are not read
#   BLKSEQ, SYNCASYNCNET    class-based engines are clocked from plain always blocks
#   UNOPTFLAT               the record loop through u_vote_path.u_input_dist.lead, which the DFG
#                           optimization would otherwise split
# Modules are not inlined and the C++ files are not grouped, so a mutant copy,
# which starts from a copy of the object folder of make test, recompiles only
# the files of the module it changes. The DFG optimization is off because it
# renamed its tables in unchanged modules between two such builds. The
# Verilator run-time objects, which the generated makefile rebuilds whenever its
# paths differ, come from the compiler cache.
#
# The gate optimization is off. It took over 80 % of the Verilator time (516 of
# 632 s, large build) on the test setup functions that Verilator inlines into
# one initial block, and without it the conversion needs 21 s of CPU time
# instead of 237 s. The runs then need about 7 % more CPU time. Verilator notes
# that the option may cause ordering problems, which would change the results;
# twelve runs of the large build gave the same results with and without it.
#
# The line and branch counters (--coverage-line) serve make coverage, so that
# it needs no build of its own. With them the small build took 370 s of CPU
# time instead of 336 s (+10 %), and eight runs of it 42.6 s instead of 37.9 s
# (+12 %). Each run writes a data file of about 300 KB. The testbench sources
# carry no counters. Mutant copies start from these objects and keep the
# counters, but their runs write no data file.
TOP_VERILATOR_FLAGS := --cc --exe --main --timing --assert --coverage-user --coverage-line \
  -j $(TOP_BUILD_JOBS) \
  -fno-inline -fno-dfg -fno-gate --output-groups 0 \
  --x-assign unique --x-initial unique -Irtl -Idv/tb --top-module opk_tb_top \
  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-SYNCASYNCNET -Wno-UNOPTFLAT
TOP_CXX_MAKEFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(TOP_OBJCACHE)

TOP_FAULT_KINDS := flip_wb corrupt_reg wrong_aw wrong_ar flip_w hang late run_ahead \
  skip_irq lone_ar lone_ret slow_rready slow_bready
TOP_TESTS_FIXED := fault_free latency backpressure rready_hold reset_mid reset_ready reset_stale \
  first_access \
  double_word split_ret split_aw same_cycle common_lane common_lane_low rready_window_in rready_window_out \
  $(foreach kind,$(TOP_FAULT_KINDS),$(foreach core,0 1 2,single_$(kind)_c$(core)))
TOP_TESTS_ONE_SEED := full_rate stagger_s0 stagger_s1 stagger_s2 stagger_s3 regs counter_clear signal_mask \
  fcu_overflow self_test_r1 self_test_r4 self_test_r1_flip_wb_c1 self_test_r4_wrong_aw_c2 \
  safe_state safe_reset latency_full_rate bucket_leak
TOP_TESTS_RESYNC := $(foreach kind,$(TOP_FAULT_KINDS),$(foreach core,0 1 2,resync_$(kind)_c$(core))) \
  seq_counter_read seq_second_fault seq_further_fault seq_pc_diff seq_no_ack seq_no_ack_s0 \
  seq_no_ack_s3 seq_measure \
  seq_measure_bp seq_pc1_s0 seq_pc1_s3 seq_pc1b_s0 seq_pc1b_s3 seq_pc3_s0 seq_pc3_s3 seq_pc6_s0 \
  seq_pc6_s3 seq_reset_copy

# Resynchronization started while a voted AW and AR wait on the master
TOP_TESTS_RESYNC += drain_hold_s0 drain_hold_s3

# Register rules, same-cycle set and clear, parity upset of each configuration
# register, self-test walk and miss, shadow-state upsets and permanent decision
TOP_PARITY_REGS := mode stagger bucket_inc leak_period bucket_threshold pair_threshold \
  hang_time epoch_len self_test_rate signal_mask control lock
TOP_TESTS_ONE_SEED += regs_rules regs_same_w1c regs_same_clear walk_order walk_traffic \
  walk_miss_iack ecc_corr ecc_uncorr perm_code $(foreach reg,$(TOP_PARITY_REGS),parity_$(reg)) \
  regs_sweep status_resync_c0 status_resync_c1 status_resync_c2

# Error pair driven by the completed resynchronization alone
TOP_TESTS_ONE_SEED += signal_resync_done

# LONE charge of a lone bus copy behind a slot that waits on the voted master
# or on the outstanding limit, and with nothing held
TOP_TB_INCLUDES += dv/tb/opk_tb_lone_wait.svh
TOP_TESTS_ONE_SEED += lone_wait_free lone_wait_ar lone_wait_aw lone_wait_limit

# Bus-lane charges and decisions on every lane, and the self test through a
# resynchronization and a dual-mode session; the AHEAD runs on AW, W and AR
# and the permanent decision on RET1 need the large build
TOP_COVER_TESTS := cover_late_w_c1 cover_late_iack_c2 cover_lone_aw_c0 cover_lone_w_c1 \
  cover_lone_iack_c2 cover_ahead_iack_c1 cover_flip_iack_c0 cover_perm_aw cover_perm_w \
  cover_perm_ar cover_perm_iack cover_common_ar cover_common_iack walk_resync walk_dual
TOP_COVER_TESTS_large := cover_ahead_aw_c2 cover_ahead_ar_c2 cover_perm_ret1
TOP_TESTS_ONE_SEED += $(TOP_COVER_TESTS)

# Self-test compare stuck on each voter lane of the build, and the trace
# throughput in TMR and dual mode with the epoch close triggers. The store
# trace runs at a memory latency of 20 cycles, because at 40 its dual-mode run
# over the whole trace passes the 65,535 cycles within which the harness
# predicts the pair bucket.
TOP_STUCK_LANES_large := ret0 ret1 aw w ar iack
TOP_STUCK_LANES_small := ret0 aw w ar iack
TOP_THROUGHPUT_RUNS   := steering stress_mem:+latency=20

# Trace replays with one transient fault on one core, seed 1. The store trace
# runs at a memory latency of 20 cycles, because at 40 its small-build replays
# of the whole trace took 67,214 cycles and the counter readout has no exact
# bucket prediction past one leak period of 65,535 cycles.
TOP_TRACE_FAULTS := steering:flip_wb_c1 steering:wrong_aw_c2 stress_mem:flip_w_c0:+latency=20 \
  stress_mem:wrong_ar_c1:+latency=20

# Records replayed of a trace, by name, in its replays with and without a
# fault and in its throughput runs. The store trace repeats one round of 209
# (large) or 265 (small) records 16 times. Its runs stop after 1,655 records
# and write the test end, so that the throughput window from record 600 spans
# five (large) or four (small) rounds.
TOP_TRACE_RECORDS := stress_mem:1655

# Plusarg of the record limit of a trace name, expanded by the shell
define top_trace_records
$$(for entry in $(TOP_TRACE_RECORDS); do [ $${entry%%:*} = $(1) ] && echo +records=$${entry#*:}; done)
endef

TOP_SEEDS        := 1 2
TOP_RANDOM_SEEDS := 1 2 3 4

# Seeds of the seed sweep that reached a case of their own (test plan,
# section 4.2), as build:test:seed
TOP_SWEEP_RUNS      := large:random_fault:39
TOP_SWEEP_DUAL_RUNS := large:dual_kind_run_ahead_c0:6 large:dual_kind_run_ahead_c1:6

# Dual mode, rejoin, rollback and the protocol cases, seed 1; the cases run
# at stagger 0 and 3
TOP_DUAL_LANES_large := ret0 ret1 aw w ar iack
TOP_DUAL_LANES_small := ret0 aw w ar iack
TOP_PROTOCOL_CASES   := pc2 pc4 pc5 pc7 pc7b pc8 pc8b pc9 pc10 pc11 pc12 pc12b pc13 pc14
TOP_DUAL_TESTS := dual_entry dual_exit dual_rejoin_qactive dual_deny_entry dual_deny_edge \
  dual_qch_random dual_two_writes dual_dev_load dual_bus_error perm_second \
  mode_resync mode_rollback mode_rejoin rollback_watchdog rollback_watchdog_s0 \
  rollback_watchdog_s3 \
  reset_dual reset_entry reset_rollback reset_rejoin reset_resync reset_close reset_start \
  $(foreach core,0 1 2,$(foreach stagger,0 1 2 3,perm_c$(core)_s$(stagger))) \
  $(foreach case,$(TOP_PROTOCOL_CASES),$(case)_s0 $(case)_s3)

# Every injection kind on each pair core but those of the lane sweep
# (flip_wb, wrong_aw, flip_w, wrong_ar), and the store-hold and rollback cases
TOP_DUAL_KINDS := $(filter-out flip_wb wrong_aw flip_w wrong_ar,$(TOP_FAULT_KINDS))
TOP_DUAL_TESTS += $(foreach kind,$(TOP_DUAL_KINDS),dual_kind_$(kind)_c0 dual_kind_$(kind)_c1) \
  dual_same_word_ooo dual_store_dev_read dual_w_dev_read_s3 dual_irq_rollback dual_resume_pc_c1 \
  dual_dev_read_pc dual_minstret dual_pair_threshold dual_rollbacks reset_rollback_held \
  dual_read_unanswered dual_read_unissued

# Further mode and power cases: round trip, deny points of a rejoin, rollback
# in the Q-Channel phase of a slow controller, MODE writes in sequences,
# resets and a denied entry on a permanent fault, three of them also at
# stagger 0 and 3
TOP_MODE_TESTS := mode_round_trip mode_deny_write mode_deny_qactive mode_deny_continue \
  mode_rollback_exit mode_rollback_continue mode_rollback_qactive mode_write_entry \
  mode_write_copy mode_reset_tmr mode_reset_safe mode_reset_copy mode_reset_denied \
  $(foreach core,0 1 2,mode_perm_deny_c$(core)) \
  mode_rejoin_minstret mode_qch_late_deny mode_qch_late_accept mode_qch_withdraw mode_safe_status \
  mode_qch_deny_copy mode_qch_exit_deny \
  $(foreach test,mode_round_trip mode_deny_write mode_rollback_exit,$(test)_s0 $(test)_s3)
TOP_DUAL_TESTS += $(TOP_MODE_TESTS)

# Counters read after a rejoin, answers changed while QREQn is low at the
# entry and in the rejoin, QDENY in the exit handshake at stagger 0 and 3, and
# a rollback while a voted AW and AR wait on the master
TOP_DUAL_TESTS += mode_rejoin_counters mode_rejoin_counters_s0 mode_rejoin_counters_s3 \
  mode_qch_entry_change mode_qch_rejoin_change mode_qch_rejoin_change_s0 mode_qch_rejoin_change_s3 \
  mode_qch_exit_deny_s0 mode_qch_exit_deny_s3 dual_drain_hold_s0 dual_drain_hold_s3

# Run state lost without a request: in TMR mode on each core, by QACCEPTn
# falling or QDENY rising, at stagger 0 and 3 and past the resynchronization
# watchdog; on a pair core in dual mode; with a second fault on another core;
# while another core is resynchronized; with a block reset in the
# resynchronization that follows; and timed at bus slots of core 0
TOP_POWER_TESTS := $(foreach core,0 1 2,power_loss_c$(core) power_loss_deny_c$(core)) \
  power_loss_c0_s0 power_loss_c2_s3 power_loss_deny_c1_s0 power_loss_deny_c1_s3 power_loss_long_c1 \
  power_loss_dual_c0 power_loss_dual_c1 power_loss_dual_deny_c1 power_loss_second_c0 \
  power_loss_second_c2 power_loss_in_resync_c0 power_loss_in_resync_c1 \
  power_loss_reset_c1 power_loss_reset_copy_c2 power_loss_open_c2_s3
TOP_DUAL_TESTS += $(TOP_POWER_TESTS)

# Safe state in dual mode while a read or released writes wait in the block,
# and the outstanding limit of writes under slow write responses
TOP_TB_INCLUDES += dv/tb/opk_tb_safe_dual.svh
TOP_SAFE_DUAL_TESTS := safe_dual_held_ar_s0 safe_dual_held_ar_s3 safe_dual_held_dev_s0 \
  safe_dual_held_dev_s3 dual_write_limit
TOP_DUAL_TESTS += $(TOP_SAFE_DUAL_TESTS)

# Acknowledges of a discarded epoch under a pending interrupt level, read
# latency behind line fills over held writes at stagger 0 and 3, also with
# eight fills in flight at a memory latency of 30 to 40 and with the voted
# reads at the outstanding limit (to a few lines or to 24 words), and the
# offsets of a rollback release after a STAGGER write
TOP_TB_INCLUDES += dv/tb/opk_tb_dual_defects.svh
TOP_DUAL_DEFECT_TESTS := dual_iack_retake dual_iack_storm dual_fill_latency_s0 dual_fill_latency_s3 \
  dual_fill_latency_deep_s0 dual_fill_latency_deep_s3 dual_fill_limit_s1 dual_fill_limit_s3 \
  dual_fill_limit_words_s1 dual_fill_limit_words_s3 dual_stagger_rollback
TOP_DUAL_TESTS += $(TOP_DUAL_DEFECT_TESTS)

# Second flip on the first records after a rollback's release, and a domain
# powered off in the resynchronization or rejoin that is to release its core
TOP_TB_INCLUDES += dv/tb/opk_tb_recovery_defects.svh
TOP_RECOVERY_TESTS := $(foreach stagger,0 1 2 3,resumed_mismatch_c0_r0_s$(stagger)) \
  resumed_mismatch_c0_r1_s0 resumed_mismatch_c0_r2_s0 resumed_mismatch_c0_r1_s1 \
  resumed_mismatch_c1_r0_s0 resumed_mismatch_c1_r0_s1 resumed_mismatch_c1_r2_s3 \
  $(foreach core,0 1 2,$(foreach stagger,0 3,minority_loss_c$(core)_copy_s$(stagger))) \
  $(foreach step,halt inv,$(foreach stagger,0 3,minority_loss_c1_$(step)_s$(stagger))) \
  minority_loss_c0_halt_s0 minority_loss_c2_inv_s3 \
  $(foreach step,inv copy,$(foreach stagger,0 3,rejoin_loss_$(step)_s$(stagger)))
TOP_DUAL_TESTS += $(TOP_RECOVERY_TESTS)

# Interrupt storm through a rejoin whose stop step waits on slow reads, and
# the safe state with an acknowledge held and a device read in its bracket
TOP_TB_INCLUDES += dv/tb/opk_tb_ack_cases.svh
TOP_ACK_TESTS := dual_iack_rejoin_storm_s0 dual_iack_rejoin_storm_s3 safe_dual_ack_bracket_s0 \
  safe_dual_ack_bracket_s3
TOP_DUAL_TESTS += $(TOP_ACK_TESTS)

TOP_ROLLBACK_SEEDS := 1 2

TOP_TRACES_large := $(sort $(wildcard dv/tests/cases/traces/*_rv64.log))
TOP_TRACES_small := $(sort $(wildcard dv/tests/cases/traces/*_rv32.log))

top_rtl_files = $(filter %.sv %.svh,$(shell cat $(TOP_RTL_LIST_$(1)) 2>/dev/null))

# One binary per build. Verilator writes into gen/, and only the files whose
# text changed are copied into obj/, so make recompiles just those. Every file
# includes the symbol table header with all module classes (1 MB for the
# testbench) and takes about 8 s of CPU time without the precompiled header,
# which is therefore used. The largest files start first, because one function
# of the test setup fills several MB and its file alone takes minutes.
define top_build_rule
$(BUILD)/top_$(1)/opk_tb_top: $(TOP_TB_FILES) $(TOP_TB_INCLUDES) $(TOP_TB_REGS_HEADER) $(TOP_COVERAGE_SCOPE) \
  $(TOP_RTL_LIST_$(1)) \
  $(call top_rtl_files,$(1))
	rm -rf $(BUILD)/top_$(1)/gen
	mkdir -p $(BUILD)/top_$(1)/obj
	verilator $(TOP_VERILATOR_FLAGS) $(if $(filter small,$(1)),-DOPK_TB_SMALL) $(TOP_RTL_WAIVERS) \
	  dv/tb/opk_tb_waivers.vlt $(TOP_COVERAGE_SCOPE) \
	  -f $(TOP_RTL_LIST_$(1)) $(TOP_TB_FILES) --Mdir $(BUILD)/top_$(1)/gen -o ../opk_tb_top \
	  > $(BUILD)/top_$(1)/build.log 2>&1 || (tail -40 $(BUILD)/top_$(1)/build.log; exit 1)
	cd $(BUILD)/top_$(1) && \
	  for file in $$$$(ls obj | grep -E '\.(cpp|h|mk)$$$$'); do [ -e gen/$$$$file ] || rm -f obj/$$$$file; done && \
	  for file in $$$$(ls gen); do cmp -s gen/$$$$file obj/$$$$file || cp gen/$$$$file obj/$$$$file || exit 1; done && \
	  rm -rf gen
	$(MAKE) --no-print-directory -C $(BUILD)/top_$(1)/obj -f Vopk_tb_top.mk -j $(TOP_BUILD_JOBS) \
	  $(TOP_CXX_MAKEFLAGS) $$$$(cd $(BUILD)/top_$(1)/obj && ls -S *.cpp | head -n $(TOP_BUILD_JOBS) | sed 's/cpp$$$$/o/') \
	  ../opk_tb_top >> $(BUILD)/top_$(1)/build.log 2>&1 || (tail -40 $(BUILD)/top_$(1)/build.log; exit 1)
endef

$(foreach build,$(TOP_BUILDS),$(eval $(call top_build_rule,$(build))))

# Dual-mode run lines, appended to the file given
define top_dual_lines
	for build in $(TOP_BUILDS); do \
	  for test in $(TOP_DUAL_TESTS); do echo "$$build +test=$$test +seed=1" >> $(1); done; \
	  for seed in $(TOP_ROLLBACK_SEEDS); do \
	    echo "$$build +test=rollback_latency +seed=$$seed" >> $(1); \
	    echo "$$build +test=rollback_latency_no_bp +seed=$$seed" >> $(1); \
	  done; \
	done
	for build in $(TOP_BUILDS); do \
	  lanes="$(TOP_DUAL_LANES_large)"; \
	  [ $$build = small ] && lanes="$(TOP_DUAL_LANES_small)"; \
	  for core in 0 1; do \
	    for lane in $$lanes; do echo "$$build +test=dual_mismatch_c$${core}_$$lane +seed=1" >> $(1); done; \
	  done; \
	done
	for run in $(TOP_SWEEP_DUAL_RUNS); do \
	  echo "$$run" | awk -F: '{ printf "%s +test=%s +seed=%s\n", $$1, $$2, $$3 }' >> $(1); \
	done
endef

# Run order, longest groups first. The dual-mode runs that end on their cycle
# watchdog take about 50 s and the traces up to 15 s, against 1 s to 5 s for
# most runs, so they start first to keep the end of the run list short.
TOP_RUN_ORDER := +test=dual_ +test=mode_ +test=rollback_ +test=throughput_ +test=trace +test=seq_ +test=resync_ \
  +test=fcu_overflow +test=random_fault

# Stable sort of a run list by the first group in TOP_RUN_ORDER that each line
# belongs to; lines of no group keep their order at the end
define top_order_runs
	awk -v order="$(TOP_RUN_ORDER)" 'BEGIN { groups = split(order, group, " ") } \
	  { rank = groups + 1; \
	    for (g = groups; g >= 1; g--) if (index($$0, group[g])) rank = g; \
	    printf "%d %d %s\n", rank, NR, $$0 }' $(1) | sort -n -k1,1 -k2,2 | cut -d' ' -f3- > $(1).sorted
	mv $(1).sorted $(1)
endef

# Run list, one line of plusargs per test; seed 2 of a trace runs with
# backpressure and a short memory latency
$(BUILD)/top_runs.txt: FORCE
	mkdir -p $(BUILD)
	rm -f $@
	for build in $(TOP_BUILDS); do \
	  for test in $(TOP_TESTS_FIXED); do \
	    for seed in $(TOP_SEEDS); do echo "$$build +test=$$test +seed=$$seed" >> $@; done; \
	  done; \
	  for seed in $(TOP_RANDOM_SEEDS); do echo "$$build +test=random_fault +seed=$$seed" >> $@; done; \
	  for test in $(TOP_TESTS_ONE_SEED) $(TOP_TESTS_RESYNC); do echo "$$build +test=$$test +seed=1" >> $@; done; \
	done
	for test in $(TOP_COVER_TESTS_large); do echo "large +test=$$test +seed=1" >> $@; done
	for run in $(TOP_SWEEP_RUNS); do \
	  echo "$$run" | awk -F: '{ printf "%s +test=%s +seed=%s\n", $$1, $$2, $$3 }' >> $@; \
	done
	for build in $(TOP_BUILDS); do \
	  lanes="$(TOP_STUCK_LANES_large)"; \
	  [ $$build = small ] && lanes="$(TOP_STUCK_LANES_small)"; \
	  for lane in $$lanes; do echo "$$build +test=self_test_stuck_$$lane +seed=1" >> $@; done; \
	  for run in $(TOP_THROUGHPUT_RUNS); do \
	    trace=$${run%%:*}; extra=$$(echo "$$run" | sed -n 's/^[^:]*://p'); \
	    records=$(call top_trace_records,$$trace); \
	    echo "$$build +test=throughput_tmr_$$trace +seed=1 $$extra $$records" | sed 's/  */ /g; s/ *$$//' >> $@; \
	    echo "$$build +test=throughput_dual_$$trace +seed=1 $$extra $$records" | sed 's/  */ /g; s/ *$$//' >> $@; \
	  done; \
	done
	$(call top_dual_lines,$@)
	for build in $(TOP_BUILDS); do \
	  traces="$(TOP_TRACES_large)"; \
	  [ $$build = small ] && traces="$(TOP_TRACES_small)"; \
	  for trace in $$traces; do \
	    name=$$(basename $$trace .log | sed 's/_rv[0-9]*$$//'); \
	    records=$(call top_trace_records,$$name); \
	    echo "$$build +test=trace +trace=$$trace +seed=1 $$records" | sed 's/ *$$//' >> $@; \
	    echo "$$build +test=trace +trace=$$trace +seed=2 +backpressure +latency=12 $$records" | sed 's/ *$$//' >> $@; \
	  done; \
	done
	for build in $(TOP_BUILDS); do \
	  xlen=rv64; \
	  [ $$build = small ] && xlen=rv32; \
	  for run in $(TOP_TRACE_FAULTS); do \
	    trace=$${run%%:*}; fault=$${run#*:}; extra=$$(echo "$$fault" | sed -n 's/^[^:]*://p'); \
	    records=$(call top_trace_records,$$trace); \
	    echo "$$build +test=trace_$${fault%%:*} +trace=dv/tests/cases/traces/$${trace}_$$xlen.log +seed=1 $$extra $$records" \
	      | sed 's/  */ /g; s/ *$$//' >> $@; \
	  done; \
	done
	$(call top_order_runs,$@)

$(BUILD)/top_dual_runs.txt: FORCE
	mkdir -p $(BUILD)
	rm -f $@
	$(call top_dual_lines,$@)

# Dual-mode, rollback and rejoin tests alone
top_dual_tests: $(foreach build,$(TOP_BUILDS),$(BUILD)/top_$(build)/opk_tb_top) $(BUILD)/top_dual_runs.txt
	bash dv/tb/run_top.sh $(BUILD) $(BUILD)/top_dual_runs.txt dv/tb/known_issues.txt $(TOP_JOBS)


# The binaries of the two builds compile one after the other. Each build has
# two C++ files of over 30 MB, which take up to 4.8 GB each at -O0, and four
# of them side by side with the rest of make ci ran out of memory on an
# 8-core machine with 23 GB. The runs of the first build start while the
# later builds compile, and the build status is checked after the runs.
TOP_FIRST_BUILD := $(firstword $(TOP_BUILDS))
TOP_LATE_BUILDS := $(wordlist 2,$(words $(TOP_BUILDS)),$(TOP_BUILDS))

top_tests:
	$(MAKE) --no-print-directory $(BUILD)/top_$(TOP_FIRST_BUILD)/opk_tb_top
	$(MAKE) --no-print-directory $(BUILD)/top_runs.txt
	rm -f $(TOP_LATE_BUILDS:%=$(BUILD)/top_%.done)
	( for build in $(TOP_LATE_BUILDS); do \
	    $(MAKE) --no-print-directory $(BUILD)/top_$$build/opk_tb_top; echo $$? > $(BUILD)/top_$$build.done; \
	  done ) & \
	TOP_LATE_BUILDS="$(TOP_LATE_BUILDS)" bash dv/tb/run_top.sh $(BUILD) $(BUILD)/top_runs.txt \
	  dv/tb/known_issues.txt $(TOP_JOBS); status=$$?; wait; \
	for build in $(TOP_LATE_BUILDS); do \
	  [ "$$(cat $(BUILD)/top_$$build.done)" = 0 ] || { echo "top_tests: build $$build failed"; exit 1; }; \
	done; exit $$status

TOP_TESTS += top_tests

.PHONY: top_tests top_dual_tests FORCE

FORCE:

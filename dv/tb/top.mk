# ============================================================================
# top.mk  Top-level testbench build and regression
# ============================================================================

BUILD ?= build

TOP_RTL_LIST_large ?= rtl/opk_large.f
TOP_RTL_LIST_small ?= rtl/opk_small.f
TOP_RTL_WAIVERS    := $(wildcard rtl/lint/waivers.vlt)
TOP_TB_FILES := dv/tb/opk_tb_pkg.sv dv/tb/opk_tb_qch.sv dv/tb/opk_tb_apb.sv dv/tb/opk_tb_top.sv
TOP_BUILDS   := large small
TOP_JOBS       ?= $(or $(JOBS),2)
TOP_BUILD_JOBS ?= 4
TOP_OBJCACHE   ?= $(shell command -v ccache 2>/dev/null)

# Testbench-only waivers, and low C++ optimization because the runs are short
# and the compile dominates the regression time:
#   WIDTHTRUNC/WIDTHEXPAND  records are carried at the widest build and cut at the ports
#   UNUSEDSIGNAL            state-port and APB outputs are not checked until those units exist
#   BLKSEQ, SYNCASYNCNET    class-based engines are clocked from plain always blocks
#   UNOPTFLAT               the record loop through u_input_dist.lead, which the DFG
#                           optimization would otherwise split
# Modules are not inlined, the C++ files are not grouped, the precompiled
# header is not used and the DFG optimization is off, so a mutant copy
# recompiles only the files of the module it changes and takes every other
# object from the compiler cache that make test filled. A precompiled header
# differs in every build folder, and the DFG renamed its tables in unchanged
# modules between two such builds, so either would miss the cache on every file.
TOP_VERILATOR_FLAGS := --binary --timing --assert --coverage-user \
  -j $(TOP_BUILD_JOBS) --build-jobs $(TOP_BUILD_JOBS) -fno-inline -fno-dfg --output-groups 0 \
  --x-assign unique --x-initial unique -Irtl -Idv/tb --top-module opk_tb_top \
  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-SYNCASYNCNET -Wno-UNOPTFLAT \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(TOP_OBJCACHE) VK_PCH_I_FAST= VK_PCH_I_SLOW="

TOP_FAULT_KINDS := flip_wb corrupt_reg wrong_aw wrong_ar flip_w hang late run_ahead \
  skip_irq lone_ar lone_ret slow_rready slow_bready
TOP_TESTS_FIXED := fault_free latency backpressure rready_hold reset_mid reset_ready reset_stale \
  first_access \
  double_word split_ret split_aw same_cycle rready_window_in rready_window_out \
  $(foreach kind,$(TOP_FAULT_KINDS),$(foreach core,0 1 2,single_$(kind)_c$(core)))
TOP_TESTS_ONE_SEED := stagger_s0 stagger_s1 stagger_s2 stagger_s3 regs counter_clear signal_mask \
  fcu_overflow self_test_r1 self_test_r4 self_test_r1_flip_wb_c1 self_test_r4_wrong_aw_c2 \
  safe_state safe_reset
TOP_SEEDS        := 1 2
TOP_RANDOM_SEEDS := 1 2 3 4

TOP_TRACES_large := $(sort $(wildcard dv/tests/cases/traces/*_rv64.log))
TOP_TRACES_small := $(sort $(wildcard dv/tests/cases/traces/*_rv32.log))

top_rtl_files = $(filter %.sv %.svh,$(shell cat $(TOP_RTL_LIST_$(1)) 2>/dev/null))

# One binary per build
define top_build_rule
$(BUILD)/top_$(1)/opk_tb_top: $(TOP_TB_FILES) $(TOP_RTL_LIST_$(1)) $(call top_rtl_files,$(1))
	mkdir -p $(BUILD)/top_$(1)
	verilator $(TOP_VERILATOR_FLAGS) $(if $(filter small,$(1)),-DOPK_TB_SMALL) $(TOP_RTL_WAIVERS) \
	  -f $(TOP_RTL_LIST_$(1)) $(TOP_TB_FILES) --Mdir $(BUILD)/top_$(1)/obj -o ../opk_tb_top \
	  > $(BUILD)/top_$(1)/build.log 2>&1 || (tail -40 $(BUILD)/top_$(1)/build.log; exit 1)
endef

$(foreach build,$(TOP_BUILDS),$(eval $(call top_build_rule,$(build))))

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
	  for test in $(TOP_TESTS_ONE_SEED); do echo "$$build +test=$$test +seed=1" >> $@; done; \
	done
	for trace in $(TOP_TRACES_large); do \
	  echo "large +test=trace +trace=$$trace +seed=1" >> $@; \
	  echo "large +test=trace +trace=$$trace +seed=2 +backpressure +latency=12" >> $@; \
	done
	for trace in $(TOP_TRACES_small); do \
	  echo "small +test=trace +trace=$$trace +seed=1" >> $@; \
	  echo "small +test=trace +trace=$$trace +seed=2 +backpressure +latency=12" >> $@; \
	done

# The binaries of both builds compile side by side
top_tests:
	$(MAKE) --no-print-directory -j $(words $(TOP_BUILDS)) \
	  $(foreach build,$(TOP_BUILDS),$(BUILD)/top_$(build)/opk_tb_top) $(BUILD)/top_runs.txt
	bash dv/tb/run_top.sh $(BUILD) $(BUILD)/top_runs.txt dv/tb/known_issues.txt $(TOP_JOBS)

TOP_TESTS += top_tests

.PHONY: top_tests FORCE

FORCE:

# ============================================================================
# mutants.mk  Short top-level run for mutants of top-level units
# ============================================================================

BUILD ?= build

# Large build only, one seed, the fault-free, single-fault and random-fault
# tests, so a mutant of a unit without its own testbench runs in minutes
TOP_MUTANT_TESTS := fault_free rready_hold double_word split_ret split_aw same_cycle rready_window_in rready_window_out \
  $(TOP_TESTS_ONE_SEED) \
  $(foreach kind,$(TOP_FAULT_KINDS),$(foreach core,0 1 2,single_$(kind)_c$(core)))

$(BUILD)/top_mutant_runs.txt: FORCE
	mkdir -p $(BUILD)
	rm -f $@
	for test in $(TOP_MUTANT_TESTS); do echo "large +test=$$test +seed=1" >> $@; done
	echo "large +test=random_fault +seed=1" >> $@

.PHONY: top_mutant
top_mutant: $(BUILD)/top_large/opk_tb_top $(BUILD)/top_mutant_runs.txt
	STOP_ON_FAIL=1 bash dv/tb/run_top.sh $(BUILD) $(BUILD)/top_mutant_runs.txt dv/tb/known_issues.txt $(JOBS)

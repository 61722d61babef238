# ============================================================================
# mutants.mk  Top-level runs and equivalence proofs for mutants
# ============================================================================

BUILD ?= build

# Large build only, one seed, the fault-free, single-fault and random-fault
# tests. A table row may name a subset, which then replaces this list.
TOP_MUTANT_TESTS ?= fault_free rready_hold double_word split_ret split_aw same_cycle rready_window_in rready_window_out \
  $(TOP_TESTS_ONE_SEED) \
  $(foreach kind,$(TOP_FAULT_KINDS),$(foreach core,0 1 2,single_$(kind)_c$(core))) \
  random_fault

$(BUILD)/top_mutant_runs.txt: FORCE
	mkdir -p $(BUILD)
	rm -f $@
	for test in $(TOP_MUTANT_TESTS); do echo "large +test=$$test +seed=1" >> $@; done

# Stops at the first unexpected failure
.PHONY: top_mutant mutant_proofs
top_mutant: $(BUILD)/top_large/opk_tb_top $(BUILD)/top_mutant_runs.txt
	STOP_ON_FAIL=1 bash dv/tb/run_top.sh $(BUILD) $(BUILD)/top_mutant_runs.txt dv/tb/known_issues.txt $(JOBS)

# Rows whose test is eqy, proved on both builds
mutant_proofs:
	@$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --proofs \
	  --build $(BUILD)/mutants --jobs 1 --proof-jobs $(JOBS)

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

# Tests that caught earlier mutants of a unit run first, because a run stops
# at its first unexpected failure. The set of tests is the same in every order.
TOP_MUTANT_UNIT        ?=
TOP_MUTANT_FIRST_input_dist  := fault_free rready_hold rready_window_out split_ret split_aw
TOP_MUTANT_FIRST_fault_class := fcu_overflow same_cycle rready_window_out fault_free random_fault
TOP_MUTANT_FIRST_cfg_regs    := regs regs_rules regs_same_w1c regs_same_clear signal_mask \
  $(foreach reg,$(TOP_PARITY_REGS),parity_$(reg))
TOP_MUTANT_FIRST_err_sig     := self_test_r1 self_test_r4 self_test_r1_flip_wb_c1 \
  self_test_r4_wrong_aw_c2 walk_order walk_traffic regs fcu_overflow
TOP_MUTANT_FIRST  = $(filter $(TOP_MUTANT_FIRST_$(TOP_MUTANT_UNIT)),$(TOP_MUTANT_TESTS))
TOP_MUTANT_ORDER  = $(TOP_MUTANT_FIRST) $(filter-out $(TOP_MUTANT_FIRST),$(TOP_MUTANT_TESTS))

$(BUILD)/top_mutant_runs.txt: FORCE
	mkdir -p $(BUILD)
	rm -f $@
	for test in $(TOP_MUTANT_ORDER); do echo "large +test=$$test +seed=1" >> $@; done

# Stops at the first unexpected failure
.PHONY: top_mutant mutant_proofs
top_mutant: $(BUILD)/top_large/opk_tb_top $(BUILD)/top_mutant_runs.txt
	STOP_ON_FAIL=1 bash dv/tb/run_top.sh $(BUILD) $(BUILD)/top_mutant_runs.txt dv/tb/known_issues.txt $(JOBS)

# Rows whose test is eqy, proved on both builds
mutant_proofs:
	@$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --proofs \
	  --build $(BUILD)/mutants --jobs 1 --proof-jobs $(JOBS)

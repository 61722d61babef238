# ============================================================================
# unit.mk  Fault classifier unit test
# ============================================================================

BUILD ?= build

FAULT_CLASS_DIR  := dv/unit/fault_class
FAULT_CLASS_OUT  := $(BUILD)/unit_fault_class
FAULT_CLASS_SRC  := $(RTL_DIR)/opk_pkg.sv $(RTL_DIR)/opk_clock_gate.sv $(RTL_DIR)/opk_fault_class.sv \
                    $(FAULT_CLASS_DIR)/tb_fault_class.sv
FAULT_CLASS_SEEDS ?= 1 2 3 4 5 6 7 8

# The port activity of one case is printed by running a binary by hand with
# +trace=<case>_<build> (random_14_large, for example) next to +seed.
# FAULT_CLASS_SEEDS=3 runs one seed.

# Testbench only: the model adds int charges to 16-bit counters
#
# The gate optimization is off, as in the top-level testbench. In make
# unit_fault_class it took 342 of the 533 s of the large build (259 of 439 s
# small), and without it the conversion needs 23 s (16 s). Both builds gave
# the same log, apart from Verilator's run-time report, and the same coverage
# data for every seed of FAULT_CLASS_SEEDS with and without it, and mutant M19
# still fails the large build.
FAULT_CLASS_VFLAGS := --binary $(UNIT_COVERAGE) --timing --assert -j 2 -I$(RTL_DIR) --top-module tb_fault_class \
                      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
                      -fno-gate -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL

# Each build runs once per seed from one binary, into a log and a coverage
# file of its own, JOBS runs at a time. A run that exits non-zero without a
# FAIL line still fails the target. The two binaries compile side by side,
# because each takes minutes and this target, run again for each of its
# mutant rows, is the longest chain of make test and of the mutant run.
FAULT_CLASS_RUNS := $(foreach seed,$(FAULT_CLASS_SEEDS),large.s$(seed) small.s$(seed))

.PHONY: unit_fault_class
unit_fault_class:
	@$(MAKE) --no-print-directory -j 2 $(FAULT_CLASS_OUT)/large/Vtb_fault_class \
	  $(FAULT_CLASS_OUT)/small/Vtb_fault_class
	@rm -f $(FAULT_CLASS_RUNS:%=$(FAULT_CLASS_OUT)/%.rc)
	@echo $(FAULT_CLASS_RUNS) | tr ' ' '\n' | xargs -P $(or $(JOBS),2) -I{} sh -c ' \
	  run={}; build=$${run%%.*}; seed=$${run#*.s}; \
	  $(FAULT_CLASS_OUT)/$$build/Vtb_fault_class +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +verilator+coverage+file+$(FAULT_CLASS_OUT)/$$run.dat \
	    > $(FAULT_CLASS_OUT)/$$run.log 2>&1; echo $$? > $(FAULT_CLASS_OUT)/$$run.rc'
	@status=0; \
	for run in $(FAULT_CLASS_RUNS); do \
	  grep -h -E "^(RESULT|MEASURE)|Assertion failed" $(FAULT_CLASS_OUT)/$$run.log; \
	  [ "$$(cat $(FAULT_CLASS_OUT)/$$run.rc 2>/dev/null)" = 0 ] || status=1; \
	done; \
	test $$status -eq 0 && \
	  ! grep -q -E "^RESULT [^ ]+ FAIL" $(FAULT_CLASS_RUNS:%=$(FAULT_CLASS_OUT)/%.log)

$(FAULT_CLASS_OUT)/large/Vtb_fault_class: $(FAULT_CLASS_SRC)
	mkdir -p $(FAULT_CLASS_OUT)/large
	verilator $(FAULT_CLASS_VFLAGS) -GSmall=0 --Mdir $(FAULT_CLASS_OUT)/large $(FAULT_CLASS_SRC)

$(FAULT_CLASS_OUT)/small/Vtb_fault_class: $(FAULT_CLASS_SRC)
	mkdir -p $(FAULT_CLASS_OUT)/small
	verilator $(FAULT_CLASS_VFLAGS) -GSmall=1 --Mdir $(FAULT_CLASS_OUT)/small $(FAULT_CLASS_SRC)

UNIT_TESTS += unit_fault_class
COVERAGE_DATA += $(foreach seed,$(FAULT_CLASS_SEEDS),$(FAULT_CLASS_OUT)/large.s$(seed).dat \
                   $(FAULT_CLASS_OUT)/small.s$(seed).dat)

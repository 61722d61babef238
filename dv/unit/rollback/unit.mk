# ============================================================================
# unit.mk  Rollback unit test and lint
# ============================================================================

BUILD ?= build

ROLLBACK_DIR  := dv/unit/rollback
ROLLBACK_OUT  := $(BUILD)/unit_rollback
ROLLBACK_RTL  := $(RTL_DIR)/opk_pkg.sv $(RTL_DIR)/opk_clock_gate.sv $(RTL_DIR)/opk_store_hold.sv $(RTL_DIR)/opk_read_merge.sv \
                 $(RTL_DIR)/opk_epoch.sv $(RTL_DIR)/opk_rollback.sv
ROLLBACK_SRC  := $(ROLLBACK_RTL) $(ROLLBACK_DIR)/tb_rollback.sv
ROLLBACK_SEED ?= 1
RULES_SRC     := $(ROLLBACK_RTL) $(ROLLBACK_DIR)/tb_rollback_rules.sv
ROLLBACK_INC  := $(RTL_DIR)/opk_typedef.svh $(ROLLBACK_DIR)/rollback_harness.svh \
                 $(ROLLBACK_DIR)/rollback_checks.svh

# Testbench only: the reference model mixes int and vector arithmetic
ROLLBACK_VFLAGS := --binary $(UNIT_COVERAGE) --timing --assert -j 2 -I$(RTL_DIR) -I$(ROLLBACK_DIR) \
                   -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
                   -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL

ROLLBACK_RUNS := large small rules_large rules_small
ROLLBACK_BINS := $(ROLLBACK_OUT)/large/Vtb_rollback $(ROLLBACK_OUT)/small/Vtb_rollback \
                 $(ROLLBACK_OUT)/rules_large/Vtb_rollback_rules $(ROLLBACK_OUT)/rules_small/Vtb_rollback_rules

# Every binary runs, also after a failing one, before the results are listed.
# The recipe is not echoed, because its grep pattern would put the text of a
# failed assertion into the make output that the mutant runner reads.
.PHONY: unit_rollback lint_rollback
unit_rollback: $(ROLLBACK_BINS)
	@status=0; \
	for bin in $(ROLLBACK_BINS); do \
	  run=$${bin#$(ROLLBACK_OUT)/}; \
	  run=$${run%%/*}; \
	  $$bin +seed=$(ROLLBACK_SEED) +verilator+rand+reset+2 +verilator+seed+$(ROLLBACK_SEED) \
	    +verilator+coverage+file+$(ROLLBACK_OUT)/$$run.dat > $(ROLLBACK_OUT)/$$run.log 2>&1 || status=1; \
	done; \
	grep -h -E "^(RESULT|MEASURE)|Assertion failed" $(ROLLBACK_RUNS:%=$(ROLLBACK_OUT)/%.log); \
	test $$status -eq 0

$(ROLLBACK_OUT)/large/Vtb_rollback: $(ROLLBACK_SRC) $(ROLLBACK_INC)
	mkdir -p $(ROLLBACK_OUT)/large
	verilator $(ROLLBACK_VFLAGS) --top-module tb_rollback -GSmall=0 --Mdir $(ROLLBACK_OUT)/large \
	  $(ROLLBACK_SRC)

$(ROLLBACK_OUT)/small/Vtb_rollback: $(ROLLBACK_SRC) $(ROLLBACK_INC)
	mkdir -p $(ROLLBACK_OUT)/small
	verilator $(ROLLBACK_VFLAGS) --top-module tb_rollback -GSmall=1 --Mdir $(ROLLBACK_OUT)/small \
	  $(ROLLBACK_SRC)

$(ROLLBACK_OUT)/rules_large/Vtb_rollback_rules: $(RULES_SRC) $(ROLLBACK_INC)
	mkdir -p $(ROLLBACK_OUT)/rules_large
	verilator $(ROLLBACK_VFLAGS) --top-module tb_rollback_rules -GSmall=0 \
	  --Mdir $(ROLLBACK_OUT)/rules_large $(RULES_SRC)

$(ROLLBACK_OUT)/rules_small/Vtb_rollback_rules: $(RULES_SRC) $(ROLLBACK_INC)
	mkdir -p $(ROLLBACK_OUT)/rules_small
	verilator $(ROLLBACK_VFLAGS) --top-module tb_rollback_rules -GSmall=1 \
	  --Mdir $(ROLLBACK_OUT)/rules_small $(RULES_SRC)

# The unit is also linted alone with both builds, apart from the top
lint_rollback:
	@for b in 0 1; do \
	  echo "lint rollback build $$b"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt +incdir+$(RTL_DIR) +define+OPK_BUILD=$$b \
	    $(ROLLBACK_RTL) $(ROLLBACK_DIR)/lint_rollback.sv --top-module lint_rollback || exit 1; \
	  $(SLANG) +incdir+$(RTL_DIR) +define+OPK_BUILD=$$b $(ROLLBACK_RTL) $(ROLLBACK_DIR)/lint_rollback.sv \
	    --top lint_rollback -Wextra -Wno-useless-cast -Werror || exit 1; \
	done

UNIT_TESTS += unit_rollback
COVERAGE_DATA += $(ROLLBACK_RUNS:%=$(ROLLBACK_OUT)/%.dat)

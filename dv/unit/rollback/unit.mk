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
ROLLBACK_INC  := $(RTL_DIR)/opk_typedef.svh $(ROLLBACK_DIR)/rollback_harness.svh

# Testbench only: the reference model mixes int and vector arithmetic
ROLLBACK_VFLAGS := --binary $(UNIT_COVERAGE) --timing --assert -j 2 -I$(RTL_DIR) -I$(ROLLBACK_DIR) \
                   -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
                   -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL

.PHONY: unit_rollback lint_rollback
unit_rollback: $(ROLLBACK_OUT)/large/Vtb_rollback $(ROLLBACK_OUT)/small/Vtb_rollback \
               $(ROLLBACK_OUT)/rules_large/Vtb_rollback_rules $(ROLLBACK_OUT)/rules_small/Vtb_rollback_rules
	$(ROLLBACK_OUT)/large/Vtb_rollback +seed=$(ROLLBACK_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(ROLLBACK_SEED) +verilator+coverage+file+$(ROLLBACK_OUT)/large.dat \
	  > $(ROLLBACK_OUT)/large.log 2>&1; \
	  large=$$?; \
	$(ROLLBACK_OUT)/small/Vtb_rollback +seed=$(ROLLBACK_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(ROLLBACK_SEED) +verilator+coverage+file+$(ROLLBACK_OUT)/small.dat \
	  > $(ROLLBACK_OUT)/small.log 2>&1; \
	  small=$$?; \
	$(ROLLBACK_OUT)/rules_large/Vtb_rollback_rules +seed=$(ROLLBACK_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(ROLLBACK_SEED) +verilator+coverage+file+$(ROLLBACK_OUT)/rules_large.dat \
	  > $(ROLLBACK_OUT)/rules_large.log 2>&1; \
	  rules_large=$$?; \
	$(ROLLBACK_OUT)/rules_small/Vtb_rollback_rules +seed=$(ROLLBACK_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(ROLLBACK_SEED) +verilator+coverage+file+$(ROLLBACK_OUT)/rules_small.dat \
	  > $(ROLLBACK_OUT)/rules_small.log 2>&1; \
	  rules_small=$$?; \
	grep -h -E "^(RESULT|MEASURE)|Assertion failed" $(ROLLBACK_OUT)/large.log $(ROLLBACK_OUT)/small.log \
	  $(ROLLBACK_OUT)/rules_large.log $(ROLLBACK_OUT)/rules_small.log; \
	test $$large -eq 0 -a $$small -eq 0 -a $$rules_large -eq 0 -a $$rules_small -eq 0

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
COVERAGE_DATA += $(ROLLBACK_OUT)/large.dat $(ROLLBACK_OUT)/small.dat $(ROLLBACK_OUT)/rules_large.dat \
                 $(ROLLBACK_OUT)/rules_small.dat

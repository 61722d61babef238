# ============================================================================
# unit.mk  Mode and power manager unit test
# ============================================================================

BUILD ?= build

MODE_PWR_DIR  := dv/unit/mode_pwr
MODE_PWR_OUT  := $(BUILD)/unit_mode_pwr
MODE_PWR_SRC  := $(RTL_DIR)/opk_pkg.sv $(RTL_DIR)/opk_qch_ctrl.sv $(RTL_DIR)/opk_mode_cmd.sv \
                 $(RTL_DIR)/opk_mode_qch.sv $(RTL_DIR)/opk_mode_fault.sv $(RTL_DIR)/opk_vote_run.sv \
                 $(RTL_DIR)/opk_mode_pwr.sv \
                 $(MODE_PWR_DIR)/tb_mode_pwr.sv
MODE_PWR_SEED ?= 1

# The manager has no build parameter. Both builds are made to keep the unit
# pattern, and the small one runs with the seed offset by 1000. Testbench
# only: the model packs fields of several widths, so width and unused
# warnings are expected there.
MODE_PWR_VFLAGS := --binary $(UNIT_COVERAGE) --timing --assert -j 2 -I$(RTL_DIR) --top-module tb_mode_pwr \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
                   -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL

.PHONY: unit_mode_pwr
unit_mode_pwr: $(MODE_PWR_OUT)/large/Vtb_mode_pwr $(MODE_PWR_OUT)/small/Vtb_mode_pwr
	$(MODE_PWR_OUT)/large/Vtb_mode_pwr +seed=$(MODE_PWR_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(MODE_PWR_SEED) +verilator+coverage+file+$(MODE_PWR_OUT)/large.dat \
	  > $(MODE_PWR_OUT)/large.log 2>&1; \
	  large=$$?; \
	$(MODE_PWR_OUT)/small/Vtb_mode_pwr +seed=$(MODE_PWR_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(MODE_PWR_SEED) +verilator+coverage+file+$(MODE_PWR_OUT)/small.dat \
	  > $(MODE_PWR_OUT)/small.log 2>&1; \
	  small=$$?; \
	grep -h -E "^RESULT|Assertion failed" $(MODE_PWR_OUT)/large.log $(MODE_PWR_OUT)/small.log; \
	test $$large -eq 0 -a $$small -eq 0

$(MODE_PWR_OUT)/large/Vtb_mode_pwr: $(MODE_PWR_SRC)
	mkdir -p $(MODE_PWR_OUT)/large
	verilator $(MODE_PWR_VFLAGS) -GSmall=0 --Mdir $(MODE_PWR_OUT)/large $(MODE_PWR_SRC)

$(MODE_PWR_OUT)/small/Vtb_mode_pwr: $(MODE_PWR_SRC)
	mkdir -p $(MODE_PWR_OUT)/small
	verilator $(MODE_PWR_VFLAGS) -GSmall=1 --Mdir $(MODE_PWR_OUT)/small $(MODE_PWR_SRC)

UNIT_TESTS += unit_mode_pwr
COVERAGE_DATA += $(MODE_PWR_OUT)/large.dat $(MODE_PWR_OUT)/small.dat

# ============================================================================
# unit.mk  Bus voter unit test
# ============================================================================

BUILD ?= build

BUS_VOTER_DIR  := dv/unit/bus_voter
BUS_VOTER_OUT  := $(BUILD)/unit_bus_voter
BUS_VOTER_SRC  := $(RTL_DIR)/opk_pkg.sv $(RTL_DIR)/opk_clock_gate.sv $(RTL_DIR)/opk_bus_lane.sv $(RTL_DIR)/opk_bus_voter.sv \
                  $(BUS_VOTER_DIR)/tb_bus_voter.sv
BUS_VOTER_VLT  := $(BUS_VOTER_DIR)/tb_waivers.vlt
BUS_VOTER_SEED ?= 1

# Testbench only: the model compares records of several widths in one
# 256-bit vector, so width and unused warnings are expected there.
BUS_VOTER_VFLAGS := --binary $(UNIT_COVERAGE) --timing --assert -j 2 -I$(RTL_DIR) --top-module tb_bus_voter \
                    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
                    -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL

.PHONY: unit_bus_voter
unit_bus_voter: $(BUS_VOTER_OUT)/large/Vtb_bus_voter $(BUS_VOTER_OUT)/small/Vtb_bus_voter
	$(BUS_VOTER_OUT)/large/Vtb_bus_voter +seed=$(BUS_VOTER_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(BUS_VOTER_SEED) +verilator+coverage+file+$(BUS_VOTER_OUT)/large.dat \
	  > $(BUS_VOTER_OUT)/large.log 2>&1; \
	  large=$$?; \
	$(BUS_VOTER_OUT)/small/Vtb_bus_voter +seed=$(BUS_VOTER_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(BUS_VOTER_SEED) +verilator+coverage+file+$(BUS_VOTER_OUT)/small.dat \
	  > $(BUS_VOTER_OUT)/small.log 2>&1; \
	  small=$$?; \
	grep -h "^RESULT" $(BUS_VOTER_OUT)/large.log $(BUS_VOTER_OUT)/small.log; \
	test $$large -eq 0 -a $$small -eq 0 && \
	  ! grep -q -E "^RESULT [^ ]+ FAIL" $(BUS_VOTER_OUT)/large.log $(BUS_VOTER_OUT)/small.log

$(BUS_VOTER_OUT)/large/Vtb_bus_voter: $(BUS_VOTER_SRC) $(BUS_VOTER_VLT) $(RTL_DIR)/opk_typedef.svh
	mkdir -p $(BUS_VOTER_OUT)/large
	verilator $(BUS_VOTER_VFLAGS) -GSmall=0 --Mdir $(BUS_VOTER_OUT)/large $(BUS_VOTER_VLT) \
	  $(BUS_VOTER_SRC)

$(BUS_VOTER_OUT)/small/Vtb_bus_voter: $(BUS_VOTER_SRC) $(BUS_VOTER_VLT) $(RTL_DIR)/opk_typedef.svh
	mkdir -p $(BUS_VOTER_OUT)/small
	verilator $(BUS_VOTER_VFLAGS) -GSmall=1 --Mdir $(BUS_VOTER_OUT)/small $(BUS_VOTER_VLT) \
	  $(BUS_VOTER_SRC)

UNIT_TESTS += unit_bus_voter
COVERAGE_DATA += $(BUS_VOTER_OUT)/large.dat $(BUS_VOTER_OUT)/small.dat

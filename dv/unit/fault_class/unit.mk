# ============================================================================
# unit.mk  Fault classifier unit test
# ============================================================================

BUILD ?= build

FAULT_CLASS_DIR  := dv/unit/fault_class
FAULT_CLASS_OUT  := $(BUILD)/unit_fault_class
FAULT_CLASS_SRC  := $(RTL_DIR)/opk_pkg.sv $(RTL_DIR)/opk_fault_class.sv \
                    $(FAULT_CLASS_DIR)/tb_fault_class.sv
FAULT_CLASS_SEED ?= 1

# The port activity of one case is printed by running a binary by hand with
# +trace=<case>_<build> (random_14_large, for example) next to +seed.

# Testbench only: the model adds int charges to 16-bit counters
FAULT_CLASS_VFLAGS := --binary $(UNIT_COVERAGE) --timing --assert -j 2 -I$(RTL_DIR) --top-module tb_fault_class \
                      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
                      -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL

.PHONY: unit_fault_class
unit_fault_class: $(FAULT_CLASS_OUT)/large/Vtb_fault_class $(FAULT_CLASS_OUT)/small/Vtb_fault_class
	$(FAULT_CLASS_OUT)/large/Vtb_fault_class +seed=$(FAULT_CLASS_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(FAULT_CLASS_SEED) +verilator+coverage+file+$(FAULT_CLASS_OUT)/large.dat \
	  > $(FAULT_CLASS_OUT)/large.log 2>&1; \
	  large=$$?; \
	$(FAULT_CLASS_OUT)/small/Vtb_fault_class +seed=$(FAULT_CLASS_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(FAULT_CLASS_SEED) +verilator+coverage+file+$(FAULT_CLASS_OUT)/small.dat \
	  > $(FAULT_CLASS_OUT)/small.log 2>&1; \
	  small=$$?; \
	grep -h -E "^(RESULT|MEASURE)|Assertion failed" $(FAULT_CLASS_OUT)/large.log $(FAULT_CLASS_OUT)/small.log; \
	test $$large -eq 0 -a $$small -eq 0 && \
	  ! grep -q -E "^RESULT [^ ]+ FAIL" $(FAULT_CLASS_OUT)/large.log $(FAULT_CLASS_OUT)/small.log

$(FAULT_CLASS_OUT)/large/Vtb_fault_class: $(FAULT_CLASS_SRC)
	mkdir -p $(FAULT_CLASS_OUT)/large
	verilator $(FAULT_CLASS_VFLAGS) -GSmall=0 --Mdir $(FAULT_CLASS_OUT)/large $(FAULT_CLASS_SRC)

$(FAULT_CLASS_OUT)/small/Vtb_fault_class: $(FAULT_CLASS_SRC)
	mkdir -p $(FAULT_CLASS_OUT)/small
	verilator $(FAULT_CLASS_VFLAGS) -GSmall=1 --Mdir $(FAULT_CLASS_OUT)/small $(FAULT_CLASS_SRC)

UNIT_TESTS += unit_fault_class
COVERAGE_DATA += $(FAULT_CLASS_OUT)/large.dat $(FAULT_CLASS_OUT)/small.dat

# ============================================================================
# unit.mk  Sequence engine unit test
# ============================================================================

BUILD ?= build

RESYNC_DIR  := dv/unit/resync
RESYNC_OUT  := $(BUILD)/unit_resync
RESYNC_SRC  := $(RTL_DIR)/opk_pkg.sv $(RTL_DIR)/opk_resync_copy.sv $(RTL_DIR)/opk_resync_pc_cmp.sv \
               $(RTL_DIR)/opk_resync_cores.sv $(RTL_DIR)/opk_resync_cycle.sv $(RTL_DIR)/opk_resync.sv \
               $(RESYNC_DIR)/tb_resync.sv
RESYNC_SEED ?= 1

# Testbench only: the models keep 64-bit words for both builds and compare
# them with the narrower ports of the small build. The C++ is compiled at
# -O0 because its build time dominates this short run.
RESYNC_VFLAGS := --binary --timing --assert -j 2 -I$(RTL_DIR) --top-module tb_resync \
                 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
                 -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL

.PHONY: unit_resync
unit_resync: $(RESYNC_OUT)/large/Vtb_resync $(RESYNC_OUT)/small/Vtb_resync
	$(RESYNC_OUT)/large/Vtb_resync +seed=$(RESYNC_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(RESYNC_SEED) > $(RESYNC_OUT)/large.log 2>&1; \
	  large=$$?; \
	$(RESYNC_OUT)/small/Vtb_resync +seed=$(RESYNC_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(RESYNC_SEED) > $(RESYNC_OUT)/small.log 2>&1; \
	  small=$$?; \
	grep -h -E "^(RESULT|MEASURE)|Assertion failed" $(RESYNC_OUT)/large.log $(RESYNC_OUT)/small.log; \
	test $$large -eq 0 -a $$small -eq 0

$(RESYNC_OUT)/large/Vtb_resync: $(RESYNC_SRC)
	mkdir -p $(RESYNC_OUT)/large
	verilator $(RESYNC_VFLAGS) -GSmall=0 --Mdir $(RESYNC_OUT)/large $(RESYNC_SRC)

$(RESYNC_OUT)/small/Vtb_resync: $(RESYNC_SRC)
	mkdir -p $(RESYNC_OUT)/small
	verilator $(RESYNC_VFLAGS) -GSmall=1 --Mdir $(RESYNC_OUT)/small $(RESYNC_SRC)

UNIT_TESTS += unit_resync

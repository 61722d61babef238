# ============================================================================
# unit.mk  Shadow state unit test target
# ============================================================================

BUILD ?= build

SHADOW_STATE_DIR   := dv/unit/shadow_state
SHADOW_STATE_OUT   := $(BUILD)/unit_shadow_state
SHADOW_STATE_SEEDS ?= 1

SHADOW_STATE_SOURCES := \
  $(RTL_DIR)/opk_pkg.sv \
  $(RTL_DIR)/opk_secded_pkg.sv \
  $(RTL_DIR)/opk_secded_enc.sv \
  $(RTL_DIR)/opk_secded_dec.sv \
  $(RTL_DIR)/opk_clock_gate.sv \
  $(RTL_DIR)/opk_ram_1r1w.sv \
  $(RTL_DIR)/opk_shadow_word.sv \
  $(RTL_DIR)/opk_shadow_reg_flags.sv \
  $(RTL_DIR)/opk_shadow_csr.sv \
  $(RTL_DIR)/opk_shadow_state.sv \
  $(SHADOW_STATE_DIR)/shadow_state_bench.sv \
  $(SHADOW_STATE_DIR)/tb_shadow_state.sv

# Testbench-only waivers:
#   MULTIDRIVEN  the injection cases flip stored bits through hierarchical writes
#   ZERODLY      the mid-traffic reset is asserted after a random delay
#   WAITCONST    the large build is started by a constant
# The C++ is compiled at -O0 because its build time dominates this short run.
SHADOW_STATE_VFLAGS := \
  --binary $(UNIT_COVERAGE) --timing --assert -j 2 \
  -I$(RTL_DIR) \
  -Wno-MULTIDRIVEN -Wno-ZERODLY -Wno-WAITCONST \
  --top-module tb_shadow_state \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)"

.PHONY: unit_shadow_state
unit_shadow_state:
	mkdir -p $(SHADOW_STATE_OUT)
	verilator $(SHADOW_STATE_VFLAGS) --Mdir $(SHADOW_STATE_OUT) -o tb_shadow_state \
	  $(SHADOW_STATE_SOURCES) > $(SHADOW_STATE_OUT)/build.log 2>&1 \
	  || { cat $(SHADOW_STATE_OUT)/build.log; exit 1; }
	for seed in $(SHADOW_STATE_SEEDS); do \
	  $(SHADOW_STATE_OUT)/tb_shadow_state +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(SHADOW_STATE_OUT)/seed$$seed.dat || exit 1; \
	done

UNIT_TESTS += unit_shadow_state
COVERAGE_DATA += $(foreach seed,$(SHADOW_STATE_SEEDS),$(SHADOW_STATE_OUT)/seed$(seed).dat)

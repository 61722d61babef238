# ============================================================================
# unit.mk  Retire aligner and writeback voter unit test
# ============================================================================

ALIGN_VOTER_DIR   := dv/unit/align_voter
ALIGN_VOTER_BUILD := $(BUILD)/unit_align_voter
ALIGN_VOTER_SEED  ?= 1
ALIGN_VOTER_RTL   := $(RTL_DIR)/opk_pkg.sv $(RTL_DIR)/opk_clock_gate.sv $(RTL_DIR)/opk_majority.sv $(RTL_DIR)/opk_first_bit.sv \
                     $(RTL_DIR)/opk_retire_align.sv $(RTL_DIR)/opk_wb_voter.sv
ALIGN_VOTER_TB    := $(ALIGN_VOTER_DIR)/tb_align_voter.sv
ALIGN_VOTER_DEPS  := $(ALIGN_VOTER_RTL) $(ALIGN_VOTER_TB) $(ALIGN_VOTER_DIR)/av_model.svh \
                     $(RTL_DIR)/opk_typedef.svh

UNIT_TESTS += unit_align_voter
COVERAGE_DATA += $(ALIGN_VOTER_BUILD)/large/coverage.dat $(ALIGN_VOTER_BUILD)/small/coverage.dat

# One binary per build, selected by the BuildSel parameter
$(ALIGN_VOTER_BUILD)/%/Vtb_align_voter: $(ALIGN_VOTER_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(UNIT_COVERAGE) --assert --timing -j 1 -Wno-fatal -Wno-lint -Wno-style \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(UNIT_CXX_CACHE)" \
	  -I$(RTL_DIR) -I$(ALIGN_VOTER_DIR) -GBuildSel=$(if $(filter small,$*),1,0) \
	  --top-module tb_align_voter -Mdir $(@D) -o Vtb_align_voter \
	  $(ALIGN_VOTER_RTL) $(ALIGN_VOTER_TB) > $(@D)/build.log 2>&1 || \
	  (tail -40 $(@D)/build.log; exit 1)

# The two builds compile side by side, one Verilator job each
unit_align_voter:
	@$(MAKE) --no-print-directory -j 2 $(ALIGN_VOTER_BUILD)/large/Vtb_align_voter \
	  $(ALIGN_VOTER_BUILD)/small/Vtb_align_voter
	@status=0; \
	for b in large small; do \
	  $(ALIGN_VOTER_BUILD)/$$b/Vtb_align_voter +seed=$(ALIGN_VOTER_SEED) \
	    +verilator+rand+reset+2 +verilator+seed+$(ALIGN_VOTER_SEED) \
	    +verilator+coverage+file+$(ALIGN_VOTER_BUILD)/$$b/coverage.dat || status=1; \
	done; \
	exit $$status

# ============================================================================
# power.mk  RTL activity and OpenSTA power of the synthesized builds
# ============================================================================

VERILATOR     ?= verilator
POWER_BUILDS  ?= large small
POWER_CYCLES  ?= 1000
POWER_LIMIT   ?= 10
POWER_TEST    := +test=full_rate +seed=1
POWER_DUAL    := +test=dual_entry +seed=1
POWER_WINDOWS := traffic idle dual
POWER_RUN_traffic := $(POWER_TEST)
POWER_RUN_idle    := $(POWER_TEST)
POWER_RUN_dual    := $(POWER_DUAL)

POWER_DIR     := $(BUILD)/power
POWER_SEEDS   := +verilator+rand+reset+2 +verilator+seed+1

POWER_JOBS    ?= 2
POWER_CXX_MAKEFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
  OBJCACHE=$(shell command -v ccache 2>/dev/null)

.PHONY: power power_table
.PRECIOUS: $(POWER_DIR)/%/rtl/opk_tb_top $(POWER_DIR)/%.vcd $(POWER_DIR)/%_activity.tsv $(POWER_DIR)/%.txt

power: $(foreach build,$(POWER_BUILDS),$(POWER_DIR)/$(build)/summary.txt)
	@cat $^
	@! grep -q '^RESULT .* FAIL' $^

# Flop table of section 10 of the implementation notes, per build
power_table: $(foreach build,$(POWER_BUILDS),$(POWER_DIR)/$(build)/flops.rst)
	@cat $^

$(POWER_DIR)/%/flops.rst: $(POWER_DIR)/%/traffic.txt $(POWER_DIR)/%/idle.txt syn/power_table.py
	@$(PYTHON) syn/power_table.py --dir $(@D) --build $* > $@

# ----------------------------------------------------------------------------
# RTL testbench with activity dump
# ----------------------------------------------------------------------------

# The flags of make test without the coverage counters, and with the VCD
# writer. The run gives the activity of every flop and port, which
# syn/power_activity.py maps onto the netlist. Verilator leaves out of the
# dump any signal wider than 256 bits and any array of more than 32 entries,
# which would drop the slots of the bus lanes and the retire aligner, so both
# limits are raised.
POWER_RTL_FLAGS := --cc --exe --main --timing --assert -j $(POWER_JOBS) \
  -fno-inline -fno-dfg -fno-gate \
  --x-assign unique --x-initial unique -Irtl -Idv/tb --top-module opk_tb_top \
  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-SYNCASYNCNET -Wno-UNOPTFLAT \
  --trace --trace-underscore --trace-max-width 8192 --trace-max-array 4096

$(POWER_DIR)/%/rtl/opk_tb_top: $(TOP_TB_FILES) $(TOP_TB_INCLUDES) $(TOP_TB_REGS_HEADER) \
                               rtl/opk_%.f $(SYNTH_RTL)
	@mkdir -p $(@D)
	@echo "activity testbench $*"
	@start=$$(date +%s); \
	$(VERILATOR) $(POWER_RTL_FLAGS) $(if $(filter small,$*),-DOPK_TB_SMALL) $(TOP_RTL_WAIVERS) \
	  dv/tb/opk_tb_waivers.vlt -f rtl/opk_$*.f $(TOP_TB_FILES) \
	  --Mdir $(@D)/obj -o ../opk_tb_top > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	$(MAKE) --no-print-directory -C $(@D)/obj -f Vopk_tb_top.mk -j $(POWER_JOBS) \
	  $(POWER_CXX_MAKEFLAGS) ../opk_tb_top >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "build time $$(( $$(date +%s) - start )) s" | tee $(@D)/build_time.txt

# ----------------------------------------------------------------------------
# Activity windows
# ----------------------------------------------------------------------------

# One run per window, because a run dumps one window only. The traffic window
# opens at cycle 1000, the idle and dual windows after the end-of-test checks,
# so the idle and dual runs go through their whole test and every check of the
# testbench must pass. The testbench clock has a period of 10 time units.
POWER_TB_PERIOD := 10

define power_window_rule
$(POWER_DIR)/$(1)/$(2).vcd: $(POWER_DIR)/$(1)/rtl/opk_tb_top
	@echo "activity $(1) $(2)"
	@cd $$(@D) && start=$$$$(date +%s) && \
	  ./rtl/opk_tb_top $(POWER_RUN_$(2)) $(POWER_SEEDS) +power_vcd=$(2).vcd +power_window=$(2) \
	    +power_cycles=$(POWER_CYCLES) > $(2).log 2>&1; \
	  echo "run time $$$$(( $$$$(date +%s) - start )) s" >> $(2).log
	@grep -q "^POWER window=$(2) " $$(@D)/$(2).log \
	  || { tail -20 $$(@D)/$(2).log; echo "no $(2) window in $(2).log"; exit 1; }
endef

$(foreach build,large small,$(foreach window,$(POWER_WINDOWS),\
  $(eval $(call power_window_rule,$(build),$(window)))))

# ----------------------------------------------------------------------------
# Power
# ----------------------------------------------------------------------------

# Below this share of flop outputs annotated from the RTL dump, a window gives
# no figure, so that a name mismatch cannot fall back to defaulted activity
POWER_ANNOTATION_MIN ?= 95

define power_map_rule
$(POWER_DIR)/$(1)/$(2)_activity.tsv: $(POWER_DIR)/$(1)/$(2).vcd $(SYNTH_DIR)/$(1)/netlist.v \
                                     syn/power_activity.py
	@echo "map $(1) $(2)"
	@$(PYTHON) syn/power_activity.py --netlist $(SYNTH_DIR)/$(1)/netlist.v --top $(TOP) \
	  --synth-log $(SYNTH_DIR)/$(1)/synth.log \
	  --vcd $$< --scope opk_tb_top.dut --cycle $(POWER_TB_PERIOD) --clock clk_i \
	  --liberty $(SYNTH_LIBS) $(SYNTH_MACRO) --out $$@.tmp --unmatched $$(@D)/$(2)_unmatched.txt \
	  > $$(@D)/$(2)_map.log 2>&1 || { tail -20 $$(@D)/$(2)_map.log; exit 1; }
	@mv $$@.tmp $$@
endef

$(foreach build,large small,$(foreach window,$(POWER_WINDOWS),\
  $(eval $(call power_map_rule,$(build),$(window)))))

$(POWER_DIR)/%.txt: $(POWER_DIR)/%_activity.tsv syn/power.tcl $(SYNTH_SDC)
	@echo "power $(*D) $(*F)"
	@POWER_OUT=$(@D) POWER_WINDOW=$(*F) POWER_NETLIST=$(SYNTH_DIR)/$(*D)/netlist.v \
	  POWER_ANNOTATION_MIN=$(POWER_ANNOTATION_MIN) \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_MACRO_LIB=$(SYNTH_MACRO) SYNTH_CELL_LIBS="$(SYNTH_LIBS)" \
	  $(STA) -no_splash -exit syn/power.tcl > $(@D)/$(*F)_sta.log 2>&1 \
	  || { tail -20 $(@D)/$(*F)_sta.log; exit 1; }
	@grep -E '^(activity) ' $(@D)/$(*F)_map.log > $@
	@grep -E '^(annotation|origin|gates|group|unit|window|clocked|flops) ' $(@D)/$(*F)_sta.log >> $@
	@grep -q '^window ' $@

# Idle against traffic, dynamic power (internal and switching) of the design
$(POWER_DIR)/%/summary.txt: $(POWER_DIR)/%/traffic.txt $(POWER_DIR)/%/idle.txt \
                            $(POWER_DIR)/%/dual.txt syn/power_summary.awk
	@awk -v build=$* -v limit=$(POWER_LIMIT) -f syn/power_summary.awk \
	  $(@D)/traffic.log $(@D)/idle.log $(@D)/dual.log \
	  $(@D)/traffic.txt $(@D)/idle.txt $(@D)/dual.txt > $@

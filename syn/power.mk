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

# The gate-level testbench serves make gate_test. Its flags are those of the
# top-level testbench without coverage. Module inlining is off,
# because its decision step counts the instances of a cell once per instance,
# which on the 177,000 cells of the small netlist ran for over 20 minutes
# without finishing. The netlist is mostly flat, so its C++ is split into many
# files and compiled without optimization. Yosys writes some output buses as
# copies of their own bits, which Verilator takes for a combinational loop
# (UNOPTFLAT). The DFG optimization is off, as in the RTL build.
POWER_JOBS    ?= 2
POWER_VERILATOR_FLAGS := --cc --exe --main --timing --assert -j $(POWER_JOBS) \
  -fno-dfg -fno-inline $(POWER_VERILATOR_EXTRA) \
  --output-split 20000 --output-split-cfuncs 2000 \
  --x-assign unique --x-initial unique -Irtl --top-module opk_tb_top \
  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-SYNCASYNCNET \
  --trace --trace-underscore -Wno-PINNOTFOUND -Wno-UNOPTFLAT
POWER_VERILATOR_EXTRA ?=
POWER_CXX_MAKEFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
  OBJCACHE=$(shell command -v ccache 2>/dev/null)

.PHONY: power power_table
.PRECIOUS: $(POWER_DIR)/%/opk_tb_top $(POWER_DIR)/%/rtl/opk_tb_top $(POWER_DIR)/%.vcd \
            $(POWER_DIR)/%_activity.tsv $(POWER_DIR)/%.txt

power: $(foreach build,$(POWER_BUILDS),$(POWER_DIR)/$(build)/summary.txt)
	@cat $^
	@! grep -q '^RESULT .* FAIL' $^

# Flop table of section 10 of the implementation notes, per build
power_table: $(foreach build,$(POWER_BUILDS),$(POWER_DIR)/$(build)/flops.rst)
	@cat $^

$(POWER_DIR)/%/flops.rst: $(POWER_DIR)/%/traffic.txt $(POWER_DIR)/%/idle.txt syn/power_table.py
	@$(PYTHON) syn/power_table.py --dir $(@D) --build $* > $@

# ----------------------------------------------------------------------------
# Gate-level testbench
# ----------------------------------------------------------------------------

# Cell models from the Liberty views, except the clock gate
$(POWER_DIR)/cells.v: $(SYNTH_LIBS)
	@mkdir -p $(@D)
	@$(YOSYS) -q -p "$(foreach lib,$(SYNTH_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  write_verilog -noattr $@"

# The register tests reach into flops of the configuration registers, the
# shadow mcycle word and the IACK lane, whose names the netlist does not keep.
# The gate-level copy of the testbench reads zero there and drops the upsets.
# Only fault_free runs on it, which uses none of these tests. The copy fails
# if the number of rewritten references changes.
POWER_TB_DIR    := $(POWER_DIR)/tb
POWER_TB_REWRITE := \
  -e 's/dut\.u_control\.u_cfg_regs\.\(parity_q\|ctrl_q\)\[index\] <= !dut\.u_control\.u_cfg_regs\.\(parity_q\|ctrl_q\)\[index\];/begin end/' \
  -e 's/dut\.u_control\.u_cfg_regs\.parity_error_q/1'"'"'b0/g' \
  -e 's/word = dut\.u_control\.u_shadow_state\.u_csr\.g_word\[8\]\.g_on\.u_word\.slot_q\[slot\];/word = '"'"'0;/' \
  -e 's/dut\.u_control\.u_shadow_state\.u_csr\.g_word\[8\]\.g_on\.u_word\.slot_q\[slot\] <= word;/;/' \
  -e 's/force dut\.u_vote_path\.u_bus_voter\.u_iack_lane\.capture_test_ok_q = 1'"'"'b0;/;/' \
  -e 's/release dut\.u_vote_path\.u_bus_voter\.u_iack_lane\.capture_test_ok_q;/;/'

$(POWER_TB_DIR)/opk_tb_top.sv: $(TOP_TB_FILES) $(TOP_TB_INCLUDES) $(TOP_TB_REGS_HEADER)
	@rm -rf $(@D) && mkdir -p $(@D)
	@cp dv/tb/*.sv dv/tb/*.svh $(@D)
	@count=$$(grep -c -E 'dut\.(u_control\.u_cfg_regs\.(parity|ctrl)|u_control\.u_shadow_state\.u_csr|u_vote_path\.u_bus_voter\.u_iack_lane)' \
	  $(@D)/opk_tb_regtests.svh); \
	  test "$$count" -eq 13 || { echo "gate-level testbench: $$count lines to rewrite, 13 expected"; exit 1; }
	@sed -i $(POWER_TB_REWRITE) $(@D)/opk_tb_regtests.svh
	@! grep -n -E 'dut\.(u_control\.u_cfg_regs\.(parity|ctrl)|u_control\.u_shadow_state\.u_csr|u_vote_path\.u_bus_voter\.u_iack_lane)' \
	  $(@D)/opk_tb_regtests.svh || { echo "gate-level testbench: references left"; exit 1; }

# The netlist takes the place of the RTL, so only the packages are read from
# the file list. The netlist has no Build parameter, so the override in the
# testbench is waived.
$(POWER_DIR)/%/opk_tb_top: $(SYNTH_DIR)/%/netlist.v $(POWER_DIR)/cells.v syn/power_cells.v \
                           syn/power.vlt $(POWER_TB_DIR)/opk_tb_top.sv
	@mkdir -p $(@D)
	@echo "gate-level testbench $*"
	@grep -e '^+' -e '_pkg\.sv$$' rtl/opk_$*.f > $(@D)/packages.f
	@start=$$(date +%s); \
	$(VERILATOR) $(POWER_VERILATOR_FLAGS) -I$(POWER_TB_DIR) $(if $(filter small,$*),-DOPK_TB_SMALL) \
	  syn/power.vlt -f $(@D)/packages.f \
	  $< $(POWER_DIR)/cells.v syn/power_cells.v $(TOP_TB_FILES:dv/tb/%=$(POWER_TB_DIR)/%) \
	  --Mdir $(@D)/obj -o ../opk_tb_top > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	middle=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(@D)/obj -f Vopk_tb_top.mk -j $(POWER_JOBS) \
	  $(POWER_CXX_MAKEFLAGS) ../opk_tb_top >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "build time verilator $$((middle - start)) s, C++ $$(( $$(date +%s) - middle )) s" \
	  | tee $(@D)/build_time.txt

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

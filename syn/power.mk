# ============================================================================
# power.mk  Gate-level activity and OpenSTA power of both builds
# ============================================================================

POWER_BUILDS  ?= large small
POWER_CYCLES  ?= 1000
POWER_LIMIT   ?= 10
POWER_WINDOWS := traffic idle dual
POWER_RUN_traffic := +test=full_rate +seed=1
POWER_RUN_idle    := +test=full_rate +seed=1
POWER_RUN_dual    := +test=dual_entry +seed=1

POWER_DIR     := $(BUILD)/power
POWER_SEEDS   := +verilator+rand+reset+2 +verilator+seed+1
POWER_NICE    ?= nice -n 10
POWER_PERIOD  := $(shell sed -n 's/^set clock_period *\([0-9]*\).*/\1/p' $(SYNTH_SDC))

.PHONY: power power_table
.PRECIOUS: $(POWER_DIR)/%.txt

power: $(foreach build,$(POWER_BUILDS),$(POWER_DIR)/$(build)/summary.txt)
	@cat $^
	@! grep -q '^RESULT .* FAIL' $^

# Flop table per build
power_table: $(foreach build,$(POWER_BUILDS),$(POWER_DIR)/$(build)/flops.rst)
	@cat $^

$(POWER_DIR)/%/flops.rst: $(POWER_DIR)/%/traffic.txt $(POWER_DIR)/%/idle.txt syn/power_table.py
	@$(PYTHON) syn/power_table.py --dir $(@D) --build $* > $@

# ----------------------------------------------------------------------------
# Port records
# ----------------------------------------------------------------------------

# The top-level testbench of make test records the ports up to the end of the
# window and stops there, so the window is the last POWER_CYCLES cycles of the
# record. The traffic window opens at cycle 1,000, the idle and dual windows
# after the end-of-test checks, so the idle and dual runs go through their
# whole test and every check of the testbench must pass. The testbench writes
# no RTL dump, as it is built without the VCD writer.
define power_record_rule
$(POWER_DIR)/$(1)/$(2)_ports.txt: $(BUILD)/top_$(1)/opk_tb_top
	@mkdir -p $$(@D)
	@echo "power record $(1) $(2)"
	@rm -f $$@ $$(@D)/$(2)_rtl.log
	@start=$$$$(date +%s); \
	  (cd $$(@D) && $(POWER_NICE) $$(abspath $$<) $(POWER_RUN_$(2)) $(POWER_SEEDS) \
	    +port_dump=$(2)_ports.txt.tmp +power_vcd=$(2)_rtl.vcd +power_window=$(2) \
	    +power_cycles=$(POWER_CYCLES) > $(2)_rtl.log.tmp 2>&1); \
	  rc=$$$$?; echo "RUNTIME rtl exit $$$$rc $$$$(( $$$$(date +%s) - start )) s" >> $$(@D)/$(2)_rtl.log.tmp
	@mv $$(@D)/$(2)_rtl.log.tmp $$(@D)/$(2)_rtl.log
	@grep -q '^RUNTIME rtl exit 0 ' $$(@D)/$(2)_rtl.log || { tail -20 $$(@D)/$(2)_rtl.log; exit 1; }
	@grep -q '^POWER window=$(2) cycles=$(POWER_CYCLES) ' $$(@D)/$(2)_rtl.log \
	  || { tail -20 $$(@D)/$(2)_rtl.log; echo "no $(2) window in $(2)_rtl.log"; exit 1; }
	@mv $$@.tmp $$@
endef

$(foreach build,large small,$(foreach window,$(POWER_WINDOWS),\
  $(eval $(call power_record_rule,$(build),$(window)))))

# ----------------------------------------------------------------------------
# Gate-level replay
# ----------------------------------------------------------------------------

# The record is replayed on the netlist with the checks of make gate_test, at
# the clock period of the SDC, and the replay dumps every cell pin of the
# netlist in the window. A replay with a mismatch gives no figure.
GATE_DIR      ?= $(BUILD)/gate
POWER_CELLS   := $(GATE_DIR)/cells_random.v syn/power_cells.v

define power_replay_rule
.PRECIOUS: $(POWER_DIR)/$(1)/%_replay_tb.sv $(POWER_DIR)/$(1)/%_replay.log

$(POWER_DIR)/$(1)/%_replay_tb.sv: $(POWER_DIR)/$(1)/%_ports.txt $(SYNTH_DIR)/$(1)/netlist.v \
                                  dv/gate/replay_tb.py dv/gate/xcheck_tb.py $(SYNTH_SDC)
	@test -n "$(POWER_PERIOD)" || { echo "no clock period in $(SYNTH_SDC)"; exit 1; }
	@$(PYTHON) dv/gate/replay_tb.py --netlist $(SYNTH_DIR)/$(1)/netlist.v --dump $$< \
	  --vectors $$(@D)/$$*_vectors.txt --name $(1)_$$* --period $(POWER_PERIOD) \
	  --vcd $$(@D)/$$*.vcd --window $(POWER_CYCLES) --out $$@.tmp > /dev/null
	@mv $$@.tmp $$@

$(POWER_DIR)/$(1)/%_replay.log: $(POWER_DIR)/$(1)/%_replay_tb.sv $(SYNTH_DIR)/$(1)/netlist.v $(POWER_CELLS)
	@echo "power replay $(1) $$*"
	@rm -f $$(@D)/$$*.vcd
	@start=$$$$(date +%s); \
	  $$(IVERILOG) -g2012 -DOPK_GATE_RANDOM_INIT -o $$(@D)/$$*_replay.vvp -s opk_gate_replay_tb $$< \
	    $(SYNTH_DIR)/$(1)/netlist.v $(POWER_CELLS) > $$(@D)/$$*_replay_build.log 2>&1 \
	    || { tail -20 $$(@D)/$$*_replay_build.log; exit 1; }; \
	  middle=$$$$(date +%s); \
	  $(POWER_NICE) $$(VVP) -n $$(@D)/$$*_replay.vvp > $$@.tmp 2>&1; \
	  rc=$$$$?; echo "RUNTIME replay exit $$$$rc, build $$$$((middle - start)) s, run $$$$(( $$$$(date +%s) - middle )) s" >> $$@.tmp
	@rm -f $$(@D)/$$*_replay.vvp
	@mv $$@.tmp $$@
	@grep -q '^RESULT gate_replay_.* PASS' $$@ && grep -q '^RUNTIME replay exit 0,' $$@ \
	  && grep -q '^MEASURE gate_window_' $$@ \
	  || { grep -E '^(MISMATCH|BAD|RESULT|RUNTIME) ' $$@; echo "replay of $(1) $$* failed"; exit 1; }
endef

$(foreach build,large small,$(eval $(call power_replay_rule,$(build))))

# ----------------------------------------------------------------------------
# Power
# ----------------------------------------------------------------------------

# The clock period of the dump is checked against the SDC by OpenSTA, whose
# warning 1452 then fails the window.
$(POWER_DIR)/%.txt: $(POWER_DIR)/%_replay.log syn/power.tcl $(SYNTH_SDC)
	@echo "power $(*D) $(*F)"
	@POWER_OUT=$(@D) POWER_WINDOW=$(*F) POWER_NETLIST=$(SYNTH_DIR)/$(*D)/netlist.v \
	  POWER_VCD=$(POWER_DIR)/$*.vcd POWER_SCOPE=opk_gate_replay_tb/dut \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_MACRO_LIB=$(SYNTH_MACRO) SYNTH_CELL_LIBS="$(SYNTH_LIBS)" \
	  $(POWER_NICE) $(STA) -no_splash -exit syn/power.tcl > $(@D)/$(*F)_sta.log 2>&1 \
	  || { tail -20 $(@D)/$(*F)_sta.log; exit 1; }
	@! grep -E '^Warning (1450|1451|1452|1453)' $(@D)/$(*F)_sta.log
	@grep -E '^(origin|gates|group|unit|window|clocked|flops) ' $(@D)/$(*F)_sta.log > $@
	@grep -q '^window ' $@

# Idle against traffic, dynamic power (internal and switching) of the design
$(POWER_DIR)/%/summary.txt: $(POWER_DIR)/%/traffic.txt $(POWER_DIR)/%/idle.txt \
                            $(POWER_DIR)/%/dual.txt syn/power_summary.awk
	@awk -v build=$* -v limit=$(POWER_LIMIT) -f syn/power_summary.awk \
	  $(@D)/traffic_rtl.log $(@D)/idle_rtl.log $(@D)/dual_rtl.log \
	  $(@D)/traffic_replay.log $(@D)/idle_replay.log $(@D)/dual_replay.log \
	  $(@D)/traffic.txt $(@D)/idle.txt $(@D)/dual.txt > $@

# ============================================================================
# synth.mk  ASAP7 synthesis and static timing of both builds
# ============================================================================

BUILD         ?= build
YOSYS         ?= yosys
STA           ?= sta
PYTHON        ?= python3
SYNTH_BUILDS  ?= large small
SYNTH_PERIOD  ?= 2500

SYNTH_DIR     := $(BUILD)/synth
ASAP7_NLDM    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACRO   := $(ASAP7_NLDM)/fakeregfile_128x64.lib
SYNTH_SDC     := syn/opk_tmr.sdc
SYNTH_RTL     := $(wildcard rtl/*.sv rtl/*.svh)

# Slow corner, RVT
SYNTH_CELLS   := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
                 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 \
                 SEQ_RVT_SS_nldm_220123
SYNTH_LIBS    := $(foreach cell,$(SYNTH_CELLS),$(SYNTH_DIR)/lib/asap7sc7p5t_$(cell).lib)

.PHONY: synth synth_paths
.PRECIOUS: $(SYNTH_DIR)/%/netlist.v $(SYNTH_DIR)/%/sta.txt

synth: $(foreach build,$(SYNTH_BUILDS),$(SYNTH_DIR)/$(build)/summary.txt)
	@cat $^
	@! grep -q '^RESULT .* FAIL' $^

# abc reads plain Liberty only
$(SYNTH_DIR)/lib/%.lib:
	@mkdir -p $(@D)
	@if [ -f $(ASAP7_NLDM)/$*.lib.gz ]; then \
	  gunzip -c $(ASAP7_NLDM)/$*.lib.gz > $@; \
	else \
	  cp $(ASAP7_NLDM)/$*.lib $@; \
	fi

# abc hangs on a TMPDIR longer than about 40 characters when TERM is unset,
# so its files go to a short relative folder in the build folder
SYNTH_TMP := $(SYNTH_DIR)/tmp

$(SYNTH_DIR)/%/netlist.v: rtl/opk_%.f syn/synth.tcl $(SYNTH_LIBS) $(SYNTH_RTL)
	@mkdir -p $(@D) $(SYNTH_TMP)
	@echo "synth $*"
	@TMPDIR=$(SYNTH_TMP) $(YOSYS) -q -l $(@D)/synth.log -c syn/synth.tcl -- \
	  $< $(@D) $(SYNTH_PERIOD) $(SYNTH_MACRO) $(SYNTH_LIBS)

$(SYNTH_DIR)/%/sta.txt: $(SYNTH_DIR)/%/netlist.v syn/sta.tcl $(SYNTH_SDC)
	@echo "sta $*"
	@SYNTH_OUT=$(@D) SYNTH_SDC=$(SYNTH_SDC) SYNTH_MACRO_LIB=$(SYNTH_MACRO) \
	  SYNTH_CELL_LIBS="$(SYNTH_LIBS)" \
	  $(STA) -no_splash -exit syn/sta.tcl > $(@D)/sta.log 2>&1
	@grep -E '^(setup|hold|recovery|removal)_|^path ' $(@D)/sta.log > $@

$(SYNTH_DIR)/%/summary.txt: $(SYNTH_DIR)/%/sta.txt syn/flop_table.py
	@$(PYTHON) syn/flop_table.py --build $* --dir $(@D) > $@

# Path groups of the rollback unit, on the netlists of make synth
synth_paths: $(foreach build,$(SYNTH_BUILDS),$(SYNTH_DIR)/$(build)/rollback_paths.txt)
	@for file in $^; do echo "== $$file"; cat $$file; done

$(SYNTH_DIR)/%/rollback_paths.txt: $(SYNTH_DIR)/%/netlist.v syn/rollback_paths.tcl $(SYNTH_SDC)
	@echo "paths $*"
	@SYNTH_OUT=$(@D) SYNTH_SDC=$(SYNTH_SDC) SYNTH_MACRO_LIB=$(SYNTH_MACRO) \
	  SYNTH_CELL_LIBS="$(SYNTH_LIBS)" \
	  $(STA) -no_splash -exit syn/rollback_paths.tcl > $(@D)/rollback_paths.log 2>&1
	@grep '^path ' $(@D)/rollback_paths.log > $@
	@test $$(wc -l < $@) -eq 10

# Clock gates per unit and how many of them take the free-running clock,
# counted after the clockgate step of synthesis without flattening. The
# flop counts are taken before abc, so they can differ slightly from those
# of make synth.
.PHONY: gate_count

GATE_COUNT_SEQ := $(SYNTH_DIR)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

gate_count: $(foreach build,$(SYNTH_BUILDS),$(SYNTH_DIR)/$(build)/gate_count.txt)
	@cat $^

$(SYNTH_DIR)/%/gate_count.txt: rtl/opk_%.f syn/gate_count.tcl syn/gate_count.py $(GATE_COUNT_SEQ) \
                               $(SYNTH_RTL)
	@mkdir -p $(@D) $(SYNTH_TMP)
	@echo "gate count $*"
	@TMPDIR=$(SYNTH_TMP) $(YOSYS) -q -l $(@D)/gate_count.log -c syn/gate_count.tcl -- \
	  $< $(@D)/gate_count.json $(GATE_COUNT_SEQ) $(SYNTH_MACRO)
	@$(PYTHON) syn/gate_count.py $(@D)/gate_count.json --build $* > $@.tmp
	@mv $@.tmp $@

# ============================================================================
# pnr.mk  OpenROAD flow layout of the units, one at a time
# ============================================================================

OPENROAD_FLOW ?= $(FLOW_HOME)
PNR_BUILD     ?= small
PNR_CORES     ?= 2
PNR_UNITS     ?= u_mode_pwr u_resync u_cfg_regs u_err_sig u_fault_class u_wb_voter \
                 u_input_dist u_shadow_state u_retire_align u_rollback \
                 u_rollback.u_read_merge u_rollback.u_store_hold u_bus_voter \
                 u_bus_voter.u_aw_lane u_bus_voter.u_w_lane u_bus_voter.u_ar_lane \
                 u_bus_voter.u_iack_lane

PNR_DIR       := $(BUILD)/pnr/$(PNR_BUILD)
PNR_SOURCES   := rtl/opk_$(PNR_BUILD).f $(wildcard rtl/*.sv rtl/*.svh) \
                 syn/pnr/config.mk syn/pnr/unit.tcl syn/pnr/opk_unit.sdc \
                 $(wildcard syn/pnr/*.sv)

# Units elaborated inside a layout harness at a reduced size
PNR_HARNESS_u_retire_align = opk_pnr_retire_align

PNR_TOP = $(or $(PNR_HARNESS_$*),opk_tmr_top)

# The flow runs with its own make, which must not see the options of this one
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
  -C $(OPENROAD_FLOW) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR)/$*) PNR_REPO=$(CURDIR) PNR_BUILD=$(PNR_BUILD) \
  PNR_UNIT=$* PNR_TOP=$(PNR_TOP) NUM_CORES=$(PNR_CORES)
PNR_LOGS = $(abspath $(PNR_DIR)/$*)/logs/asap7/$(PNR_BUILD)_$(patsubst u_%,%,$*)/base
PNR_REPORTS = $(abspath $(PNR_DIR)/$*)/reports/asap7/$(PNR_BUILD)_$(patsubst u_%,%,$*)/base
PNR_RESULTS = $(abspath $(PNR_DIR)/$*)/results/asap7/$(PNR_BUILD)_$(patsubst u_%,%,$*)/base

.PHONY: pnr
.PRECIOUS: $(PNR_DIR)/%/cells.txt $(PNR_DIR)/%/flow.done $(PNR_DIR)/%/summary.txt

pnr: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/summary.txt)
	@cat $^
	@! grep -q '^RESULT .* FAIL' $^

# ----------------------------------------------------------------------------
# Flow
# ----------------------------------------------------------------------------

# Synthesis to the final report, without the GDS merge. The synthesis of the
# size check below is reused, and its time is included.
$(PNR_DIR)/%/flow.done: $(PNR_DIR)/%/cells.txt
	@echo "pnr $(PNR_BUILD) $*"
	@synth=$$(sed -n 's/.* synthesis \([0-9]*\) s$$/\1/p' $<); start=$$(date +%s); \
	$(PNR_FLOW) $(PNR_LOGS)/6_report.log $(PNR_RESULTS)/6_final.sdc > $(@D)/flow.log 2>&1 \
	  || { tail -30 $(@D)/flow.log; exit 1; }; \
	echo "runtime $$(( $$(date +%s) - start + synth ))" > $@

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

$(PNR_DIR)/%/summary.txt: $(PNR_DIR)/%/flow.done syn/pnr/summary.tcl syn/pnr/result.awk
	@$(PNR_FLOW) $(PNR_RESULTS)/6_final.sdc run RUN_SCRIPT=$(abspath syn/pnr/summary.tcl) RUN_LOG_NAME_STEM=summary \
	  > $(@D)/summary.log 2>&1 || { grep -v WARNING $(@D)/summary.log | tail -10; exit 1; }
	@test -f $(PNR_REPORTS)/5_route_drc.rpt || { echo "no DRC report for $*"; exit 1; }
	@{ cat $(@D)/flow.done; \
	   grep -E '^(cells|area|core_area|utilization|unrouted|setup_|hold_)' $(@D)/summary.log; \
	   echo "drc $$(grep -c 'violation type' $(PNR_REPORTS)/5_route_drc.rpt)"; \
	} | awk -v unit=$* -v build=$(PNR_BUILD) -f syn/pnr/result.awk > $@.tmp
	@mv $@.tmp $@

# ----------------------------------------------------------------------------
# Size after synthesis
# ----------------------------------------------------------------------------

# The flow's synthesis step alone, and the longest chain of cells of its
# netlist from Yosys ltp. A unit above the cell limit fails.
PNR_CELL_LIMIT ?= 40000
PNR_DEPTH_LIBS  = $(foreach cell,$(SYNTH_CELLS),$(wildcard $(ASAP7_NLDM)/asap7sc7p5t_$(cell).lib*)) \
                  $(SYNTH_MACRO)

.PHONY: pnr_synth

pnr_synth: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/cells.txt)
	@cat $^
	@! grep -q '^RESULT .* FAIL' $^

# The flow's own make does not track the hook, the configuration or the SDC,
# so the output of an earlier run is removed first.
$(PNR_DIR)/%/cells.txt: $(PNR_SOURCES) syn/pnr/cells.awk syn/pnr/depth.tcl
	@rm -rf $(addprefix $(@D)/,logs objects reports results)
	@mkdir -p $(@D)
	@echo "pnr synth $(PNR_BUILD) $*"
	@start=$$(date +%s); \
	$(PNR_FLOW) synth > $(@D)/synth.log 2>&1 || { tail -30 $(@D)/synth.log; exit 1; }; \
	runtime=$$(( $$(date +%s) - start )); \
	PNR_DEPTH_LIBS="$(PNR_DEPTH_LIBS)" PNR_DEPTH_NETLIST=$(PNR_RESULTS)/1_2_yosys.v \
	  PNR_DEPTH_TOP=$(PNR_TOP) $(YOSYS) -q -c syn/pnr/depth.tcl > $(@D)/depth.log 2>&1 \
	  || { tail -10 $(@D)/depth.log; exit 1; }; \
	awk -v unit=$* -v build=$(PNR_BUILD) -v limit=$(PNR_CELL_LIMIT) -v runtime=$$runtime \
	  -v depth="$$(sed -n 's/^depth //p' $(@D)/depth.log)" -f syn/pnr/cells.awk \
	  $(PNR_REPORTS)/synth_stat.txt > $@.tmp
	@mv $@.tmp $@

# ----------------------------------------------------------------------------
# Netlist checks
# ----------------------------------------------------------------------------

IVERILOG      ?= iverilog
VVP           ?= vvp
GATE_BUILDS   ?= large small
GATE_TEST     ?= +test=fault_free +seed=1
GATE_DIR      := $(BUILD)/gate

.PHONY: gate_xcheck gate_test
.PRECIOUS: $(GATE_DIR)/%/xcheck.log $(GATE_DIR)/%/test.log

# Icarus run of the synthesized top from an unknown reset, with the cell
# models of make power
gate_xcheck: $(foreach build,$(GATE_BUILDS),$(GATE_DIR)/$(build)/xcheck.log)
	@for log in $^; do echo "== $$log"; grep -E '^(X|MEASURE|RESULT) ' $$log; done
	@for log in $^; do grep -q '^RESULT gate_reset_x_.* PASS' $$log || exit 1; done

$(GATE_DIR)/%/xcheck.log: $(SYNTH_DIR)/%/netlist.v $(POWER_DIR)/cells.v syn/power_cells.v \
                          dv/gate/xcheck_tb.py
	@mkdir -p $(@D)
	@echo "gate xcheck $*"
	@$(PYTHON) dv/gate/xcheck_tb.py --netlist $< --name $* > $(@D)/xcheck_tb.sv
	@$(IVERILOG) -g2012 -o $(@D)/xcheck.vvp -s opk_gate_xcheck_tb $(@D)/xcheck_tb.sv $< \
	  $(POWER_DIR)/cells.v syn/power_cells.v > $(@D)/xcheck_build.log 2>&1 \
	  || { tail -20 $(@D)/xcheck_build.log; exit 1; }
	@$(VVP) -n $(@D)/xcheck.vvp > $@.tmp 2>&1 || { tail -20 $@.tmp; exit 1; }
	@mv $@.tmp $@

# One top-level test per build on the gate-level testbench of make power,
# without an activity dump. A run without a RESULT line, with a failing check
# or with a nonzero exit status fails.
gate_test: $(foreach build,$(GATE_BUILDS),$(GATE_DIR)/$(build)/test.log)
	@for log in $^; do echo "== $$log"; grep -E '^(RESULT|MEASURE|RUNTIME) ' $$log; done
	@for log in $^; do \
	  grep -q '^RESULT ' $$log || { echo "no result in $$log"; exit 1; }; \
	  ! grep -q '^RESULT .* FAIL' $$log || exit 1; \
	  grep -q '^RUNTIME exit 0 ' $$log || { echo "nonzero exit in $$log"; exit 1; }; \
	done

$(GATE_DIR)/%/test.log: $(POWER_DIR)/%/opk_tb_top
	@mkdir -p $(@D)
	@echo "gate test $* $(GATE_TEST)"
	@start=$$(date +%s); \
	  (cd $(@D) && $(abspath $<) $(GATE_TEST) $(POWER_SEEDS) > test.log.tmp 2>&1); \
	  rc=$$?; echo "RUNTIME exit $$rc $$(( $$(date +%s) - start )) s" >> $(@D)/test.log.tmp
	@mv $(@D)/test.log.tmp $@

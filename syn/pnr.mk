# ============================================================================
# pnr.mk  OpenROAD flow layout, one unit at a time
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

# The DRC count is the router's own summary in its log, because the report
# lists the violations without a total. The reader checks the report against
# that count.
$(PNR_DIR)/%/summary.txt: $(PNR_DIR)/%/flow.done syn/pnr/summary.tcl syn/pnr/result.awk
	@$(PNR_FLOW) $(PNR_RESULTS)/6_final.sdc run RUN_SCRIPT=$(abspath syn/pnr/summary.tcl) RUN_LOG_NAME_STEM=summary \
	  > $(@D)/summary.log 2>&1 || { grep -v WARNING $(@D)/summary.log | tail -10; exit 1; }
	@test -f $(PNR_REPORTS)/5_route_drc.rpt || { echo "no DRC report for $*"; exit 1; }
	@test -f $(PNR_LOGS)/5_2_route.log || { echo "no detailed-route log for $*"; exit 1; }
	@{ cat $(@D)/flow.done; \
	   grep -E '^(cells|area|core_area|utilization|unrouted|setup_|hold_)' $(@D)/summary.log; \
	} | awk -v unit=$* -v build=$(PNR_BUILD) -v route_log=$(PNR_LOGS)/5_2_route.log \
	  -v drc_report=$(PNR_REPORTS)/5_route_drc.rpt -f syn/pnr/result.awk \
	  - $(PNR_LOGS)/5_2_route.log $(PNR_REPORTS)/5_route_drc.rpt > $@.tmp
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
GATE_DIR      ?= $(BUILD)/gate

GATE_CELLS    := $(GATE_DIR)/cells.v syn/power_cells.v

.PHONY: gate_xcheck gate_test
.PRECIOUS: $(GATE_DIR)/%/xcheck.log $(GATE_DIR)/%/ports.txt $(GATE_DIR)/%/replay_tb.sv \
           $(GATE_DIR)/%/test.log

# Cell models from the Liberty views, except the clock gate and the register
# file macro of syn/power_cells.v
$(GATE_DIR)/cells.v: $(SYNTH_LIBS)
	@mkdir -p $(@D)
	@$(YOSYS) -q -p "$(foreach lib,$(SYNTH_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  write_verilog -noattr $@"

# Icarus run of the synthesized top from an unknown reset
gate_xcheck: $(foreach build,$(GATE_BUILDS),$(GATE_DIR)/$(build)/xcheck.log)
	@for log in $^; do echo "== $$log"; grep -E '^(X|MEASURE|RESULT) ' $$log; done
	@for log in $^; do grep -q '^RESULT gate_reset_x_.* PASS' $$log || exit 1; done

$(GATE_DIR)/%/xcheck.log: $(SYNTH_DIR)/%/netlist.v $(GATE_CELLS) dv/gate/xcheck_tb.py
	@mkdir -p $(@D)
	@echo "gate xcheck $*"
	@$(PYTHON) dv/gate/xcheck_tb.py --netlist $< --name $* > $(@D)/xcheck_tb.sv
	@$(IVERILOG) -g2012 -o $(@D)/xcheck.vvp -s opk_gate_xcheck_tb $(@D)/xcheck_tb.sv $< \
	  $(GATE_CELLS) > $(@D)/xcheck_build.log 2>&1 \
	  || { tail -20 $(@D)/xcheck_build.log; exit 1; }
	@$(VVP) -n $(@D)/xcheck.vvp > $@.tmp 2>&1 || { tail -20 $@.tmp; exit 1; }
	@mv $@.tmp $@

# The top-level test runs on the RTL with a record of every DUT port, and the
# netlist is replayed from that record under Icarus. The RTL run must pass
# every check of the testbench. Cycles in reset at their rising edge are
# driven but not compared. In every other cycle each control output is
# compared, and each payload output while its valid is high, so that the
# unreset payload flops do not count. An unknown bit is a mismatch. GATE_TEST
# must reach the DUT through its ports only, because the upsets that the
# register tests deposit on internal flops are not in the record.
GATE_SEEDS    := +verilator+rand+reset+2 +verilator+seed+1

gate_test: $(foreach build,$(GATE_BUILDS),$(GATE_DIR)/$(build)/test.log)
	@for log in $^; do echo "== $$log"; grep -E '^(rtl RESULT|MISMATCH|BAD|MEASURE|RESULT|RUNTIME) ' $$log; done
	@for log in $^; do \
	  grep -q '^RESULT gate_replay_.* PASS' $$log && grep -q '^RUNTIME replay exit 0,' $$log || exit 1; \
	done

$(GATE_DIR)/%/ports.txt: $(BUILD)/top_%/opk_tb_top
	@mkdir -p $(@D)
	@echo "gate test rtl $* $(GATE_TEST)"
	@rm -f $@ $(@D)/rtl.log
	@start=$$(date +%s); \
	  (cd $(@D) && $(abspath $<) $(GATE_TEST) $(GATE_SEEDS) +port_dump=ports.txt.tmp \
	    > rtl.log.tmp 2>&1); \
	  rc=$$?; echo "RUNTIME rtl exit $$rc $$(( $$(date +%s) - start )) s" >> $(@D)/rtl.log.tmp
	@mv $(@D)/rtl.log.tmp $(@D)/rtl.log
	@grep -q '^RUNTIME rtl exit 0 ' $(@D)/rtl.log || { tail -20 $(@D)/rtl.log; exit 1; }
	@grep -q '^RESULT .* PASS' $(@D)/rtl.log || { echo "no passing result in $(@D)/rtl.log"; exit 1; }
	@! grep '^RESULT .* FAIL' $(@D)/rtl.log
	@mv $@.tmp $@

$(GATE_DIR)/%/replay_tb.sv: $(GATE_DIR)/%/ports.txt $(SYNTH_DIR)/%/netlist.v \
                            dv/gate/replay_tb.py dv/gate/xcheck_tb.py
	@$(PYTHON) dv/gate/replay_tb.py --netlist $(SYNTH_DIR)/$*/netlist.v --dump $< \
	  --vectors $(@D)/vectors.txt --name $* --out $@.tmp
	@mv $@.tmp $@

# The flops and macro words of the replay start at random values, as those of
# the RTL run do. From unknown values the cell models let an unwritten word of
# the shadow-state RAM through the SEC-DED decoder into a clock-gate enable,
# where the RTL masks it with the read valid. Starting from unknown values is
# the check of gate_xcheck.
$(GATE_DIR)/cells_random.v: $(GATE_DIR)/cells.v
	@awk '{ print } /^  reg IQN?;$$/ { sub(/;$$/, ""); print "  initial " $$2 " = $$urandom;" }' $< > $@.tmp
	@grep -q 'initial IQN = $$urandom;' $@.tmp || { echo "no flop state in $<"; exit 1; }
	@mv $@.tmp $@

GATE_REPLAY_CELLS := $(GATE_DIR)/cells_random.v syn/power_cells.v

$(GATE_DIR)/%/test.log: $(GATE_DIR)/%/replay_tb.sv $(SYNTH_DIR)/%/netlist.v $(GATE_REPLAY_CELLS)
	@echo "gate test replay $*"
	@start=$$(date +%s); \
	  $(IVERILOG) -g2012 -DOPK_GATE_RANDOM_INIT -o $(@D)/replay.vvp -s opk_gate_replay_tb $< \
	    $(SYNTH_DIR)/$*/netlist.v $(GATE_REPLAY_CELLS) > $(@D)/replay_build.log 2>&1 \
	    || { tail -20 $(@D)/replay_build.log; exit 1; }; \
	  middle=$$(date +%s); \
	  $(VVP) -n $(@D)/replay.vvp > $@.tmp 2>&1; \
	  rc=$$?; echo "RUNTIME replay exit $$rc, build $$((middle - start)) s, run $$(( $$(date +%s) - middle )) s" >> $@.tmp
	@grep -E '^(INFO|RESULT|RUNTIME) ' $(@D)/rtl.log | sed 's/^/rtl /' >> $@.tmp
	@mv $@.tmp $@

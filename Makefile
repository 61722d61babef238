# ============================================================================
# Makefile  Lint, test, elaboration and sign-off targets
# ============================================================================

BUILD        ?= build
RTL_DIR      ?= rtl
BUILDS       := large small
TOP          := opk_tmr_top
VERILATOR    ?= verilator
SLANG        ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS        ?= yosys
PYTHON       ?= python3
JOBS         ?= 4

# Compiler cache shared by make test and the mutant copies. The unit
# testbenches use it without their precompiled header, which the cache cannot
# reuse, so that a mutant copy recompiles only the files that change.
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
UNIT_CXX_CACHE := OBJCACHE=$(shell command -v ccache 2>/dev/null) VK_PCH_I_FAST= VK_PCH_I_SLOW=

# Line and cover-property counters of the unit testbenches, whose runs add
# their data files to COVERAGE_DATA
UNIT_COVERAGE := --coverage-line --coverage-user dv/coverage/coverage.vlt
COVERAGE_DATA :=

UNIT_TESTS   :=
TOP_TESTS    :=
FORMAL_TARGETS :=

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/formal/*/formal.mk
-include dv/model/model.mk
-include dv/mutants/mutants.mk
-include syn/synth.mk
-include syn/power.mk
-include syn/pnr.mk

.PHONY: all ci ci_formal ci_checks lint lint_verilator lint_slang lint_format format test coverage elab $(BUILDS:%=elab_%) formal mutants synth \
        clean $(UNIT_TESTS) $(TOP_TESTS) $(FORMAL_TARGETS)

all: ci

# The formal proofs need nothing from make test, so they start at once on two
# job slots of their own, the safety proof of the store-hold buffer first. All
# other stages run beside them at a lower priority, so that each proof keeps a
# whole core. The safety proof is the longest single job of the run and fails
# at its sby time limit. Lint and elab run beside make test, whose top-level
# testbench build leaves cores idle while its largest files compile. Mutants
# run after the tests, because the copies start from the objects that make
# test built, and the coverage check runs beside them. A failing stage fails
# the run, and the proofs run to their end whatever the other stages do.
CI_NICE := nice -n 10

ci:
	@$(MAKE) --no-print-directory -k -j 2 ci_formal ci_checks

ci_formal:
	@$(MAKE) --no-print-directory -k -j 2 formal

ci_checks:
	@$(CI_NICE) $(MAKE) --no-print-directory -j 3 lint elab test
	@$(CI_NICE) $(MAKE) --no-print-directory -k -j 2 coverage mutants

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

# slang runs with -Wextra. Casts that one build needs are useless in the
# other, so useless-cast is off. -Wconversion is not run, because its
# sign-conversion findings are integer loop indices used as widths.
lint:
	@$(MAKE) --no-print-directory -j 2 lint_verilator lint_slang lint_format

lint_verilator:
	@for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/opk_$$b.f \
	    --top-module $(TOP) || exit 1; \
	done

# Every RTL file must equal the output of the formatter with the flags of
# rtl/lint/verible.flags, which make format writes back.
FORMAT_FILES := $(wildcard rtl/*.sv rtl/*.svh)

lint_format:
	@echo "lint format"
	@mkdir -p $(BUILD); bad=""; for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=rtl/lint/verible.flags $$f > $(BUILD)/format.tmp 2>&1 \
	    || { cat $(BUILD)/format.tmp; bad="$$bad $$f"; continue; }; \
	  cmp -s $(BUILD)/format.tmp $$f || bad="$$bad $$f"; \
	done; rm -f $(BUILD)/format.tmp; \
	[ -z "$$bad" ] || { echo "not formatted:$$bad"; exit 1; }

format:
	@$(VERIBLE_FORMAT) --flagfile=rtl/lint/verible.flags --inplace $(FORMAT_FILES)

lint_slang:
	@for b in $(BUILDS); do \
	  echo "lint slang $$b"; \
	  $(SLANG) -f rtl/opk_$$b.f --top $(TOP) -Wextra -Wno-useless-cast -Werror \
	    || exit 1; \
	done

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# Top-level tests first, as they take longest
test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/*.log $(BUILD)/logs/*.rc $(COVERAGE_DATA)
	@echo $(TOP_TESTS) $(UNIT_TESTS) | tr ' ' '\n' | \
	  xargs -P $(JOBS) -I{} sh -c '$(MAKE) --no-print-directory {} > $(BUILD)/logs/{}.log 2>&1; \
	    echo $$? > $(BUILD)/logs/{}.rc; echo "ran {}"'
	@grep -h -E '^(RESULT|MEASURE) ' $(BUILD)/logs/*.log || true
	@$(PYTHON) dv/summary.py --known dv/known_issues.txt $(wildcard dv/tb/known_issues.txt) \
	  --logs $(BUILD)/logs $(UNIT_TESTS) $(TOP_TESTS)

# ----------------------------------------------------------------------------
# Code coverage
# ----------------------------------------------------------------------------

# The binaries of make test carry the line and cover-property counters, and
# each run writes its own data file, so this target only merges and checks.
coverage:
	@$(PYTHON) dv/coverage/coverage.py --build $(BUILD) --exclusions dv/coverage/exclusions.tsv \
	  --cover-points dv/coverage/cover_points.txt --known dv/coverage/known_misses.txt \
	  --plan doc/test_plan.rst \
	  --unit-data $(COVERAGE_DATA)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------

elab:
	@$(MAKE) --no-print-directory -j $(words $(BUILDS)) $(BUILDS:%=elab_%)

$(BUILDS:%=elab_%): elab_%:
	@mkdir -p $(BUILD)/elab
	@echo "elab $*"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- rtl/opk_$*.f $(TOP)

# ----------------------------------------------------------------------------
# Formal, mutants, protocol models
# ----------------------------------------------------------------------------

# Every proof of dv/formal, two solver jobs at a time when run with -j 2
formal: $(FORMAL_TARGETS)

mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
	  --build $(BUILD)/mutants --jobs $(JOBS) --times $(BUILD)/mutant_times.tsv

clean:
	rm -rf $(BUILD)

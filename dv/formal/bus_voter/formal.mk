# ============================================================================
# formal.mk  Single-fault masking proof of the bus voter
# ============================================================================

FORMAL_BUS_VOTER_BUILD := $(BUILD)/formal_bus_voter
SBY ?= sby

FORMAL_TARGETS += formal_bus_voter

# Bounded proof from reset (bus_voter.sby). Only a PASS status counts; an
# undecided or failed run stops the target.
formal_bus_voter:
	@mkdir -p $(FORMAL_BUS_VOTER_BUILD)
	@$(SBY) -f -d $(FORMAL_BUS_VOTER_BUILD)/bmc dv/formal/bus_voter/bus_voter.sby bmc \
	  > $(FORMAL_BUS_VOTER_BUILD)/bmc.log 2>&1 || true
	@grep -q '^PASS' $(FORMAL_BUS_VOTER_BUILD)/bmc/status 2>/dev/null || \
	  (tail -5 $(FORMAL_BUS_VOTER_BUILD)/bmc.log; echo "formal_bus_voter: proof not passed"; exit 1)
	@echo "RESULT formal_bus_voter PASS $$(grep -o 'Elapsed clock time.*' $(FORMAL_BUS_VOTER_BUILD)/bmc.log | tail -1)"

# ============================================================================
# formal.mk  Single-fault masking proof of the bus voter
# ============================================================================

FORMAL_BUS_VOTER_BUILD := $(BUILD)/formal_bus_voter
FORMAL_BUS_VOTER_TASKS := iack aw_w ar aw cover_iack cover_aw_w mask cover_mask
SBY ?= sby

FORMAL_TARGETS += $(FORMAL_BUS_VOTER_TASKS:%=formal_bus_voter_%)

.PHONY: formal_bus_voter

# Bounded proofs from reset, one task per lane group (bus_voter.sby): depth 12
# on AW and AR, 13 on the acknowledge and 10 on AW with W. The mask task moves
# the vote mask on all four lanes to depth 16. The cover tasks must reach every
# cover point within the depth of their proof. Only a PASS status counts.
formal_bus_voter: $(FORMAL_BUS_VOTER_TASKS:%=formal_bus_voter_%)

$(FORMAL_BUS_VOTER_TASKS:%=formal_bus_voter_%): formal_bus_voter_%:
	@mkdir -p $(FORMAL_BUS_VOTER_BUILD)
	@$(SBY) -f -d $(FORMAL_BUS_VOTER_BUILD)/$* dv/formal/bus_voter/bus_voter.sby $* \
	  > $(FORMAL_BUS_VOTER_BUILD)/$*.log 2>&1 || true
	@grep -q '^PASS' $(FORMAL_BUS_VOTER_BUILD)/$*/status 2>/dev/null || \
	  (tail -5 $(FORMAL_BUS_VOTER_BUILD)/$*.log; echo "formal_bus_voter_$*: proof not passed"; exit 1)
	@echo "RESULT formal_bus_voter_$* PASS $$(grep -o 'Elapsed process time.*' $(FORMAL_BUS_VOTER_BUILD)/$*.log | tail -1)"

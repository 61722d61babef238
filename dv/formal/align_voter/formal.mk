# ============================================================================
# formal.mk  Single-fault masking proof of the retire aligner and voter
# ============================================================================

FORMAL_ALIGN_VOTER_BUILD := $(BUILD)/formal_align_voter
SBY ?= sby

FORMAL_TARGETS += formal_align_voter

# Bounded proof, depth 12 cycles from reset (align_voter.sby). Only a PASS
# status counts; an undecided or failed run stops the target.
formal_align_voter:
	@mkdir -p $(FORMAL_ALIGN_VOTER_BUILD)
	$(SBY) -f -d $(FORMAL_ALIGN_VOTER_BUILD)/bmc dv/formal/align_voter/align_voter.sby bmc
	@grep -q '^PASS' $(FORMAL_ALIGN_VOTER_BUILD)/bmc/status || \
	  (echo "formal_align_voter: proof not passed"; exit 1)
	@echo "RESULT formal_align_voter PASS"

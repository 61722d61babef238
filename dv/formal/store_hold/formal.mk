# ============================================================================
# formal.mk  Drain, free and response-order proofs of the store-hold buffer
# ============================================================================

FORMAL_STORE_HOLD_BUILD := $(BUILD)/formal_store_hold
SBY ?= sby

# The safety proof takes longest, so it goes first in the list and a run of
# two jobs at a time ends sooner
FORMAL_TARGETS := formal_store_hold_safety $(FORMAL_TARGETS) formal_store_hold_progress \
                  formal_store_hold_cover

# Full proofs (abc pdr): safety on 4 entries for release, order, free and
# early responses, progress on 2 entries for the drain step bound under a
# master that answers in bounded time. The cover task must reach every cover
# point within 12 cycles. Only a PASS status counts.
formal_store_hold_safety formal_store_hold_progress formal_store_hold_cover: formal_store_hold_%:
	@mkdir -p $(FORMAL_STORE_HOLD_BUILD)
	@$(SBY) -f -d $(FORMAL_STORE_HOLD_BUILD)/$* dv/formal/store_hold/store_hold.sby $* \
	  > $(FORMAL_STORE_HOLD_BUILD)/$*.log 2>&1 || true
	@grep -q '^PASS' $(FORMAL_STORE_HOLD_BUILD)/$*/status 2>/dev/null || \
	  (tail -5 $(FORMAL_STORE_HOLD_BUILD)/$*.log; echo "formal_store_hold_$*: proof not passed"; exit 1)
	@echo "RESULT formal_store_hold_$* PASS $$(grep -o 'Elapsed clock time.*' $(FORMAL_STORE_HOLD_BUILD)/$*.log | tail -1)"

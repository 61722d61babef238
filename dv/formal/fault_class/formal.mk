# ============================================================================
# formal.mk  Absent-lane counters of the classifier, small build
# ============================================================================

FORMAL_FAULT_CLASS_BUILD := $(BUILD)/formal_fault_class
SBY ?= sby

FORMAL_TARGETS += formal_fault_class

# Full proof by k-induction. The equivalence proof of mutant M21 on the small
# build relies on it.
formal_fault_class:
	@mkdir -p $(FORMAL_FAULT_CLASS_BUILD)
	@$(SBY) -f -d $(FORMAL_FAULT_CLASS_BUILD)/prove dv/formal/fault_class/fault_class.sby prove \
	  > $(FORMAL_FAULT_CLASS_BUILD)/prove.log 2>&1 || true
	@grep -q '^PASS' $(FORMAL_FAULT_CLASS_BUILD)/prove/status 2>/dev/null || \
	  (tail -5 $(FORMAL_FAULT_CLASS_BUILD)/prove.log; echo "formal_fault_class: proof not passed"; exit 1)
	@echo "RESULT formal_fault_class PASS $$(grep -o 'Elapsed clock time.*' $(FORMAL_FAULT_CLASS_BUILD)/prove.log | tail -1)"

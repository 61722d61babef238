# ============================================================================
# formal.mk  Snapshot and merge proofs of the read merge
# ============================================================================

FORMAL_READ_MERGE_BUILD := $(BUILD)/formal_read_merge
SBY ?= sby

FORMAL_TARGETS += formal_read_merge_pin formal_read_merge_merge formal_read_merge_cover

# pin is a full proof (abc pdr) that every entry under the snapshot of a read
# in flight is pinned. merge is a bounded proof, depth 6 cycles from reset,
# that every beat is merged only from the snapshot of its own read. The cover
# task must reach every cover point within 6 cycles.
formal_read_merge_pin formal_read_merge_merge formal_read_merge_cover: formal_read_merge_%:
	@mkdir -p $(FORMAL_READ_MERGE_BUILD)
	@$(SBY) -f -d $(FORMAL_READ_MERGE_BUILD)/$* dv/formal/read_merge/read_merge.sby $* \
	  > $(FORMAL_READ_MERGE_BUILD)/$*.log 2>&1 || true
	@grep -q '^PASS' $(FORMAL_READ_MERGE_BUILD)/$*/status 2>/dev/null || \
	  (tail -5 $(FORMAL_READ_MERGE_BUILD)/$*.log; echo "formal_read_merge_$*: proof not passed"; exit 1)
	@echo "RESULT formal_read_merge_$* PASS $$(grep -o 'Elapsed clock time.*' $(FORMAL_READ_MERGE_BUILD)/$*.log | tail -1)"

# ============================================================================
# formal.mk  Snapshot and merge proofs of the read merge
# ============================================================================

FORMAL_READ_MERGE_BUILD := $(BUILD)/formal_read_merge
SBY ?= sby

FORMAL_READ_MERGE_TASKS := pin merge cover beat_pin beat_merge beat_cover

FORMAL_TARGETS += $(FORMAL_READ_MERGE_TASKS:%=formal_read_merge_%)

# The harness has two configurations. By default a 64-bit bus (8 beats a line)
# and 2 slots take the merge branch with one fill engine per slot. The beat_
# tasks define BEAT_ENGINES, a 128-bit bus (4 beats) and 4 slots, which take
# the branch with one engine per beat position. pin is a full proof (abc pdr)
# that every entry under the snapshot of a read in flight is pinned and that
# the merge is idle with no read in flight. merge is a bounded proof, depth 6
# cycles from reset, that every beat is merged only from the snapshot of its
# own read. The cover tasks must reach every cover point within 6 cycles.
$(FORMAL_READ_MERGE_TASKS:%=formal_read_merge_%): formal_read_merge_%:
	@mkdir -p $(FORMAL_READ_MERGE_BUILD)
	@$(SBY) -f -d $(FORMAL_READ_MERGE_BUILD)/$* dv/formal/read_merge/read_merge.sby $* \
	  > $(FORMAL_READ_MERGE_BUILD)/$*.log 2>&1 || true
	@grep -q '^PASS' $(FORMAL_READ_MERGE_BUILD)/$*/status 2>/dev/null || \
	  (tail -5 $(FORMAL_READ_MERGE_BUILD)/$*.log; echo "formal_read_merge_$*: proof not passed"; exit 1)
	@echo "RESULT formal_read_merge_$* PASS $$(grep -o 'Elapsed clock time.*' $(FORMAL_READ_MERGE_BUILD)/$*.log | tail -1)"

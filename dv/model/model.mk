# ============================================================================
# model.mk  Build and run the rumur protocol models
# ============================================================================

BUILD          ?= build
MODEL_SRC_DIR  := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_OUT_DIR  := $(BUILD)/model
MODEL_NAMES    := opk_mode_protocol opk_store_hold
MODEL_RUMUR    := rumur --threads 1 --pack-state off --deadlock-detection stuck
MODEL_CC_FLAGS := -O2 -mcx16
MODEL_TIMEOUT  := 300

# A verifier that reports an error, is stopped by the time limit or
# prints no result fails the target.
.PHONY: model
model:
	@mkdir -p $(MODEL_OUT_DIR)
	@set -e; for name in $(MODEL_NAMES); do \
	  echo "model $$name"; \
	  $(MODEL_RUMUR) --quiet --output $(MODEL_OUT_DIR)/$$name.c $(MODEL_SRC_DIR)/$$name.m; \
	  $(CC) $(MODEL_CC_FLAGS) -o $(MODEL_OUT_DIR)/$$name $(MODEL_OUT_DIR)/$$name.c -lpthread; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_OUT_DIR)/$$name > $(MODEL_OUT_DIR)/$$name.log 2>&1 || status=$$?; \
	  grep -A4 "^State Space Explored" $(MODEL_OUT_DIR)/$$name.log || true; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_OUT_DIR)/$$name.log; then \
	    echo "model $$name FAILED (exit $$status), see $(MODEL_OUT_DIR)/$$name.log"; \
	    exit 1; \
	  fi; \
	done

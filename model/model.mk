# Protocol models

BUILD_DIR ?= build

MODEL_SOURCE_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_DIR := $(BUILD_DIR)/model
MODEL_NAMES := epoch_protocol slice_pipeline
MODEL_LOGS := $(addprefix $(MODEL_DIR)/,$(addsuffix .log,$(MODEL_NAMES)))
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model
model: $(MODEL_LOGS)

$(MODEL_DIR):
	mkdir -p $@

# Generate the verifiers
$(MODEL_LOGS:.log=.c): $(MODEL_DIR)/%.c: $(MODEL_SOURCE_DIR)/%.m | $(MODEL_DIR)
	@echo "Generating the $* verifier"
	rumur --quiet --deadlock-detection stuck --output $@ $<

# Compile the verifiers
$(MODEL_LOGS:.log=): $(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# Run each model and fail on any error, violated invariant or liveness
$(MODEL_LOGS): $(MODEL_DIR)/%.log: $(MODEL_DIR)/%
	@echo "Checking $*"
	@start=$$(date +%s); \
	$(abspath $<) > $@.run 2>&1; status=$$?; \
	grep -A4 "^Status" $@.run | grep -v "^$$"; \
	grep "states," $@.run; \
	echo "$* took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $@.run; then \
	  grep -B2 -A12 "error trace for\|violated" $@.run | head -40; \
	  echo "FAIL: $*"; exit 1; \
	fi; \
	mv $@.run $@; \
	echo "PASS: $*"

BUILD_DIR ?= $(CURDIR)/../build/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
RUMUR_FLAGS := --deadlock-detection stuck --threads 1 --colour off
TIME_LIMIT ?= 300

# Checker output and the exit status both have to agree before a run counts.
define run_checker
	@echo "== $(1)"
	@status=0; timeout $(TIME_LIMIT) $(BUILD_DIR)/$(1) > $(BUILD_DIR)/$(1).log 2>&1 || status=$$?; \
	grep -E "states, [0-9]+ rules fired" $(BUILD_DIR)/$(1).log || true; \
	if [ $$status -eq 124 ]; then echo "$(1): did not finish within $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ]; then sed -n '/error trace/,+3p' $(BUILD_DIR)/$(1).log; \
	  echo "$(1): checker failed (exit $$status), log in $(BUILD_DIR)/$(1).log"; exit 1; fi; \
	grep -q "No error found" $(BUILD_DIR)/$(1).log || { echo "$(1): no verdict in the log"; exit 1; }; \
	echo "$(1): no error found"
endef

# The rejected rule must still produce its counterexample.
define run_counterexample
	@echo "== $(1), expecting: $(2)"
	@status=0; timeout $(TIME_LIMIT) $(BUILD_DIR)/$(1) > $(BUILD_DIR)/$(1).log 2>&1 || status=$$?; \
	grep -E "states, [0-9]+ rules fired" $(BUILD_DIR)/$(1).log || true; \
	if [ $$status -eq 124 ]; then echo "$(1): did not finish within $(TIME_LIMIT) s"; exit 1; fi; \
	grep -q "$(2)" $(BUILD_DIR)/$(1).log || { echo "$(1): expected error not reported"; exit 1; }; \
	echo "$(1): counterexample reproduced, trace in $(BUILD_DIR)/$(1).log"
endef

.SECONDARY:

.PHONY: all check counterexamples ring pipeline ring_no_tail_return ring_level_hold \
	ring_park_no_fence pipeline_retry_zero clean

all: check counterexamples

check: ring pipeline

counterexamples: ring_no_tail_return ring_level_hold ring_park_no_fence pipeline_retry_zero

ring: $(BUILD_DIR)/ring
	$(call run_checker,ring)

pipeline: $(BUILD_DIR)/pipeline
	$(call run_checker,pipeline)

ring_no_tail_return: $(BUILD_DIR)/ring_no_tail_return
	$(call run_counterexample,ring_no_tail_return,capture strobe precedes a scan load)

ring_level_hold: $(BUILD_DIR)/ring_level_hold
	$(call run_counterexample,ring_level_hold,scan load shifted before the capture ahead of it)

ring_park_no_fence: $(BUILD_DIR)/ring_park_no_fence
	$(call run_counterexample,ring_park_no_fence,root command runs before an injected ring command is answered)

pipeline_retry_zero: $(BUILD_DIR)/pipeline_retry_zero
	$(call run_counterexample,pipeline_retry_zero,duplicated or out of order)

# VARIANTS WITH THE REJECTED RULE

$(BUILD_DIR)/ring_no_tail_return.m: ring.m | $(BUILD_DIR)
	sed 's/^\(  SCAN_TAIL_RETURN *: *\)true;/\1false;/' $< > $@
	grep -q '^  SCAN_TAIL_RETURN *: *false;' $@

$(BUILD_DIR)/ring_level_hold.m: ring.m | $(BUILD_DIR)
	sed 's/^\(  CAPTURE_TAG *: *\)true;/\1false;/' $< > $@
	grep -q '^  CAPTURE_TAG *: *false;' $@

$(BUILD_DIR)/ring_park_no_fence.m: ring.m | $(BUILD_DIR)
	sed 's/^\(  PARK_REFENCE *: *\)true;/\1false;/' $< > $@
	grep -q '^  PARK_REFENCE *: *false;' $@

$(BUILD_DIR)/pipeline_retry_zero.m: pipeline.m | $(BUILD_DIR)
	sed 's/^\(  RETRY_KEEPS_ACK *: *\)true;/\1false;/' $< > $@
	grep -q '^  RETRY_KEEPS_ACK *: *false;' $@

# BUILD

$(BUILD_DIR)/%.c: %.m | $(BUILD_DIR)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD_DIR)/%.c: $(BUILD_DIR)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD_DIR)/%: $(BUILD_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(BUILD_DIR):
	mkdir -p $@

# Only the models' own outputs, because the build folder may be shared.
clean:
	rm -f $(addprefix $(BUILD_DIR)/,ring ring.c ring.log pipeline pipeline.c pipeline.log) \
	  $(addprefix $(BUILD_DIR)/,$(addsuffix .m,ring_no_tail_return ring_level_hold ring_park_no_fence pipeline_retry_zero)) \
	  $(addprefix $(BUILD_DIR)/,ring_no_tail_return ring_no_tail_return.c ring_no_tail_return.log) \
	  $(addprefix $(BUILD_DIR)/,ring_level_hold ring_level_hold.c ring_level_hold.log) \
	  $(addprefix $(BUILD_DIR)/,ring_park_no_fence ring_park_no_fence.c ring_park_no_fence.log) \
	  $(addprefix $(BUILD_DIR)/,pipeline_retry_zero pipeline_retry_zero.c pipeline_retry_zero.log)

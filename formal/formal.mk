# PROOFS
# CI proofs run in parallel and together stay within the CI budget. Long proofs need more time than
# that and run only through formal-long, longest first. Each proof writes a result line, and a proof
# that fails, reaches its time limit or ends undecided fails the target.
SBY ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS ?= 4

FORMAL_PROOFS := \
	fifo:fifo \
	fifo:fail_fifo \
	async_fifo:bounded \
	async_fifo:clear \
	fail_slot:check \
	fail_slot:bounded \
	fail_slot:reach \
	framer:check \
	framer:reach \
	framer:crc \
	merge:check \
	merge:reach \
	power_sched:budget \
	power_sched:grants \
	power_sched:wait \
	power_sched:reach \
	ring_router:credits \
	ring_router:order \
	ring_router:full \
	ring_router:reach \
	ring_router:path \
	ring_router:path_reach \
	ring_router:path_small_reach \
	ring_router:tails \
	ring_router:stalls \
	ring_router:stalls_reach \
	ring_router:progress \
	ring_router:progress_reach \
	ecc:code \
	tap_epoch:check \
	tap_epoch:reach

FORMAL_LONG_PROOFS := \
	ring_router:tails_deep \
	async_fifo:order \
	async_fifo:clear_deep \
	async_fifo:clear_reach \
	merge:deep \
	ring_router:path_small \
	async_fifo:reach \
	ring_router:path_deep \
	framer:deep

formal_targets = $(addprefix formal-,$(subst :,.,$(1)))
FORMAL_TARGETS := $(call formal_targets,$(FORMAL_PROOFS))
FORMAL_LONG_TARGETS := $(call formal_targets,$(FORMAL_LONG_PROOFS))

.PHONY: formal formal-long $(FORMAL_TARGETS) $(FORMAL_LONG_TARGETS)

# Summary of one list of proofs from their result lines; a missing line counts as a failure
define formal_summary
	@failed=0; \
	for proof in $(subst :,.,$(1)); do \
	  result=$(FORMAL_BUILD)/$$(echo $$proof | tr . _).result; \
	  if [ -f $$result ]; then cat $$result; else echo "$$proof FAIL no result"; fi; \
	  grep -qs ' pass ' $$result || failed=$$((failed + 1)); \
	done; \
	echo "formal: $$failed of $(words $(1)) proofs failed or undecided"; \
	cat $(FORMAL_BUILD)/*.result 2>/dev/null | \
	  awk '{ wall += $$3; processor += $$6 } END { printf "formal: %d s wall, %d s processor in all\n", wall, processor }'; \
	test $$failed -eq 0
endef

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_TARGETS)
	$(call formal_summary,$(FORMAL_PROOFS))

formal-long:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_LONG_TARGETS)
	$(call formal_summary,$(FORMAL_LONG_PROOFS))

# Yosys's abc can hang on a long TMPDIR, so the proofs run with a short one. The processor time is
# that of the proof's own processes, from the shell's times. A solver killed at the time limit is
# then no longer a child of the proof, so its time can be missing from a proof that timed out.
$(FORMAL_TARGETS) $(FORMAL_LONG_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@name=$(subst .,_,$*); start=$$(date +%s); \
	if TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$$name formal/$(firstword $(subst ., ,$*)).sby \
	    $(word 2,$(subst ., ,$*)) > $(FORMAL_BUILD)/$$name.log 2>&1; then \
	  status=pass; else status=FAIL; fi; \
	seconds=$$(( $$(date +%s) - start )); \
	times > $(FORMAL_BUILD)/$$name.times; \
	processor=$$(awk 'NR == 2 { total = 0; for (field = 1; field <= 2; field++) { \
	  split($$field, part, "m"); total += part[1] * 60 + part[2] }; printf "%.0f", total }' \
	  $(FORMAL_BUILD)/$$name.times); \
	detail=$$(grep -h -o -E 'DONE \([A-Z]+, rc=[0-9]+\)' $(FORMAL_BUILD)/$$name.log | tail -1); \
	echo "$* $$status $$seconds s wall $$processor s processor $$detail" | tee $(FORMAL_BUILD)/$$name.result; \
	test $$status = pass

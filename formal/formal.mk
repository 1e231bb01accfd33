# PROOFS
# Each entry is a proof file and task. sby exits non-zero on a failed, undecided or timed-out
# proof, and every proof is run before the target reports.
SBY ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_PROOFS := \
	power_sched:budget \
	power_sched:grants \
	power_sched:wait \
	fifo:fifo \
	fifo:fail_fifo \
	async_fifo:order \
	async_fifo:bounded \
	async_fifo:reach

FORMAL_TARGETS := $(addprefix formal-,$(subst :,.,$(FORMAL_PROOFS)))

.PHONY: formal $(FORMAL_TARGETS)

formal:
	@failed=0; \
	for target in $(FORMAL_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target || failed=$$((failed + 1)); \
	done; \
	echo "formal: $$failed of $(words $(FORMAL_TARGETS)) proofs failed or undecided"; \
	test $$failed -eq 0

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	$(SBY) -f -d $(FORMAL_BUILD)/$(subst .,_,$*) formal/$(firstword $(subst ., ,$*)).sby $(word 2,$(subst ., ,$*))

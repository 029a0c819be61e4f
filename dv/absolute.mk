# Absolute-mode acceptance: 16 sub-ADCs with 2^24-word records, one simulation per sub-ADC on the
# same plant, then the residual INL and the floating-point model over all of them through
# dv/scripts/absolute_levels.py. Hours in simulation, so it stays out of the test list, where
# abs_acceptance runs 2 sub-ADCs at 2^20 words.
ABSOLUTE_LANES ?= 16
ABSOLUTE_RECORD_LOG2 ?= 24
ABSOLUTE_SEED ?= 1
ABSOLUTE_BUILD := $(DV_BUILD)/absolute
ABSOLUTE_DUMPS := $(foreach lane,$(shell seq 0 $$(($(ABSOLUTE_LANES) - 1))),$(ABSOLUTE_BUILD)/lane$(lane)/levels.txt)

absolute-acceptance: FORCE
	rm -rf $(ABSOLUTE_BUILD)
	$(MAKE) --no-print-directory -k -j$(JOBS) $(ABSOLUTE_DUMPS)
	$(PYTHON) dv/scripts/absolute_levels.py $(ABSOLUTE_DUMPS)

$(ABSOLUTE_BUILD)/lane%/levels.txt:
	$(call sim_run,$(@D),$(DV_FILE_LISTS),$(CHECKER_FILES) $(DV_CPP),ost_tb,$(ABSOLUTE_SEED),+test=abs_acceptance +seed=$(ABSOLUTE_SEED) +first_lane=$* +lanes=1 +record_log2=$(ABSOLUTE_RECORD_LOG2) +dump=$@)
	@grep -q "^PASS test=abs_acceptance" $(@D)/sim.log || { tail -n 20 $(@D)/sim.log; exit 1; }

.PHONY: absolute-acceptance

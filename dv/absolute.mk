# Absolute-mode acceptance: 16 sub-ADCs, 2^24-word records, then the residual INL and the
# floating-point model through dv/scripts/absolute_levels.py, which the test runs itself. Hours
# in simulation, so it stays out of the test list, where abs_acceptance runs 2 sub-ADCs at 2^20.
ABSOLUTE_LANES ?= 16
ABSOLUTE_RECORD_LOG2 ?= 24
ABSOLUTE_SEED ?= 1

absolute-acceptance: FORCE
	$(call sim_run,$(DV_BUILD)/absolute,$(DV_FILE_LISTS),$(CHECKER_FILES) $(DV_CPP),ost_tb,$(ABSOLUTE_SEED),+test=abs_acceptance +seed=$(ABSOLUTE_SEED) +lanes=$(ABSOLUTE_LANES) +record_log2=$(ABSOLUTE_RECORD_LOG2) +dump=$(DV_BUILD)/absolute/levels.txt)
	@grep -q "^PASS test=abs_acceptance" $(DV_BUILD)/absolute/sim.log
	@grep -h "lanes: worst\|absolute levels" $(DV_BUILD)/absolute/sim.log

.PHONY: absolute-acceptance

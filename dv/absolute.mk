# Absolute-mode acceptance: 16 sub-ADCs with 2^24-word records, one simulation per sub-ADC on the
# same plant, then the residual INL and the floating-point model over all of them through
# dv/scripts/absolute_levels.py. Hours in simulation, so it stays out of the test list, where
# abs_acceptance runs 2 sub-ADCs at 2^20 words. The gated run (abs_gated) switches the sine in
# only in cal_ack windows of 2,000 to 6,000 cycles with user signal between them.
ABSOLUTE_LANES ?= 16
ABSOLUTE_RECORD_LOG2 ?= 24
ABSOLUTE_SEED ?= 1
# another calibration sine, in multiples of the golden ratio (drawn from the seed when empty)
ABSOLUTE_GOLDEN_MULTIPLE ?=
ABSOLUTE_LANE_NUMBERS := $(shell seq 0 $$(($(ABSOLUTE_LANES) - 1)))
ABSOLUTE_BUILD := $(DV_BUILD)/absolute
ABSOLUTE_DUMPS := $(foreach lane,$(ABSOLUTE_LANE_NUMBERS),$(ABSOLUTE_BUILD)/lane$(lane)/levels.txt)
ABSOLUTE_GATED_BUILD := $(DV_BUILD)/absolute-gated
ABSOLUTE_GATED_DUMPS := $(foreach lane,$(ABSOLUTE_LANE_NUMBERS),$(ABSOLUTE_GATED_BUILD)/lane$(lane)/levels.txt)

absolute-acceptance: FORCE
	rm -rf $(ABSOLUTE_BUILD)
	@simulated=0; $(MAKE) --no-print-directory -k -j$(JOBS) $(ABSOLUTE_DUMPS) || simulated=$$?; \
	  $(PYTHON) dv/scripts/absolute_levels.py $(ABSOLUTE_DUMPS) && exit $$simulated

absolute-acceptance-gated: FORCE
	rm -rf $(ABSOLUTE_GATED_BUILD)
	@simulated=0; $(MAKE) --no-print-directory -k -j$(JOBS) $(ABSOLUTE_GATED_DUMPS) || simulated=$$?; \
	  $(PYTHON) dv/scripts/absolute_levels.py $(ABSOLUTE_GATED_DUMPS) && exit $$simulated

# One simulation a sub-ADC: build folder, test. A sub-ADC that misses a limit fails its own
# simulation but still leaves its dump, so the figures over all of them are printed either way.
define absolute_lane_rule
$(1)/lane%/levels.txt:
	$$(call sim_run,$$(@D),$$(DV_FILE_LISTS),$$(CHECKER_FILES) $$(DV_CPP),ost_tb,$$(ABSOLUTE_SEED),+test=$(2) +seed=$$(ABSOLUTE_SEED) +first_lane=$$* +lanes=1 +record_log2=$$(ABSOLUTE_RECORD_LOG2) $$(if $$(ABSOLUTE_GOLDEN_MULTIPLE),+golden_multiple=$$(ABSOLUTE_GOLDEN_MULTIPLE)) +dump=$$@)
	@grep -q "^PASS test=$(2)" $$(@D)/sim.log || { tail -n 20 $$(@D)/sim.log; exit 1; }
endef

$(eval $(call absolute_lane_rule,$(ABSOLUTE_BUILD),abs_acceptance))
$(eval $(call absolute_lane_rule,$(ABSOLUTE_GATED_BUILD),abs_gated))

.PHONY: absolute-acceptance absolute-acceptance-gated

# formal proofs of the skew calibrator at the small size, each an sby task named group:task
ifndef FORMAL_SKEW_DIR

# The runs are made by a second make, which reads this fragment again whether or not the
# top-level Makefile includes it.
FORMAL_SKEW_MAKEFILES := $(firstword $(MAKEFILE_LIST)) $(lastword $(MAKEFILE_LIST))
FORMAL_SKEW_DIR := dv/skew/formal
FORMAL_SKEW_BUILD := $(BUILD)/formal-skew
FORMAL_SKEW_TIMEOUT ?= 900
FORMAL_SKEW_KNOWN_FAILURES := $(FORMAL_SKEW_DIR)/known_failures.txt
FORMAL_SKEW_PROOFS := acc:sens commit:switch commit:complete commit:timeout block:overlap \
  block:latency stats:words stats:bounds acc:lag acc:sum acc:parity acc:clip regs:apb
FORMAL_SKEW_RUNS := $(subst :,-,$(FORMAL_SKEW_PROOFS))

.PHONY: formal-skew

formal-skew:
	@rm -rf $(FORMAL_SKEW_BUILD)
	@mkdir -p $(FORMAL_SKEW_BUILD)
	@$(MAKE) --no-print-directory $(addprefix -f ,$(FORMAL_SKEW_MAKEFILES)) -k -j$(JOBS) \
	  $(foreach run,$(FORMAL_SKEW_RUNS),$(FORMAL_SKEW_BUILD)/$(run).result) || true
	@scripts/formal_summary $(FORMAL_SKEW_BUILD) $(FORMAL_SKEW_KNOWN_FAILURES) $(FORMAL_SKEW_RUNS) | \
	  tee $(FORMAL_SKEW_BUILD)/summary.txt

# Only a PASS from sby passes, so a failure, an undecided proof, an error and a time-out fail.
$(FORMAL_SKEW_BUILD)/%.result: FORCE
	@run=$*; group=$${run%-*}; task=$${run##*-}; \
	start=$$(date +%s); \
	( cd $(FORMAL_SKEW_DIR) && TMPDIR=/tmp timeout $(FORMAL_SKEW_TIMEOUT) sby -f \
	    -d $(abspath $(FORMAL_SKEW_BUILD))/$* ost_skew_$$group.sby $$task ) > $(FORMAL_SKEW_BUILD)/$*.log 2>&1 \
	    && code=0 || code=$$?; \
	status=$$(awk '{print $$1; exit}' $(FORMAL_SKEW_BUILD)/$*/status 2>/dev/null || true); \
	[ $$code -ne 124 ] || status=TIMEOUT; \
	[ -n "$$status" ] || status=ERROR; \
	echo "$$status $$group:$$task $$(( $$(date +%s) - start ))s" > $@

endif

# formal proofs at the small size, each an sby task named unit:task, then the skew calibrator's
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
# the scheduler's progress task takes up to 10 minutes on a loaded machine
FORMAL_TIMEOUT ?= 1800
FORMAL_KNOWN_FAILURES := $(FORMAL_DIR)/known_failures.txt
# longest first, so that the short proofs fill the other job slots beside the progress proof
FORMAL_PROOFS := seq:progress hist_sum:sum feed:clear_read hist:wait feed:cover seq:handshake \
  feed:guard hist:cover path:cover path:lookup seq:order seq:commands seq:cover path:commit \
  seq:cover_commands hist:count path:reads path:spare path:waits feed:taps path:select
FORMAL_RUNS := $(subst :,-,$(FORMAL_PROOFS))

.PHONY: formal

formal:
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach run,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(run).result) || true
	@status=0; \
	scripts/formal_summary $(FORMAL_BUILD) $(FORMAL_KNOWN_FAILURES) $(FORMAL_RUNS) | \
	  tee $(FORMAL_BUILD)/summary.txt || status=1; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -f dv/skew/formal/formal.mk \
	  formal-skew || status=1; \
	exit $$status

# A proof passes only when sby reports PASS, so a failure, an undecided proof, an error and a
# time-out all fail. abc can hang under a long TMPDIR, which is why /tmp is set.
$(FORMAL_BUILD)/%.result: FORCE
	@run=$*; unit=$${run%-*}; task=$${run##*-}; \
	start=$$(date +%s); \
	( cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_BUILD))/$* \
	    ost_$$unit.sby $$task ) > $(FORMAL_BUILD)/$*.log 2>&1 && code=0 || code=$$?; \
	status=$$(awk '{print $$1; exit}' $(FORMAL_BUILD)/$*/status 2>/dev/null || true); \
	[ $$code -ne 124 ] || status=TIMEOUT; \
	[ -n "$$status" ] || status=ERROR; \
	echo "$$status $$unit:$$task $$(( $$(date +%s) - start ))s" > $@

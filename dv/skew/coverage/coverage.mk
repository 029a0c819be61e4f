# Line and branch coverage of the skew calibrator's RTL in Verilator, from its top-level testbench
# and unit benches, with the cover points of its test plan. Included by the Makefile after the INL
# engine's coverage, whose coverage target runs this one too.

SKEW_COV_BUILD := $(BUILD)/coverage-skew
SKEW_COV_KNOWN_FAILURES := dv/skew/coverage/known_failures.txt
SKEW_COV_COVERS := $(wildcard dv/skew/coverage/cover/ost_skew_*_cover.sv)

# Every production-size run of the test list, none of them shortened. Runs that set parameters
# (SLOTS=4 HALF_TAPS=2) are left out, because coverage builds the production size only.
# convergence.noise is left out too, because it needs its 2^24 words to meet the spur limit (about
# half an hour under coverage) and runs the same RTL as convergence on another input. The longest
# that remain (bandwidth_mismatch, the narrowband holds, convergence and commits_200) take two to
# five minutes each.
SKEW_COV_SKIP := convergence.noise
SKEW_COV_LISTED := $(filter-out $(SKEW_COV_SKIP),$(foreach run,$(SKEW_DV_RUNS),\
  $(if $(filter-out +%,$(subst $(SKEW_DV_COMMA), ,$(word 3,$(subst :, ,$(run))))),,$(word 1,$(subst :, ,$(run))))))
$(foreach run,$(SKEW_DV_RUNS),$(eval SKEW_COV_SEED_$(word 1,$(subst :, ,$(run))) := $(word 2,$(subst :, ,$(run)))))
$(foreach run,$(SKEW_DV_RUNS),$(eval SKEW_COV_PLUSARGS_$(word 1,$(subst :, ,$(run))) := \
  $(filter +%,$(subst $(SKEW_DV_COMMA), ,$(word 3,$(subst :, ,$(run)))))))
SKEW_COV_UNITS := $(SKEW_UNIT_BENCHES)

# runs start longest first, by their wall clock under coverage; the rest follow in list order
SKEW_COV_LONGEST := bandwidth_mismatch hold_narrowband hold_narrowband_adapted convergence commits_200 \
  commits_200.2 clamp_limits params_update block_sizes
SKEW_COV_ALL := $(SKEW_COV_LISTED) $(addprefix unit-,$(SKEW_COV_UNITS))
SKEW_COV_RUNS := $(foreach run,$(SKEW_COV_LONGEST),$(filter $(run),$(SKEW_COV_ALL))) \
  $(filter-out $(SKEW_COV_LONGEST),$(SKEW_COV_ALL))

# a run that outlives this fails
SKEW_COV_TIMEOUT ?= 900

# The loop limits are those of the Verilator build of the testbench. Split C++ files let the
# compile use every job slot.
SKEW_COV_VERILATOR := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -fno-localize --unroll-count 1 --unroll-stmts 1 \
  --output-split 20000 -Wno-fatal -Wno-lint -Wno-style dv/skew/coverage/coverage.vlt

SKEW_COV_INPUTS := $(shell sed -e 's,//.*,,' $(SKEW_LIST)) $(SKEW_CHECKER_FILES) $(SKEW_DV_CPP) \
  $(SKEW_COV_COVERS) $(wildcard dv/skew/tb/*.sv dv/skew/tb/*.svh dv/skew/tb/*.f dv/skew/model/*.h) \
  dv/skew/coverage/coverage.mk dv/skew/coverage/coverage.vlt dv/coverage/compile.mk
SKEW_COV_BENCHES := $(SKEW_COV_BUILD)/top/vtb $(foreach unit,$(SKEW_COV_UNITS),$(SKEW_COV_BUILD)/unit-$(unit)/bench)

# the cover files that bind into units of a file list
skew_cov_covers = $(foreach file,$(SKEW_COV_COVERS),\
  $(if $(shell grep -l "rtl/skew/$(notdir $(file:_cover.sv=.sv))" $(1)),$(file)))

# The skew benches build with the INL engine's, in the same job slots, so that a build started
# ahead of make coverage (as the CI run does) takes both blocks.
coverage-benches: $(SKEW_COV_BENCHES)

.PHONY: coverage-skew coverage-skew-build

coverage-skew:
	@rm -rf $(SKEW_COV_BUILD)/run
	@$(MAKE) --no-print-directory coverage-skew-build || true
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(SKEW_COV_BUILD)/run/,$(addsuffix /status,$(SKEW_COV_RUNS))) || true
	@status=0; known=$$(sed -e 's/#.*//' $(SKEW_COV_KNOWN_FAILURES) | awk 'NF {print $$1}'); \
	failed=$$(cat $(addprefix $(SKEW_COV_BUILD)/run/,$(addsuffix /status,$(SKEW_COV_RUNS))) 2>/dev/null | \
	  awk '/^FAIL/ {print $$2}' | grep -vxF -e "$${known:-^$$}" | grep -c . || true); \
	missing=$$(for run in $(SKEW_COV_RUNS); do [ -f $(SKEW_COV_BUILD)/run/$$run/status ] || echo $$run; done | grep -c . || true); \
	for run in $$known; do \
	  grep -q "^FAIL" $(SKEW_COV_BUILD)/run/$$run/status 2>/dev/null && echo "known failure: $$run" || echo "known failure now passes: $$run"; \
	done; \
	verilator_coverage --write $(SKEW_COV_BUILD)/merged.dat $(SKEW_COV_BUILD)/run/*/coverage.dat > /dev/null; \
	verilator_coverage --annotate $(SKEW_COV_BUILD)/annotated $(SKEW_COV_BUILD)/merged.dat > /dev/null; \
	dv/coverage/report $(SKEW_COV_BUILD)/merged.dat --sources $(SKEW_LIST) \
	  --exclusions dv/skew/coverage/exclusions.txt --cover-points dv/skew/coverage/cover_points.txt \
	  --missed $(SKEW_COV_BUILD)/missed.txt | tee $(SKEW_COV_BUILD)/report.txt || status=1; \
	if [ "$$failed" != 0 ] || [ "$$missing" != 0 ]; then \
	  grep -H "^FAIL" $(SKEW_COV_BUILD)/run/*/status || true; \
	  echo "FAIL: $$failed skew runs failed beyond the known failures, $$missing did not run"; exit 1; \
	fi; \
	exit $$status

coverage-skew-build:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(SKEW_COV_BENCHES)

# top-level testbench
$(SKEW_COV_BUILD)/top/vtb: $(SKEW_COV_INPUTS)
	rm -f $@
	mkdir -p $(@D)
	$(SKEW_COV_VERILATOR) --top-module ost_skew_tb --Mdir $(@D)/obj -o vtb \
	  $(addprefix -f ,$(SKEW_DV_FILE_LISTS)) $(SKEW_CHECKER_FILES) $(SKEW_COV_COVERS) \
	  $(addprefix $(CURDIR)/,$(SKEW_DV_CPP)) -CFLAGS -I$(CURDIR)/dv/skew/model > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	$(call COV_CXX_MAKE,$(@D)/obj,ost_skew_tb) >> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	cp $(@D)/obj/vtb $@

# each run prints its wall clock, which sets the order above
$(SKEW_COV_BUILD)/run/%/status: FORCE
	@mkdir -p $(@D)
	@name=$*; test=$${name%%.*}; seed=$(SKEW_COV_SEED_$*); start=$$(date +%s); \
	if timeout $(SKEW_COV_TIMEOUT) $(SKEW_COV_BUILD)/top/vtb +test=$$test +seed=$$seed +verilator+seed+$$seed \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(@D)/coverage.dat $(SKEW_COV_PLUSARGS_$*) \
	  > $(@D)/sim.log 2>&1 && grep -q "^PASS test=" $(@D)/sim.log; \
	then result=PASS; else result=FAIL; fi; \
	echo "$$result $*" > $(@D)/status; echo "$$result skew $* $$(( $$(date +%s) - start )) s"

# unit benches
$(SKEW_COV_BUILD)/unit-%/bench: $(SKEW_COV_INPUTS) $(wildcard dv/skew/unit/*/*)
	rm -f $@
	mkdir -p $(@D)
	$(SKEW_COV_VERILATOR) --top-module $(shell scripts/bench_top $(call skew_unit_list,$*)) --Mdir $(@D)/obj -o bench \
	  -f $(call skew_unit_list,$*) $(call skew_cov_covers,$(call skew_unit_list,$*)) \
	  $(addprefix $(CURDIR)/,$(wildcard dv/skew/unit/$*/*.cpp) $(SKEW_UNIT_CPP)) -CFLAGS -I$(CURDIR)/dv/skew/model \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	$(call COV_CXX_MAKE,$(@D)/obj,$(shell scripts/bench_top $(call skew_unit_list,$*))) >> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	cp $(@D)/obj/bench $@

$(SKEW_COV_BUILD)/run/unit-%/status: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if cd $(@D) && timeout $(SKEW_COV_TIMEOUT) $(abspath $(SKEW_COV_BUILD))/unit-$*/bench +seed=$(UNIT_SEED) \
	  +verilator+seed+$(UNIT_SEED) +verilator+rand+reset+2 +verilator+coverage+file+coverage.dat > sim.log 2>&1 \
	  && ! grep -q "%Error\|FAIL" sim.log; \
	then result=PASS; else result=FAIL; fi; \
	echo "$$result unit-$*" > $(abspath $(@D))/status; echo "$$result skew unit-$* $$(( $$(date +%s) - start )) s"

# Line and branch coverage of the RTL in Verilator, from the top-level testbench and the unit benches,
# with the cover points of the test plan. Included by the Makefile.

COV_BUILD := $(BUILD)/coverage
# runs that fail under Verilator alone, reported but not failing the target
COV_KNOWN_FAILURES := dv/coverage/known_failures.txt
# The first seed of every top-level test, without the scripts, commits_200 and abs_acceptance, which
# take five and ten minutes a seed under coverage, and abs_review_offset, which simulates 3.2 million
# cycles against the 2.3 million of abs_acceptance. Lines that set parameters (saturation at 12-bit
# bins) are left out too, because coverage builds the production size only.
COV_SKIP := commits_200 abs_acceptance abs_review_offset $(DV_SCRIPT_RUNS)
COV_LISTED := $(filter-out $(addsuffix .%,$(COV_SKIP)),\
  $(shell sed -e 's/\#.*//' $(TEST_LIST) | awk 'NF == 2 && $$1 !~ /\./ {print $$1 "." $$2}'))
COV_UNITS := $(UNIT_BENCHES)
COV_COVERS := $(wildcard dv/tb/cover/ost_*_cover.sv)

# Runs start longest first, so that the last to finish is a short one. A run's time under coverage
# follows its cycle count, so the order is by words checked; runs not named here follow in list order.
COV_LONGEST := spurs.1 reset_phases.1 abs_refusals.1 spare_busy.1 unit-solve abs_curve.1 \
  abs_curve_reset.1 abs_ack_slow_fall.1 abs_round.1 abs_sampled.1 collisions.1 refusals.1 round.1 \
  abs_latency.1 settings.1 build_boundary.1 abs_ack_drop.1 abs_ack_in_clear.1 abs_ack_toggle.1 \
  abs_one_lane.1 spare_states.1
COV_ALL := $(COV_LISTED) $(addprefix unit-,$(COV_UNITS))
COV_RUNS := $(foreach run,$(COV_LONGEST),$(filter $(run),$(COV_ALL))) $(filter-out $(COV_LONGEST),$(COV_ALL))

# Shortened runs. Coverage needs the lines and branches that a test reaches, not its figures, so the
# longest tests read back fewer table words here than in make test.
COV_ARGS_abs_refusals := +live_table_stride=16

# a run that outlives this fails
COV_TIMEOUT ?= 3600

# The testbench's test tasks are inlined into one coroutine of several hundred thousand lines. Their
# locals are kept out of it (-fno-localize), because the compiler otherwise takes over ten minutes on
# its frame.
COV_VERILATOR := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -fno-localize -Wno-fatal -Wno-lint -Wno-style dv/coverage/coverage.vlt
COV_CXX_MAKE = $(MAKE) --no-print-directory -C $(1) -f V$(2).mk -f $(CURDIR)/dv/coverage/compile.mk \
  OPT_FAST=-O1 CFG_CXXFLAGS_COROUTINES=-std=c++20

# Every source a coverage bench may read, so that a bench built ahead of make coverage (as the CI
# run does beside lint and test) is not built again.
COV_INPUTS := $(wildcard rtl/*.sv rtl/*.f rtl/checkers/*.sv dv/macros/* dv/tb/*.sv dv/tb/*.svh \
  dv/tb/*.f dv/tb/cover/*.sv dv/model/*.cpp dv/model/*.h dv/unit/*.sv dv/unit/*.svh) \
  dv/coverage/coverage.mk dv/coverage/compile.mk dv/coverage/coverage.vlt

# the cover files that bind into units of a file list
cov_covers = $(foreach file,$(COV_COVERS),$(if $(shell grep -l "rtl/$(notdir $(file:_cover.sv=.sv))" $(1)),$(file)))

.PHONY: coverage coverage-ost coverage-build coverage-benches

# both blocks, the skew calibrator's from its own fragment, and a failure of either fails the target
coverage:
	@status=0; \
	$(MAKE) --no-print-directory coverage-ost || status=1; \
	$(MAKE) --no-print-directory coverage-skew || status=1; \
	exit $$status

coverage-ost:
	@rm -rf $(COV_BUILD)/run
	@$(MAKE) --no-print-directory coverage-build || true
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(COV_BUILD)/run/,$(addsuffix /status,$(COV_RUNS))) || true
	@failed=$$(cat $(COV_BUILD)/run/*/status | awk '/^FAIL/ {print $$2}' | \
	  grep -vxF -f <(sed -e 's/#.*//' $(COV_KNOWN_FAILURES) | awk 'NF {print $$1}') | grep -c . || true); \
	for run in $$(sed -e 's/#.*//' $(COV_KNOWN_FAILURES) | awk 'NF {print $$1}'); do \
	  grep -q "^FAIL" $(COV_BUILD)/run/$$run/status 2>/dev/null && echo "known failure: $$run" || echo "known failure now passes: $$run"; \
	done; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/run/*/coverage.dat > /dev/null; \
	verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat > /dev/null; \
	dv/coverage/report $(COV_BUILD)/merged.dat --sources $(RTL_LIST) --exclusions dv/coverage/exclusions.txt \
	  --cover-points dv/coverage/cover_points.txt --missed $(COV_BUILD)/missed.txt | tee $(COV_BUILD)/report.txt; \
	status=$${PIPESTATUS[0]}; \
	if [ "$$failed" != 0 ]; then grep -H "^FAIL" $(COV_BUILD)/run/*/status; echo "FAIL: $$failed runs failed beyond the known failures"; exit 1; fi; \
	exit $$status

# The compiles of all benches share the JOBS slots, the top-level testbench first because its compile
# is the longest. A bench that fails to build fails this target, and its runs fail.
coverage-build:
	@$(MAKE) --no-print-directory -k -j$(JOBS) coverage-benches

coverage-benches: $(COV_BUILD)/top/ost_tb $(foreach unit,$(COV_UNITS),$(COV_BUILD)/unit-$(unit)/bench)

# top-level testbench
$(COV_BUILD)/top/ost_tb: $(COV_INPUTS)
	rm -f $@
	mkdir -p $(@D)
	$(COV_VERILATOR) --top-module ost_tb --Mdir $(@D)/obj -o ost_tb \
	  $(addprefix -f ,$(DV_FILE_LISTS)) $(CHECKER_FILES) \
	  $(addprefix $(CURDIR)/,$(DV_CPP)) -CFLAGS -I$(CURDIR)/dv/model > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	$(call COV_CXX_MAKE,$(@D)/obj,ost_tb) >> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	cp $(@D)/obj/ost_tb $@

# each run prints its wall clock, which sets the order above
$(COV_BUILD)/run/%/status: FORCE
	@mkdir -p $(@D)
	@name=$*; test=$${name%.*}; seed=$${name##*.}; start=$$(date +%s); \
	if timeout $(COV_TIMEOUT) $(COV_BUILD)/top/ost_tb +test=$${test%%.*} +seed=$$seed +verilator+seed+$$seed \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(@D)/coverage.dat +dump=$(@D)/levels.txt \
	  $(COV_ARGS_$(basename $*)) > $(@D)/sim.log 2>&1 && grep -q "^PASS test=" $(@D)/sim.log; \
	then result=PASS; else result=FAIL; fi; \
	echo "$$result $*" > $(@D)/status; echo "$$result $* $$(( $$(date +%s) - start )) s"

# unit benches
$(COV_BUILD)/unit-%/bench: $(COV_INPUTS) $(wildcard dv/unit/*/*)
	rm -f $@
	mkdir -p $(@D)
	$(COV_VERILATOR) --top-module $(shell scripts/bench_top $(call unit_list,$*)) --Mdir $(@D)/obj -o bench \
	  -f $(call unit_list,$*) $(call cov_covers,$(call unit_list,$*)) \
	  $(addprefix $(CURDIR)/,$(wildcard dv/unit/$*/*.cpp)) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	$(call COV_CXX_MAKE,$(@D)/obj,$(shell scripts/bench_top $(call unit_list,$*))) >> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	cp $(@D)/obj/bench $@

# The unit benches start from zeros, because the solve bench checks its divider before reset.
$(COV_BUILD)/run/unit-%/status: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if cd $(@D) && timeout $(COV_TIMEOUT) $(abspath $(COV_BUILD))/unit-$*/bench +seed=$(UNIT_SEED) +verilator+seed+$(UNIT_SEED) \
	  +verilator+rand+reset+0 +verilator+coverage+file+coverage.dat > sim.log 2>&1 && ! grep -q "%Error\|FAIL" sim.log; \
	then result=PASS; else result=FAIL; fi; \
	echo "$$result unit-$*" > $(abspath $(@D))/status; echo "$$result unit-$* $$(( $$(date +%s) - start )) s"

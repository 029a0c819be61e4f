SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

JOBS ?= $(shell nproc)
BUILD ?= build
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

include syn/config.mk
include tools/tools.mk

# sources
RTL_LIST ?= rtl/ost.f
MACRO_LIST := dv/macros/macros.f
CHECKER_FILES := $(filter-out $(shell cat $(RTL_LIST)),$(sort $(wildcard rtl/checkers/ost_*_checker.sv)))
SMALL_PARAMS := LANES=4 CODE_W=6
LINT_BUILDS := verilator-production verilator-small slang-production slang-small \
  verilator-skew verilator-skew-small slang-skew slang-skew-small

# the skew calibrator, a block of its own
SKEW_LIST := rtl/ost_skew.f
SKEW_CHECKER_FILES := $(sort $(wildcard rtl/skew/checkers/ost_skew_*_checker.sv))
SKEW_SMALL_PARAMS := SLOTS=4 HALF_TAPS=2

# platform
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_CELL_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LIBS = $(SLOW_CELL_LIBS) $(ADDITIONAL_LIBS)
SYNTH_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(ADDITIONAL_LEFS)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC = $(SDC_FILE)

# tests, of both blocks unless TEST_BLOCKS names one
TEST_BLOCKS ?= ost skew
TEST_LIST := dv/tests/list.txt
SKEW_TEST_LIST := dv/skew/tests/list.txt
KNOWN_FAILURES := dv/tests/known_failures.txt dv/skew/tests/known_failures.txt
UNIT_SEED ?= 1
UNIT_BENCHES := $(sort $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/*.f dv/unit/*/unit.mk))))
SKEW_UNIT_BENCHES := $(sort $(patsubst dv/skew/unit/%/,%,$(dir $(wildcard dv/skew/unit/*/*.f))))
list_names = $(shell [ -f $(1) ] && sed -e 's/\#.*//' $(1) | awk 'NF {print $$1}')
TOP_TESTS := $(call list_names,$(TEST_LIST))
SKEW_TOP_TESTS := $(call list_names,$(SKEW_TEST_LIST))
OST_TESTS := $(addprefix unit-,$(UNIT_BENCHES)) $(TOP_TESTS)
# the chained test of both blocks counts with the skew calibrator's
SKEW_TESTS := $(addprefix skew-unit-,$(SKEW_UNIT_BENCHES)) $(addprefix skew-test-,$(SKEW_TOP_TESTS)) \
  skew-test-chain
ALL_TESTS := $(if $(filter ost,$(TEST_BLOCKS)),$(OST_TESTS)) $(if $(filter skew,$(TEST_BLOCKS)),$(SKEW_TESTS))

-include dv/dv.mk
-include dv/absolute.mk
-include dv/skew/skew.mk
include dv/skew/program.mk
-include dv/skew/numerics.mk
-include dv/skew/chain/chain.mk
include dv/formal/formal.mk
-include $(wildcard dv/unit/*/unit.mk)
include syn/syn.mk
include dv/coverage/coverage.mk
include dv/skew/coverage/coverage.mk
include dv/mutants/mutants.mk

.PHONY: all tools lint $(addprefix lint-,$(LINT_BUILDS)) test one elab elab-ost elab-skew synth synth-skew reset-check clean FORCE

all: lint test elab

tools:
	@for tool in $(TEAM_TOOLS) verilator verilator_coverage slang yosys sby yices-smt2 bitwuzla eqy python3 shuf openssl timeout; do \
	  command -v $$tool > /dev/null || { echo "missing: $$tool"; exit 1; }; \
	done
	@[ -d $(PLATFORM_DIR) ] || { echo "missing: $(PLATFORM_DIR)"; exit 1; }
	@echo "tools: all present"

# lint
VERILATOR_LINT := verilator --lint-only -Wall --top-module ost_top
SLANG_LINT := slang --top ost_top --error-limit 0 -q
LINT_SOURCES = -f $(RTL_LIST) -f $(MACRO_LIST) $(CHECKER_FILES)

# every build is linted even when an earlier one fails
lint:
	@$(MAKE) --no-print-directory -k $(addprefix lint-,$(LINT_BUILDS))

lint-verilator-production:
	$(VERILATOR_LINT) $(LINT_SOURCES)

lint-verilator-small:
	$(VERILATOR_LINT) $(addprefix -G,$(SMALL_PARAMS)) $(LINT_SOURCES)

lint-slang-production:
	$(SLANG_LINT) $(LINT_SOURCES)

lint-slang-small:
	$(SLANG_LINT) $(addprefix -G ,$(SMALL_PARAMS)) $(LINT_SOURCES)

SKEW_LINT_SOURCES = -f $(SKEW_LIST) $(SKEW_CHECKER_FILES)

lint-verilator-skew:
	verilator --lint-only -Wall --top-module ost_skew_top rtl/skew/ost_skew_lint.vlt $(SKEW_LINT_SOURCES)

lint-verilator-skew-small:
	verilator --lint-only -Wall --top-module ost_skew_top $(addprefix -G,$(SKEW_SMALL_PARAMS)) \
	  rtl/skew/ost_skew_lint.vlt $(SKEW_LINT_SOURCES)

lint-slang-skew:
	slang --top ost_skew_top --error-limit 0 -q $(SKEW_LINT_SOURCES)

lint-slang-skew-small:
	slang --top ost_skew_top --error-limit 0 -q $(addprefix -G ,$(SKEW_SMALL_PARAMS)) $(SKEW_LINT_SOURCES)

# elaboration by synthesis, macros as black boxes from their Liberty views
$(BUILD)/elab/macros.v: $(ADDITIONAL_LIBS) scripts/liberty_stub
	mkdir -p $(@D)
	scripts/liberty_stub $(ADDITIONAL_LIBS) > $@

elab:
	@$(MAKE) --no-print-directory -k elab-ost elab-skew

elab-ost: $(BUILD)/elab/macros.v
	$(call elab_run,$(RTL_LIST),ost_top,$(BUILD)/elab)
	@echo "elab: ost_top passed, findings in $(BUILD)/elab/"

# the skew calibrator has no macros, so its stub file stays empty
elab-skew:
	mkdir -p $(BUILD)/elab-skew
	: > $(BUILD)/elab-skew/macros.v
	$(call elab_run,$(SKEW_LIST),ost_skew_top,$(BUILD)/elab-skew)
	@echo "elab: ost_skew_top passed, findings in $(BUILD)/elab-skew/"

# full-size synthesis at the slow corner
synth:
	mkdir -p $(BUILD)/synth
	$(call synth_run,$(RTL_LIST),ost_top,$(BUILD)/synth)
	@echo "synth: reports in $(BUILD)/synth/"

# the skew calibrator at full size, at the slow corner; it has no macros
synth-skew: SYNTH_SDC = syn/ost_skew_top.sdc
synth-skew: SYNTH_LIBS = $(SLOW_CELL_LIBS)
synth-skew: SYNTH_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
synth-skew:
	mkdir -p $(BUILD)/synth-skew
	$(call synth_run,$(SKEW_LIST),ost_skew_top,$(BUILD)/synth-skew)
	@echo "synth-skew: reports in $(BUILD)/synth-skew/"

# register bits of the netlist that are still unknown after reset, from unknown inputs
reset-check:
	$(call reset_check_run,$(BUILD)/synth/ost_top.v,ost_top,$(BUILD)/synth/reset_check.txt)
	@head -n 3 $(BUILD)/synth/reset_check.txt
	@$(MAKE) --no-print-directory reset-outputs

# tests
# A unit bench is the file list dv/unit/NAME/files.f (or the folder's one .f file) with the C++ files
# beside it, or a fragment dv/unit/NAME/unit.mk with its own target unit-NAME. Top-level tests come
# from dv/dv.mk, which gives a target test-NAME for every NAME in dv/tests/list.txt.
unit_list = $(or $(wildcard dv/unit/$(1)/files.f),$(wildcard dv/unit/$(1)/*.f))

unit-%: FORCE
	$(call sim_run,$(BUILD)/unit/$*,$(call unit_list,$*),$(wildcard dv/unit/$*/*.cpp),$(shell scripts/bench_top $(call unit_list,$*)),$(UNIT_SEED),,ost_$*)

# skew calibrator unit benches: dv/skew/unit/NAME/files.f with the C++ files beside it and the
# bit-exact arithmetic model, the unit ost_skew_NAME starting in a random two-state
skew_unit_list = $(or $(wildcard dv/skew/unit/$(1)/files.f),$(wildcard dv/skew/unit/$(1)/*.f))
SKEW_UNIT_CPP := dv/skew/model/ost_skew_arith.cpp dv/skew/model/ost_skew_plant.cpp

skew-unit-%: FORCE
	$(call sim_run,$(BUILD)/skew-unit/$*,$(call skew_unit_list,$*),$(wildcard dv/skew/unit/$*/*.cpp) $(SKEW_UNIT_CPP),$(shell scripts/bench_top $(call skew_unit_list,$*)),$(UNIT_SEED),,ost_skew_$*)

one:
	@[ -n "$(TEST)" ] || { echo "usage: make one TEST=name"; exit 2; }
	$(MAKE) --no-print-directory $(if $(filter unit-% skew-%,$(TEST)),$(TEST),test-$(TEST))

$(BUILD)/test/%/status: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory one TEST=$* > $(@D)/run.log 2>&1; then result=PASS; else result=FAIL; fi; \
	echo "$$result $$(( $$(date +%s) - start ))" > $@; \
	echo "$$result $*"

# The longest tests start first, so that the run does not end on one of them. The order is by wall
# clock in make test, which each status file records; the report keeps the list order.
TEST_LONGEST := commits_200.2 skew-test-bandwidth_mismatch skew-test-convergence skew-test-convergence.noise \
  abs_acceptance skew-test-hold_narrowband commits_200.3 skew-test-hold_narrowband_adapted abs_refusals \
  abs_review_offset commits_200 abs_refusals.14 commits_200.26 abs_refusals.2 skew-test-commits_200.2 \
  skew-test-commits_200 unit-solve spurs
TEST_ORDER = $(foreach name,$(TEST_LONGEST),$(filter $(name),$(ALL_TESTS))) $(filter-out $(TEST_LONGEST),$(ALL_TESTS))

test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach name,$(TEST_ORDER),$(BUILD)/test/$(name)/status)
	@cat $(wildcard $(KNOWN_FAILURES)) > $(BUILD)/test/known_failures.txt
	@scripts/test_summary $(BUILD)/test $(BUILD)/test/known_failures.txt $(ALL_TESTS)

clean:
	rm -rf $(BUILD)

FORCE:

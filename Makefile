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
LINT_BUILDS := verilator-production verilator-small slang-production slang-small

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

# tests
TEST_LIST := dv/tests/list.txt
KNOWN_FAILURES := dv/tests/known_failures.txt
UNIT_SEED ?= 1
UNIT_BENCHES := $(sort $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/*.f dv/unit/*/unit.mk))))
TOP_TESTS := $(shell [ -f $(TEST_LIST) ] && sed -e 's/\#.*//' $(TEST_LIST) | awk 'NF {print $$1}')
ALL_TESTS := $(addprefix unit-,$(UNIT_BENCHES)) $(TOP_TESTS)

-include dv/dv.mk
-include dv/absolute.mk
include dv/formal/formal.mk
-include $(wildcard dv/unit/*/unit.mk)
include syn/syn.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk

.PHONY: all tools lint $(addprefix lint-,$(LINT_BUILDS)) test one elab synth reset-check clean FORCE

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

# elaboration by synthesis, macros as black boxes from their Liberty views
$(BUILD)/elab/macros.v: $(ADDITIONAL_LIBS) scripts/liberty_stub
	mkdir -p $(@D)
	scripts/liberty_stub $(ADDITIONAL_LIBS) > $@

elab: $(BUILD)/elab/macros.v
	$(call elab_run,$(RTL_LIST),ost_top,$(BUILD)/elab)
	@echo "elab: ost_top passed, findings in $(BUILD)/elab/"

# full-size synthesis at the slow corner
synth:
	mkdir -p $(BUILD)/synth
	$(call synth_run,$(RTL_LIST),ost_top,$(BUILD)/synth)
	@echo "synth: reports in $(BUILD)/synth/"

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

one:
	@[ -n "$(TEST)" ] || { echo "usage: make one TEST=name"; exit 2; }
	$(MAKE) --no-print-directory $(if $(filter unit-%,$(TEST)),$(TEST),test-$(TEST))

$(BUILD)/test/%/status: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory one TEST=$* > $(@D)/run.log 2>&1; then result=PASS; else result=FAIL; fi; \
	echo "$$result $$(( $$(date +%s) - start ))" > $@; \
	echo "$$result $*"

test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach name,$(ALL_TESTS),$(BUILD)/test/$(name)/status)
	@scripts/test_summary $(BUILD)/test $(KNOWN_FAILURES) $(ALL_TESTS)

clean:
	rm -rf $(BUILD)

FORCE:

# Top-level tests, with the bound checkers. Each line of the test list (TEST_LIST, dv/tests/list.txt unless
# set) is a run: its name, its seed, and optionally parameters of the testbench top (LANES=4 CODE_W=6). The
# name is a test of the testbench, or a test with a suffix after a dot (identity.2) for a further seed of that
# test or another build of it.

DV_BUILD ?= $(BUILD)/dv
DV_FILE_LISTS := $(RTL_LIST) $(MACRO_LIST) dv/tb/tb.f
DV_CPP := dv/model/ost_plant.cpp dv/model/ost_model.cpp dv/model/ost_dpi.cpp
DV_RUNS := $(shell [ -f $(TEST_LIST) ] && sed -e 's/\#.*//' $(TEST_LIST) | \
  awk 'NF {params = ""; for (i = 3; i <= NF; i++) params = params (i > 3 ? "," : "") $$i; print $$1 ":" $$2 ":" params}')
DV_COMMA := ,
PYTHON ?= python3

# Entries of the list that run a script instead of the testbench: the relative rounds on expected
# histograms, one-round spur reduction and the common curve over many rounds. Each exits non-zero
# on failure.
DV_SCRIPT_RUNS := plan_spur plan_drift plan_record
DV_SCRIPT_plan_spur := dv/scripts/relative_rounds.py spur
DV_SCRIPT_plan_drift := dv/scripts/relative_rounds.py drift
DV_SCRIPT_plan_record := dv/scripts/relative_rounds.py record

$(addprefix test-,$(DV_SCRIPT_RUNS)): test-%: FORCE
	mkdir -p $(DV_BUILD)/$*
	$(PYTHON) $(DV_SCRIPT_$*) > $(DV_BUILD)/$*/script.log 2>&1 || { cat $(DV_BUILD)/$*/script.log; exit 1; }
	@cat $(DV_BUILD)/$*/script.log

define dv_test_rule
test-$(1): FORCE
	$$(call sim_run,$$(DV_BUILD)/$(1),$$(DV_FILE_LISTS),$$(CHECKER_FILES) $$(DV_CPP),ost_tb,$(2),+test=$(firstword $(subst ., ,$(1))) +seed=$(2),,$(subst $(DV_COMMA), ,$(3)))
	@grep -q "^PASS test=" $$(DV_BUILD)/$(1)/sim.log
endef

$(foreach run,$(filter-out $(addsuffix :%,$(DV_SCRIPT_RUNS)),$(DV_RUNS)),$(eval $(call dv_test_rule,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(word 3,$(subst :, ,$(run))))))

# the model's own hand-computed cases
model-selftest: $(DV_BUILD)/model_selftest
	$(DV_BUILD)/model_selftest

$(DV_BUILD)/model_selftest: dv/model/ost_model_selftest.cpp dv/model/ost_model.cpp \
  dv/model/ost_plant.cpp dv/model/ost_model.h dv/model/ost_plant.h
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -o $@ $(filter %.cpp,$^)

.PHONY: model-selftest

# Spur acceptance: one round of 16 calibrations, coherent sine captures before and after it, and
# the FFT measurement. The model keeps every word of the run (about 72 bytes each), so memory
# rather than time limits the record: 2^20 words a calibration peaks near 4 GB.
SPUR_RECORD_LOG2 ?= 20
SPUR_INPUT ?= comb
SPUR_SEED ?= 1
SPUR_DIR = $(DV_BUILD)/spurs-$(SPUR_INPUT)-$(SPUR_RECORD_LOG2)-$(SPUR_SEED)

spurs-acceptance: FORCE
	$(call sim_run,$(SPUR_DIR),$(DV_FILE_LISTS),$(CHECKER_FILES) $(DV_CPP),ost_tb,$(SPUR_SEED),+test=spurs +seed=$(SPUR_SEED) +lanes=16 +record_log2=$(SPUR_RECORD_LOG2) +input=$(SPUR_INPUT) +capture=$(SPUR_DIR)/capture)
	@grep -q "^PASS test=spurs" $(SPUR_DIR)/sim.log
	$(PYTHON) dv/scripts/spurs.py $(SPUR_DIR)/capture.before.txt $(SPUR_DIR)/capture.after.txt | tee $(SPUR_DIR)/spurs.txt

.PHONY: spurs-acceptance

# Spur margin at the default record: the same round on the model alone, histograms drawn from the
# plant's code probabilities under random broadband input, on many random plants
SPUR_MARGIN_PLANTS ?= 100
SPUR_MARGIN_RECORD_LOG2 ?= 32
SPUR_MARGIN_JOBS ?= 2
SPUR_MARGIN_DIR = $(DV_BUILD)/margin-$(SPUR_MARGIN_RECORD_LOG2)

$(DV_BUILD)/ost_margin: dv/model/ost_margin.cpp dv/model/ost_model.cpp dv/model/ost_plant.cpp \
  dv/model/ost_model.h dv/model/ost_plant.h
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -o $@ $(filter %.cpp,$^)

spurs-margin: $(DV_BUILD)/ost_margin
	mkdir -p $(SPUR_MARGIN_DIR)
	$(PYTHON) dv/scripts/spurs_margin.py $< $(SPUR_MARGIN_DIR) --plants $(SPUR_MARGIN_PLANTS) \
	  --record-log2 $(SPUR_MARGIN_RECORD_LOG2) --jobs $(SPUR_MARGIN_JOBS) | tee $(SPUR_MARGIN_DIR)/margin.txt

.PHONY: spurs-margin

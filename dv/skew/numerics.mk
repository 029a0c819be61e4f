# Numerics study of the skew calibrator on the C++ plant and the bit-exact arithmetic model.
# skew-study runs the convergence and hold cases, each checked against its expectation.
# skew-margin adapts SKEW_PLANTS random acceptance plants for 2^SKEW_WORDS_LOG2 words each on
# SKEW_INPUT (multitone or noise), then measures the interleaving spurs of the captures with NumPy.
# SKEW_FIRST_PLANT and SKEW_PLANTS split the plants across runs, which leave each other's folders
# alone. SKEW_CASES (a regular expression) picks study cases by name.
SKEW_NUMERICS_BUILD := $(BUILD)/skew-numerics
SKEW_PLANTS ?= 100
SKEW_FIRST_PLANT ?= 1
SKEW_WORDS_LOG2 ?= 26
SKEW_JOBS ?= 3
SKEW_STUDY_FLAGS ?=
SKEW_INPUT ?= multitone
SKEW_CASES ?= .*
SKEW_MARGIN_DIR = $(SKEW_NUMERICS_BUILD)/margin-$(SKEW_INPUT)
SKEW_STUDY := $(SKEW_NUMERICS_BUILD)/ost_skew_study
SKEW_MODEL_SOURCES := dv/skew/model/ost_skew_study.cpp dv/skew/model/ost_skew_arith.cpp \
  dv/skew/model/ost_skew_plant.cpp
SKEW_MODEL_HEADERS := $(wildcard dv/skew/model/*.h)
SKEW_PLANT_NUMBERS := $(shell seq $(SKEW_FIRST_PLANT) $$(($(SKEW_FIRST_PLANT) + $(SKEW_PLANTS) - 1)))

$(SKEW_STUDY): $(SKEW_MODEL_SOURCES) $(SKEW_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O3 -Wall -Wextra -o $@ $(SKEW_MODEL_SOURCES)

# the band noise of the plant against its request
SKEW_PLANT_CHECK := $(SKEW_NUMERICS_BUILD)/ost_skew_plant_check

$(SKEW_PLANT_CHECK): dv/skew/model/ost_skew_plant_check.cpp dv/skew/model/ost_skew_plant.cpp \
  dv/skew/model/ost_skew_plant.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O3 -Wall -Wextra -o $@ $(filter %.cpp,$^)

skew-plant-check: $(SKEW_PLANT_CHECK)
	$(SKEW_PLANT_CHECK)

# the study lists its cases, one a line: a name, then the mode and its options
skew-study: $(SKEW_STUDY)
	rm -rf $(SKEW_NUMERICS_BUILD)/study
	@mkdir -p $(SKEW_NUMERICS_BUILD)/study
	@$(SKEW_STUDY) cases | grep -E '^($(SKEW_CASES)) ' | \
	  xargs -P $(SKEW_JOBS) -L 1 bash -c '$(SKEW_STUDY) "$$1" name="$$0" "$${@:2}" $(SKEW_STUDY_FLAGS) \
	    > $(SKEW_NUMERICS_BUILD)/study/$$0.log 2>&1; tail -n 1 $(SKEW_NUMERICS_BUILD)/study/$$0.log' \
	  | sort | tee $(SKEW_NUMERICS_BUILD)/study/summary.txt
	@cases=$$($(SKEW_STUDY) cases | grep -cE '^($(SKEW_CASES)) '); \
	  passed=$$(grep -c '^PASS' $(SKEW_NUMERICS_BUILD)/study/summary.txt || true); \
	  echo "skew-study: $$passed of $$cases cases pass"; [ "$$passed" -eq "$$cases" ]

# a plant that fails stops the target before the spurs are measured
skew-margin: $(SKEW_STUDY)
	rm -rf $(addprefix $(SKEW_MARGIN_DIR)/plant,$(SKEW_PLANT_NUMBERS))
	@for plant in $(SKEW_PLANT_NUMBERS); do echo $$plant; done | \
	  xargs -P $(SKEW_JOBS) -I{} sh -c 'mkdir -p $(SKEW_MARGIN_DIR)/plant{} && \
	    $(SKEW_STUDY) margin seed={} input=$(SKEW_INPUT) words_log2=$(SKEW_WORDS_LOG2) \
	      folder=$(SKEW_MARGIN_DIR)/plant{} $(SKEW_STUDY_FLAGS) \
	      > $(SKEW_MARGIN_DIR)/plant{}/loop.txt 2>&1 || { echo "plant {} failed"; exit 1; }'
	$(PYTHON) dv/skew/scripts/skew_spurs.py $(addprefix $(SKEW_MARGIN_DIR)/plant,$(SKEW_PLANT_NUMBERS)) \
	  | tee $(SKEW_MARGIN_DIR)/spurs-$(SKEW_FIRST_PLANT)-$(SKEW_PLANTS).txt

.PHONY: skew-plant-check skew-study skew-margin

# Top-level tests of the skew calibrator, with the bound checkers. Each line of the test list is a
# run: its name, its seed, and optionally parameters of the testbench top (SLOTS=4 HALF_TAPS=2) and
# plusargs (+input=noise). A name with a suffix after a dot (identity.2) is a further run of the
# test before the dot.

SKEW_DV_BUILD ?= $(BUILD)/skew-dv
SKEW_DV_FILE_LISTS := $(SKEW_LIST) dv/skew/tb/tb.f
SKEW_DV_CPP := dv/skew/model/ost_skew_arith.cpp dv/skew/model/ost_skew_plant.cpp \
  dv/skew/model/ost_skew_model.cpp dv/skew/model/ost_skew_dpi.cpp
SKEW_DV_RUNS := $(shell [ -f $(SKEW_TEST_LIST) ] && sed -e 's/\#.*//' $(SKEW_TEST_LIST) | \
  awk 'NF {params = ""; for (i = 3; i <= NF; i++) params = params (i > 3 ? "," : "") $$i; print $$1 ":" $$2 ":" params}')
SKEW_DV_COMMA := ,
PYTHON ?= python3

define skew_dv_rule
skew-test-$(1): FORCE
	$$(call sim_run,$$(SKEW_DV_BUILD)/$(1),$$(SKEW_DV_FILE_LISTS),$$(SKEW_CHECKER_FILES) $$(SKEW_DV_CPP),ost_skew_tb,$(2),+test=$(firstword $(subst ., ,$(1))) +seed=$(2) $(filter +%,$(subst $(SKEW_DV_COMMA), ,$(3))),ost_skew_top,$(filter-out +%,$(subst $(SKEW_DV_COMMA), ,$(3))))
	@grep -q "^PASS test=" $$(SKEW_DV_BUILD)/$(1)/sim.log
endef

$(foreach run,$(SKEW_DV_RUNS),$(eval $(call skew_dv_rule,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(word 3,$(subst :, ,$(run))))))

# Full acceptance on the RTL: the acceptance plant from the identity at the default settings for
# 2^26 words on SKEW_INPUT (multitone or noise), then coherent captures of four sines with
# correction on and off, measured by the spur script. It takes about half an hour, so it stays out
# of the per-landing runs.
SKEW_INPUT ?= multitone
SKEW_ACCEPTANCE_SEED ?= 1
SKEW_ACCEPTANCE_WORDS ?= 67108864
SKEW_ACCEPTANCE_DIR = $(SKEW_DV_BUILD)/acceptance-$(SKEW_INPUT)-$(SKEW_ACCEPTANCE_SEED)

skew-acceptance: FORCE
	mkdir -p $(SKEW_ACCEPTANCE_DIR)/captures
	$(call sim_run,$(SKEW_ACCEPTANCE_DIR),$(SKEW_DV_FILE_LISTS),$(SKEW_CHECKER_FILES) $(SKEW_DV_CPP),ost_skew_tb,$(SKEW_ACCEPTANCE_SEED),+test=acceptance +seed=$(SKEW_ACCEPTANCE_SEED) +input=$(SKEW_INPUT) +words=$(SKEW_ACCEPTANCE_WORDS) +capture=$(SKEW_ACCEPTANCE_DIR)/captures,ost_skew_top,)
	@grep -q "^PASS test=acceptance" $(SKEW_ACCEPTANCE_DIR)/sim.log
	grep "^NOTE" $(SKEW_ACCEPTANCE_DIR)/sim.log | tee $(SKEW_ACCEPTANCE_DIR)/notes.txt
	$(PYTHON) dv/skew/scripts/skew_spurs.py $(SKEW_ACCEPTANCE_DIR)/captures | tee $(SKEW_ACCEPTANCE_DIR)/spurs.txt

.PHONY: skew-acceptance

# One whole block of 2^24 words at full scale, its statistics window, result and parameter sets
# read back against the model. It runs for minutes, so it stays out of the per-landing runs.
SKEW_LONGEST_SEED ?= 1
SKEW_LONGEST_DIR = $(SKEW_DV_BUILD)/longest-$(SKEW_LONGEST_SEED)

skew-longest: FORCE
	$(call sim_run,$(SKEW_LONGEST_DIR),$(SKEW_DV_FILE_LISTS),$(SKEW_CHECKER_FILES) $(SKEW_DV_CPP),ost_skew_tb,$(SKEW_LONGEST_SEED),+test=longest_block +seed=$(SKEW_LONGEST_SEED),ost_skew_top,)
	@grep -q "^PASS test=longest_block" $(SKEW_LONGEST_DIR)/sim.log
	grep "^NOTE" $(SKEW_LONGEST_DIR)/sim.log | tee $(SKEW_LONGEST_DIR)/notes.txt

.PHONY: skew-longest

# The same testbench in Verilator, at the production size, for the coverage run. The loop limits
# keep Verilator from unrolling the test loops, whose inlined bus accesses made one C++ function
# of the test process too large to compile in reasonable time.
SKEW_VL_DIR = $(BUILD)/skew-vl
SKEW_VL_SEED ?= 1
SKEW_VL_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --unroll-count 1 \
  --unroll-stmts 1

$(SKEW_VL_DIR)/vtb: $(shell sed -e 's,//.*,,' $(SKEW_LIST)) $(SKEW_CHECKER_FILES) $(SKEW_DV_CPP) \
  $(wildcard dv/skew/tb/*.sv dv/skew/tb/*.svh dv/skew/model/*.h)
	mkdir -p $(SKEW_VL_DIR)
	verilator $(SKEW_VL_FLAGS) --top-module ost_skew_tb $(addprefix -f ,$(SKEW_DV_FILE_LISTS)) \
	  $(SKEW_CHECKER_FILES) $(SKEW_DV_CPP) -CFLAGS -I$(abspath dv/skew/model) --Mdir $(SKEW_VL_DIR) \
	  -o vtb -j $(JOBS) > $(SKEW_VL_DIR)/build.log 2>&1 || { tail -n 30 $(SKEW_VL_DIR)/build.log; exit 1; }

skew-vtest-%: $(SKEW_VL_DIR)/vtb
	$(SKEW_VL_DIR)/vtb +test=$(firstword $(subst ., ,$*)) +seed=$(SKEW_VL_SEED) > $(SKEW_VL_DIR)/$*.log 2>&1 || { tail -n 30 $(SKEW_VL_DIR)/$*.log; exit 1; }
	@grep -q "^PASS test=" $(SKEW_VL_DIR)/$*.log

# The INL engine feeding the skew calibrator, every output word checked against the two models
# chained. CHAIN_PLUSARGS adds plusargs (+blocks=N, +perturb=WORD).

CHAIN_BUILD ?= $(BUILD)/skew-chain
CHAIN_SEED ?= 1
CHAIN_PLUSARGS ?=
CHAIN_FILE_LISTS := $(RTL_LIST) $(SKEW_LIST) $(MACRO_LIST) dv/skew/chain/chain.f
CHAIN_CPP := dv/model/ost_plant.cpp dv/model/ost_model.cpp dv/skew/model/ost_skew_arith.cpp \
  dv/skew/model/ost_skew_plant.cpp dv/skew/model/ost_skew_model.cpp dv/skew/chain/ost_chain_dpi.cpp

skew-test-chain: FORCE
	$(call sim_run,$(CHAIN_BUILD),$(CHAIN_FILE_LISTS),$(CHECKER_FILES) $(SKEW_CHECKER_FILES) $(CHAIN_CPP),ost_chain_tb,$(CHAIN_SEED),+seed=$(CHAIN_SEED) $(CHAIN_PLUSARGS),ost_skew_top,)
	@grep -q "^PASS test=chain" $(CHAIN_BUILD)/sim.log

.PHONY: skew-test-chain

# Layout and sign-off of the synthesized block. These run outside the per-landing CI.
GATE_DIR = $(BUILD)/gate
GATE_TEST ?= identity
GATE_SEED ?= 1

.PHONY: pnr layout signoff equivalence equivalence-synth equivalence-route gate-sim reset-outputs

# every step runs even when an earlier one fails, so that the figures are all reported
pnr:
	@status=0; \
	for step in synth layout signoff equivalence gate-sim reset-check; do \
	  echo "pnr: $$step"; \
	  $(MAKE) --no-print-directory $$step || { echo "pnr: $$step failed"; status=1; }; \
	done; \
	exit $$status

layout:
	$(call pnr_run,$(BUILD)/synth/ost_top.v)
	@echo "layout: results in $(PNR_RESULTS)"

signoff:
	syn/signoff_check $(PNR_REPORTS)

equivalence: equivalence-synth equivalence-route

equivalence-synth:
	$(call equivalence_run,$(BUILD)/synth/ost_top.v,$(BUILD)/equivalence/synth)

equivalence-route:
	$(call equivalence_run,$(PNR_RESULTS)/6_final.v,$(BUILD)/equivalence/route)

# one top-level test on the synthesized netlist, from unknown register values
gate-sim:
	$(call gate_sim_run,$(BUILD)/synth/ost_top.v,$(GATE_DIR)/$(GATE_TEST),ost_tb,$(MACRO_LIST) dv/tb/tb.f,$(DV_CPP),$(GATE_SEED),+test=$(GATE_TEST) +seed=$(GATE_SEED))
	@grep "^PASS test=" $(GATE_DIR)/$(GATE_TEST)/sim.log

# control outputs known once reset ends
reset-outputs:
	$(call gate_sim_run,$(BUILD)/synth/ost_top.v,$(GATE_DIR)/reset_outputs,ost_reset_tb,$(MACRO_LIST),+incdir+dv/tb syn/ost_reset_tb.sv,1,)
	@grep "^PASS control outputs" $(GATE_DIR)/reset_outputs/sim.log

# The skew calibrator, from syn/skew/config.mk and syn/ost_skew_top.sdc. The Makefile includes and
# exports the INL engine's config, so the skew targets clear its macros, and the flow runs without
# the variables that config exports.
SKEW_SYNTH_DIR = $(BUILD)/synth-skew
SKEW_NETLIST = $(SKEW_SYNTH_DIR)/ost_skew_top.v
SKEW_GATE_DIR = $(BUILD)/gate-skew
SKEW_PACKAGES := rtl/ost_pkg.sv rtl/skew/ost_skew_pkg.sv
SKEW_SIGNOFF := layout-skew signoff-skew equivalence-skew equivalence-skew-synth equivalence-skew-route \
  gate-sim-skew reset-check-skew reset-outputs-skew

$(SKEW_SIGNOFF): MACROS =
$(SKEW_SIGNOFF): ADDITIONAL_LIBS =
$(SKEW_SIGNOFF): PNR_CONFIG = $(abspath syn/skew/config.mk)
$(SKEW_SIGNOFF): PNR_SDC = syn/ost_skew_top.sdc
$(SKEW_SIGNOFF): PNR_NICKNAME = ost_skew_top
$(SKEW_SIGNOFF): PNR_WORK = $(abspath $(BUILD))/pnr-skew
$(SKEW_SIGNOFF): PNR_CLEAR = $(shell sed -n -e 's/^export \([A-Z0-9_]*\) .*/\1/p' syn/config.mk)

.PHONY: pnr-skew $(SKEW_SIGNOFF)

pnr-skew:
	@status=0; \
	for step in synth-skew layout-skew signoff-skew equivalence-skew gate-sim-skew reset-check-skew; do \
	  echo "pnr-skew: $$step"; \
	  $(MAKE) --no-print-directory $$step || { echo "pnr-skew: $$step failed"; status=1; }; \
	done; \
	exit $$status

layout-skew:
	$(call pnr_run,$(SKEW_NETLIST))
	@echo "layout-skew: results in $(PNR_RESULTS)"

signoff-skew:
	syn/signoff_check $(PNR_REPORTS)

equivalence-skew: equivalence-skew-synth equivalence-skew-route

equivalence-skew-synth:
	$(call equivalence_run,$(SKEW_NETLIST),$(BUILD)/equivalence-skew/synth,ost_skew_top,$(SKEW_LIST),$(SKEW_SYNTH_DIR))

equivalence-skew-route:
	$(call equivalence_run,$(PNR_RESULTS)/6_final.v,$(BUILD)/equivalence-skew/route,ost_skew_top,$(SKEW_LIST),$(SKEW_SYNTH_DIR))

# The testbench sets the top's parameters, which a netlist no longer has, so the netlist's module
# is renamed and wrapped in one that takes them and refuses any but the production sizes.
gate-sim-skew:
	mkdir -p $(SKEW_GATE_DIR)
	sed -e 's/^module ost_skew_top(/module ost_skew_top_netlist(/' $(SKEW_NETLIST) > $(SKEW_GATE_DIR)/ost_skew_top_netlist.v
	$(call gate_sim_run,$(SKEW_GATE_DIR)/ost_skew_top_netlist.v syn/skew/ost_skew_netlist_top.sv,$(SKEW_GATE_DIR)/$(GATE_TEST),ost_skew_tb,dv/skew/tb/tb.f,$(SKEW_DV_CPP),$(GATE_SEED),+test=$(GATE_TEST) +seed=$(GATE_SEED),$(SKEW_PACKAGES))
	@grep "^PASS test=" $(SKEW_GATE_DIR)/$(GATE_TEST)/sim.log

reset-check-skew:
	$(call reset_check_run,$(SKEW_NETLIST),ost_skew_top,$(SKEW_SYNTH_DIR)/reset_check.txt)
	@head -n 3 $(SKEW_SYNTH_DIR)/reset_check.txt
	@$(MAKE) --no-print-directory reset-outputs-skew

reset-outputs-skew:
	$(call gate_sim_run,$(SKEW_NETLIST),$(SKEW_GATE_DIR)/reset_outputs,ost_skew_reset_tb,,syn/ost_skew_reset_tb.sv,1,,$(SKEW_PACKAGES))
	@grep "^PASS control outputs" $(SKEW_GATE_DIR)/reset_outputs/sim.log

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

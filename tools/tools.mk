# team tools, included by the Makefile
SIM ?= poppy
SYNTH ?= gatesyn
PNR ?= laypnr
EQCHECK ?= eqcheck

SIM_FLAGS ?=
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= medium

# sim_run: build dir, file lists, C++ sources, top, seed, plusargs, the module that starts in a
# random two-state (ost_top when left out), and the top's parameters as NAME=VALUE words.
# sim.status reads "refused" when the build failed.
sim_run = mkdir -p $(1) && \
  $(SIM) sim $(addprefix -f ,$(2)) $(3) --top $(4) --seed $(5) $(addprefix -G ,$(8)) \
    --two-state=random:$(5) --two-state-module $(or $(strip $(7)),ost_top) \
    --status $(1)/sim.status --status-ended $(SIM_FLAGS) $(6) > $(1)/sim.log 2>&1 || { tail -n 30 $(1)/sim.log; exit 1; }

# elab_run: file lists, top, build dir with the macro stubs in macros.v
elab_run = $(SYNTH) lint --top $(2) --rules chip --no-latches --portable --clock clk --reset rst_n \
  --threads $(SYNTH_THREADS) \
  --ours $(3)/macros.v $(addprefix --blackbox ,$(MACROS)) $(addprefix -f ,$(1)) \
  --lists $(3)/ --cases $(3)/cases.txt > $(3)/elab.log 2>&1 || { cat $(3)/elab.log; exit 1; }

# synth_run: file lists, top, build dir; libraries, LEFs and constraints from SYNTH_* variables
synth_run = SYNTH_TOP=$(2) SYNTH_OUT=$(3) SYNTH_LISTS="$(1)" SYNTH_LIBS="$(SYNTH_LIBS)" \
  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC=$(SYNTH_SDC) SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
  $(SYNTH) tools/synth.tcl > $(3)/synth.log 2>&1 || { tail -n 40 $(3)/synth.log; exit 1; }; \
  grep -h "FLOW-040" $(3)/synth.log || true

TEAM_TOOLS := $(SIM) $(SYNTH) $(PNR) $(EQCHECK)

# reset_check_run: netlist, top, report; register bits still unknown after RESET_CYCLES clocks of reset
RESET_CYCLES ?= 4
reset_check_run = $(SYNTH) reset-check $(addprefix --lib ,$(SLOW_CELL_LIBS)) \
  $(addprefix --macro-lib ,$(ADDITIONAL_LIBS)) --top $(2) --cycles $(RESET_CYCLES) \
  --reset rst_n --clock clk -o $(3) $(1) > $(3).log 2>&1 || { cat $(3).log; exit 1; }

# layout: the stock flow with the router in place of OpenROAD, from the synthesized netlist. The
# netlist and constraints are copied in as the flow's synthesis results, and -o keeps the flow from
# synthesizing again. The floorplan hook has the virtual clock of the port delays follow the
# latency of the clock tree from then on. The config, constraints, nickname and work folder are the
# INL engine's unless a target sets them, and PNR_CLEAR names exported variables that the flow must
# not inherit from the Makefile.
PNR_CORES ?= 3
PNR_CONFIG = $(abspath syn/config.mk)
PNR_SDC = $(SDC_FILE)
PNR_NICKNAME = $(DESIGN_NICKNAME)
PNR_CLEAR =
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_RESULTS = $(PNR_WORK)/results/$(PLATFORM)/$(PNR_NICKNAME)/base
PNR_REPORTS = $(PNR_WORK)/reports/$(PLATFORM)/$(PNR_NICKNAME)/base
PNR_STAGE ?= finish

# The clock tree's skew is bounded, because the virtual clock of the port delays spans the soonest
# register arrival and the latest early one over both corners, and a path from an input port to an
# output port must outlast that spread at BC. CTS_ARGS replaces the flow's own options, which come
# first here.
PNR_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 150

# another placement draw, for a check that a result holds apart from one placement (the router's
# own draw is 1)
PNR_SEED ?=

pnr_run = rm -rf $(PNR_WORK) && mkdir -p $(PNR_RESULTS) && \
  cp -p $(1) $(PNR_RESULTS)/1_2_yosys.v && cp -p $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc && \
  $(if $(PNR_CLEAR),env $(addprefix -u ,$(PNR_CLEAR))) \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
    FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(PNR_WORK) OPENROAD_EXE=$$(command -v $(PNR)) \
    NUM_CORES=$(PNR_CORES) POST_FLOORPLAN_TCL=$(abspath tools/hooks/floorplan.tcl) CTS_ARGS="$(PNR_CTS_ARGS)" \
    $(if $(PNR_SEED),GLOBAL_PLACEMENT_ARGS="-random_seed $(PNR_SEED)") \
    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc $(PNR_STAGE) > $(PNR_WORK)/flow.log 2>&1 || { tail -n 30 $(PNR_WORK)/flow.log; false; }

# equivalence_run: netlist, work dir, and for another block its top, file list and synthesis
# folder. The reference is the RTL as written, with the macros compared at their pins, and the
# synthesis stages guide the search.
EQCHECK_WALL ?= 3600
EQCHECK_LIBS = $(SLOW_CELL_LIBS) $(ADDITIONAL_LIBS)

# The skew calibrator's reference holds x at array reads whose index it cannot bound (the operand
# picks of the statistics, and a read in the update engine that can pass the end), so an x there
# lets any value of the netlist pass. Under free the netlist would have to match every value of it.
EQCHECK_GOLDEN_X = free
EQCHECK_GOLDEN_X_ost_skew_top = dont_care
equivalence_run = rm -rf $(2) && mkdir -p $(2)/in && \
  $(SYNTH) ref --top $(or $(3),ost_top) $(addprefix --lib ,$(EQCHECK_LIBS)) $(addprefix --blackbox ,$(MACROS)) \
    --ignore-assertions --findings $(2)/in/findings.txt -o $(2)/in/ref.v \
    $(shell sed -e 's,//.*,,' $(or $(4),$(RTL_LIST))) > $(2)/ref.log 2>&1 || { cat $(2)/ref.log; false; } && \
  cp $(1) $(2)/in/net.v && cp -r $(or $(5),$(BUILD)/synth)/stages $(2)/in/stages && \
  tools/eqcheck_job $(EQCHECK_WALL) $(or $(3),ost_top) $(or $(EQCHECK_GOLDEN_X_$(3)),$(EQCHECK_GOLDEN_X)) \
    $(EQCHECK_LIBS) > $(2)/job.yaml && \
  cd $(2) && { $(EQCHECK) --config job.yaml > eqcheck.out 2>&1 && status=0 || status=$$?; } && \
  { grep -h "Verdict" eqcheck.out || tail -n 5 eqcheck.out; } && exit $$status

# gate_sim_run: netlist, build dir, top, file lists, C++ sources, seed, plusargs, and the packages
# that the testbench imports (ost_pkg when left out). Registers start unknown, with the platform's
# cell models and no timing.
GATE_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
gate_sim_run = mkdir -p $(2) && \
  $(SIM) sim $(or $(8),rtl/ost_pkg.sv) $(1) $(GATE_CELL_MODELS) $(addprefix -f ,$(4)) $(5) --top $(3) --seed $(6) \
    -nospecify -D OST_NETLIST $(SIM_FLAGS) $(7) > $(2)/sim.log 2>&1 || { tail -n 30 $(2)/sim.log; false; }

# team tools, included by the Makefile
SIM ?= poppy
SYNTH ?= gatesyn
PNR ?= laypnr
EQCHECK ?= eqcheck

SIM_FLAGS ?=
SYNTH_THREADS ?= $(JOBS)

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
  $(SYNTH) tools/synth.tcl > $(3)/synth.log 2>&1 || { tail -n 40 $(3)/synth.log; exit 1; }

TEAM_TOOLS := $(SIM) $(SYNTH) $(PNR) $(EQCHECK)

# reset_check_run: netlist, top, report; register bits still unknown after RESET_CYCLES clocks of reset
RESET_CYCLES ?= 4
reset_check_run = $(SYNTH) reset-check $(addprefix --lib ,$(SLOW_CELL_LIBS)) \
  $(addprefix --macro-lib ,$(ADDITIONAL_LIBS)) --top $(2) --cycles $(RESET_CYCLES) \
  --reset rst_n --clock clk -o $(3) $(1) > $(3).log 2>&1 || { cat $(3).log; exit 1; }

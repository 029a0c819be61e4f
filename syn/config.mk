OST_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = ost_top
export DESIGN_NICKNAME = ost_top

export VERILOG_FILES := $(addprefix $(OST_HOME)/,$(shell sed -e 's,//.*,,' $(OST_HOME)/rtl/ost.f))
export SDC_FILE = $(OST_HOME)/syn/ost_top.sdc
export SYNTH_NETLIST_FILES = $(OST_HOME)/$(or $(BUILD),build)/synth/ost_top.v

# table and histogram memories
export MACROS = fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(OST_HOME)/syn/macro_place.tcl

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# timing repair
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# sign-off figures by corner
export POST_FINAL_REPORT_TCL = $(OST_HOME)/syn/signoff.tcl

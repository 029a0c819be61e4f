OST_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export PLATFORM = asap7
export DESIGN_NAME = ost_skew_top
export DESIGN_NICKNAME = ost_skew_top

export VERILOG_FILES := $(addprefix $(OST_HOME)/,$(shell sed -e 's,//.*,,' $(OST_HOME)/rtl/ost_skew.f))
export SDC_FILE = $(OST_HOME)/syn/ost_skew_top.sdc
export SYNTH_NETLIST_FILES = $(OST_HOME)/$(or $(BUILD),build)/synth-skew/ost_skew_top.v

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# timing repair
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# sign-off figures and worst paths by corner
export POST_FINAL_REPORT_TCL = $(OST_HOME)/syn/skew/final_report.tcl

export PLATFORM    = asap7
export DESIGN_NAME = sbr_lbist

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# The layout starts from the synthesized netlist that the caller gives in
# SYNTH_NETLIST_FILES. The sources are listed because the flow requires them.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell sed -e 's/\#.*//' $(REPO_DIR)/rtl/sbr_lbist.f))
export SDC_FILE      = $(SYN_DIR)/sbr_lbist.sdc

# timing at the slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# floorplan
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# slack by corner, constraint gaps and unrouted nets for the layout check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl

# hold repair aims at 20 ps, as in the hub
export HOLD_SLACK_MARGIN = 20

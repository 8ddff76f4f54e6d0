# Andradite-VCU layout on ASAP7

AVC_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
AVC_ROOT := $(abspath $(AVC_CONFIG_DIR)/../..)

# Netlist of make synth and the shared constraints
export PLATFORM = asap7
export DESIGN_NAME = avc_vcu
export DESIGN_NICKNAME = avc_vcu
AVC_NETLIST ?= $(AVC_ROOT)/build/synth/avc_vcu.v
export SYNTH_NETLIST_FILES = $(AVC_NETLIST)
export VERILOG_FILES = $(AVC_NETLIST)
export SDC_FILE = $(AVC_ROOT)/syn/avc_vcu.sdc

# Slow and fast corners
# Timing-driven steps work at the slow corner, and every repair and report
# covers both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Timing repair
# Every violating end is repaired, and hold gets a small margin because the
# fast corner is timed on extracted wires only at the end.
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 5

# Sign-off figures for the report check
export POST_FINAL_REPORT_TCL = $(AVC_CONFIG_DIR)signoff.tcl
export AVC_SIGNOFF_PATHS = i_disp o_disp_ready

# One unit of bt_l2 through the whole flow, from synthesis to the routed design.
# PNR_DIR is the unit's run folder, which make pnr fills with the sources, files.txt,
# params.txt and a copy of syn/config.mk.
export SYNTH_TOP := $(PNR_TOP)
export SYNTH_PARAMS := $(shell cat $(PNR_DIR)/params.txt)
SYNTH_DIR := $(PNR_DIR)
include $(PNR_DIR)/synth_config.mk

export DESIGN_NICKNAME = $(PNR_UNIT)
export SDC_FILE = $(PNR_DIR)/constraints.sdc

# Every run, bt_l2 included, takes its parameters from the unit table, and the banks of bt_l2
# are black boxes here, so the shared bank body of make synth does not apply.
export VERILOG_TOP_PARAMS = $(SYNTH_PARAMS)
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_CANONICALIZE_TCL =

# GLUE
export PNR_BLACKBOXES := $(shell cat $(PNR_DIR)/blackboxes.txt)
ifneq ($(strip $(PNR_BLACKBOXES)),)
export PNR_GLUE_TOP = $(PNR_TOP)
export PNR_GLUE_WIRES = $(PNR_DIR)/wires_only.txt
export SYNTH_CANONICALIZE_TCL = $(PNR_DIR)/glue.tcl
endif

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT = 100

# Hold is repaired at both corners after clock tree synthesis and global route, and the
# margins keep small negative figures from slipping through the estimates to the routed design.
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 20

# ROUTING
export ROUTING_LAYER_ADJUSTMENT = 0.25

# BOUNDARY
export PNR_BOUNDARY = $(PNR_DIR)/boundary.txt

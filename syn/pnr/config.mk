# One unit of bt_l2 through the whole flow, from synthesis to the routed design.
# PNR_DIR is the unit's run folder, which make pnr fills with the sources, files.txt,
# params.txt and a copy of syn/config.mk.
export SYNTH_TOP := $(PNR_TOP)
export SYNTH_PARAMS := $(shell cat $(PNR_DIR)/params.txt)
SYNTH_DIR := $(PNR_DIR)
include $(PNR_DIR)/synth_config.mk

export DESIGN_NICKNAME = $(PNR_UNIT)
export SDC_FILE = $(PNR_DIR)/constraints.sdc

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

# Router block, one router of the 6x6 minimum build

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = wp_router
export DESIGN_NICKNAME = wp_router_min
export VERILOG_TOP_PARAMS = MESH_X 6 MESH_Y 6 HOP_LIMIT 1
export SDC_FILE = $(SYN_DIR)/router/constraint.sdc

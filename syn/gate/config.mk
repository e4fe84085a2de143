# Router of the 2x2 minimum build, flat, for the harness case on its netlist

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = wp_router
export DESIGN_NICKNAME = wp_router_2x2_min
export VERILOG_TOP_PARAMS = MESH_X 2 MESH_Y 2 HOP_LIMIT 1
export SDC_FILE = $(SYN_DIR)/router/constraint.sdc

# Flatten the router, so its netlist is one module that takes the place of the RTL router
export SYNTH_HIERARCHICAL = 0

# Compute node block with its interfaces and clock crossings

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = wp_node
export DESIGN_NICKNAME = wp_node_compute
export VERILOG_TOP_PARAMS = MESH_X 6 MESH_Y 6 NODE_KIND wp_pkg::KIND_COMPUTE
export SDC_FILE = $(SYN_DIR)/node/constraint.sdc

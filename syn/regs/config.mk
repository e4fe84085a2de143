# Register block of the 6x6 default build

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = wp_regs
export DESIGN_NICKNAME = wp_regs
export VERILOG_TOP_PARAMS = MESH_X 6 MESH_Y 6 HOP_LIMIT 4
export SDC_FILE = $(SYN_DIR)/regs/constraint.sdc

# Router block on ASAP7, one mesh-interior router of the 6x6 default build

SYN_ROUTER_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_ROOT := $(abspath $(SYN_ROUTER_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = wp_router
export DESIGN_NICKNAME = wp_router

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(PROJECT_ROOT)/rtl/wp_pkg.sv \
  $(PROJECT_ROOT)/rtl/common/wp_rr_arbiter.sv \
  $(addprefix $(PROJECT_ROOT)/,$(shell cat $(PROJECT_ROOT)/rtl/router/router.f))
export VERILOG_TOP_PARAMS = MESH_X 6 MESH_Y 6 NODE_ID 14 HOP_LIMIT 4
export SDC_FILE = $(SYN_ROUTER_DIR)/constraint.sdc

export CORNER = WC
export ADDER_MAP_FILE :=
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# Layout blocks of the 3x3 mesh

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

PNR_BLOCK ?= router_credit

MESH_PARAMS = MESH_X 3 MESH_Y 3
ROUTER_PARAMS = HOP_LIMIT 4

# Router units at the default hop limit
PNR_TOP_router_input = wp_router_input
PNR_PARAMS_router_input = $(MESH_PARAMS) $(ROUTER_PARAMS) PLAN_AHEAD 1
PNR_TOP_router_alloc = wp_router_alloc
PNR_PARAMS_router_alloc = $(ROUTER_PARAMS)
PNR_TOP_router_setup = wp_router_setup
PNR_PARAMS_router_setup = $(ROUTER_PARAMS)
PNR_TOP_router_bypass = wp_router_bypass
PNR_PARAMS_router_bypass = $(ROUTER_PARAMS)
PNR_TOP_router_credit = wp_router_credit
PNR_PARAMS_router_credit = $(ROUTER_PARAMS)
PNR_TOP_router_xbar = wp_router_xbar
PNR_PARAMS_router_xbar = $(ROUTER_PARAMS)

# Reorder buffer data array with its register file macros
PNR_TOP_rob_ram = wp_ram_1r1w
PNR_PARAMS_rob_ram = DEPTH 256 WIDTH 256

# Clock crossing of a wide initiator port, width converter and register block
PNR_TOP_cdc = wp_axi_cdc
PNR_TOP_dwc = wp_axi_dwc
PNR_TOP_regs = wp_regs
PNR_PARAMS_regs = $(MESH_PARAMS) $(ROUTER_PARAMS)

ifeq ($(PNR_TOP_$(PNR_BLOCK)),)
  $(error PNR_BLOCK $(PNR_BLOCK) is not a layout block)
endif

export DESIGN_NAME = $(PNR_TOP_$(PNR_BLOCK))
export DESIGN_NICKNAME = $(PNR_BLOCK)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS_$(PNR_BLOCK))
export SDC_FILE = $(SYN_DIR)/pnr/constraint.sdc

# Flatten each block, which is one unit
export SYNTH_HIERARCHICAL = 0

# Give the small units room for their pins and the power grid
PNR_UTILIZATION_router_credit = 20
PNR_UTILIZATION_router_bypass = 30
PNR_UTILIZATION_router_setup = 30
PNR_UTILIZATION_router_xbar = 30
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_BLOCK)),50)

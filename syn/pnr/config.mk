# Layout blocks of the 3x3 mesh

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

PNR_BLOCK ?= router_credit

MESH_PARAMS = MESH_X 3 MESH_Y 3
NODE_TABLE_PARAMS = NODE_TABLE wp_pkg::default_node_table(3,3,0)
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

# Initiator interface units, with the reorder buffer data array and its register file macros
PNR_TOP_ini_rd_table = wp_ni_rob_rd_table
PNR_PARAMS_ini_rd_table = $(NODE_TABLE_PARAMS)
PNR_TOP_ini_rd_chunk = wp_ni_rob_rd_chunk
PNR_TOP_ini_slots = wp_ni_rob_slots
PNR_PARAMS_ini_slots = SLOTS 48
PNR_TOP_ini_wr_table = wp_ni_rob_wr_table
PNR_PARAMS_ini_wr_table = $(NODE_TABLE_PARAMS)
PNR_TOP_ini_wbuf = wp_ni_init_wbuf
PNR_TOP_ini_inject = wp_ni_init_inject
PNR_TOP_ini_qos = wp_qos_reg
PNR_TOP_ini_rsp = wp_ni_rob_rsp
PNR_TOP_ini_rpath = wp_ni_rob_rpath
PNR_TOP_ini_stat = wp_ni_init_stat
PNR_TOP_rob_ram = wp_ram_1r1w
PNR_PARAMS_rob_ram = DEPTH 256 WIDTH 256

# Target interface units of an HBM node
PNR_TOP_tgt_intake = wp_ni_targ_intake
PNR_TOP_tgt_issue = wp_ni_targ_issue
PNR_PARAMS_tgt_issue = BUFFERS 32
PNR_TOP_tgt_wgen = wp_ni_targ_wgen
PNR_TOP_tgt_rd_table = wp_ni_targ_table
PNR_PARAMS_tgt_rd_table = ENTRIES 64 RESERVE 16 FILL_STAGE 1
PNR_TOP_tgt_wr_table = wp_ni_targ_table
PNR_PARAMS_tgt_wr_table = ENTRIES 32 RESERVE 8 FILL_STAGE 0
PNR_TOP_tgt_rdata = wp_ni_targ_rdata
PNR_PARAMS_tgt_rdata = ENTRIES 64 BUFFERS 32 RESERVE 4
PNR_TOP_tgt_inject = wp_ni_targ_inject
PNR_PARAMS_tgt_inject = RD_ENTRIES 64 WR_ENTRIES 32 BUFFERS 32

# Node attachment, clock crossing of a wide initiator port, width converter, fence of a wide
# subordinate port, register block
PNR_TOP_node_inject = wp_node_inject
PNR_TOP_node_eject = wp_node_eject
PNR_TOP_cdc = wp_axi_cdc
PNR_TOP_dwc = wp_axi_dwc
PNR_TOP_port_fence = wp_axi_port_fence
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

# Give the small units room for their pins and the power grid. The router units carry whole
# links and setup requests on their ports, so their size is set by the pins.
PNR_UTILIZATION_router_credit = 20
PNR_UTILIZATION_router_bypass = 15
PNR_UTILIZATION_router_setup = 15
PNR_UTILIZATION_router_xbar = 15
PNR_UTILIZATION_ini_stat = 20
PNR_UTILIZATION_rob_ram = 25
PNR_UTILIZATION_tgt_inject = 35

# Size the port fence by its 1,500 pins and the hold buffers of its request and response paths,
# which pass the unit from port to port. At 50 percent the hold buffers found no legal sites
# (DPL-0036), and at 30 percent the global route stopped for congestion (GRT-0116).
PNR_UTILIZATION_port_fence = 15

# Leave node_inject room for the hold buffers of its 20 ps hold margin, which found no legal
# sites in clock tree synthesis at 50 percent (DPL-0036)
PNR_UTILIZATION_node_inject = 40

export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_BLOCK)),50)

# Place the 6,136 pins of tgt_inject on M4 and M6 at the sides and M5 and M7 at the top and
# bottom. On M4 and M5 alone they need a perimeter of about 300 um, which the unit reaches only
# at 12 percent, where its wires from pin to pin grow so long that buffering after placement
# did not finish in 72 minutes.
PNR_PIN_LAYERS_H_tgt_inject = M4 M6
PNR_PIN_LAYERS_V_tgt_inject = M5 M7
export IO_PLACER_H = $(or $(PNR_PIN_LAYERS_H_$(PNR_BLOCK)),M4)
export IO_PLACER_V = $(or $(PNR_PIN_LAYERS_V_$(PNR_BLOCK)),M5)

# Place pins one track apart, twice as dense as the default
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Raise the buffer limit of timing repair after clock tree synthesis and global route
export PRE_CTS_TCL = $(SYN_DIR)/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr/repair.tcl

# Mark the link drivers of router_xbar dont-touch before the floorplan removes buffers
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/pnr/dont_touch.tcl

# Repair hold to 20 ps above zero. The repair after global route leaves paths at zero on
# estimated wires, and the detailed route took them to -1.6 to -16.9 ps at the BC corner (a flit
# output flop of node_inject, the macro write address of ini_rd_chunk, the urgency outputs of
# ini_qos, the valid outputs of tgt_issue and tgt_wgen).
export HOLD_SLACK_MARGIN = 20

# Put no buffer on the ports of a unit, which are nets between units in the layout of a whole
# node or router, where a buffer at each end would not sit. The register block keeps its port
# buffers, because its ports drive wires across the die.
export DONT_BUFFER_PORTS = $(if $(filter regs,$(PNR_BLOCK)),0,1)

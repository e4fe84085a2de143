# ASAP7 settings shared by every block

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Every register file and one-port RAM that the wrappers under asap7/ can place. Synthesis
# keeps only the macros that a block instantiates.
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

# Keep the module hierarchy, so the reports give cells per unit and abc works on one unit at a time
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

# Read every design file once and swap the behavioural RAMs, register array and link buffer for
# their ASAP7 versions, the macros, the clock-gated entries and the fixed link drivers
RTL_LISTS = wp_noc.f router/router.f cdc/cdc.f ni/ni_init.f ni/ni_targ.f regs/regs.f \
  dwc/dwc.f top/top.f
PLATFORM_MODELS = wp_ram_1r1w.sv wp_ram_1p.sv wp_reg_array.sv wp_link_buf.sv
RTL_FILES = $(sort $(filter-out -f %.f,$(shell cat $(addprefix $(PROJECT_ROOT)/rtl/,$(RTL_LISTS)))))
export VERILOG_FILES = \
  $(addprefix $(PROJECT_ROOT)/,$(filter-out $(addprefix %/,$(PLATFORM_MODELS)),$(RTL_FILES))) \
  $(addprefix $(SYN_DIR)/asap7/,$(filter $(PLATFORM_MODELS),$(notdir $(RTL_FILES))))

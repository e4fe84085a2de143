# Woodpecker-NoC

BUILD ?= default
SEED ?= 1
BUILDS ?= default min
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

export TMPDIR := /tmp

ifeq ($(BUILD),min)
  TOP_PARAMS := HOP_LIMIT=1 HAS_REGULATORS=0 HAS_CDC=0
else
  TOP_PARAMS :=
endif

BUILD_DIR := build/$(BUILD)
RTL_F := rtl/wp_noc.f
VLT_WAIVERS := lint/verilator.vlt

# Verilator options shared by every testbench
VERILATOR_TB_FLAGS := --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(JOBS) -O2 \
  -CFLAGS -O1 -CFLAGS -std=c++17
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

TEST_TARGETS :=
BUILD_INDEPENDENT_TARGETS :=

.PHONY: all lint elab test model help clean
all: lint test elab

include $(sort $(wildcard dv/*/test.mk))
-include model/model.mk

# Lint: Verilator -Wall and slang on every shipped build
lint:
	@for build in $(BUILDS); do $(MAKE) --no-print-directory lint-one BUILD=$$build || exit 1; done

.PHONY: lint-one
lint-one:
	@echo "lint: verilator -Wall ($(BUILD) build)"
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(RTL_F) --top-module wp_noc \
	  $(addprefix -G,$(TOP_PARAMS))
	@echo "lint: slang ($(BUILD) build)"
	$(SLANG) --quiet -f $(RTL_F) --top wp_noc $(addprefix -G ,$(TOP_PARAMS))
	@echo "lint: $(BUILD) build clean"

# Elaboration: Yosys reads the whole design and checks for latches, loops and bad nets
elab:
	@for build in $(BUILDS); do $(MAKE) --no-print-directory elab-one BUILD=$$build || exit 1; done

.PHONY: elab-one
elab-one:
	@mkdir -p $(BUILD_DIR)
	@echo "elab: yosys ($(BUILD) build)"
	$(YOSYS) -q -l $(BUILD_DIR)/elab.log -c scripts/elab.tcl -- $(RTL_F) "$(TOP_PARAMS)"
	@echo "elab: $(BUILD) build clean"

# Tests: every unit and top-level test on every build, one summary line at the end
test:
	@BUILDS="$(BUILDS)" SEED=$(SEED) \
	  BUILD_INDEPENDENT="$(BUILD_INDEPENDENT_TARGETS)" \
	  scripts/run_tests.sh $(TEST_TARGETS)

help:
	@echo "make lint test elab [BUILD=default|min] [SEED=N]"
	@echo "test targets: $(TEST_TARGETS)"

clean:
	rm -rf build

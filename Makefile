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

# Verilator options shared by every testbench. The generated C++ of a testbench compiles several
# times faster unoptimized, which outweighs the slower runs of the unit tests.
TB_OPT ?= -O0
VERILATOR_TB_FLAGS := --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(JOBS) -O2 \
  -CFLAGS $(TB_OPT) -CFLAGS -std=c++17
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

TEST_TARGETS :=
BUILD_INDEPENDENT_TARGETS :=

.PHONY: all lint elab test model mutants help clean
all: lint test elab

include $(sort $(wildcard dv/*/test.mk))
-include model/model.mk
-include formal/formal.mk
-include syn/syn.mk
-include cov/coverage.mk

# Lint: Verilator -Wall and slang on every shipped build
lint:
	@$(MAKE) --no-print-directory -j2 $(addprefix lint-build-,$(BUILDS))

lint-build-%:
	@$(MAKE) --no-print-directory lint-one BUILD=$*

.PHONY: lint-one
lint-one:
	@echo "lint: verilator -Wall ($(BUILD) build)"
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(RTL_F) --top-module wp_noc \
	  $(addprefix -G,$(TOP_PARAMS))
	@echo "lint: slang ($(BUILD) build)"
	$(SLANG) --quiet -f $(RTL_F) --top wp_noc $(addprefix -G ,$(TOP_PARAMS))
	@echo "lint: $(BUILD) build clean"

# Elaboration: Yosys reads the whole design, and checks the 2x2 mesh, which holds
# every module and node kind, for latches, loops and bad nets (the flat check of
# the 6x6 mesh takes longer than the per-landing budget)
elab:
	@$(MAKE) --no-print-directory -j2 $(addprefix elab-build-,$(BUILDS))

elab-build-%:
	@$(MAKE) --no-print-directory elab-one BUILD=$*

.PHONY: elab-one
elab-one:
	@mkdir -p $(BUILD_DIR)
	@echo "elab: yosys reads the 6x6 design ($(BUILD) build)"
	$(YOSYS) -q -l $(BUILD_DIR)/elab-read.log -c scripts/elab.tcl -- $(RTL_F) read "$(TOP_PARAMS)"
	@echo "elab: yosys checks latches, loops and nets on the 2x2 mesh ($(BUILD) build)"
	$(YOSYS) -q -l $(BUILD_DIR)/elab-check.log -c scripts/elab.tcl -- $(RTL_F) check \
	  "$(TOP_PARAMS) MESH_X=2 MESH_Y=2"
	@echo "elab: $(BUILD) build clean"

# Tests: every unit and top-level test on every build, one summary line at the end
test:
	@BUILDS="$(BUILDS)" SEED=$(SEED) \
	  BUILD_INDEPENDENT="$(BUILD_INDEPENDENT_TARGETS)" \
	  scripts/run_tests.sh $(TEST_TARGETS)

# Mutants: apply each row of dv/mutants.tsv to a copy and run the test named there
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) scripts/mutants.sh run

# The rows of units whose own tests pass run with every landing
MUTANT_CI_UNITS := cdc dwc ni_init ni_targ regs
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
TEST_TARGETS += test-mutants
BUILD_INDEPENDENT_TARGETS += test-mutants

.PHONY: test-mutants
test-mutants:
	@MUTANT_UNITS="$(MUTANT_CI_UNITS)" MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_BUILD_JOBS=1 \
	  scripts/mutants.sh run

help:
	@echo "make lint test elab [BUILD=default|min] [SEED=N]"
	@echo "test targets: $(TEST_TARGETS)"

clean:
	rm -rf build

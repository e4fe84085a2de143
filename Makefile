# Woodpecker-NoC

BUILD ?= default
SEED ?= 1
BUILDS ?= default min
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

export TMPDIR := /tmp

# Cache compiled objects in the build folder, so testbench builds share the Verilator runtime
# and a mutant build recompiles only what its fault changed. Paths below the base folder are
# hashed as relative paths, so that a mutant copy in build/mutants hits the objects of this tree.
ifneq ($(shell command -v ccache),)
  export OBJCACHE ?= ccache
  export CCACHE_DIR ?= $(CURDIR)/build/ccache
  export CCACHE_BASEDIR ?= $(CURDIR)
endif

# Run lint, test and elab side by side when only they and the coverage and formal checks are
# named. The tests keep most cores busy, and lint and elaboration are single-threaded jobs that
# fill the gaps. A lint or Yosys job of the 6x6 mesh takes about 3 GB, so unless lint or elab
# runs alone, each of them runs one job at a time. The formal subset starts with the tests,
# because its proofs are the longest single jobs of the run.
PER_LANDING_GOALS := $(or $(MAKECMDGOALS),all)
ifeq ($(filter-out all lint test elab coverage formal-ci,$(PER_LANDING_GOALS)),)
  MAKEFLAGS += -j$(shell echo $$(( $(JOBS) + 1 )))
  ifneq ($(filter-out lint elab,$(PER_LANDING_GOALS))$(word 2,$(PER_LANDING_GOALS)),)
    .NOTPARALLEL: lint elab
  endif
endif

ifeq ($(BUILD),min)
  TOP_PARAMS := HOP_LIMIT=1 HAS_REGULATORS=0 HAS_CDC=0
else
  TOP_PARAMS :=
endif

BUILD_DIR := build/$(BUILD)
RTL_F := rtl/wp_noc.f
VLT_WAIVERS := lint/verilator.vlt

# Verilator options shared by every testbench. The generated C++ of a testbench compiles several
# times faster unoptimized, which outweighs the slower runs of the unit tests. The optimization
# level is passed to the model's make as OPT_FAST, OPT_SLOW and OPT_GLOBAL, because a level in
# -CFLAGS would override all three and the harness optimizes only the evaluation code. Each
# generated file is compiled on its own, so the compiler cache can reuse all but the files that
# a mutant changes.
TB_OPT ?= -O0
VERILATOR_TB_FLAGS := --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(JOBS) -O2 --output-groups 0 -CFLAGS -std=c++17 \
  -MAKEFLAGS OPT_FAST=$(TB_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=$(TB_OPT)
SEED_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)
SIM_ARGS = $(SEED_ARGS) $(COV_SIM_ARG)

# Wall-clock limit of one unit or mesh case, with room for a loaded two-core machine
CASE_TIMEOUT ?= 900

# Run each case of a unit testbench into its own log and print its verdict. The arguments are
# the unit, the binary, the log folder, the prefix of the verdict names, the cases and any extra
# simulator arguments. A case passes when it exits cleanly, prints its PASS line and logs no error.
define run_cases
status=0; \
for name in $(5); do \
  echo "$(1): running $$name"; \
  timeout $(CASE_TIMEOUT) $(2) +case=$$name $(SIM_ARGS) $(6) >$(3)/$$name.log 2>&1; \
  code=$$?; \
  grep -E '^(ERROR|FIGURE)|%Error|%Warning' $(3)/$$name.log | head -n 20; \
  if [ $$code -eq 0 ] && grep -qx "PASS $(4)$$name" $(3)/$$name.log && ! grep -q '%Error' $(3)/$$name.log; then \
    echo "PASS $(4)$$name"; \
  else \
    echo "FAIL $(4)$$name"; status=1; \
  fi; \
done; \
exit $$status
endef

TEST_TARGETS :=
BUILD_INDEPENDENT_TARGETS :=

.PHONY: all lint elab test model mutants help clean
all: lint test elab

include cov/coverage.mk
include $(sort $(wildcard dv/*/test.mk))
-include model/model.mk
-include formal/formal.mk
-include syn/syn.mk
-include syn/pnr.mk

# The builds of formal-sva queue behind the test targets, which make otherwise starts after
# them because they wait for test-start. On fewer than four cores the proofs wait for the
# tests. They stop at a wall-clock limit, which they would spend waiting for a core beside the
# tests.
ifneq ($(filter test,$(PER_LANDING_GOALS)),)
  $(FORMAL_SVA_RUNS): | test-start
  ifeq ($(shell [ $(JOBS) -lt 4 ] && echo small),small)
    formal-ci-proofs: | test
  endif
endif

# Lint: Verilator -Wall and slang on every shipped build
lint: $(addprefix lint-build-,$(BUILDS))

# A lint run of Verilator goes through most of the model build. Statement reordering takes about a
# third of it and gave the same warnings on and off, so it is turned off. Inlining and unrolling
# stay on, because the combinational loop warnings depend on them.
VLT_LINT_FLAGS := -fno-reorder

lint-build-%:
	@$(MAKE) --no-print-directory lint-one BUILD=$*

.PHONY: lint-one
lint-one:
	@echo "lint: verilator -Wall ($(BUILD) build)"
	$(VERILATOR) --lint-only -Wall $(VLT_LINT_FLAGS) $(VLT_WAIVERS) -f $(RTL_F) --top-module wp_noc \
	  $(addprefix -G,$(TOP_PARAMS))
	@echo "lint: slang ($(BUILD) build)"
	$(SLANG) --quiet -f $(RTL_F) --top wp_noc $(addprefix -G ,$(TOP_PARAMS))
	@echo "lint: $(BUILD) build clean"

# Elaboration: Yosys reads the whole design, and checks the 2x2 mesh, which holds
# every module and node kind, for latches, loops and bad nets (the flat check of
# the 6x6 mesh takes longer than the per-landing budget). The read and the check
# are independent, so they run side by side.
elab: $(foreach build,$(BUILDS),elab-read-$(build) elab-check-$(build))

elab-read-%:
	@$(MAKE) --no-print-directory elab-read-one BUILD=$*

elab-check-%:
	@$(MAKE) --no-print-directory elab-check-one BUILD=$*

.PHONY: elab-read-one elab-check-one
elab-read-one:
	@mkdir -p $(BUILD_DIR)
	@echo "elab: yosys reads the 6x6 design ($(BUILD) build)"
	$(YOSYS) -q -l $(BUILD_DIR)/elab-read.log -c scripts/elab.tcl -- $(RTL_F) read "$(TOP_PARAMS)"
	@echo "elab: 6x6 design read ($(BUILD) build)"

elab-check-one:
	@mkdir -p $(BUILD_DIR)
	@echo "elab: yosys checks latches, loops and nets on the 2x2 mesh ($(BUILD) build)"
	$(YOSYS) -q -l $(BUILD_DIR)/elab-check.log -c scripts/elab.tcl -- $(RTL_F) check \
	  "$(TOP_PARAMS) MESH_X=2 MESH_Y=2"
	@echo "elab: 2x2 mesh clean ($(BUILD) build)"

TEST_TARGETS += test-mutants
BUILD_INDEPENDENT_TARGETS += test-mutants

# Tests: every target on every build, each into its own log, then one summary. The harness
# and mesh targets have the longest builds and go first, and the mutant rows wait for the unit
# tests, whose builds fill the compiler cache that the mutant builds reuse.
TEST_LOGS := build/logs
TEST_HEAVY := test-top test-mesh
TEST_LAST := test-mutants
test_runs = $(foreach target,$(1),$(foreach build,$(if $(filter $(target),$(BUILD_INDEPENDENT_TARGETS)),$(firstword $(BUILDS)),$(BUILDS)),run.$(target).$(build)))
HEAVY_RUNS := $(call test_runs,$(filter $(TEST_HEAVY),$(TEST_TARGETS)))
LIGHT_RUNS := $(call test_runs,$(filter-out $(TEST_HEAVY) $(TEST_LAST),$(TEST_TARGETS)))
LAST_RUNS := $(call test_runs,$(filter $(TEST_LAST),$(TEST_TARGETS)))
TEST_RUNS := $(HEAVY_RUNS) $(LIGHT_RUNS) $(LAST_RUNS)

.PHONY: test-start $(TEST_RUNS)
test: $(TEST_RUNS)
	@scripts/run_tests.sh $(TEST_RUNS:run.%=%)

test-start:
	@rm -rf $(TEST_LOGS) $(COV_DATA)
	@mkdir -p $(TEST_LOGS) $(COV_DATA)
	@if [ "$(OBJCACHE)" = ccache ]; then ccache --zero-stats >/dev/null; fi
	@echo "tests: $(words $(TEST_RUNS)) target runs, seed $(SEED)"

# Give a heavy target two to four threads, and the others two. A run always succeeds here,
# and the summary reads its status file. The tests run at a lower priority, so that a proof
# beside them keeps its core and finishes inside its wall-clock limit.
HEAVY_THREADS := $(if $(filter 1 2 3,$(JOBS)),2,$(if $(filter 4 5,$(JOBS)),$(JOBS),4))

# Record the user and system time of every run with its status, when GNU time is installed
CPU_TIME := $(wildcard /usr/bin/time)

$(TEST_RUNS): run.%: | test-start
	@set -- $(subst ., ,$*); \
	threads=$(if $(filter $(TEST_HEAVY:%=run.%.%),$@),$(HEAVY_THREADS),2); \
	echo "=== $$1 ($$2 build) started"; \
	start=$$(date +%s); \
	$(if $(CPU_TIME),$(CPU_TIME) -f '%U %S' -o $(TEST_LOGS)/$*.log.cpu) \
	  nice -n 10 $(MAKE) --no-print-directory $$1 BUILD=$$2 SEED=$(SEED) JOBS=$$threads \
	  >$(TEST_LOGS)/$*.log 2>&1; \
	echo $$? >$(TEST_LOGS)/$*.log.status; \
	cpu=$$(awk 'END { printf ", %.0f s of processor time", $$1 + $$2 }' $(TEST_LOGS)/$*.log.cpu 2>/dev/null); \
	echo "=== $$1 ($$2 build) finished after $$(( $$(date +%s) - start )) s$$cpu"

$(LAST_RUNS): | $(LIGHT_RUNS)

# Mutants: apply each row of dv/mutants.tsv to a copy and run the test named there. The rows of
# units whose own tests pass run with every landing.
MUTANT_CI_UNITS := cdc dwc ni_init ni_targ regs router top
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
mutant_rows = $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ && ("$(1)" == "" || index(" $(1) ", " " $$3 " ")) { print $$1 }' dv/mutants.tsv)
MUTANT_ALL := $(call mutant_rows,)
MUTANT_CI := $(call mutant_rows,$(MUTANT_CI_UNITS))

ifeq ($(MAKECMDGOALS),mutants)
  MAKEFLAGS += -j$(MUTANT_JOBS)
endif

.PHONY: mutants test-mutants $(MUTANT_ALL:%=mutant-%)
mutants: $(MUTANT_ALL:%=mutant-%)
	@scripts/mutants.sh count $(MUTANT_ALL)

test-mutants: $(MUTANT_CI:%=mutant-%)
	@scripts/mutants.sh count $(MUTANT_CI)

$(MUTANT_ALL:%=mutant-%): mutant-%:
	@scripts/mutants.sh run $*

help:
	@echo "make lint test elab [BUILD=default|min] [SEED=N]"
	@echo "lint, test and elab run side by side when named together"
	@echo "make coverage runs the tests and reports their coverage, COVERAGE=0 leaves it out"
	@echo "make formal-ci runs the per-landing proofs: $(FORMAL_CI_TASKS)"
	@echo "test targets: $(TEST_TARGETS)"

clean:
	rm -rf build

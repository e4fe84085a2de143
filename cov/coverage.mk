# Line, branch and cover point coverage of the RTL

# Instrument every test build and give every simulation its own data file, so that make
# coverage reads the runs of make test and needs no build or run of its own. COVERAGE=0 leaves
# the instrumentation out of a quick local run.
COVERAGE ?= 1
COV_DATA := $(CURDIR)/build/cov/data
COV_FLAGS := --coverage-line --coverage-user cov/wp_cov_scope.vlt
ifeq ($(COVERAGE),1)
  VERILATOR_TB_FLAGS += $(COV_FLAGS)
  COV_SIM_ARG = +verilator+coverage+file+$$(mktemp -u -p $(COV_DATA))
  COV_POINTS := cov/wp_cover_points.sv
  COV_POINTS_NI_INIT := cov/wp_cover_ni_init.sv
  COV_DUMP_SV := cov/wp_cov_dump.sv
  COV_DUMP_CPP := cov/wp_cov_dump.cpp
  export COV_DATA
  $(shell mkdir -p $(COV_DATA))
endif

.PHONY: coverage
coverage: test
	@scripts/coverage.sh

# Leave the 6x6 harness and mesh builds uninstrumented, because instrumenting them costs more
# build and run time than any other part of the tests. The other runs must still hit every
# cover point and keep lines and branches above the goal. COV_6X6=1 instruments them again.
COV_6X6 ?= 0
cov_off_6x6 = $(if $(filter 1,$(COV_6X6)),$(1),$(filter-out $(COV_FLAGS) $(COV_DUMP_SV) $(COV_DUMP_CPP) \
  $(abspath $(COV_DUMP_CPP)) $(COV_POINTS_NI_INIT) $(COV_POINTS),$(1)))

# Line, branch and cover point coverage of the RTL

# Instrument every test build and give every simulation its own data file, so that make
# coverage reads the runs of make test and needs no build or run of its own. COVERAGE=0 leaves
# the instrumentation out of a quick local run.
COVERAGE ?= 1
COV_DATA := $(CURDIR)/build/cov/data
ifeq ($(COVERAGE),1)
  VERILATOR_TB_FLAGS += --coverage-line --coverage-user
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

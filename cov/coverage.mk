# Line and branch coverage of the RTL, outside the per-landing tests

.PHONY: coverage
coverage:
	@VERILATOR_TB_FLAGS="$(VERILATOR_TB_FLAGS) --coverage-line --coverage-user" scripts/coverage.sh

`verilator_config
// Package constants and helper functions are shared by every build, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*wp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*wp_axi_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*wp_pkg.sv"

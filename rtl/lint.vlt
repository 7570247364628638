`verilator_config
// Package constants serve units that a given build may not contain.
lint_off -rule UNUSEDPARAM -file "*cv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*cv_secded_pkg.sv"

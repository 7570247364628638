`verilator_config
// Package constants serve units that a given build may not contain.
lint_off -rule UNUSEDPARAM -file "*cv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*cv_secded_pkg.sv"
// The interleave loop folds away where a constant row is packed.
lint_off -rule UNUSEDLOOP -file "*cv_row_pkg.sv"

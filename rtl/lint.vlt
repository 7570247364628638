`verilator_config
// Package constants serve units that a given build may not contain.
lint_off -rule UNUSEDPARAM -file "*cv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*cv_secded_pkg.sv"
// The SEFI watchdog that compares heartbeats is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*cv_lane_mon_if.sv" -match "*heartbeat*"
// The interleave loop folds away where a constant row is packed.
lint_off -rule UNUSEDLOOP -file "*cv_row_pkg.sv"
// The sequencer's step results go to the SEFI watchdog, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*cv_recover_if.sv" -match "*restart*"
lint_off -rule UNUSEDSIGNAL -file "*cv_recover_if.sv" -match "*rollback_done*"
lint_off -rule UNUSEDSIGNAL -file "*cv_recover_if.sv" -match "*state_odd*"
lint_off -rule UNUSEDSIGNAL -file "*cv_recover_if.sv" -match "*step_missed*"

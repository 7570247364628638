`verilator_config
// Scoreboards and counters of the unit benches are updated with blocking assignments in clocked
// blocks, so later statements of the same cycle see the update.
lint_off -rule BLKSEQ -file "*dv/unit/cv_event_log_tb.sv"
lint_off -rule BLKSEQ -file "*dv/unit/cv_hold_buffer_tb.sv"
lint_off -rule BLKSEQ -file "*dv/unit/cv_lane_tb.sv"
lint_off -rule BLKSEQ -file "*dv/unit/cv_undo_log_tb.sv"
lint_off -rule BLKSEQ -file "*dv/unit/cv_voter_tb.sv"
lint_off -rule BLKSEQ -file "*dv/unit/cv_watchdog_tb.sv"
// Flags, lane numbers and narrow fields are zero-extended into int arithmetic and into the 64-bit
// arguments of the compare tasks on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/unit/cv_hold_buffer_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/cv_regfile_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/cv_undo_log_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/cv_watchdog_tb.sv"
// Responses, records and index arguments of which a check uses only some bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cv_*_tb.sv" -match "Bits of *"
// Replay tests that judge the replayed contents and not the time taken leave the cycle count of
// the replay unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cv_undo_log_tb.sv" -match "*'cycles'*"
// The ring model decodes a stored record for its data and error flag only.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cv_event_log_tb.sv" -match "*'syndrome'*"
// The lanes issue no reads in the hold-buffer bench, so the egress R READY is not looked at.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cv_hold_buffer_tb.sv" -match "*'m_rready'*"
// The state vote also says whether too few lanes took part, which cannot happen with all three
// lanes in the mask.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cv_lane_tb.sv" -match "*'too_few'*"
// Tests load the lane script through the hierarchy, and the lane bench runs no script.
lint_off -rule UNDRIVEN -file "*dv/tb/cv_lane_core.sv" -match "*'script'*"
// The sequencer-port and ring-read monitors each count their checks in their own clocked block.
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/cv_event_log_tb.sv" -match "*'checks'*"
// The intake monitor queues the cycle at which each direct write is due at the device, and the
// device monitor takes it off.
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/cv_hold_buffer_tb.sv" -match "*'aw_expect_q'*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/cv_hold_buffer_tb.sv" -match "*'w_expect_q'*"
// The stage upset test flips a stored event by forcing the stage register and releasing it
// within the cycle.
lint_off -rule MULTIDRIVEN -file "*rtl/core/cv_evlog_stage.sv" -match "*'staged_event'*"
// The register-file bench samples APB between clock edges with sub-nanosecond delays, so it sets
// its own time unit. The RTL and its checkers hold no delays.
lint_off -rule TIMESCALEMOD -file "*rtl/*"
lint_off -rule TIMESCALEMOD -file "*dv/checkers/cv_regfile_sva.sv"
lint_off -rule TIMESCALEMOD -file "*dv/checkers/cv_event_slots_sva.sv"
// The reference package numbers the event slots of every unit and gives the strike windows of the
// top-level check, and the lane bench uses none of them.
lint_off -rule UNUSEDPARAM -file "*dv/tb/cv_ref_pkg.sv" -match "*EVENT_SLOT_*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/cv_ref_pkg.sv" -match "*STRIKE_*"

[options]
mode cover
depth 100
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL \
    cv_pkg.sv \
    cv_seq_pkg.sv \
    cv_cfg_if.sv \
    cv_lanetime_if.sv \
    cv_seq_ctl_if.sv \
    cv_lane_mon_if.sv \
    cv_sram_word_if.sv \
    cv_status_if.sv \
    cv_undo_ctl_if.sv \
    cv_hold_ctl_if.sv \
    cv_drain_if.sv \
    cv_recover_if.sv \
    cv_event_if.sv \
    cv_vote3.sv \
    cv_tmr_copy.sv \
    cv_tmr_reg.sv \
    cv_fifo.sv \
    cv_seq_counter.sv \
    cv_seq_lane_time.sv \
    cv_seq_requests.sv \
    cv_seq_state_engine.sv \
    cv_seq_status.sv \
    cv_sequencer.sv \
    cv_rollback_rule_sva.sv \
    cv_sequencer_fv.sv \
    --top cv_sequencer_fv
prep -top cv_sequencer_fv

[files]
../rtl/pkg/cv_pkg.sv
../rtl/core/cv_seq_pkg.sv
../rtl/if/cv_cfg_if.sv
../rtl/if/cv_lanetime_if.sv
../rtl/if/cv_seq_ctl_if.sv
../rtl/if/cv_lane_mon_if.sv
../rtl/if/cv_sram_word_if.sv
../rtl/if/cv_status_if.sv
../rtl/if/cv_undo_ctl_if.sv
../rtl/if/cv_hold_ctl_if.sv
../rtl/if/cv_drain_if.sv
../rtl/if/cv_recover_if.sv
../rtl/if/cv_event_if.sv
../rtl/prim/cv_vote3.sv
../rtl/prim/cv_tmr_copy.sv
../rtl/prim/cv_tmr_reg.sv
../rtl/prim/cv_fifo.sv
../rtl/core/cv_seq_counter.sv
../rtl/core/cv_seq_lane_time.sv
../rtl/core/cv_seq_requests.sv
../rtl/core/cv_seq_state_engine.sv
../rtl/core/cv_seq_status.sv
../rtl/core/cv_sequencer.sv
../dv/checkers/cv_rollback_rule_sva.sv
cv_sequencer_fv.sv

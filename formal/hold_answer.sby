[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G MAX_LEN=1 \
    cv_pkg.sv \
    cv_hold_pkg.sv \
    cv_secded_pkg.sv \
    cv_lanetime_if.sv \
    cv_hold_ctl_if.sv \
    cv_req_if.sv \
    cv_egress_rsp_if.sv \
    cv_status_if.sv \
    cv_event_if.sv \
    cv_vote3.sv \
    cv_tmr_copy.sv \
    cv_tmr_reg.sv \
    cv_ram_sp.sv \
    cv_secded_enc.sv \
    cv_secded_dec.sv \
    cv_hold_beats.sv \
    cv_hold_entries.sv \
    cv_hold_payload.sv \
    cv_hold_ring.sv \
    cv_hold_control.sv \
    cv_hold_buffer.sv \
    cv_hold_answered_sva.sv \
    cv_hold_b_rule_fv.sv \
    cv_hold_answer_fv.sv \
    --top cv_hold_answer_fv
prep -top cv_hold_answer_fv
chformal -assert -remove cv_hold_answer_fv/u_answered.answered_when_idle

[files]
../rtl/pkg/cv_pkg.sv
../rtl/core/cv_hold_pkg.sv
../rtl/prim/cv_secded_pkg.sv
../rtl/if/cv_lanetime_if.sv
../rtl/if/cv_hold_ctl_if.sv
../rtl/if/cv_req_if.sv
../rtl/if/cv_egress_rsp_if.sv
../rtl/if/cv_status_if.sv
../rtl/if/cv_event_if.sv
../rtl/prim/cv_vote3.sv
../rtl/prim/cv_tmr_copy.sv
../rtl/prim/cv_tmr_reg.sv
../rtl/prim/cv_ram_sp.sv
../rtl/prim/cv_secded_enc.sv
../rtl/prim/cv_secded_dec.sv
../rtl/core/cv_hold_beats.sv
../rtl/core/cv_hold_entries.sv
../rtl/core/cv_hold_payload.sv
../rtl/core/cv_hold_ring.sv
../rtl/core/cv_hold_control.sv
../rtl/core/cv_hold_buffer.sv
../dv/checkers/cv_hold_answered_sva.sv
cv_hold_b_rule_fv.sv
cv_hold_answer_fv.sv

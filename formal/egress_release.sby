[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_slang -D FORMAL \
    cv_pkg.sv \
    cv_secded_pkg.sv \
    cv_req_if.sv \
    cv_egress_rsp_if.sv \
    cv_drain_if.sv \
    cv_event_if.sv \
    cv_vote3.sv \
    cv_tmr_copy.sv \
    cv_tmr_reg.sv \
    cv_secded_enc.sv \
    cv_egress_stage.sv \
    cv_egress_burst.sv \
    cv_egress_buffer.sv \
    cv_egress_rsp.sv \
    cv_egress.sv \
    cv_egress_release_sva.sv \
    cv_egress_fv.sv \
    --top cv_egress_fv
prep -top cv_egress_fv

[files]
../rtl/pkg/cv_pkg.sv
../rtl/prim/cv_secded_pkg.sv
../rtl/if/cv_req_if.sv
../rtl/if/cv_egress_rsp_if.sv
../rtl/if/cv_drain_if.sv
../rtl/if/cv_event_if.sv
../rtl/prim/cv_vote3.sv
../rtl/prim/cv_tmr_copy.sv
../rtl/prim/cv_tmr_reg.sv
../rtl/prim/cv_secded_enc.sv
../rtl/core/cv_egress_stage.sv
../rtl/core/cv_egress_burst.sv
../rtl/core/cv_egress_buffer.sv
../rtl/core/cv_egress_rsp.sv
../rtl/core/cv_egress.sv
../dv/checkers/cv_egress_release_sva.sv
cv_egress_fv.sv

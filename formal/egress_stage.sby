[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_slang -D FORMAL \
    cv_pkg.sv \
    cv_vote3.sv \
    cv_tmr_copy.sv \
    cv_tmr_reg.sv \
    cv_egress_stage.sv \
    cv_egress_stage_sva.sv \
    cv_egress_stage_fv.sv \
    --top cv_egress_stage_fv
prep -top cv_egress_stage_fv

[files]
../rtl/pkg/cv_pkg.sv
../rtl/prim/cv_vote3.sv
../rtl/prim/cv_tmr_copy.sv
../rtl/prim/cv_tmr_reg.sv
../rtl/core/cv_egress_stage.sv
../dv/checkers/cv_egress_stage_sva.sv
cv_egress_stage_fv.sv

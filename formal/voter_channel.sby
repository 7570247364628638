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
    cv_voter_queue.sv \
    cv_voter_channel.sv \
    cv_voter_channel_sva.sv \
    cv_voter_channel_fv.sv \
    --top cv_voter_channel_fv
prep -top cv_voter_channel_fv

[files]
../rtl/pkg/cv_pkg.sv
../rtl/prim/cv_vote3.sv
../rtl/prim/cv_tmr_copy.sv
../rtl/prim/cv_tmr_reg.sv
../rtl/core/cv_voter_queue.sv
../rtl/core/cv_voter_channel.sv
../dv/checkers/cv_voter_channel_sva.sv
cv_voter_channel_fv.sv

# dnb_wrr_arbiter: grant one-hot, only to requesters, work-conserving, no starvation.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS dnb_wrr_arbiter.sv dnb_wrr_arbiter_fv.sv --top dnb_wrr_arbiter_fv
prep -top dnb_wrr_arbiter_fv

[files]
../../rtl/common/dnb_wrr_arbiter.sv
dnb_wrr_arbiter_fv.sv

# dnb_credit_counter: never negative, never above the pool, equal to pool minus credits out.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS dnb_credit_counter.sv dnb_credit_counter_fv.sv --top dnb_credit_counter_fv
prep -top dnb_credit_counter_fv

[files]
../../rtl/common/dnb_credit_counter.sv
dnb_credit_counter_fv.sv

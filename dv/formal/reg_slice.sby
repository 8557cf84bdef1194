# dnb_reg_slice: no loss or duplication, order, valid and data held until ready.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS dnb_tech_pkg.sv dnb_tech_reg_en.sv dnb_reg_slice.sv dnb_stream_fv_shadow.sv dnb_reg_slice_fv.sv --top dnb_reg_slice_fv
prep -top dnb_reg_slice_fv

[files]
../../rtl/tech/dnb_tech_pkg.sv
../../rtl/tech/dnb_tech_reg_en.sv
../../rtl/common/dnb_reg_slice.sv
dnb_stream_fv_shadow.sv
dnb_reg_slice_fv.sv

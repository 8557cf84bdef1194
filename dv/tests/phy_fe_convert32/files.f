-f rtl/pkg/pkg.f
-f dv/common/dnb_dv.f
-f dv/models/fe/dnb_fe.f
dv/tests/phy_fe_convert32/tb_fe_conv_case.sv
dv/tests/phy_fe_convert32/tb_phy_fe_convert32.sv

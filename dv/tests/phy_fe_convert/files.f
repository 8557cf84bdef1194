-f rtl/pkg/pkg.f
-f dv/common/dnb_dv.f
-f dv/models/fe/dnb_fe.f
dv/tests/phy_fe_convert/tb_phy_fe_convert.sv

-f rtl/pkg/pkg.f
-f dv/common/dnb_dv.f
-f dv/models/fe/dnb_fe.f
dv/tests/phy_pair_fe_models/tb_phy_pair_fe_models.sv

-f rtl/pkg/pkg.f
-f dv/common/dnb_dv.f
dv/tests/phy_cfg_rate/tb_phy_cfg_rate.sv

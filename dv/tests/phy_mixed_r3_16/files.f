-f dv/tests/phy_common/phy_common.f
dv/tests/phy_common/tb_phy_mixed.sv

-f dv/tests/phy_common/phy_common.f
dv/tests/phy_pair_rfctl/tb_phy_pair_rfctl.sv

-f dv/tests/phy_common/phy_common.f
dv/tests/phy_pair_bbdfe/tb_phy_pair_bbdfe.sv

// Logical PHY checkers and their bind file, simulation and lint only. Needs phy.f and
// dv/chk/common/common_chk.f first.
dv/chk/phy/dnb_phy_lane_map_chk.sv
dv/chk/phy/dnb_phy_deskew_chk.sv
dv/chk/phy/dnb_phy_tx_chk.sv
dv/chk/phy/dnb_phy_rx_chk.sv
dv/chk/phy/dnb_phy_scrambler_chk.sv
dv/chk/phy/dnb_phy_pattern_gen_chk.sv
dv/chk/phy/dnb_phy_pattern_cmp_chk.sv
// Binds last: they name the checkers above.
dv/chk/phy/dnb_phy_bind.sv

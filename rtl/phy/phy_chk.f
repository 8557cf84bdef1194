// Logical PHY checkers and their bind file, simulation and lint only. Needs phy.f and
// rtl/common/common_chk.f first.
rtl/phy/dnb_phy_lane_map_chk.sv
rtl/phy/dnb_phy_deskew_chk.sv
rtl/phy/dnb_phy_tx_chk.sv
rtl/phy/dnb_phy_rx_chk.sv
// Binds last: they name the checkers above.
rtl/phy/dnb_phy_bind.sv

// Logical PHY, synthesis and simulation. Needs rtl/pkg, rtl/if (dnb_rdi_if, dnb_fe_if,
// dnb_phy_ctrl_if, dnb_csr_if) and rtl/common/common.f first.
// Level 0: modules without submodules of this unit.
rtl/phy/dnb_phy_scrambler.sv
rtl/phy/dnb_phy_popcnt.sv
rtl/phy/dnb_phy_lane_map.sv
rtl/phy/dnb_phy_rx_pack.sv
// Level 1: built on level 0 and the common cells.
rtl/phy/dnb_phy_pattern_gen.sv
rtl/phy/dnb_phy_deskew.sv
rtl/phy/dnb_phy_pattern_cmp.sv
// Level 2: transmit and receive.
rtl/phy/dnb_phy_tx.sv
rtl/phy/dnb_phy_rx.sv
// Level 3: unit top.
rtl/phy/dnb_phy.sv

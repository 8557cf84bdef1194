-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f dv/chk/tech/tech_chk.f
-f rtl/common/common.f
-f dv/chk/common/common_chk.f
-f rtl/phy/phy.f
-f dv/chk/phy/phy_chk.f
dv/tests/phy_deskew_rfctl/tb_phy_deskew.sv

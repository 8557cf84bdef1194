// PHY pair test bench: the units under test, the device models and the shared test classes.
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/phy/phy.f
-f rtl/ltsm/ltsm.f
-f rtl/sideband/sideband.f
-f dv/chk/tech/tech_chk.f
-f dv/chk/common/common_chk.f
-f dv/chk/phy/phy_chk.f
-f dv/chk/ltsm/ltsm_chk.f
-f dv/chk/sideband/sideband_chk.f
-f dv/models/fe/dnb_fe.f
+incdir+dv/tests/phy_common
dv/tests/phy_common/tb_pair_if.sv
dv/tests/phy_common/tb_phy_cfg_pkg.sv
dv/tests/phy_common/tb_phy_pair_pkg.sv
dv/tests/phy_common/tb_phy_die.sv
dv/tests/phy_common/tb_phy_pair_bench.sv
dv/tests/phy_common/tb_phy_mixed_bench.sv

// LTSM test bench: the unit under test, the PLL device model, the die monitor of the PHY pair
// test classes and the LTSM test classes.
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f dv/common/dnb_dv.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/ltsm/ltsm.f
-f dv/chk/tech/tech_chk.f
-f dv/chk/common/common_chk.f
-f dv/chk/ltsm/ltsm_chk.f
-f dv/models/fe/dnb_fe.f
+incdir+dv/tests/phy_common
+incdir+dv/tests/ltsm_common
dv/tests/phy_common/tb_pair_if.sv
dv/tests/phy_common/tb_phy_cfg_pkg.sv
dv/tests/phy_common/tb_phy_pair_pkg.sv
dv/tests/ltsm_common/tb_ltsm_pkg.sv
dv/tests/ltsm_common/tb_ltsm_bench.sv

// Test bench classes of the PHY pair tests (phy_pair_*, phy_mixed_*): RDI scoreboards and
// drivers, die monitor, the environments and the scenarios.
package tb_phy_pair_pkg;

  `include "tb_rdi_scoreboard.svh"
  `include "tb_rdi_driver.svh"
  `include "tb_phy_die_monitor.svh"
  `include "tb_phy_pair_env.svh"
  `include "tb_pair_test_base.svh"
  `include "tb_pair_test_basic.svh"
  `include "tb_pair_test_mixed.svh"
  `include "tb_pair_test_early.svh"
  `include "tb_pair_test_retrain.svh"
  `include "tb_pair_test_lanefail.svh"
  `include "tb_pair_test_recover.svh"
  `include "tb_pair_test_hardlane.svh"
  `include "tb_pair_test_crossed.svh"
  `include "tb_pair_test_vldfail.svh"
  `include "tb_pair_test_clkloss.svh"
  `include "tb_pair_test_sbfault.svh"
  `include "tb_pair_test_restart.svh"
  `include "tb_pair_test_latency.svh"
  `include "tb_pair_sb_spec.svh"
  `include "tb_pair_test_points.svh"
  `include "tb_pair_test_sbsweep.svh"
  `include "tb_pair_test_sbrestart.svh"
  `include "tb_pair_test_sbqueue.svh"
  `include "tb_pair_test_sbrate.svh"
  `include "tb_mixed_scoreboard.svh"
  `include "tb_mixed_driver.svh"
  `include "tb_phy_mixed_env.svh"
  `include "tb_mixed_test.svh"

endpackage

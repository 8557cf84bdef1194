// Test bench classes of the PHY pair tests (phy_pair_*): RDI scoreboard and driver, die
// monitor and the environment.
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

endpackage

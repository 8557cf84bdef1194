// Test bench classes of the LTSM tests (ltsm_*): logical PHY model, partner die model,
// environment and scenarios (tb_ltsm_test_*). Uses the die monitor of tb_phy_pair_pkg.
package tb_ltsm_pkg;

  `include "tb_ltsm_phy_model.svh"
  `include "tb_ltsm_partner.svh"
  `include "tb_ltsm_env.svh"
  `include "tb_ltsm_test_base.svh"
  `include "tb_ltsm_test_basic.svh"
  `include "tb_ltsm_test_early.svh"
  `include "tb_ltsm_test_stale.svh"
  `include "tb_ltsm_test_timeout.svh"
  `include "tb_ltsm_test_width.svh"
  `include "tb_ltsm_test_speed.svh"
  `include "tb_ltsm_test_lanefail.svh"
  `include "tb_ltsm_test_partner_te.svh"
  `include "tb_ltsm_test_speed_fail.svh"
  `include "tb_ltsm_test_pm.svh"
  `include "tb_ltsm_test_pm_refuse.svh"
  `include "tb_ltsm_test_pm_l2.svh"
  `include "tb_ltsm_test_resend.svh"

endpackage

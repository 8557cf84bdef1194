// dnb_env_pkg: the class-based end-to-end environment (test plan, environment section):
// reference model, scoreboards, covergroups, environment and tests; the APB requester and
// the register checks come from dnb_reg_pkg. Uses the
// AXI4 and AXI4-Stream agents of dnb_axi_agent_pkg and the report of dnb_dv_pkg.
package dnb_env_pkg;
  import dnb_axi_agent_pkg::*;
  import dnb_reg_pkg::*;

  `include "dnb_e2e_model.svh"
  `include "dnb_e2e_campaign_model.svh"
  `include "dnb_e2e_scoreboard.svh"
  `include "dnb_e2e_cov.svh"
  `include "dnb_e2e_env.svh"
  `include "dnb_e2e_test.svh"
  `include "dnb_e2e_writes_test.svh"
  `include "dnb_e2e_mixed_test.svh"
  `include "dnb_e2e_reset_test.svh"
  `include "dnb_e2e_linkloss_test.svh"
  `include "dnb_e2e_perf_test.svh"
  `include "dnb_e2e_regs_test.svh"
  `include "dnb_e2e_remote_test.svh"
  `include "dnb_e2e_pm_test.svh"
  `include "dnb_e2e_drop_test.svh"
  `include "dnb_e2e_cut_test.svh"
  `include "dnb_e2e_partner_reset_test.svh"
  `include "dnb_e2e_retrain_reset_test.svh"
  `include "dnb_e2e_skew_test.svh"
  `include "dnb_e2e_biterr_test.svh"
  `include "dnb_e2e_lanes_test.svh"
  `include "dnb_e2e_dead_lane_test.svh"
  `include "dnb_e2e_reversal_test.svh"
  `include "dnb_e2e_relock_test.svh"
  `include "dnb_e2e_pm_busy_test.svh"
  `include "dnb_e2e_irq_test.svh"
  `include "dnb_e2e_counters_test.svh"
  `include "dnb_e2e_degrade_test.svh"
  `include "dnb_e2e_raw_retrain_test.svh"
  `include "dnb_e2e_repair_latency_test.svh"
  `include "dnb_e2e_domain_reset_test.svh"
  `include "dnb_e2e_irq_train_fail_test.svh"
  `include "dnb_e2e_lane_counters_test.svh"
  `include "dnb_e2e_retrain_count_test.svh"
  `include "dnb_e2e_ready_dep_test.svh"
  `include "dnb_e2e_excl_test.svh"
  `include "dnb_e2e_starve_test.svh"
  `include "dnb_e2e_fault.svh"
  `include "dnb_e2e_campaign_test.svh"
  `include "dnb_e2e_test_factory.svh"
endpackage

// dnb_env_pkg: the class-based end-to-end environment (test plan, environment section):
// reference model, scoreboards, covergroups, APB requester, environment and tests. Uses the
// AXI4 and AXI4-Stream agents of dnb_axi_agent_pkg and the report of dnb_dv_pkg.
package dnb_env_pkg;
  import dnb_axi_agent_pkg::*;

  `include "dnb_apb_master.svh"
  `include "dnb_e2e_model.svh"
  `include "dnb_e2e_scoreboard.svh"
  `include "dnb_e2e_cov.svh"
  `include "dnb_e2e_env.svh"
  `include "dnb_e2e_test.svh"
endpackage

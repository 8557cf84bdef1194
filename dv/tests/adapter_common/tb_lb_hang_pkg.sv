// Test bench package of the adapter hang tests: the loopback environment of tb_lb_pkg with the
// power-state RDI model, the lone-item and CTRL-rewrite probes, the hang scenarios and the
// link state manager scenarios with their monitor.
package tb_lb_hang_pkg;
  import tb_crc_pkg::*;
  import tb_lb_pkg::*;

  `include "tb_lb_pm_ltsm_model.svh"
  `include "tb_lb_hang_env.svh"
  `include "tb_lb_hang_test.svh"
  `include "tb_lb_lsm_monitor.svh"
  `include "tb_lb_lsm_rules_test.svh"

endpackage

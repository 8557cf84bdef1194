// Scenario "timeout": the partner never answers in MB_REPAIRVAL. The DUT must stay there for
// train_timeout (20,000) cycles, then enter TRAINERROR with ERR_TRAIN_TIMEOUT, send one
// TRAINERROR message whose info[7:0] is the failed state (MB_REPAIRVAL), report RDI_LINKERROR,
// and after train_timeout cycles more go to RESET and, LINK_EN being set, train again (SBINIT).
// Timer tolerance: 4 cycles.
class tb_ltsm_test_timeout #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  localparam int unsigned TOL = 4;

  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  function bit near(int unsigned v, int unsigned target);
    return v + TOL >= target && v <= target + TOL;
  endfunction

  task run();
    int unsigned c;
    int unsigned tmo = env.pif.ctrl[0].train_timeout;
    env.partner.silent_state = dnb_pkg::LT_MB_REPAIRVAL;
    env.err_allowed[dnb_pkg::ERR_TRAIN_TIMEOUT] = 1'b1;
    env.start();
    env.wait_state(dnb_pkg::LT_MB_REPAIRVAL, TRAIN_MAX, c);
    env.wait_state(dnb_pkg::LT_TRAINERROR, 2 * tmo, c);
    $display("MEASURED ltsm timeout_cycles %0d", c);
    env.rpt.check(near(c, tmo), $sformatf(
                  "TRAINERROR %0d cycles after MB_REPAIRVAL entry, %s %0d", c, "train_timeout", tmo
                  ));
    repeat (3) @(posedge env.pif.lclk);
    env.rpt.check(env.rdi.state_sts == dnb_pkg::RDI_LINKERROR, $sformatf(
                  "state_sts %s in TRAINERROR", env.rdi.state_sts.name()));
    env.rpt.check(env.mon.err_count[dnb_pkg::ERR_TRAIN_TIMEOUT] == 1, $sformatf(
                  "%0d ERR_TRAIN_TIMEOUT events", env.mon.err_count[dnb_pkg::ERR_TRAIN_TIMEOUT]));
    env.wait_state(dnb_pkg::LT_RESET, 2 * tmo, c);
    env.rpt.check(near(c + 3, tmo), $sformatf(
                  "RESET %0d cycles after TRAINERROR, expected %0d", c + 3, tmo));
    env.rpt.check(env.partner.trainerrors_rx == 1, $sformatf(
                  "%0d TRAINERROR messages sent", env.partner.trainerrors_rx));
    env.rpt.check(env.partner.trainerror_info[7:0] == 8'(dnb_pkg::LT_MB_REPAIRVAL), $sformatf(
                  "TRAINERROR info %0d, expected %0d (MB_REPAIRVAL)",
                  env.partner.trainerror_info[7:0],
                  dnb_pkg::LT_MB_REPAIRVAL
                  ));
    env.wait_state(dnb_pkg::LT_SBINIT, 100, c);
  endtask
endclass

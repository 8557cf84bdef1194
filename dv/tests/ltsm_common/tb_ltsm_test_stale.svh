// Scenario "stale": a bad message. On entering MB_REPAIRCLK the partner sends its SBINIT
// response a second time, a message for a state two or more before the DUT's (the DUT is in
// MB_CAL or MB_REPAIRCLK; a response of the state just before is a late duplicate, dropped
// without an error, link training section). The DUT must drop it with ERR_SB_STALE (once) and
// train on to ACTIVE with the basic state graph.
class tb_ltsm_test_stale #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    env.partner.stale_state = dnb_pkg::LT_MB_REPAIRCLK;
    env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
    seq_to_linkspeed(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b0);
    env.rpt.check(
        env.mon.err_count[dnb_pkg::ERR_SB_STALE] == 1, $sformatf(
        "%0d ERR_SB_STALE events for 1 stale message", env.mon.err_count[dnb_pkg::ERR_SB_STALE]));
    env.rpt.check(env.mon.stale_taken == 1, $sformatf(
                  "%0d stale messages taken, expected 1", env.mon.stale_taken));
  endtask
endclass

// Scenario "early": the partner sends each response 300 cycles after the DUT's request, so its
// response and its request for the next substate reach the DUT back to back while the DUT is
// still in the earlier substate. The request must be held at the head of the queue, not
// dropped and not acted on early (die monitor), and training must complete with the basic
// state graph and no stale-message error. At least 5 held messages must be seen.
class tb_ltsm_test_early #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_RFCTL
) extends tb_ltsm_test_base #(CFG);
  function new(tb_ltsm_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    state_e exp[$];
    env.partner.rsp_delay = 300;
    seq_to_linkspeed(exp);
    seq_end(exp);
    train_check(exp, CFG.MAX_RATE, 1'b0);
    env.rpt.check(env.mon.held_msgs >= 5, $sformatf(
                  "only %0d messages held ahead of state", env.mon.held_msgs));
    env.rpt.check(env.mon.stale_taken == 0, "a training message was dropped as stale");
  endtask
endclass

// Scenario "early": sideband messages that arrive ahead of the local state. Die B's LINK_EN
// rises 3,000 cycles after reset, so die A's SBINIT request reaches B while B is in RESET; the
// sideband link is slow from A to B (12 sideband cycles) and fast from B to A (1), and B's PLL
// relocks much later than A's (400 against 70 cycles), so B's messages for the next substate
// follow its responses at once and reach A right behind them. The monitors check that no
// early message is acted on ahead of its state (an early request may be taken and remembered,
// but every response is sent in its own state and every substate is left only after the
// partner's response taken there), and the test checks that at least one message arrived
// ahead (held or taken), that training reaches ACTIVE with no timeout, stale message or train
// error (no loss of sync), and that data then flows.
class tb_pair_test_early #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    env.link_en_delay[1] = 3000;
    env.sbl[0].delay = 12;
    env.sbl[1].delay = 1;
    env.pll[0].relock_cycles = 70;
    env.pll[1].relock_cycles = 400;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    train(cycles);
    $display("MEASURED phy_pair early_train_cycles %0d", cycles);
    env.check_trained(CFG.MAX_RATE, 1'b0);
    // Reached when a message for a later state was seen at the head of a receive queue, held
    // or taken (remembered; the monitors check it is not answered before its state).
    env.rpt.check(
        env.mon[0].held_msgs + env.mon[1].held_msgs + env.mon[0].ahead_taken
                  + env.mon[1].ahead_taken >= 1,
        "no training message arrived ahead of the local state (scenario not reached)");
    env.rpt.info($sformatf(
                 "held messages: die A %0d, die B %0d; taken ahead: die A %0d, die B %0d",
                 env.mon[0].held_msgs,
                 env.mon[1].held_msgs,
                 env.mon[0].ahead_taken,
                 env.mon[1].ahead_taken
                 ));
    for (int d = 0; d < 2; d++) begin
      env.rpt.check(env.mon[d].rsp_checks > 0 && env.mon[d].exit_checks > 0, $sformatf(
                    "die %0d: no response or substate exit checked", d));
      env.rpt.check(env.mon[d].visits(dnb_pkg::LT_TRAINERROR) == 0, $sformatf(
                    "die %0d went to TRAINERROR", d));
      env.rpt.check(env.mon[d].stale_taken == 0, $sformatf(
                    "die %0d dropped %0d stale messages", d, env.mon[d].stale_taken));
    end
    env.traffic(1000);
  endtask
endclass

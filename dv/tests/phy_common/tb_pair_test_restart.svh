// Scenario "restart": the partner restarts while this die is ACTIVE. After training (T0 cycles
// from reset to ACTIVE) and 500 chunks each way, die B alone is reset (both its clock
// domains, 16 sideband cycles) while the link is idle; die A stays up. B trains again from
// RESET and sends its SBINIT request; A must recognise the partner's restart from that request
// and train with it in bounded time (link training section: a partner restart in ACTIVE is
// handled from its SBINIT request, not through training timeouts). Checked: both dies back in
// ACTIVE within T0 + 4,000 cycles of B's reset (one training plus the retrain target's
// margin), no TRAINERROR and no substate timeout on either die, the highest rate and full
// width, then 1,000 random chunks each way checked lane-accurately. Stale messages of the
// abandoned session are allowed, and so is ERR_PHY_LINK on die A (B's reset drops its rate
// and so A's forwarded-clock lock, a link health event that starts a retrain, in which B's
// SBINIT request must be recognised the same way). Prints
// 'MEASURED phy_pair restart_cycles <n>'.
class tb_pair_test_restart #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned t0;
    int unsigned cycles;
    int unsigned more;
    time t_reset;
    int phy_link = env.err_code_by_name("ERR_PHY_LINK");
    env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
    if (phy_link > 0) env.err_allowed[phy_link] = 1'b1;
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    train(t0);
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.traffic(500);
    env.rpt.info("die B restarts (its own reset) while die A is ACTIVE");
    @(negedge env.pif.lclk);
    t_reset = $time;
    env.pif.die_rst_n[1] = 1'b0;
    repeat (16) @(posedge env.pif.sbclk);
    @(negedge env.pif.lclk);
    env.pif.die_rst_n[1] = 1'b1;
    @(posedge env.pif.lclk);
    env.wait_active(t0 + RETRAIN_TARGET + 20000, more);
    // Link cycles from B's reset to both dies in ACTIVE (the scoreboard measured the period).
    cycles = int'(($time - t_reset) / env.sb[0].period);
    $display("MEASURED phy_pair restart_cycles %0d (first training %0d)", cycles, t0);
    env.rpt.check(cycles <= t0 + RETRAIN_TARGET, $sformatf(
                  "back in ACTIVE %0d cycles after the partner's restart, bound %0d",
                  cycles,
                  t0 + RETRAIN_TARGET
                  ));
    env.rpt.check(env.mon[1].visits(dnb_pkg::LT_RESET) >= 1, "die B did not restart");
    env.check_no_trainerror();
    for (int d = 0; d < 2; d++) begin
      env.rpt.check(env.errors(d, dnb_pkg::ERR_TRAIN_TIMEOUT) == 0, $sformatf(
                    "die %0d: substate timeout", d));
    end
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.traffic(1000);
  endtask
endclass

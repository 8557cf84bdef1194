// Scenario "clkloss": the forwarded clock of one module of one direction (drawn from the seed)
// is lost while the link is ACTIVE and idle, for LOSS cycles, then locks again. The receiving
// die gets no words and sees rx_clk_lock fall; link health in ACTIVE (logical PHY and link
// training sections) must log an error event and start a retrain by itself (nobody requests
// one). Checked: the receiving die logs ERR_PHY_LINK (logical PHY section, errors and link
// health) and passes through RETRAIN, both dies are back in ACTIVE within the specification's
// 4,000 cycles of the loss, with no TRAINERROR, at the highest rate and full width, then 2,000
// random chunks each way are checked lane-accurately. ERR_PHY_LINK is the only error event
// allowed. Prints 'MEASURED phy_pair clkloss_cycles <n>'.
// +clk_fault=dead: the forwarded clock stays lost (the lane is dead). The retrain repairs it
// (link training section, clock repair): in MT_SPEEDIDLE the module's rx_clk_lock stays low
// relock_time cycles, the LTSM sets fe.rx_clk_trk for it, the front end (device model) takes
// the module's clock from its track lane and locks, and training goes on; the same checks
// and bound apply (printed as 'MEASURED phy_pair clkdead_cycles <n>').
class tb_pair_test_clkloss #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  localparam int unsigned LOSS = 200;

  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    int unsigned r = pick_range(1, 0);
    int unsigned m = pick_range(M - 1, 0);
    int unsigned errs0;
    string fault = "glitch";
    int unsigned retrains0;
    int phy_link = env.err_code_by_name("ERR_PHY_LINK");
    env.rpt.check(phy_link > 0, "dnb_pkg has no ERR_PHY_LINK");
    if (phy_link > 0) env.err_allowed[phy_link] = 1'b1;
    void'($value$plusargs("clk_fault=%s", fault));
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    train(cycles);
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.traffic(500);
    errs0 = (phy_link > 0) ? env.mon[r].err_count[phy_link] : 0;
    retrains0 = env.mon[r].visits(dnb_pkg::LT_RETRAIN);
    env.ch[1-r].clk_fail[m] = 1'b1;
    if (fault == "dead") begin
      env.rpt.info($sformatf("forwarded clock of module %0d to die %0d lost for good", m, r));
    end else begin
      env.rpt.info($sformatf(
                   "forwarded clock of module %0d to die %0d lost for %0d cycles", m, r, LOSS));
      fork
        begin
          repeat (LOSS) @(posedge env.pif.lclk);
          env.ch[1-r].clk_fail[m] = 1'b0;
        end
      join_none
    end
    env.wait_return(LOSS + 1000, TRAIN_MAX, cycles);
    $display("MEASURED phy_pair clk%s_cycles %0d", fault == "dead" ? "dead" : "loss", cycles);
    env.rpt.check(
        cycles <= RETRAIN_TARGET, $sformatf(
        "back in ACTIVE %0d cycles after the clock loss, target %0d", cycles, RETRAIN_TARGET));
    env.rpt.check(phy_link > 0 && env.mon[r].err_count[phy_link] > errs0, $sformatf(
                  "die %0d logged no ERR_PHY_LINK for the lost clock", r));
    env.rpt.check(env.mon[r].visits(dnb_pkg::LT_RETRAIN) > retrains0, $sformatf(
                  "die %0d did not retrain after the lost clock", r));
    if (fault == "dead") begin
      env.rpt.check(env.mon[r].fe.rx_clk_trk[m] === 1'b1, $sformatf(
                    "die %0d does not take module %0d's clock from the track lane", r, m));
    end
    env.check_no_trainerror();
    env.check_trained(CFG.MAX_RATE, 1'b0);
    env.traffic(2000);
  endtask
endclass

// Scenario "vldfail": the valid lane of one module of the A-to-B direction is stuck at zero
// from the start, with random skew on every lane and, drawn from the seed, reversed wiring
// on that module. Valid repair (link training section, MB_REPAIRVAL): the receiver finds
// PAT_VALID on link lane PHY_LANES-1 (the last spare, its spare copy; PAT_VALID goes on
// physical lanes 0 and PHY_LANES-1 so the copy is found with reversed wiring too), both dies
// move that module's valid lane onto it, and the lane is failed in that direction's mask. So
// the pair trains to ACTIVE with no TRAINERROR at the highest rate and full width (a spare is
// left), die B's mask of that module is exactly lane PHY_LANES-1, and 2,000 random chunks
// each way are checked lane-accurately.
// +vld_fault=both: link lane PHY_LANES-1 is dead as well, which the specification does not
// repair: both dies go to TRAINERROR from MB_REPAIRVAL and log a training error
// (ERR_TRAIN_FAIL, or ERR_TRAIN_TIMEOUT if the compare never starts), with no ACTIVE while
// both lanes are dead; then both lanes are released and the pair must train and carry data.
// +vld_fault=deskew: the valid lane is good through MB_REPAIRVAL and sticks at zero when die B
// first enters MT_DESKEW, so die B's deskew search finds no valid marker by its deadline (a
// valid lane is not mapped out: logical PHY section, deskew FAIL): die B must fail training
// from MT_DESKEW (ERR_TRAIN_FAIL), and the next training repair the valid lane onto link lane
// PHY_LANES-1 as above and reach ACTIVE at the highest rate and full width.
class tb_pair_test_vldfail #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  // Index of state s in die d's trace that is followed by TRAINERROR, or -1.
  function int fail_from(int d, dnb_pkg::ltsm_state_e s);
    for (int i = 0; i + 1 < env.mon[d].trace.size(); i++) begin
      if (env.mon[d].trace[i] == s && env.mon[d].trace[i+1] == dnb_pkg::LT_TRAINERROR) return i;
    end
    return -1;
  endfunction

  task run();
    int unsigned cycles = 0;
    int unsigned m = pick_range(M - 1, 0);
    bit rev = (pick_range(1, 0) != 0);
    string fault = "valid";
    logic [PL-1:0] exp_mask = '0;
    string what = "";
    void'($value$plusargs("vld_fault=%s", fault));
    if (fault == "both") what = ", link lane PHY_LANES-1 stuck at zero";
    else if (fault == "deskew") what = " from die B's first MT_DESKEW";
    env.rpt.info(
        $sformatf(
        "A to B module %0d: valid lane stuck at zero%s%s", m, rev ? ", wiring reversed" : "", what
        ));
    if (fault != "deskew") env.ch[0].set_vld_stuck(m, 1'b0);
    env.ch[0].reversed[m] = rev;
    if (fault == "both") env.ch[0].set_stuck(m, PL - 1, 1'b0);
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    if (fault == "both") begin
      env.err_allowed[dnb_pkg::ERR_TRAIN_FAIL] = 1'b1;
      env.err_allowed[dnb_pkg::ERR_TRAIN_TIMEOUT] = 1'b1;
      env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
      env.start();
      while (env.mon[0].visits(
          dnb_pkg::LT_TRAINERROR
      ) == 0 || env.mon[1].visits(
          dnb_pkg::LT_TRAINERROR
      ) == 0) begin
        @(posedge env.pif.lclk);
        cycles++;
        if (cycles > TRAIN_MAX || env.both_active()) break;
      end
      $display("MEASURED phy_pair vldfail_both_trainerror_cycles %0d", cycles);
      env.rpt.check(!env.both_active(), "ACTIVE with a dead valid lane and a dead last spare");
      for (int d = 0; d < 2; d++) begin
        env.rpt.check(fail_from(d, dnb_pkg::LT_MB_REPAIRVAL) >= 0, $sformatf(
                      "die %0d did not fail training in MB_REPAIRVAL:%s", d, env.mon[d].trace_str()
                      ));
      end
      env.rpt.check(env.errors(1, dnb_pkg::ERR_TRAIN_FAIL) + env.errors(
                    1, dnb_pkg::ERR_TRAIN_TIMEOUT) >= 1, "die B logged no training error");
      env.ch[0].set_vld_stuck(m, 1'b0, 1'b0);
      env.ch[0].set_stuck(m, PL - 1, 1'b0, 1'b0);
      env.rpt.info("valid lane and link lane PHY_LANES-1 released");
      env.wait_active(TRAIN_MAX, cycles);
      env.check_trained(CFG.MAX_RATE, 1'b0);
    end else if (fault == "deskew") begin
      env.err_allowed[dnb_pkg::ERR_TRAIN_FAIL] = 1'b1;
      env.err_allowed[dnb_pkg::ERR_TRAIN_TIMEOUT] = 1'b1;
      env.err_allowed[dnb_pkg::ERR_SB_STALE] = 1'b1;
      env.start();
      while (env.mon[1].state_q != dnb_pkg::LT_MT_DESKEW && cycles < TRAIN_MAX) begin
        @(posedge env.pif.lclk);
        cycles++;
      end
      env.rpt.check(env.mon[1].state_q == dnb_pkg::LT_MT_DESKEW, "die B never reached MT_DESKEW");
      env.ch[0].set_vld_stuck(m, 1'b0);
      env.rpt.info("valid lane stuck at zero");
      env.wait_active(3 * TRAIN_MAX, cycles);
      $display("MEASURED phy_pair vldfail_deskew_retrain_cycles %0d", cycles);
      env.rpt.check(fail_from(1, dnb_pkg::LT_MT_DESKEW) >= 0, $sformatf(
                    "die B did not fail training in MT_DESKEW:%s", env.mon[1].trace_str()));
      env.rpt.check(env.errors(1, dnb_pkg::ERR_TRAIN_FAIL) >= 1, "die B logged no ERR_TRAIN_FAIL");
      env.check_trained(CFG.MAX_RATE, 1'b0);
      exp_mask[PL-1] = 1'b1;
      env.check_lane_fail(1, m, exp_mask);
    end else begin
      train(cycles);
      $display("MEASURED phy_pair vldfail_train_cycles %0d", cycles);
      env.check_no_trainerror();
      env.check_trained(CFG.MAX_RATE, 1'b0);
      exp_mask[PL-1] = 1'b1;
      env.check_lane_fail(1, m, exp_mask);
      env.check_lane_fail(0, m, '0);
    end
    env.traffic(2000);
  endtask
endclass
